class test_cut_underrun extends tb_test;
  string speed_names[3] = '{"1000", "100", "10"};
  int seq = 100;

  // A frame on A whose receive clock pauses for pause_ns at byte pause_at. Its cut-through copy
  // to B runs dry on the wire when the pause is long enough, and the writer stall timeout ends the
  // copy when it is longer still, while the frame itself always ends good. The same frame then
  // comes again on A and must leave B good exactly when no earlier copy did. An underrun counts
  // TX_UNDERRUN and a stall timeout TX_BAD, but a timeout after an underrun shows on no pin.
  task underrun_case(int speed, int len, int pause_at, int pause_ns, inout int reached);
    tb_frame first;
    tb_frame again;
    bit [31:0] counts_before[2];
    bit [31:0] counts_after[2];
    int underruns;
    int timeouts;
    bit [15:0] key_seq;
    int b_start;
    int good_first = 0;
    int bad_first = 0;
    int good = 0;
    int bad = 0;
    string name;
    name = $sformatf("%s Mb/s, pause %0d ns at byte %0d", speed_names[speed], pause_ns, pause_at);
    if (env.gmii[0].speed != speed || env.gmii[1].speed != speed) env.set_speeds(speed, speed);
    // Predictions left by a failed case would block the queues of this one
    bnt_model_flush_expect();
    env.reg_write(REG_CTRL, 1);
    env.reg_read(port_counter(PORT_B, CNT_TX_UNDERRUN), counts_before[0]);
    env.reg_read(port_counter(PORT_B, CNT_TX_BAD), counts_before[1]);
    b_start = env.phy[PORT_B].out_log.size();

    key_seq = 16'(seq++);
    first = ring_frame(REMOTE_SA, key_seq, OTHER_DA, len);
    again = copy_frame(first);
    first.err = ERR_CLOCK_PAUSE;
    first.err_at = pause_at;
    first.stop_ps = longint'(pause_ns) * 1000;
    first.flags = FL_UNDERRUN;
    first.gap = 40;
    env.send_ring(PORT_A, first);
    env.phy[PORT_A].wait_idle();
    env.drain(speed == SPEED_10 ? 1000 : 100, 20);
    env.reg_read(port_counter(PORT_B, CNT_TX_UNDERRUN), counts_after[0]);
    env.reg_read(port_counter(PORT_B, CNT_TX_BAD), counts_after[1]);
    underruns = counts_after[0] - counts_before[0];
    timeouts = counts_after[1] - counts_before[1];
    for (int i = b_start; i < env.phy[PORT_B].out_log.size(); i++) begin
      if (!is_hsr_key(env.phy[PORT_B].out_log[i], REMOTE_SA, key_seq)) continue;
      if (env.phy[PORT_B].bad_log[i]) bad_first++;
      else good_first++;
    end

    again.gap = 40;
    env.send_ring(PORT_A, again);
    env.phy[PORT_A].wait_idle();
    env.drain(speed == SPEED_10 ? 1000 : 100, 20);
    for (int i = b_start; i < env.phy[PORT_B].out_log.size(); i++) begin
      if (!is_hsr_key(env.phy[PORT_B].out_log[i], REMOTE_SA, key_seq)) continue;
      if (env.phy[PORT_B].bad_log[i]) bad++;
      else good++;
    end
    $display("%t %s: TX_UNDERRUN +%0d, TX_BAD +%0d, first copy %s, then %0d good on B", $time, name,
             underruns, timeouts, bad_first ? "bad" : (good_first ? "good" : "none"), good);
    if (underruns == 1 && timeouts == 0) reached++;
    if (underruns + timeouts != bad_first)
      env.scoreboard.error($sformatf("%s: %0d bad copies on B, TX_UNDERRUN +%0d and TX_BAD +%0d",
                                     name, bad_first, underruns, timeouts));
    if (good != 1)
      env.scoreboard.error($sformatf("%s: seq %0d left B %0d times good, expected once", name,
                                     key_seq, good));
    env.check_counters(0);
  endtask

  task run();
    int reached = 0;
    env.reset_all();
    env.configure(MODE_DANH);
    env.wait_reboot();

    // Stall times are 100, 1,000 and 10,000 core cycles (0.26, 2.6 and 26 us). Each sweep runs
    // from a pause the copy survives to one that the stall timeout ends.
    for (int pause_ns = 150; pause_ns <= 250; pause_ns += 10)
      underrun_case(SPEED_1000, 600, 200, pause_ns, reached);
    for (int pause_ns = 1900; pause_ns <= 2500; pause_ns += 100)
      underrun_case(SPEED_100, 600, 200, pause_ns, reached);
    // Only a narrow band of pauses runs the copy dry without a stall timeout after it
    for (int pause_ns = 1965; pause_ns <= 2005; pause_ns += 5)
      underrun_case(SPEED_100, 600, 300, pause_ns, reached);
    for (int pause_ns = 15000; pause_ns <= 25000; pause_ns += 2000)
      underrun_case(SPEED_10, 100, 40, pause_ns, reached);
    $display("%t %0d copies underran without TX_BAD", $time, reached);
    if (reached == 0) env.scoreboard.error("no copy underran without TX_BAD");
  endtask
endclass
