// A burst of Syncs from B fills the context count of a slow A while the interlink is held, so A
// refuses the copy of an own Sync. The held interlink may cost the copies to C and nothing else,
// so A must get its own Syncs again once its queue has drained.
class test_held_refused_sync extends test_held_base;
  localparam int SYNC_US = 16;
  localparam int ANNOUNCE_US = 12;
  localparam int QUIET_ANNOUNCE_US = 1000;
  localparam int RUNNING_US = 48;
  localparam int HOLD_CYCLES = 200;  // after the last beat of an own Sync on C
  localparam int SYNCS = 34;
  // Frame length without FCS. From 66 to 76 bytes A's context count is still full when the own
  // Sync after the hold falls due, so A refuses its copy. At 64 or 80 bytes A has just finished
  // reading a copy and takes the own one.
  localparam int SYNC_LEN = 72;
  localparam int SOURCE = 7;  // clock number for ptp_message
  localparam int DRAINED_US = 120;  // A has sent what it kept of the burst by then
  localparam int HELD_US = 320;  // tready low after the burst
  localparam int AHEAD_US = 10;  // an Announce at 100 Mb/s ahead of an own Sync

  function new();
    sync_us = SYNC_US;
    gap_limit_us = 2 * SYNC_US + AHEAD_US;
  endfunction

  // Copies per sequenceId of the Syncs of one source that left a port
  function void tally(int port, bit [47:0] sa, ref int copies[int]);
    longint at_ps;
    bytes_t frame;
    for (int i = 0; i < log_size(port); i++) begin
      frame = log_frame(port, i, at_ps);
      if (is_sync(frame, sa)) copies[get16(frame, type_at(frame) + 32)]++;
    end
  endfunction

  task wait_own_sync_on_c();
    int seen = log_size(PORT_C);
    forever begin
      @(posedge env.core.clk);
      for (; seen < log_size(PORT_C); seen++)
        if (is_sync(env.sink.out_log[seen], env.own_mac)) return;
    end
  endtask

  task run();
    longint running_ps;
    longint hold_ps;
    longint burst_ps;
    longint release_ps;
    int c_frames;
    int forwarded[int];
    int own_a[int];
    int own_b[int];
    int missed = 0;
    int refused;
    bit [31:0] value;
    tb_ptp_msg m;

    speed_mbps = 100;
    start_node(SPEED_100, SPEED_1000);

    // MASTER on A, B and C, then normal running
    take_master(ANNOUNCE_US, QUIET_ANNOUNCE_US);
    running_ps = $time;
    env.delay_ns(RUNNING_US * 1000);

    // Interlink held just after an own Sync
    wait_own_sync_on_c();
    repeat (HOLD_CYCLES) @(posedge env.core.clk);
    env.sink.hold = 1;
    hold_ps = $time;
    c_frames = log_size(PORT_C);

    // Syncs of another clock from B to a node behind A, back to back
    for (int n = 0; n < SYNCS; n++) begin
      m = ptp_message(MSG_SYNC, 16'(n), PORT_B, 0, SOURCE);
      m.da = OTHER_DA;
      m.pad_to = SYNC_LEN;
      send_ptp(PORT_B, m);
    end
    env.phy[PORT_B].wait_idle();
    burst_ps = $time;
    $display("HELD burst of %0d Syncs from B took %0d ns", SYNCS, (burst_ps - hold_ps) / 1000);
    env.delay_ns(HELD_US * 1000);
    release_ps = $time;

    // VERDICT, while the interlink is still held
    for (int port = PORT_A; port <= PORT_C; port++)
      check_own("normal running", port, running_ps, hold_ps);
    check_gaps(PORT_B, hold_ps, release_ps);
    check_gaps(PORT_A, burst_ps + longint'(DRAINED_US) * 1_000_000, release_ps);
    if (log_size(PORT_C) != c_frames)
      env.scoreboard.error($sformatf("%0d frames left C while tready was low",
                                     log_size(PORT_C) - c_frames));

    tally(PORT_A, m.sa, forwarded);
    foreach (forwarded[seq])
      if (forwarded[seq] > 1)
        env.scoreboard.error($sformatf("Sync seq %0d from B left A %0d times", seq,
                                       forwarded[seq]));

    // An own Sync copy that A refuses counts TX_TAIL_DROP as well, and the model does not see
    // it, so A's count is checked here against the Syncs that left B and not A
    tally(PORT_A, env.own_mac, own_a);
    tally(PORT_B, env.own_mac, own_b);
    foreach (own_b[seq]) if (!own_a.exists(seq)) missed++;
    refused = SYNCS - forwarded.num();
    env.reg_read(port_counter(PORT_A, CNT_TX_TAIL_DROP), value);
    $display("HELD %0d of %0d Syncs from B left A, TX_TAIL_DROP A %0d, %0d own Syncs left B and not A",
             forwarded.num(), SYNCS, value, missed);
    $display("HELD A refused %0d own Sync copies", int'(value) - refused);
    if (int'(value) - refused < 1)
      env.scoreboard.error("A refused no own Sync copy, so the held case was not reached");
    if (value < refused || value > refused + missed)
      env.scoreboard.error($sformatf("TX_TAIL_DROP A counts %0d, %0d to %0d expected", value,
                                     refused, refused + missed));
    bnt_model_dont_care(port_counter(PORT_A, CNT_TX_TAIL_DROP));

    // A Sync whose only copy A refused takes no duplicate test, which the model does not know,
    // so LRE_UNIQUE of B is checked here after the flush in close
    bnt_model_dont_care(lre_counter(PORT_B, LRE_UNIQUE));

    // RELEASE
    env.sink.hold = 0;
    bnt_ptp_released(PORT_C, $time);
    close(forwarded.num(), 400);
    env.reg_read(lre_counter(PORT_B, LRE_UNIQUE), value);
    if (value != forwarded.num())
      env.scoreboard.error($sformatf("LRE_UNIQUE B counts %0d, %0d Syncs from B left A", value,
                                     forwarded.num()));
  endtask
endclass
