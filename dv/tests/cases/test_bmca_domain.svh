class test_bmca_domain extends tb_test;
  localparam int SYNC_US = 16;
  localparam int ANNOUNCE_US = 32;
  localparam int PDELAY_US = 30;
  localparam int RUN_US = 320;  // of each domain
  localparam bit [7:0] FIRST_DOMAIN = 8'h5A;
  localparam bit [7:0] SECOND_DOMAIN = 8'hA7;
  localparam bit [31:0] PTP_CTRL_BITS = 32'h0000_0032;  // A_PDELAY_EN, B_PDELAY_EN, B_TWO_STEP
  localparam int MIN_SYNCS = 12;
  localparam int MIN_ANNOUNCES = 6;
  localparam int MIN_PDELAYS = 6;

  // A message loaded before the write waits at most 1.04 us at the generator (five requesters,
  // 80 cycles a frame) and then behind one other own frame at its port, so it is on the wire
  // within about 2.5 us of the write response. Follow_Ups are exempt, they match their Sync.
  localparam longint SETTLE_PS = 64'd2_500_000;

  longint write_ps;  // PTP_CTRL write issued
  longint done_ps;  // its response
  bit [7:0] sync_domain[bit [15:0]];  // domain of each Sync by sequenceId, over all ports
  bit [7:0] two_step_domain[bit [15:0]];  // two-step Syncs on B awaiting their Follow_Up
  bit [7:0] two_step_log_interval[bit [15:0]];
  int syncs[2][3];  // [before the write or after the window][port]
  int follow_ups[2];
  int announces[2][3];
  int pdelays[2][2];
  int in_window = 0;
  int old_in_window = 0;
  bit aim_checked = 0;

  // ---------------------------------------------------------------------------
  // DECODE AND CHECK
  // ---------------------------------------------------------------------------
  function int log_interval(int interval_us);
    return $clog2(interval_us + 1) - 1 - 19;
  endfunction

  // Offset of the PTP header, or -1 for another frame
  function int header_at(bytes_t frame);
    int at = 12;
    if (get16(frame, at) == 16'h892F) at += 6;
    return get16(frame, at) == 16'h88F7 ? at + 2 : -1;
  endfunction

  function void check_frame(int port, bytes_t frame, longint at_ps);
    int at = header_at(frame);
    int msg;
    int phase;
    bit [7:0] domain;
    bit [7:0] interval;
    bit [15:0] flags;
    bit [15:0] seq;
    bit [79:0] source;
    bit [15:0] port_number;
    string where;

    if (at < 0) return;
    msg = int'(frame[at][3:0]);
    domain = frame[at+4];
    flags = get16(frame, at + 6);
    for (int i = 0; i < 10; i++) source = {source[71:0], frame[at+20+i]};
    seq = get16(frame, at + 30);
    interval = frame[at+33];
    where = $sformatf("%s: message %0d seq %0d at %0d ns", port_name(port), msg, seq,
                      at_ps / 1000);

    if (!(msg inside {MSG_SYNC, MSG_FOLLOW_UP, MSG_ANNOUNCE, MSG_PDELAY_REQ})) begin
      env.scoreboard.error($sformatf("%s, not an own message of this setup", where));
      return;
    end
    port_number = msg == MSG_PDELAY_REQ ? 16'(port + 1) : 16'd1;
    if (source != {NODE_ID, port_number})
      env.scoreboard.error($sformatf("%s with sourcePortIdentity %h", where, source));

    // Domain by the time the message left
    if (at_ps < write_ps) begin
      phase = 0;
      if (domain != FIRST_DOMAIN)
        env.scoreboard.error($sformatf("%s with domainNumber %h, PTP_CTRL.DOMAIN %h", where,
                                       domain, FIRST_DOMAIN));
    end else if (at_ps >= done_ps + SETTLE_PS || msg == MSG_FOLLOW_UP) begin
      phase = 1;
      if (domain != SECOND_DOMAIN && msg != MSG_FOLLOW_UP)
        env.scoreboard.error($sformatf("%s with domainNumber %h, PTP_CTRL.DOMAIN %h", where,
                                       domain, SECOND_DOMAIN));
    end else begin
      phase = -1;
      in_window++;
      $display("DOMAIN inside the window: %s, domainNumber %h", where, domain);
      if (domain == FIRST_DOMAIN) old_in_window++;
      else if (domain != SECOND_DOMAIN)
        env.scoreboard.error($sformatf("%s with domainNumber %h inside the settling window",
                                       where, domain));
    end

    case (msg)
      MSG_SYNC: begin
        if (phase >= 0) syncs[phase][port]++;
        if (interval != 8'(log_interval(SYNC_US)))
          env.scoreboard.error($sformatf("%s with logMessageInterval %0d", where,
                                         $signed(interval)));
        if (flags[9] != (port == PORT_B))
          env.scoreboard.error($sformatf("%s with twoStepFlag %0d", where, flags[9]));
        if (sync_domain.exists(seq) && sync_domain[seq] != domain)
          env.scoreboard.error($sformatf("%s with domainNumber %h, another copy %h", where,
                                         domain, sync_domain[seq]));
        sync_domain[seq] = domain;
        if (port == PORT_B) begin
          two_step_domain[seq] = domain;
          two_step_log_interval[seq] = interval;
          check_aim(at_ps, domain, seq);
        end
      end
      MSG_FOLLOW_UP: begin
        if (port != PORT_B || !two_step_domain.exists(seq)) begin
          env.scoreboard.error($sformatf("%s without its two-step Sync", where));
          return;
        end
        follow_ups[two_step_domain[seq] == SECOND_DOMAIN]++;
        if (domain != two_step_domain[seq] || interval != two_step_log_interval[seq])
          env.scoreboard.error($sformatf("%s: domainNumber %h and logMessageInterval %0d, its Sync %h and %0d",
                                         where, domain, $signed(interval),
                                         two_step_domain[seq], $signed(two_step_log_interval[seq])));
        two_step_domain.delete(seq);
      end
      MSG_ANNOUNCE: begin
        if (phase >= 0) announces[phase][port]++;
        if (interval != 8'(log_interval(ANNOUNCE_US)))
          env.scoreboard.error($sformatf("%s with logMessageInterval %0d", where,
                                         $signed(interval)));
      end
      MSG_PDELAY_REQ: begin
        if (port == PORT_C) env.scoreboard.error($sformatf("%s, not a ring port", where));
        else if (phase >= 0) pdelays[phase][port]++;
      end
    endcase
  endfunction

  function void check_all();
    for (int port = PORT_A; port <= PORT_B; port++)
      foreach (env.phy[port].out_log[i])
        check_frame(port, env.phy[port].out_log[i], env.phy[port].sfd_out_log[i]);
    foreach (env.sink.out_log[i]) check_frame(PORT_C, env.sink.out_log[i], env.sink.start_log[i]);
  endfunction

  function void check_counts(int phase, string what);
    $display("DOMAIN %s: Syncs A %0d B %0d C %0d, Follow_Ups B %0d, Announces A %0d B %0d C %0d, Pdelay_Req A %0d B %0d",
             what, syncs[phase][PORT_A], syncs[phase][PORT_B], syncs[phase][PORT_C],
             follow_ups[phase], announces[phase][PORT_A], announces[phase][PORT_B],
             announces[phase][PORT_C], pdelays[phase][PORT_A], pdelays[phase][PORT_B]);
    for (int port = PORT_A; port <= PORT_C; port++) begin
      if (syncs[phase][port] < MIN_SYNCS)
        env.scoreboard.error($sformatf("%s: %0d Syncs on %s", what, syncs[phase][port],
                                       port_name(port)));
      if (announces[phase][port] < MIN_ANNOUNCES)
        env.scoreboard.error($sformatf("%s: %0d Announces on %s", what, announces[phase][port],
                                       port_name(port)));
    end
    for (int port = PORT_A; port <= PORT_B; port++)
      if (pdelays[phase][port] < MIN_PDELAYS)
        env.scoreboard.error($sformatf("%s: %0d Pdelay_Req on %s", what, pdelays[phase][port],
                                       port_name(port)));
    if (follow_ups[phase] < MIN_SYNCS)
      env.scoreboard.error($sformatf("%s: %0d Follow_Ups on B", what, follow_ups[phase]));
  endfunction

  // The first Sync on B to leave after the write response must still carry the first domain, so
  // that its Follow_Up, requested only after that Sync's egress report, is requested after the
  // write
  function void check_aim(longint at_ps, bit [7:0] domain, bit [15:0] seq);
    if (aim_checked || at_ps < done_ps) return;
    aim_checked = 1;
    if (domain != FIRST_DOMAIN)
      env.scoreboard.error($sformatf("the write missed the aimed Sync: seq %0d on B at %0d ns carries %h",
                                     seq, at_ps / 1000, domain));
  endfunction

  // ---------------------------------------------------------------------------
  // STATES
  // ---------------------------------------------------------------------------
  task wait_masters();
    bit [31:0] status;
    longint limit_ps = $time + 4 * longint'(ANNOUNCE_US) * 1_000_000;
    do begin
      env.delay_ns(2000);
      clock_status(env.axil, status);
    end while (status[10:0] != 11'h222 && $time < limit_ps);
    $display("DOMAIN states A %s, B %s, C %s", state_name(port_state(status, PORT_A)),
             state_name(port_state(status, PORT_B)), state_name(port_state(status, PORT_C)));
    if (status[10:0] != 11'h222)
      env.scoreboard.error($sformatf("PTP_STATUS %h: A, B and C not all MASTER", status));
  endtask

  // ---------------------------------------------------------------------------
  // RUN
  // ---------------------------------------------------------------------------
  task run();
    bit [31:0] control;
    bit [31:0] status;
    bit [31:0] changes;
    bit [31:0] later_changes;
    longint phase_ps;
    longint first_ps = -1;
    longint offset_ps;
    longint target_ps;
    longint lead_ps;
    longint period_ps = longint'(SYNC_US) * 1_000_000;

    // Setup
    env.reset_all();
    env.configure(MODE_DANH);
    env.wait_reboot();
    env.reg_write(ADDR_CLOCK_ID_HI, NODE_ID[63:32]);
    env.reg_write(ADDR_CLOCK_ID_LO, NODE_ID[31:0]);
    env.reg_write(ADDR_PTP_CTRL, {16'h0, FIRST_DOMAIN, 8'h0} | PTP_CTRL_BITS);
    env.reg_write(ADDR_PDELAY_INTERVAL, PDELAY_US);

    // Announces half a Sync interval off the Syncs, so that the Syncs on B leave on a steady grid
    env.reg_write(ADDR_SYNC_INTERVAL, SYNC_US);
    env.delay_ns(SYNC_US * 500);
    env.reg_write(ADDR_ANNOUNCE_INTERVAL, ANNOUNCE_US);
    env.reg_write(ADDR_BMCA_CTRL, 32'h0000_0207);  // A, B, C, ANNOUNCE_TIMEOUT 2
    wait_masters();

    // First domain
    env.delay_ns(RUN_US * 1000);

    // Aim the write 100 to 300 ns ahead of the SFD of a Sync on B, at the earliest phase of the
    // grid, which stands for a Sync not delayed at the generator. check_aim gives the verdict.
    foreach (env.phy[PORT_B].out_log[i]) begin
      bytes_t frame = env.phy[PORT_B].out_log[i];
      int at = header_at(frame);
      if (at < 0 || frame[at][3:0] != 4'(MSG_SYNC)) continue;
      if (first_ps < 0) begin
        first_ps = env.phy[PORT_B].sfd_out_log[i];
        phase_ps = 0;
      end
      offset_ps = (env.phy[PORT_B].sfd_out_log[i] - first_ps + period_ps / 2) % period_ps
          - period_ps / 2;
      if (offset_ps < phase_ps) phase_ps = offset_ps;
    end
    if (first_ps < 0) begin
      env.scoreboard.error("no Sync left B with the first domain");
      return;
    end
    env.reg_read(ADDR_PTP_CTRL, control);
    env.reg_read(ADDR_PTP_COUNTER + 4 * COUNT_STATE_CHANGE, changes);
    lead_ps = longint'(tb_rand::range(100, 300)) * 1000;
    target_ps = first_ps + phase_ps;
    while (target_ps - lead_ps < $time + 2_000_000) target_ps += period_ps;
    #(target_ps - lead_ps - $time);

    // Second domain
    write_ps = $time;
    env.reg_write(ADDR_PTP_CTRL, {control[31:16], SECOND_DOMAIN, control[7:0]});
    done_ps = $time;
    $display("DOMAIN PTP_CTRL.DOMAIN %h written %0d ns before the expected SFD of a Sync on B",
             SECOND_DOMAIN, lead_ps / 1000);
    env.delay_ns(RUN_US * 1000);

    // States across the write
    clock_status(env.axil, status);
    env.reg_read(ADDR_PTP_COUNTER + 4 * COUNT_STATE_CHANGE, later_changes);
    $display("DOMAIN after the write: A %s, B %s, C %s, STATE_CHANGE %0d, then %0d",
             state_name(port_state(status, PORT_A)), state_name(port_state(status, PORT_B)),
             state_name(port_state(status, PORT_C)), changes, later_changes);
    if (status[10:0] != 11'h222)
      env.scoreboard.error($sformatf("PTP_STATUS %h after the domain write", status));
    if (later_changes != changes)
      env.scoreboard.error($sformatf("STATE_CHANGE went from %0d to %0d over the domain write",
                                     changes, later_changes));

    // Quiet ports for the end of test
    env.reg_write(ADDR_SYNC_INTERVAL, 0);
    env.reg_write(ADDR_ANNOUNCE_INTERVAL, 0);
    env.reg_write(ADDR_PTP_CTRL, {control[31:16], SECOND_DOMAIN, control[7:0]} & ~32'h30);
    env.delay_ns(10_000);

    // Verdict
    check_all();
    if (!aim_checked) env.scoreboard.error("no Sync left B after the write");
    check_counts(0, "first domain");
    check_counts(1, "second domain");
    $display("DOMAIN settling window: %0d messages, %0d with the first domain", in_window,
             old_in_window);
    if (two_step_domain.size() != 0)
      env.scoreboard.error($sformatf("%0d Syncs on B without a Follow_Up", two_step_domain.size()));
  endtask
endclass
