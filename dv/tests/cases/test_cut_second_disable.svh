class test_cut_second_disable extends tb_test;
  localparam bit [47:0] SOURCE = 48'h00F0_F000_0D01;
  localparam int FIRST_LEN = 346;  // bytes without the FCS
  localparam int SECOND_MIN = 100;
  localparam int SECOND_MAX = 159;
  localparam int OFF_CYCLES = 4;  // core cycles from the disable's response to the enable write
  localparam int FIRST_SEQ = 16'h0D00;

  int rounds = 0;
  int failed = 0;
  int seq = FIRST_SEQ;
  tb_rand_stream draw = new(1);

  // SWEEP GROUPS
  typedef struct {
    string name;
    int egress;
    int speed;
    int gap;  // idle byte times between the two frames on the ingress wire
    int first_offset;  // disable instants, core cycles after the second frame's SFD
    int last_offset;
    int step;
    int bad;  // rounds whose first copy left bad
    int good;
    int bad_min;
    int bad_max;
    int good_min;
    int good_max;
    string failed_offsets;
  } group_t;

  group_t groups[$];

  function automatic void add_group(int egress, int speed, int gap, int first_offset,
                                    int last_offset, int step);
    group_t group;
    group.name = $sformatf("%s to %s at %s, gap %0d", port_name(1 - egress), port_name(egress),
                           speed == SPEED_1000 ? "1 Gb/s" : (speed == SPEED_100 ? "100 Mb/s" : "10 Mb/s"),
                           gap);
    group.egress = egress;
    group.speed = speed;
    group.gap = gap;
    group.first_offset = first_offset;
    group.last_offset = last_offset;
    group.step = step;
    group.bad = 0;
    group.good = 0;
    group.bad_min = 1 << 30;
    group.bad_max = -(1 << 30);
    group.good_min = 1 << 30;
    group.good_max = -(1 << 30);
    group.failed_offsets = "";
    groups.push_back(group);
  endfunction

  function automatic longint byte_ps(int speed);
    return speed == SPEED_1000 ? 8000 : (speed == SPEED_100 ? 80000 : 800000);
  endfunction

  function automatic bit [31:0] port_ctrl(bit [2:0] enables);
    return {24'h0, 2'(env.gmii[PORT_B].speed), 2'(env.gmii[PORT_A].speed), 1'b0, enables};
  endfunction

  function automatic int cycles_after(longint time_ps, longint from_ps);
    return int'(real'(time_ps - from_ps) / CORE_PERIOD_PS);
  endfunction

  // ---------------------------------------------------------------------------
  // ONE ROUND
  // ---------------------------------------------------------------------------
  task automatic one_round(int g, int offset);
    group_t group = groups[g];
    int egress = group.egress;
    int ingress = 1 - egress;
    longint byte_time = byte_ps(group.speed);
    bit [31:0] enabled = port_ctrl(3'b111);
    bit [31:0] disabled = enabled & ~(32'h1 << egress);
    bit [31:0] counts_before[5];
    bit [31:0] counts_after[5];
    int delta[5];
    bit [15:0] key_seq = 16'(seq++);
    int second_len = int'(draw.range(SECOND_MIN, SECOND_MAX));
    int logged = env.phy[egress].out_log.size();
    int first_bad = 0;
    int first_good = 0;
    int second_bad = 0;
    int second_good = 0;
    int other = 0;
    int first_seen_len = -1;
    int copies;
    longint copy_start_ps;
    longint copy_end_ps;
    longint second_sfd_ps;
    longint target_ps;
    longint write_ps;
    longint disable_ps;
    longint enable_ps;
    tb_frame first;
    tb_frame second;
    string problems = "";
    string where;

    // Predictions left by a failed round would block the queues of this one
    bnt_model_flush_expect();
    read_tx_counts(egress, counts_before);
    rounds++;

    // Both frames queued back to back
    first = ring_frame(SOURCE, key_seq, BROADCAST, FIRST_LEN);
    first.flags = FL_PORT_DISABLE;
    second = ring_frame(SOURCE, key_seq, BROADCAST, second_len);
    env.phy[ingress].gap_bytes = group.gap;
    env.send_ring(ingress, first);
    env.send_ring(ingress, second);

    // The copy must start before the first frame ends on the ingress wire to be cut through
    wait (first.sfd_in_ps != 0);
    wait_tx_start(egress, first.sfd_in_ps + longint'(FIRST_LEN + 4) * byte_time, copy_start_ps);
    copy_end_ps = copy_start_ps + longint'(8 + FIRST_LEN + 3) * byte_time;

    // The PHY drives whole bytes on its own clock, so the second SFD is known from the first and
    // an instant ahead of it can be met. The actual SFD is checked below.
    second_sfd_ps = first.sfd_in_ps + longint'(FIRST_LEN + 4 + group.gap + 8) * byte_time;
    target_ps = second_sfd_ps + longint'(real'(offset) * CORE_PERIOD_PS);
    if (copy_start_ps == 0) begin
      problems = {problems, ", the first copy did not start before its frame ended"};
    end else if (target_ps < $time) begin
      problems = {problems, ", the disable instant had passed"};
    end else begin
      #(target_ps - $time);
      write_ps = $time;
      env.axil.write(REG_PORT_CTRL, disabled);
      disable_ps = $time;
      repeat (OFF_CYCLES) @(posedge env.core.clk);
      env.axil.write(REG_PORT_CTRL, enabled);
      enable_ps = $time;
      // The model takes both writes after the first frame has ended, so it sees the egress
      // enabled at every decision of both frames
      bnt_model_time($time);
      bnt_model_reg_write(REG_PORT_CTRL, int'(disabled), 'hF);
      bnt_model_reg_write(REG_PORT_CTRL, int'(enabled), 'hF);
    end
    wait (second.sfd_in_ps != 0);
    env.phy[ingress].gap_bytes = 12;
    if (second.sfd_in_ps != second_sfd_ps)
      problems = {problems, $sformatf(", the second SFD came %0d ps off its place",
                                      second.sfd_in_ps - second_sfd_ps)};

    env.phy[ingress].wait_idle();
    // The settle time must cover the start of a second frame that was wrongly forwarded
    case (group.speed)
      SPEED_1000: env.drain(10, 2);
      SPEED_100: env.drain(100, 10);
      default: env.drain(1000, 60);
    endcase
    env.phy[egress].wait_out_closed();
    read_tx_counts(egress, counts_after);
    foreach (delta[i]) delta[i] = int'(counts_after[i] - counts_before[i]);

    // What left the egress wire
    for (int i = logged; i < env.phy[egress].out_log.size(); i++) begin
      bytes_t seen = env.phy[egress].out_log[i];
      bit bad = env.phy[egress].bad_log[i];
      if (!is_hsr_key(seen, SOURCE, key_seq)) continue;
      if (same_or_prefix(seen, first.bytes, bad)) begin
        if (bad) first_bad++;
        else first_good++;
        if (first_seen_len < 0) first_seen_len = seen.size();
      end else if (same_or_prefix(seen, second.bytes, bad)) begin
        if (bad) second_bad++;
        else second_good++;
      end else begin
        other++;
      end
    end
    copies = first_bad + first_good + second_bad + second_good + other;

    // Verdict
    if (first_bad + first_good != 1)
      problems = {problems, $sformatf(", the first frame left %0d times good and %0d times bad",
                                      first_good, first_bad)};
    if (second_bad != 0)
      problems = {problems, $sformatf(", the second frame left bad %0d times", second_bad)};
    if (other != 0) problems = {problems, $sformatf(", %0d other copies of the key", other)};
    if (first_bad == 1 && first_good == 0) begin
      if (second_good != 1)
        problems = {problems, $sformatf(", the second frame left good %0d times, expected once",
                                        second_good)};
      if (delta[4] != 0)
        problems = {problems, $sformatf(", DUP_FWD_DISCARD +%0d, expected +0", delta[4])};
      if (delta[1] != 1) problems = {problems, $sformatf(", TX_BAD +%0d, expected +1", delta[1])};
    end else if (first_good == 1 && first_bad == 0) begin
      if (second_good != 0)
        problems = {problems, $sformatf(", the second frame left good %0d times, expected never",
                                        second_good)};
      if (delta[4] != 1)
        problems = {problems, $sformatf(", DUP_FWD_DISCARD +%0d, expected +1", delta[4])};
      if (delta[1] != 0) problems = {problems, $sformatf(", TX_BAD +%0d, expected +0", delta[1])};
    end
    if (delta[0] != copies)
      problems = {problems, $sformatf(", TX_FRAMES +%0d for %0d copies seen", delta[0], copies)};
    if (delta[2] != 0) problems = {problems, $sformatf(", TX_UNDERRUN +%0d", delta[2])};
    if (delta[3] != 0) problems = {problems, $sformatf(", TX_TAIL_DROP +%0d", delta[3])};

    if (first_bad == 1 && first_good == 0) begin
      group.bad++;
      if (offset < group.bad_min) group.bad_min = offset;
      if (offset > group.bad_max) group.bad_max = offset;
    end else if (first_good == 1 && first_bad == 0) begin
      group.good++;
      if (offset < group.good_min) group.good_min = offset;
      if (offset > group.good_max) group.good_max = offset;
    end

    where = $sformatf(
        "%s, seq %0d, %0d + %0d bytes: disable %0d cycles from the second SFD (written at %0d to %0d, enabled at %0d), %0d byte times before the last FCS byte of the copy, first copy %s, %0d bytes",
        group.name, key_seq, FIRST_LEN, second_len, offset, cycles_after(write_ps, second.sfd_in_ps),
        cycles_after(disable_ps, second.sfd_in_ps), cycles_after(enable_ps, second.sfd_in_ps),
        (copy_end_ps - disable_ps) / byte_time, first_bad ? "bad" : (first_good ? "good" : "missing"),
        first_seen_len);
    if (problems != "") begin
      failed++;
      group.failed_offsets = {group.failed_offsets, $sformatf(" %0d", offset)};
      env.scoreboard.error({where, ":", problems.substr(1, problems.len() - 1)});
    end else begin
      $display("%t %s: second frame %s, DUP_FWD_DISCARD +%0d, TX_BAD +%0d", $time, where,
               second_good ? "left once" : "discarded", delta[4], delta[1]);
    end
    groups[g] = group;
  endtask

  // A sweep that never saw one of the two outcomes did not test the window
  function automatic void summarize(int g);
    group_t group = groups[g];
    $display("%t %s: first copy bad in %0d rounds (disables %0d to %0d cycles from the second SFD), good in %0d (%0d to %0d)%s",
             $time, group.name, group.bad, group.bad_min, group.bad_max, group.good, group.good_min,
             group.good_max, group.failed_offsets != "" ? {", failed at", group.failed_offsets} : "");
    if (group.bad == 0 || group.good == 0)
      env.scoreboard.error($sformatf("%s: the sweep must end the first copy both ways, it left bad in %0d rounds and good in %0d",
                                     group.name, group.bad, group.good));
  endfunction

  // ---------------------------------------------------------------------------
  // RUN
  // ---------------------------------------------------------------------------
  task run();
    env.reset_all();
    env.configure(MODE_DANH);
    env.wait_reboot();

    // Dense on B to A at 1 Gb/s, where the second header decision meets the end of the copy
    add_group(PORT_A, SPEED_1000, 4, 30, 160, 2);
    add_group(PORT_A, SPEED_1000, 12, 30, 160, 2);
    add_group(PORT_B, SPEED_1000, 4, 30, 160, 5);
    add_group(PORT_B, SPEED_1000, 12, 30, 160, 5);
    add_group(PORT_A, SPEED_100, 4, -400, 850, 75);
    add_group(PORT_A, SPEED_100, 12, -700, 800, 150);
    add_group(PORT_B, SPEED_100, 4, -400, 850, 250);
    add_group(PORT_B, SPEED_100, 12, -700, 800, 250);
    add_group(PORT_A, SPEED_10, 4, -12000, 9000, 10500);

    foreach (groups[g]) begin
      if (env.gmii[PORT_A].speed != groups[g].speed)
        env.set_speeds(groups[g].speed, groups[g].speed);
      for (int offset = groups[g].first_offset; offset <= groups[g].last_offset;
           offset += groups[g].step)
        one_round(g, offset);
      summarize(g);
    end

    $display("%t cut_second_disable: %0d rounds, %0d failed", $time, rounds, failed);
    bnt_model_flush_expect();
    env.check_counters(0);
  endtask
endclass
