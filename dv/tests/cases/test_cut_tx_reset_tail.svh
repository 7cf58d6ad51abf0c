class test_cut_tx_reset_tail extends tb_test;
  localparam bit [47:0] SOURCE = 48'h00F0_F000_0C01;
  localparam int FIRST_OFFSET = 3;  // byte times before the last FCS byte
  localparam int LAST_OFFSET = 50;
  localparam int SPREAD_ROUNDS = 8;
  localparam int QUIET_CYCLES = 800;

  int seq = 16'h0C00;
  int rounds = 0;
  int failed = 0;
  string failed_offsets[string];

  task automatic read_counts(int port, output bit [31:0] frames, output bit [31:0] tail,
                             output bit [31:0] discards);
    env.reg_read(port_counter(port, CNT_TX_FRAMES), frames);
    env.reg_read(port_counter(port, CNT_TX_TAIL_DROP), tail);
    env.reg_read(global_counter(0), discards);
  endtask

  // Returns at the rising edge of the egress transmit clock that launches the first preamble byte
  task automatic wait_start(int port, int limit, output bit started);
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

  // ---------------------------------------------------------------------------
  // ONE ROUND
  // ---------------------------------------------------------------------------
  // The first frame is cut through and its copy is cut on the wire by a reset of two edges, the
  // first of them offset byte times before the edge that launches the copy's last FCS byte. The
  // model is told that this copy was dropped, so it clears the forwarded bit and predicts the
  // second frame's copy on the same port.
  task automatic round(int ingress, int offset, string group);
    int egress = 1 - ingress;
    int edges_per_byte = env.gmii[egress].speed == SPEED_1000 ? 1 : 2;
    int first_len = tb_rand::range(200, 399);
    int second_len = tb_rand::range(60, 159);
    bit [15:0] key_seq = 16'(seq++);
    int logged = env.phy[egress].out_log.size();
    int cut_before = env.phy[egress].cut_frames;
    int first_good = 0;
    int first_bad = 0;
    int second_good = 0;
    int second_bad = 0;
    int cuts;
    int second_logged;
    int second_cuts;
    bit started;
    bit cut_through;
    bit [31:0] frames_before;
    bit [31:0] tail_before;
    bit [31:0] discards_before;
    bit [31:0] frames_after;
    bit [31:0] tail_after;
    bit [31:0] discards_after;
    tb_frame first;
    tb_frame second;
    string problems = "";
    string what;

    // Predictions left by a failed round would block the queues of this one
    bnt_model_flush_expect();
    read_counts(egress, frames_before, tail_before, discards_before);

    // First frame and the reset near the end of its copy
    bnt_model_tx_reset(egress, 1);
    first = ring_frame(SOURCE, key_seq, BROADCAST, first_len);
    first.gap = tb_rand::range(0, 24);
    env.send_ring(ingress, first);
    wait (first.sfd_in_ps != 0);
    wait_start(egress, edges_per_byte * (first_len + 200), started);
    cut_through = started && !first.sent;
    if (started) begin
      env.phy[egress].cut_allowed = 1;
      repeat (edges_per_byte * (first_len + 11 - offset) - 2) @(posedge env.gmii[egress].tx_clk);
      env.pulse_reset(egress == PORT_A ? 2 : 4, 2);
      env.phy[egress].wait_out_closed();
      env.phy[egress].cut_allowed = 0;
    end
    env.phy[ingress].wait_idle();
    env.phy[egress].wait_out_closed();

    for (int i = logged; i < env.phy[egress].out_log.size(); i++) begin
      if (!is_hsr_key(env.phy[egress].out_log[i], SOURCE, key_seq)) continue;
      if (env.phy[egress].bad_log[i]) first_bad++;
      else first_good++;
    end
    cuts = env.phy[egress].cut_frames - cut_before;
    if (!started) problems = {problems, ", no copy of the first frame started"};
    else if (!cut_through) problems = {problems, ", the first frame was not cut through"};
    if (started && (cuts != 1 || first_good + first_bad != 0))
      problems = {problems, $sformatf(", the reset left %0d cut, %0d good and %0d bad copies",
                                      cuts, first_good, first_bad)};
    void'(bnt_model_drop_optional(egress));

    // Second frame of the same key after a quiet time
    second_logged = env.phy[egress].out_log.size();
    second_cuts = env.phy[egress].cut_frames;
    repeat (QUIET_CYCLES) @(posedge env.core.clk);
    bnt_model_tx_reset(egress, 0);
    second = ring_frame(SOURCE, key_seq, BROADCAST, second_len);
    env.send_ring(ingress, second);
    env.phy[ingress].wait_idle();
    env.drain(edges_per_byte == 1 ? 20 : 40, 2);

    for (int i = second_logged; i < env.phy[egress].out_log.size(); i++) begin
      if (!is_hsr_key(env.phy[egress].out_log[i], SOURCE, key_seq)) continue;
      if (env.phy[egress].bad_log[i]) second_bad++;
      else second_good++;
    end
    read_counts(egress, frames_after, tail_after, discards_after);
    if (second_good != 1 || second_bad != 0 || env.phy[egress].cut_frames != second_cuts)
      problems = {problems, $sformatf(", the second frame left %0d times good and %0d times bad",
                                      second_good, second_bad)};
    if (frames_after - frames_before != 1 || tail_after - tail_before != 1 ||
        discards_after != discards_before)
      problems = {problems, $sformatf(
                  ", TX_FRAMES +%0d and TX_TAIL_DROP +%0d (expected +1 each), DUP_FWD_DISCARD +%0d",
                  frames_after - frames_before, tail_after - tail_before,
                  discards_after - discards_before)};

    rounds++;
    what = $sformatf("%s, reset %0d byte times before the end of a %0d-byte copy, seq %0d", group,
                     offset, first_len, key_seq);
    if (problems != "") begin
      failed++;
      if (!failed_offsets.exists(group)) failed_offsets[group] = "";
      failed_offsets[group] = {failed_offsets[group], $sformatf(" %0d", offset)};
      env.scoreboard.error({what, problems});
    end else begin
      $display("%t %s: cut, then sent once", $time, what);
    end
  endtask

  function int spread(int index);
    return FIRST_OFFSET + ((LAST_OFFSET - FIRST_OFFSET) * index + (SPREAD_ROUNDS - 1) / 2) /
        (SPREAD_ROUNDS - 1);
  endfunction

  // ---------------------------------------------------------------------------
  // RUN
  // ---------------------------------------------------------------------------
  task run();
    string groups[3] = '{"B to A at 1 Gb/s", "A to B at 1 Gb/s", "B to A at 100 Mb/s"};
    env.reset_all();
    env.configure(MODE_DANH);
    env.wait_reboot();

    for (int offset = FIRST_OFFSET; offset <= LAST_OFFSET; offset++)
      round(PORT_B, offset, groups[0]);
    for (int i = 0; i < SPREAD_ROUNDS; i++) round(PORT_A, spread(i), groups[1]);
    env.set_speeds(SPEED_100, SPEED_100);
    for (int i = 0; i < SPREAD_ROUNDS; i++) round(PORT_B, spread(i), groups[2]);

    // SUMMARY
    $display("%t %0d rounds, %0d failed", $time, rounds, failed);
    foreach (groups[g])
      if (failed_offsets.exists(groups[g]))
        $display("%t %s: failed at offsets%s", $time, groups[g], failed_offsets[groups[g]]);
    env.check_counters(0);
  endtask
endclass
