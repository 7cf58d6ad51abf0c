class test_cut_second_tx_reset extends tb_test;
  localparam bit [47:0] SOURCE = 48'h00F0_F000_0D01;
  localparam int FIRST_MIN = 300;  // frame bytes without the FCS
  localparam int FIRST_MAX = 399;
  localparam int SECOND_MIN = 100;
  localparam int SECOND_MAX = 159;
  localparam int RESET_EDGES = 2;
  localparam int LEAD_BYTES = 20;  // earliest reset at 1 Gb/s, byte times before the copy's end
  localparam int LEAD_BYTES_MII = 8;  // earliest reset at 100 Mb/s
  localparam int NIBBLE_BYTES = 4;  // last bytes swept edge by edge at 100 Mb/s
  localparam int CROSSING_CLOCKS = 32;  // bound on the crossing after a reset
  localparam int FLUSH_MARGIN_CYCLES = 64;
  localparam int DECISION_BYTES = 24;  // the word that holds the encapsulated EtherType
  localparam int QUIET_CYCLES = 800;

  int seq = 16'h0D00;
  int rounds = 0;
  int failed = 0;
  int not_made = 0;
  int whole_rounds = 0;
  int cut_rounds = 0;
  int group_rounds[string];
  int group_failed[string];
  string group_instants[string];
  // The interlink sink draws from tb_rand every cycle, so the rounds take a stream of their own
  tb_rand_stream draw = new(1);

  // Returns just after the egress clock edge that launches the first preamble byte
  task automatic wait_copy_start(int port, int limit, output bit started);
    started = 0;
    repeat (limit) begin
      @(posedge env.gmii[port].tx_clk);
      #1;
      if (env.gmii[port].tx_en === 1'b1) begin
        started = 1;
        return;
      end
    end
  endtask

  function automatic void note_failure(string group, int lead, int gap, int cycles);
    if (!group_failed.exists(group)) begin
      group_failed[group] = 0;
      group_instants[group] = "";
    end
    group_failed[group]++;
    group_instants[group] = {group_instants[group],
                             $sformatf(" %0d/gap%0d/%0dcyc", lead, gap, cycles)};
  endfunction

  // ---------------------------------------------------------------------------
  // ONE ROUND
  // ---------------------------------------------------------------------------
  // Two frames of one key come into the ingress port with a gap of gap byte times. The first is
  // cut through, and the egress transmit reset is first sampled lead edges before the first idle
  // edge after its copy, so lead 0 or less leaves the copy whole and lead 1 or more cuts it.
  task automatic round(int ingress, int lead, int gap, string group);
    int egress = 1 - ingress;
    int edges_per_byte = env.gmii[egress].speed == SPEED_1000 ? 1 : 2;
    longint byte_ps = env.gmii[egress].speed == SPEED_1000 ? 8_000 : 80_000;
    longint clock_ps = byte_ps / edges_per_byte;
    int first_len = int'(draw.range(FIRST_MIN, FIRST_MAX));
    int second_len = int'(draw.range(SECOND_MIN, SECOND_MAX));
    int end_edge = edges_per_byte * (first_len + 12);
    bit [15:0] key_seq = 16'(seq++);
    int start_index = env.phy[egress].out_log.size();
    int cut_before = env.phy[egress].cut_frames;
    int first_good = 0;
    int second_good = 0;
    int bad_copies = 0;
    int other = 0;
    int cuts;
    int cycles;
    int delta[5];
    bit [31:0] counts_before[5];
    bit [31:0] counts_after[5];
    bit started;
    bit cut_through;
    bit whole;
    bit model_late;
    longint reset_ps;
    longint release_ps;
    longint second_end_ps;
    tb_frame first;
    tb_frame second;
    string problems = "";
    string what;

    // Predictions left by a failed round would block the queues of this one
    bnt_model_flush_expect();
    read_tx_counts(egress, counts_before);
    rounds++;
    if (!group_rounds.exists(group)) group_rounds[group] = 0;
    group_rounds[group]++;

    first = ring_frame(SOURCE, key_seq, BROADCAST, first_len);
    first.gap = 20;
    second = ring_frame(SOURCE, key_seq, BROADCAST, second_len);
    env.phy[ingress].gap_bytes = gap;
    bnt_model_tx_reset(egress, 1);
    env.send_ring(ingress, first);
    env.send_ring(ingress, second);

    while (first.sfd_in_ps == 0) @(posedge env.gmii[ingress].rx_clk);
    wait_copy_start(egress, edges_per_byte * (first_len + 200), started);
    if (!started) begin
      not_made++;
      failed++;
      env.scoreboard.error($sformatf("%s, gap %0d, seq %0d: the first copy never started on %s",
                                     group, gap, key_seq, port_name(egress)));
      env.phy[ingress].wait_idle();
      env.phy[ingress].gap_bytes = 12;
      bnt_model_tx_reset(egress, 0);
      env.drain(edges_per_byte == 1 ? 10 : 25, 2);
      return;
    end
    cut_through = !first.sent;

    // RESET
    env.phy[egress].cut_allowed = 1;
    repeat (end_edge - lead - 1) @(posedge env.gmii[egress].tx_clk);
    #100;
    env.gmii[egress].tx_rst_n = 0;
    @(posedge env.gmii[egress].tx_clk);
    reset_ps = $time;
    repeat (RESET_EDGES - 1) @(posedge env.gmii[egress].tx_clk);
    #100;
    env.gmii[egress].tx_rst_n = 1;
    release_ps = $time;
    env.phy[egress].wait_out_closed();
    env.phy[egress].cut_allowed = 0;

    // The model must learn the fate of the first copy before the second frame ends, so that it
    // tests the forwarded bit as the node should: clear after a cut, set after a whole copy.
    model_late = second.sent;
    void'(bnt_model_drop_optional(egress));
    bnt_model_tx_reset(egress, 0);

    env.phy[ingress].wait_idle();
    env.phy[ingress].gap_bytes = 12;
    env.drain(edges_per_byte == 1 ? 10 : 25, 2);
    repeat (QUIET_CYCLES) @(posedge env.core.clk);
    read_tx_counts(egress, counts_after);
    foreach (delta[i]) delta[i] = int'(counts_after[i] - counts_before[i]);

    // CLASSIFY
    cuts = env.phy[egress].cut_frames - cut_before;
    for (int i = start_index; i < env.phy[egress].out_log.size(); i++) begin
      bytes_t seen = env.phy[egress].out_log[i];
      if (!is_hsr_key(seen, SOURCE, key_seq)) continue;
      if (env.phy[egress].bad_log[i]) bad_copies++;
      else if (same_or_prefix(seen, first.bytes, 0)) first_good++;
      else if (same_or_prefix(seen, second.bytes, 0)) second_good++;
      else other++;
    end
    whole = first_good != 0;
    if (whole) whole_rounds++;
    else cut_rounds++;
    second_end_ps = second.sfd_in_ps + longint'(second_len + 4) * byte_ps;
    cycles = int'(real'(reset_ps - second.sfd_in_ps) / CORE_PERIOD_PS);

    // Rounds that missed their timing
    // The flush ends once the crossing is active again, because the reader and the transmit path
    // then hold no copy, and the second frame must end after that to get its copy.
    if (!cut_through) problems = {problems, ", the first frame was not cut through"};
    if (model_late)
      problems = {problems, ", the second frame ended before the first copy had closed"};
    if (second_end_ps < release_ps + CROSSING_CLOCKS * clock_ps +
        longint'(FLUSH_MARGIN_CYCLES * CORE_PERIOD_PS))
      problems = {problems, $sformatf(", the second frame ended %0d ns after the release",
                                      (second_end_ps - release_ps) / 1000)};
    if (problems != "") not_made++;

    // FIRST COPY
    if (first_good + cuts != 1)
      problems = {problems, $sformatf(", the first copy left whole %0d times and was cut %0d times",
                                      first_good, cuts)};
    else if (whole != (lead <= 0))
      problems = {problems, whole ? ", the first copy left whole although the reset came inside it"
                                  : ", the first copy was cut although the reset came after it"};
    if (bad_copies != 0)
      problems = {problems, $sformatf(", %0d copies of the key left bad", bad_copies)};
    if (other != 0) problems = {problems, $sformatf(", %0d other copies of the key", other)};

    // SECOND FRAME AND COUNTERS
    // The first copy holds the forwarded bit until its verdict, so no copy of the second frame can
    // be queued when the reset comes, and a flush may never take it.
    if (whole) begin
      if (second_good != 0)
        problems = {problems, $sformatf(", the second frame left %0d times after a whole first copy",
                                        second_good)};
    end else if (second_good != 1) begin
      problems = {problems, $sformatf(", the second frame left %0d times, expected once",
                                      second_good)};
    end
    if (delta[0] != 1 || delta[3] != (whole ? 0 : 1) || delta[1] != 0 || delta[2] != 0 ||
        delta[4] != (whole ? 1 : 0))
      problems = {problems, $sformatf(
                  ", TX_FRAMES +%0d TX_TAIL_DROP +%0d TX_BAD +%0d TX_UNDERRUN +%0d DUP_FWD_DISCARD +%0d (expected +1 +%0d +0 +0 +%0d)",
                  delta[0], delta[3], delta[1], delta[2], delta[4], whole ? 0 : 1, whole ? 1 : 0)};

    what = $sformatf("%s, gap %0d, reset %0d edges before the end of a %0d-byte copy, %0d core cycles after the second SFD (%0s word 2), seq %0d",
                     group, gap, lead, first_len + 4, cycles,
                     reset_ps >= second.sfd_in_ps + DECISION_BYTES * byte_ps ? "after" : "before",
                     key_seq);
    if (problems != "") begin
      failed++;
      note_failure(group, lead, gap, cycles);
      env.scoreboard.error({what, $sformatf(
                            ", second frame of %0d bytes ended %0d ns after the release: ",
                            second_len + 4, (second_end_ps - release_ps) / 1000),
                            problems.substr(2, problems.len() - 1)});
    end else begin
      $display("%t %s: first copy %s, second frame %s", $time, what, whole ? "whole" : "cut",
               whole ? "discarded" : "sent once");
    end
  endtask

  // ---------------------------------------------------------------------------
  // RUN
  // ---------------------------------------------------------------------------
  task automatic sweep(int ingress, int last_lead, int step_from, string group);
    int gaps[2] = '{4, 12};
    for (int lead = -2; lead <= last_lead; lead += (lead < step_from ? 1 : 2))
      foreach (gaps[g]) round(ingress, lead, gaps[g], group);
  endtask

  task run();
    string groups[4] = '{"B to A at 1 Gb/s", "A to B at 1 Gb/s", "B to A at 100 Mb/s",
                         "A to B at 100 Mb/s"};
    env.reset_all();
    env.configure(MODE_DANH);
    env.wait_reboot();

    sweep(PORT_B, LEAD_BYTES, LEAD_BYTES, groups[0]);
    sweep(PORT_A, LEAD_BYTES, LEAD_BYTES, groups[1]);
    env.set_speeds(SPEED_100, SPEED_100);
    sweep(PORT_B, 2 * LEAD_BYTES_MII, 2 * NIBBLE_BYTES, groups[2]);
    sweep(PORT_A, 2 * LEAD_BYTES_MII, 2 * NIBBLE_BYTES, groups[3]);

    // SUMMARY
    $display("%t %0d rounds, %0d failed, %0d missed their timing: %0d first copies left whole, %0d cut",
             $time, rounds, failed, not_made, whole_rounds, cut_rounds);
    foreach (groups[g])
      if (group_failed.exists(groups[g]))
        $display("%t %s: %0d of %0d rounds failed at lead/gap/cycles%s", $time, groups[g],
                 group_failed[groups[g]], group_rounds[groups[g]], group_instants[groups[g]]);

    // A failed round has reported its missing copies, and its predictions must not hold the end
    bnt_model_flush_expect();
    env.check_counters(0);
  endtask
endclass
