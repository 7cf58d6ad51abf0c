class test_cut_disable_clear extends tb_test;
  localparam int ROUNDS_A = 40;
  localparam int ROUNDS_B = 10;
  localparam int FIRST_MIN = 400;  // frame bytes without the FCS
  localparam int FIRST_MAX = 799;
  localparam int SECOND_MIN = 60;
  localparam int SECOND_MAX = 159;
  localparam int FIRST_AT = 32;  // earliest disable byte in the copy
  localparam int END_MARGIN = 9;  // latest disable, in byte times before the copy's end
  localparam int OFF_CYCLES = 30;  // core cycles between the disable and the enable
  localparam int QUIET_CYCLES = 800;
  localparam int BYTE_PS = 8000;  // 1 Gb/s
  localparam bit [47:0] BASE_SA = 48'h00F0_F000_0C01;
  localparam bit [31:0] ALL_ENABLED = 32'h0000_0007;  // A_EN, B_EN, C_EN, both speeds 1 Gb/s

  int rounds = 0;
  int failed = 0;
  int not_cut = 0;
  int first_good = 0;  // first copies that left good, so the disable came too late
  int second_lost = 0;  // second frames that never left the egress port
  int second_twice = 0;
  int fwd_discards = 0;  // DUP_FWD_DISCARD counts over all rounds
  int offset_min = 1 << 30;
  int offset_max = -1;
  // The interlink sink draws from tb_rand every cycle, so the rounds take a stream of their own
  // and stay the same rounds whatever the timing of the node
  tb_rand_stream draw = new(1);

  function automatic bit [47:0] get_sa(bytes_t frame);
    bit [47:0] sa;
    for (int i = 0; i < 6; i++) sa = {sa[39:0], frame[6+i]};
    return sa;
  endfunction

  function automatic bit is_key(bytes_t frame, bit [47:0] key_sa, bit [15:0] key_seq);
    if (frame.size() < 18) return 0;
    return get_sa(frame) == key_sa && get16(frame, 12) == 16'h892F && get16(frame, 16) == key_seq;
  endfunction

  task automatic one_round(int egress, int round, int force_at);
    int ingress = egress == PORT_A ? PORT_B : PORT_A;
    bit [31:0] disabled = ALL_ENABLED & ~(32'h1 << egress);
    bit [31:0] cnt_before[5];
    bit [31:0] cnt_after[5];
    int delta[5];
    bit [47:0] sa;
    bit [15:0] key_seq;
    int len_first;
    int len_second;
    int wire_len;
    int offset;
    int offset_done;
    int start_index;
    int first_bad = 0;
    int first_ok = 0;
    int second_ok = 0;
    int second_bad = 0;
    int other = 0;
    longint start_ps;
    longint target_ps;
    longint disable_ps;
    longint enable_ps;
    longint in_end_ps;
    longint first_sfd_ps = 0;
    int first_len = -1;  // bytes of the first copy seen, without its FCS
    tb_frame first;
    tb_frame second;
    string problems = "";
    string where;

    // Predictions left by a failed round would block the queues of this one
    bnt_model_flush_expect();
    read_tx_counts(egress, cnt_before);
    start_index = env.phy[egress].out_log.size();

    sa = BASE_SA + 48'(rounds);
    key_seq = 16'(16'h0100 + rounds);
    len_first = int'(draw.range(FIRST_MIN, FIRST_MAX));
    len_second = int'(draw.range(SECOND_MIN, SECOND_MAX));
    wire_len = len_first + 4;
    // force_at: a byte of the copy, -2 for the latest of the window, -1 for a drawn one
    if (force_at >= 0) offset = force_at;
    else if (force_at == -2) offset = wire_len - END_MARGIN;
    else offset = int'(draw.range(FIRST_AT, wire_len - END_MARGIN));
    rounds++;

    first = ring_frame(sa, key_seq, BROADCAST, len_first);
    first.flags = FL_PORT_DISABLE;
    first.gap = 20;
    second = ring_frame(sa, key_seq, BROADCAST, len_second);

    env.send_ring(ingress, first);
    while (first.sfd_in_ps == 0) @(posedge env.gmii[ingress].rx_clk);
    in_end_ps = first.sfd_in_ps + longint'(wire_len) * BYTE_PS;
    wait_tx_start(egress, in_end_ps + 4_000_000, start_ps);
    if (start_ps == 0) begin
      env.scoreboard.error($sformatf(
          "round %0d %s: disable at byte %0d of %0d not made: the copy of seq %0d never started on %s",
          round, port_name(egress), offset, wire_len, key_seq, port_name(egress)));
      failed++;
      env.phy[ingress].wait_idle();
      env.drain(20, 2);
      return;
    end

    // Byte k of the copy leaves at the edge 8 + k byte times after its first preamble byte
    target_ps = start_ps + longint'(8 + offset) * BYTE_PS;
    if (target_ps > $time) #(target_ps - $time);
    env.axil.write(REG_PORT_CTRL, disabled);
    disable_ps = $time;
    repeat (OFF_CYCLES) @(posedge env.core.clk);
    env.axil.write(REG_PORT_CTRL, ALL_ENABLED);
    enable_ps = $time;
    // The disable cuts only the copy in flight, decided at its header, so the model must not see
    // the egress disabled when the frame ends on the ingress port within the 30 cycles
    bnt_model_time($time);
    bnt_model_reg_write(REG_PORT_CTRL, int'(disabled), 'hF);
    bnt_model_reg_write(REG_PORT_CTRL, int'(ALL_ENABLED), 'hF);
    offset_done = int'((disable_ps - start_ps) / BYTE_PS) - 8;
    if (offset_done < offset_min) offset_min = offset_done;
    if (offset_done > offset_max) offset_max = offset_done;

    // The second frame comes after the copy has ended and the node has been quiet
    env.phy[ingress].wait_idle();
    env.phy[egress].wait_out_closed();
    repeat (QUIET_CYCLES) @(posedge env.core.clk);
    env.send_ring(ingress, second);
    env.phy[ingress].wait_idle();
    env.drain(20, 2);
    read_tx_counts(egress, cnt_after);
    foreach (delta[i]) delta[i] = int'(cnt_after[i] - cnt_before[i]);

    for (int i = start_index; i < env.phy[egress].out_log.size(); i++) begin
      bytes_t seen = env.phy[egress].out_log[i];
      bit bad = env.phy[egress].bad_log[i];
      if (!is_key(seen, sa, key_seq)) continue;
      if (same_or_prefix(seen, first.bytes, bad)) begin
        if (bad) first_bad++;
        else first_ok++;
        if (first_sfd_ps == 0) begin
          first_sfd_ps = env.phy[egress].sfd_out_log[i];
          first_len = seen.size();
        end
      end else if (same_or_prefix(seen, second.bytes, bad)) begin
        if (bad) second_bad++;
        else second_ok++;
      end else begin
        other++;
      end
    end

    // The verdict, one line per failing round
    if (first_bad + first_ok == 0) problems = {problems, ", the first copy never left"};
    else if (first_sfd_ps >= in_end_ps) begin
      not_cut++;
      problems = {problems, $sformatf(", the first copy was not cut through (SFD on %s %0d ns after its end on %s)",
                                      port_name(egress), (first_sfd_ps - in_end_ps) / 1000,
                                      port_name(ingress))};
    end
    if (first_ok != 0) begin
      first_good++;
      problems = {problems, $sformatf(", the first copy left good %0d times", first_ok)};
    end
    if (first_bad > 1) problems = {problems, $sformatf(", the first copy left bad %0d times", first_bad)};
    if (delta[1] != 1) problems = {problems, $sformatf(", TX_BAD +%0d, expected +1", delta[1])};
    if (delta[2] != 0) problems = {problems, $sformatf(", TX_UNDERRUN +%0d", delta[2])};
    if (delta[3] != 0) problems = {problems, $sformatf(", TX_TAIL_DROP +%0d", delta[3])};
    if (second_ok == 0) begin
      second_lost++;
      problems = {problems, ", the second frame never left good"};
    end else if (second_ok > 1) begin
      second_twice++;
      problems = {problems, $sformatf(", the second frame left good %0d times", second_ok)};
    end
    if (second_bad != 0) problems = {problems, $sformatf(", the second frame left bad %0d times", second_bad)};
    if (other != 0) problems = {problems, $sformatf(", %0d other copies of the key", other)};
    fwd_discards += delta[4];
    if (delta[4] != 0) problems = {problems, $sformatf(", DUP_FWD_DISCARD +%0d", delta[4])};
    if (delta[0] != first_bad + first_ok + second_ok + second_bad + other)
      problems = {problems, $sformatf(", TX_FRAMES +%0d for %0d copies seen", delta[0],
                                      first_bad + first_ok + second_ok + second_bad + other)};

    where = $sformatf("round %0d %s: seq %0d, %0d + %0d bytes, disable at byte %0d of %0d (write done at byte %0d, enable %0d ns later), first copy %0d bytes",
                      round, port_name(egress), key_seq, len_first, len_second, offset, wire_len,
                      offset_done, (enable_ps - disable_ps) / 1000, first_len);
    if (problems != "") begin
      failed++;
      env.scoreboard.error({where, ":", problems.substr(1, problems.len() - 1)});
    end else if ($test$plusargs("VERBOSE")) begin
      $display("%t %s, SFD on %s %0d ns before the end on %s: first copy bad, TX_BAD +1, second frame left once good",
               $time, where, port_name(egress), (in_end_ps - first_sfd_ps) / 1000, port_name(ingress));
    end
  endtask

  task run();
    env.reset_all();
    env.configure(MODE_DANH);
    env.wait_reboot();

    // The first rounds of each port take the two ends of the disable window
    for (int round = 0; round < ROUNDS_A; round++)
      one_round(PORT_A, round, round == 0 ? FIRST_AT : (round == 1 ? -2 : -1));
    for (int round = 0; round < ROUNDS_B; round++)
      one_round(PORT_B, round, round == 0 ? FIRST_AT : (round == 1 ? -2 : -1));

    $display("%t cut_disable_clear: %0d rounds (%0d on A, %0d on B), %0d failed: %0d first copies not cut through, %0d left good, %0d second frames lost, %0d sent twice, DUP_FWD_DISCARD +%0d; disables at copy bytes %0d to %0d",
             $time, rounds, ROUNDS_A, ROUNDS_B, failed, not_cut, first_good, second_lost,
             second_twice, fwd_discards, offset_min, offset_max);

    // A failed round has reported its missing copies, and its predictions must not hold the end
    bnt_model_flush_expect();
    env.check_counters(0);
  endtask
endclass
