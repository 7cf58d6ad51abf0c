// Cut-through runts that hold a context and whose first word waits behind the end of an earlier
// frame, among event messages from every port, with load from the other ring port
class test_tc_runt_reuse extends test_ptp_base;
  localparam int BYTE_PS = 80_000;  // 100 Mb/s
  localparam int FRAME_LEN = 300;  // interlink frame ahead of each runt, without its HSR tag

  int runts = 0;
  bit stop = 0;

  // A Sync cut to `words` words, with its own good FCS, on the pins without the capture
  task automatic send_runt(int port, int words, bit [15:0] seq);
    tb_ptp_msg m = ptp_message(MSG_SYNC, seq, port, 0, 7);
    bytes_t bytes = build_ptp(m);
    bytes_t octets;
    bit [31:0] fcs;
    while (bytes.size() > 8 * words) void'(bytes.pop_back());
    fcs = crc32(bytes, bytes.size());
    octets = bytes;
    for (int i = 0; i < 4; i++) octets.push_back(fcs[8*i+:8]);
    repeat (7) env.phy[port].rx_byte(8'h55, 1, 0);
    env.phy[port].rx_byte(8'hD5, 1, 0);
    foreach (octets[i]) env.phy[port].rx_byte(octets[i], 1, 0);
    env.phy[port].rx_cycle(8'h00, 0, 0);
    env.phy[port].idle_bytes = 1;
    env.scoreboard.ingress(port, bytes, 0, $time, FL_UNSURE);
    runts++;
  endtask

  // Plain frames from one ring port to the other at about 40 % of the line rate
  task automatic ring_load(int port);
    tb_frame frame;
    bit [15:0] seq = 16'h5000;
    while (!stop) begin
      frame = ring_frame(48'h0200_0000_1300 + port, seq++, OTHER_DA,
                         int'(tb_rand::range(60, 600)));
      frame.gap = frame.bytes.size() + 36;
      frame.flags = FL_LOSSY;
      env.send_ring(port, frame);
      while (env.phy[port].tx_queue.num() > 1 && !stop) #(200_000);
    end
  endtask

  // One sweep: an interlink frame to both ring ports, then a runt into `port` whose header
  // decision falls `lead` byte times before that frame ends on the other port. Event messages
  // from every port follow at once, to take the runt's entry again as soon as it is released.
  task automatic sweep(int port, int first, int last, int step, ref bit [15:0] seq);
    int egress = 1 - port;
    int wire_bytes = FRAME_LEN + 6 + 4 + 8;  // tag, FCS and preamble
    tb_frame frame;
    for (int lead = first; lead <= last; lead += step) begin
      int words = 3 + ((lead - first) / step) % 3;
      longint wait_ps;
      env.phy[port].wait_idle();
      wait (env.gmii[egress].tx_en !== 1'b1);
      frame = plain_frame(LOCAL_SA + 1, BROADCAST, FRAME_LEN);
      env.send_c(frame);
      // The inner fork keeps disable fork away from the load and the capture taps
      fork
        begin
          fork
            wait (env.gmii[egress].tx_en === 1'b1);
            env.delay_ns(300_000);
          join_any
          disable fork;
        end
      join
      if (env.gmii[egress].tx_en !== 1'b1) begin
        env.scoreboard.error($sformatf("%s sends nothing for 300 us after an interlink frame for it",
                                       port_name(egress)));
        return;
      end
      // The decision word of the runt is complete 8 + 24 byte times after its preamble starts
      wait_ps = longint'(wire_bytes - 32 - lead) * BYTE_PS;
      #(wait_ps);
      $display("%t RUNT %0d words into %s, decision %0d byte times before the end of the frame on %s",
               $time, words, port_name(port), lead, port_name(egress));
      send_runt(port, words, seq++);
      send_ptp(PORT_C, ptp_message(words == 4 ? MSG_DELAY_REQ : MSG_SYNC, seq++, PORT_C, 0, 3));
      send_ptp(egress, ptp_message(MSG_SYNC, seq++, egress, 0, 5));
      send_ptp(port, ptp_message(MSG_SYNC, seq++, port, 0, 6));
      // The egress, 100 Mb/s, carries about 50 us of frames per sweep step
      env.delay_ns(int'(tb_rand::range(35_000, 40_000)));
    end
  endtask

  task run();
    bit [15:0] seq = 16'h0100;

    // B sends two-step, A one-step: a stale report shows as a Follow_Up on B, a stale base as
    // a wrong correctionField on A
    setup(SPEED_100, 3'b010);

    // Runts from A to B, with load from B to A
    fork
      ring_load(PORT_B);
    join_none
    sweep(PORT_A, -8, 120, 8, seq);
    stop = 1;
    env.wait_sent();
    env.delay_ns(20_000);

    // Runts from B to A, with load from A to B
    stop = 0;
    fork
      ring_load(PORT_A);
    join_none
    sweep(PORT_B, -4, 124, 16, seq);
    stop = 1;

    $display("RUNTS %0d runts of 3 to 5 words, each followed by three event messages", runts);
    close(3 * runts);
  endtask
endclass
