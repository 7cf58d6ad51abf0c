// Eight parked two-step Syncs and three held egress ports keep more contexts than the table has.
// The reference model does not predict CTX_FULL, so the test counts the outcome of every event
// message itself: it left where it was sent, or counted CTX_FULL, or TX_TAIL_DROP at its port.
//
// The table has 32 entries and A, B, C and the generator each hold a free one, so frames can keep
// 28. A held port admits PTP_CTX_COPIES (8) copies with an entry and keeps at most 11 entries (10
// on C, which takes no cut-through copy), and each parked Sync keeps one. The burst to A alone
// leaves at most 8 + 11 + 4 entries taken, so none of it counts CTX_FULL. Unless the table fills,
// the three bursts keep at least 8 + 3 x 8 = 32 > 28, so it fills.
class test_tc_ctx_full extends test_ptp_base;
  localparam int CTX_COPIES = 8;
  localparam int SYNCS = 8;  // one per held slot
  localparam int BURST = 16;  // Delay_Reqs to each held port
  localparam int PROBES = 4;  // Delay_Reqs to each port after the release
  localparam int SETTLE_NS = 10_000;
  localparam int QUIET_US = 20;
  localparam int SYNC_SOURCE = 1;
  localparam int STREAMS = 3;

  // Streams in the order sent: B to A, A to B, A to C
  int from_port[STREAMS] = '{PORT_B, PORT_A, PORT_A};
  int to_port[STREAMS] = '{PORT_A, PORT_B, PORT_C};
  int keep_limit[STREAMS] = '{CTX_COPIES + 3, CTX_COPIES + 3, CTX_COPIES + 2};

  int left[STREAMS][BURST+PROBES];
  int syncs_left[SYNCS];

  function int source_of(int stream);
    return SYNC_SOURCE + 1 + stream;
  endfunction

  function void send_event(int msg, int port, bit [15:0] seq, int source, bit [47:0] da,
                           bit two_step = 0);
    tb_ptp_msg m = ptp_message(msg, seq, port, two_step, source);
    tb_frame frame;
    m.da = da;
    frame = new(build_ptp(m));
    frame.to_model = 0;
    if (port == PORT_C) env.send_c(frame);
    else env.send_ring(port, frame);
  endfunction

  // Unicast to another node goes round the ring alone, and to the own MAC only to C
  function bit [47:0] da_of(int stream);
    return to_port[stream] == PORT_C ? env.own_mac : OTHER_DA;
  endfunction

  function void send_stream(int stream, int first, int count);
    for (int n = first; n < first + count; n++)
      send_event(MSG_DELAY_REQ, from_port[stream], 16'(n), source_of(stream), da_of(stream));
  endfunction

  task settle();
    env.wait_sent();
    env.delay_ns(SETTLE_NS);
  endtask

  task read_ptp(int k, output int value);
    bit [31:0] data;
    env.reg_read(REG_PTP_CNT + 4 * k, data);
    value = int'(data);
  endtask

  task read_port(int port, int k, output int value);
    bit [31:0] data;
    env.reg_read(port_counter(port, k), data);
    value = int'(data);
  endtask

  // ---------------------------------------------------------------------------
  // FRAMES SEEN
  // ---------------------------------------------------------------------------
  function int log_size(int port);
    return port == PORT_C ? env.sink.out_log.size() : env.phy[port].out_log.size();
  endfunction

  function int frames_out();
    return log_size(PORT_A) + log_size(PORT_B) + log_size(PORT_C);
  endfunction

  task wait_quiet();
    int previous;
    do begin
      previous = frames_out();
      env.delay_ns(QUIET_US * 1000);
    end while (frames_out() != previous);
  endtask

  // Every frame out must be a Sync or Delay_Req sent here, on the port it was sent to. The
  // frames are too short for parse_ptp.
  function void sort_out();
    bytes_t frame;
    bit [47:0] sa;
    bit [15:0] seq;
    int at;
    int msg;
    int source;
    int stream;
    for (int port = PORT_A; port <= PORT_C; port++)
      for (int i = 0; i < log_size(port); i++) begin
        frame = port == PORT_C ? env.sink.out_log[i] : env.phy[port].out_log[i];
        msg = -1;
        at = 12;
        if (frame.size() >= 60 && get16(frame, at) == 16'h892F) at += 6;
        if (frame.size() >= at + 34 && get16(frame, at) == 16'h88F7) begin
          msg = int'(frame[at+2][3:0]);
          seq = get16(frame, at + 32);
          for (int b = 0; b < 6; b++) sa = {sa[39:0], frame[6+b]};
        end
        source = int'(sa[15:0]) - 'h9000;
        stream = source - SYNC_SOURCE - 1;
        if (msg == MSG_SYNC && sa[47:16] == 32'h0200_0000 && source == SYNC_SOURCE
            && port == PORT_B && seq < SYNCS)
          syncs_left[seq]++;
        else if (msg == MSG_DELAY_REQ && sa[47:16] == 32'h0200_0000 && stream >= 0
                 && stream < STREAMS && port == to_port[stream] && seq < BURST + PROBES)
          left[stream][seq]++;
        else
          residence.fail($sformatf("frame %0d of %0d bytes on %s was not sent to it", i,
                                   frame.size(), port_name(port)));
      end
  endfunction

  // ---------------------------------------------------------------------------
  // RUN
  // ---------------------------------------------------------------------------
  task run();
    int full[STREAMS];
    int tail[STREAMS];
    int kept[STREAMS];
    int value;
    int checks;
    int seen;

    setup(SPEED_1000);
    env.phy[PORT_A].model_port = -1;
    env.phy[PORT_B].model_port = -1;
    env.sink.model_port = -1;

    // Hold every egress port
    if (frames_out() != 0 || env.phy[PORT_A].out_open || env.phy[PORT_B].out_open)
      residence.fail("a frame left before the hold");
    env.gmii[PORT_A].tx_stop = 1;
    env.gmii[PORT_B].tx_stop = 1;
    env.sink.hold = 1;

    // Park a two-step Sync in every held slot, each bound for B alone
    for (int n = 0; n < SYNCS; n++)
      send_event(MSG_SYNC, PORT_A, 16'(n), SYNC_SOURCE, OTHER_DA, 1);
    settle();
    read_ptp(PTP_CNT_SYNC_HELD, value);
    if (value != SYNCS) residence.fail($sformatf("SYNC_HELD %0d of %0d Syncs", value, SYNCS));

    // One burst per held port, CTX_FULL read after each
    for (int stream = 0; stream < STREAMS; stream++) begin
      send_stream(stream, 0, BURST);
      settle();
      read_ptp(PTP_CNT_CTX_FULL, full[stream]);
    end
    for (int stream = STREAMS - 1; stream > 0; stream--) full[stream] -= full[stream-1];
    foreach (tail[stream]) read_port(to_port[stream], CNT_TX_TAIL_DROP, tail[stream]);
    if (frames_out() != 0)
      residence.fail($sformatf("%0d frames left held ports", frames_out()));
    if (full[0] != 0) residence.fail($sformatf("CTX_FULL counts %0d in the burst to a", full[0]));
    if (full[0] + full[1] + full[2] == 0) residence.fail("no Delay_Req found the table full");

    // Release, then the Follow_Ups of the parked Syncs, then a few Delay_Reqs on every path
    env.gmii[PORT_A].tx_stop = 0;
    env.gmii[PORT_B].tx_stop = 0;
    env.sink.hold = 0;
    for (int port = PORT_A; port <= PORT_C; port++) bnt_ptp_released(port, $time);
    wait_quiet();
    for (int n = 0; n < SYNCS; n++)
      send_event(MSG_FOLLOW_UP, PORT_A, 16'(n), SYNC_SOURCE, OTHER_DA);
    env.wait_sent();
    wait_quiet();
    for (int stream = 0; stream < STREAMS; stream++) send_stream(stream, BURST, PROBES);
    env.wait_sent();
    wait_quiet();

    // VERDICT
    sort_out();
    checks = 0;
    for (int stream = 0; stream < STREAMS; stream++) begin
      kept[stream] = 0;
      for (int n = 0; n < BURST + PROBES; n++) begin
        if (left[stream][n] > 1)
          residence.fail($sformatf("Delay_Req %0d left %s %0d times", n,
                                   port_name(to_port[stream]), left[stream][n]));
        if (n < BURST) kept[stream] += left[stream][n] != 0;
        else if (left[stream][n] == 0)
          residence.fail($sformatf("Delay_Req %0d to %s after the release never left", n,
                                   port_name(to_port[stream])));
        checks += left[stream][n];
      end
      $display("CTX_FULL %s to %s: %0d of %0d left, %0d TX_TAIL_DROP, %0d CTX_FULL",
               port_name(from_port[stream]), port_name(to_port[stream]), kept[stream], BURST,
               tail[stream], full[stream]);
      if (kept[stream] + tail[stream] + full[stream] != BURST)
        residence.fail($sformatf("%0d Delay_Reqs left %s, TX_TAIL_DROP %0d, CTX_FULL %0d, of %0d",
                                 kept[stream], port_name(to_port[stream]), tail[stream],
                                 full[stream], BURST));
      if (kept[stream] > keep_limit[stream])
        residence.fail($sformatf("held %s kept %0d contexts, at most %0d",
                                 port_name(to_port[stream]), kept[stream], keep_limit[stream]));
    end
    if (kept[0] < CTX_COPIES)
      residence.fail($sformatf("held a kept %0d contexts, at least %0d", kept[0], CTX_COPIES));
    foreach (syncs_left[n]) begin
      if (syncs_left[n] != 1)
        residence.fail($sformatf("parked Sync %0d left b %0d times", n, syncs_left[n]));
      checks += syncs_left[n];
    end

    // Counters after the release
    read_ptp(PTP_CNT_CTX_FULL, value);
    if (value != full[0] + full[1] + full[2])
      residence.fail($sformatf("CTX_FULL %0d after the release, %0d before", value,
                               full[0] + full[1] + full[2]));
    read_ptp(PTP_CNT_FU_MATCHED, value);
    if (value != SYNCS) residence.fail($sformatf("FU_MATCHED %0d of %0d", value, SYNCS));
    for (int k = PTP_CNT_FU_TIMEOUT; k <= PTP_CNT_HELD_FULL; k++) begin
      read_ptp(k, value);
      if (k != PTP_CNT_CTX_FULL && value != 0)
        residence.fail($sformatf("PTP counter %0d counts %0d", k, value));
    end
    for (int stream = 0; stream < STREAMS; stream++) begin
      read_port(to_port[stream], CNT_TX_TAIL_DROP, value);
      if (value != tail[stream])
        residence.fail($sformatf("TX_TAIL_DROP %s %0d after the release, %0d before",
                                 port_name(to_port[stream]), value, tail[stream]));
    end
    for (int port = PORT_A; port <= PORT_C; port++) begin
      read_port(port, CNT_TX_FRAMES, value);
      if (value != log_size(port))
        residence.fail($sformatf("TX_FRAMES %s %0d, %0d frames seen", port_name(port), value,
                                 log_size(port)));
      read_port(port, CNT_RX_GOOD, value);
      seen = port == PORT_A ? 2 * SYNCS + 2 * (BURST + PROBES)
          : (port == PORT_B ? BURST + PROBES : 0);
      if (value != seen)
        residence.fail($sformatf("RX_GOOD %s %0d of %0d frames", port_name(port), value, seen));
    end

    residence.finish();
    void'(residence.summary(env.name, speed_mbps, checks));
  endtask
endclass
