// Link drops of A that meet an own Sync between its request and its frame end, while the copy of
// that Sync to C waits on a held interlink
class test_held_link_drop_sync extends test_held_base;
  localparam int INTERVAL_US = 16;
  localparam int ANNOUNCE_US = 12;
  localparam int RETURN_ANNOUNCE_US = 4;  // while A comes back from LISTENING
  localparam int QUIET_ANNOUNCE_US = 1000;
  localparam int SETTLE_US = 4 * INTERVAL_US;
  localparam int CALIBRATIONS = 10;
  localparam int PHASE_NS = 100;  // between the calibration writes, within a microsecond
  localparam int GRID_LIMIT_NS = 12;
  localparam int HOLD_NS = 200;  // after the first beat of an own Sync on C
  localparam int DOWN_NS = 1500;
  localparam int FIRST_OFFSET_NS = -300;
  localparam int LAST_OFFSET_NS = 1000;
  localparam int STEP_NS = 50;
  localparam int PREDICT_LIMIT_NS = 24;
  localparam int MASTER_LIMIT_US = 40;
  localparam int SYNC_WIRE_NS = 1000;  // own Sync on A at 1 Gb/s, with preamble and gap
  localparam longint RECOVER_PS = (2 * longint'(INTERVAL_US) * 1000 + SYNC_WIRE_NS) * 1000;

  longint period_ps = longint'(INTERVAL_US) * 1_000_000;
  longint lag_ps;  // from the request of an own Sync to its SFD on B
  longint first_hold_ps = -1;
  string cases[$];

  function new();
    sync_us = INTERVAL_US;
    gap_limit_us = INTERVAL_US + 2;
  endfunction

  // ---------------------------------------------------------------------------
  // FRAMES SEEN
  // ---------------------------------------------------------------------------
  function bit sync_on(int port, bit [15:0] seq, longint from_ps);
    longint at_ps;
    bytes_t frame;
    for (int i = 0; i < log_size(port); i++) begin
      frame = log_frame(port, i, at_ps);
      if (at_ps >= from_ps && is_sync(frame, env.own_mac) && sync_seq(frame) == seq) return 1;
    end
    return 0;
  endfunction

  task wait_master_a(output longint master_ps);
    bit [31:0] status;
    longint limit_ps = $time + longint'(MASTER_LIMIT_US) * 1_000_000;
    master_ps = -1;
    while ($time < limit_ps) begin
      clock_status(env.axil, status);
      if (port_state(status, PORT_A) == STATE_MASTER) begin
        master_ps = $time;
        return;
      end
      env.delay_ns(500);
    end
    env.scoreboard.error($sformatf("PTP_STATUS %h: A not MASTER %0d us after its link returned",
                                   status, MASTER_LIMIT_US));
  endtask

  // ---------------------------------------------------------------------------
  // CALIBRATION
  // ---------------------------------------------------------------------------
  // The Sync timer counts ticks of 1 us that run free of the register write, so the first Sync
  // after a write of SYNC_INTERVAL is requested at the interval's last tick, up to 1 us before the
  // interval ends. The writes step through one microsecond, and the largest lag from the end of
  // the interval to the SFD on B, from a write just after a tick, stands for the lag from the
  // request. It falls short of it by less than one step, so a predicted request is never early.
  task calibrate();
    longint write_ps[CALIBRATIONS];
    longint target_ps;
    longint sfd_ps;
    longint lag;
    longint phase_ps;
    longint grid_ps = -1;
    int interval;

    for (int k = 0; k < CALIBRATIONS; k++) begin
      interval = INTERVAL_US + (CALIBRATIONS - 1 - k) % 2;
      if (k > 0) begin
        target_ps = $time + 2_000_000;
        target_ps += ((write_ps[0] + k * PHASE_NS * 1000 - target_ps) % 1_000_000 + 1_000_000)
            % 1_000_000;
        #(target_ps - $time);
      end
      env.reg_write(ADDR_SYNC_INTERVAL, interval);
      write_ps[k] = $time;
      next_sync(PORT_B, write_ps[k], sfd_ps);
      if (sfd_ps < 0) return;
      lag = sfd_ps - write_ps[k] - longint'(interval) * 1_000_000;
      phase_ps = sfd_ps % 1_000_000;
      $display("HELD SYNC_INTERVAL %0d written at %0d ns: first Sync on B %0d ns after the interval, at %0d ns past a microsecond",
               interval, write_ps[k] / 1000, lag / 1000, phase_ps / 1000);
      if (k == 0 || lag > lag_ps) lag_ps = lag;

      // Every Sync leaves B at one phase of the microsecond ticks
      if (grid_ps < 0) grid_ps = phase_ps;
      phase_ps = (phase_ps - grid_ps + 1_500_000) % 1_000_000 - 500_000;
      if (phase_ps > longint'(GRID_LIMIT_NS) * 1000 || -phase_ps > longint'(GRID_LIMIT_NS) * 1000)
        env.scoreboard.error($sformatf(
                             "the first Sync after a SYNC_INTERVAL write leaves B %0d ns off the microsecond grid of the first",
                             phase_ps / 1000));
    end
    $display("HELD lag from an own Sync's request to its SFD on B taken as %0d ns", lag_ps / 1000);
    if (lag_ps <= 0) env.scoreboard.error("no write put the first Sync after the interval");
  endtask

  // ---------------------------------------------------------------------------
  // ROUND
  // ---------------------------------------------------------------------------
  // The interlink is held just after an own Sync on C. C is then reported at the first
  // presentation of the next Sync, whose held copy keeps that Sync's context until the release.
  // That is the round's Sync. Its request is predicted from the Sync before it on B, which is idle
  // at 1 Gb/s.
  task round(int number, int offset_ns);
    longint c_ps;
    longint release_ps;
    longint c_sync_ps;
    int c_frames;
    longint c_beats;
    int index;
    bit [15:0] seq;
    bit known;

    // Hold
    next_sync(PORT_C, $time, c_ps);
    if (c_ps < 0) return;
    env.delay_ns(HOLD_NS);
    env.sink.hold = 1;
    if (first_hold_ps < 0) first_hold_ps = $time;
    c_frames = log_size(PORT_C);
    c_beats = env.sink.fired_beats;

    drop_link(number, offset_ns, c_ps, seq, known);
    if (log_size(PORT_C) != c_frames || env.sink.fired_beats != c_beats)
      env.scoreboard.error($sformatf("round %0d: %0d beats left C while tready was low", number,
                                     env.sink.fired_beats - c_beats));

    // Release, and the copy C kept must be of the round's Sync
    env.sink.hold = 0;
    release_ps = $time;
    bnt_ptp_released(PORT_C, release_ps);
    next_sync(PORT_C, release_ps, c_sync_ps);
    index = first_sync(PORT_C, release_ps, c_sync_ps);
    if (known && (index < 0 || sync_seq(env.sink.out_log[index]) != seq))
      env.scoreboard.error($sformatf("round %0d: C kept no copy of Sync seq %0d", number, seq));

    // The next hold must follow a Sync of the timer, not a copy flushed by this release
    env.delay_ns(INTERVAL_US * 1000);
  endtask

  task drop_link(int number, int offset_ns, longint c_ps, output bit [15:0] seq,
                 output bit known);
    longint before_ps;
    longint request_ps;
    longint drop_ps;
    longint sync_ps;
    longint master_ps;
    longint back_ps;
    longint miss_ps;
    longint limit_ps;
    int index;
    bit [15:0] seq_before;
    bit on_a;
    string seen;

    // Predicted request
    known = 0;
    next_sync(PORT_B, c_ps - period_ps / 2, before_ps);
    if (before_ps < 0) return;
    index = first_sync(PORT_B, c_ps - period_ps / 2, before_ps);
    seq_before = sync_seq(env.phy[PORT_B].out_log[index]);
    request_ps = before_ps - lag_ps + period_ps;
    drop_ps = request_ps + longint'(offset_ns) * 1000;
    if (drop_ps <= $time) begin
      env.scoreboard.error($sformatf("round %0d: the Sync on B came too late to drop A in time",
                                     number));
      return;
    end

    // Link drop of A
    #(drop_ps - $time);
    env.gmii[PORT_A].link_up = 0;
    bnt_model_link(PORT_A, 0);
    env.delay_ns(DOWN_NS);
    env.gmii[PORT_A].link_up = 1;
    env.reg_write(ADDR_ANNOUNCE_INTERVAL, RETURN_ANNOUNCE_US);
    bnt_model_link(PORT_A, 1);
    wait_master_a(master_ps);
    env.reg_write(ADDR_ANNOUNCE_INTERVAL, QUIET_ANNOUNCE_US);
    if (master_ps < 0) return;

    // What the drop met, from the pins of A and B
    if (!sync_on(PORT_A, seq_before, before_ps - period_ps / 2))
      env.scoreboard.error($sformatf("round %0d: Sync seq %0d before the round did not leave A",
                                     number, seq_before));
    next_sync(PORT_B, before_ps + period_ps / 2, sync_ps);
    if (sync_ps < 0) return;
    index = first_sync(PORT_B, before_ps + period_ps / 2, sync_ps);
    seq = sync_seq(env.phy[PORT_B].out_log[index]);
    known = 1;
    on_a = sync_on(PORT_A, seq, before_ps + period_ps / 2);
    miss_ps = sync_ps - request_ps - lag_ps;
    if (on_a) seen = "sent";
    else if (offset_ns >= 0) seen = "not made";
    else seen = "down early";
    cases.push_back(seen);
    if (miss_ps > longint'(PREDICT_LIMIT_NS) * 1000 || -miss_ps > longint'(PREDICT_LIMIT_NS) * 1000)
      env.scoreboard.error($sformatf("round %0d: Sync seq %0d left B %0d ns from its prediction",
                                     number, seq, miss_ps / 1000));

    // The copies to A and B are decided at one frame end, which comes before the SFD on B
    if (!on_a && drop_ps > sync_ps)
      env.scoreboard.error($sformatf(
                           "round %0d: Sync seq %0d did not leave A, whose link fell after the Sync left B",
                           number, seq));
    if (on_a && offset_ns <= -PHASE_NS && drop_ps + longint'(DOWN_NS) * 1000 > sync_ps)
      env.scoreboard.error($sformatf(
                           "round %0d: Sync seq %0d left A, whose link was down from before its request to after it left B",
                           number, seq));

    // Own Syncs on A again while tready is low
    limit_ps = master_ps + RECOVER_PS;
    while ($time < limit_ps && first_sync(PORT_A, master_ps, back_ps) < 0) env.delay_ns(100);
    $display("%t ROUND %0d Sync seq %0d, A down %0d ns after its predicted request, on B %0d ns from its prediction: %s on A, A MASTER %0d ns after the drop",
             $time, number, seq, offset_ns, miss_ps / 1000, seen, (master_ps - drop_ps) / 1000);
    if (back_ps < 0)
      env.scoreboard.error($sformatf(
                           "round %0d, Sync seq %0d %s on A: no own Sync left A in the %0d ns after it was MASTER again",
                           number, seq, seen, RECOVER_PS / 1000));
    else
      $display("%t ROUND %0d own Sync on A %0d ns after it was MASTER again", $time, number,
               (back_ps - master_ps) / 1000);
  endtask

  // ---------------------------------------------------------------------------
  // RUN
  // ---------------------------------------------------------------------------
  task run();
    longint done_ps;
    int made = 0;
    int number = 0;

    start_node(SPEED_1000, SPEED_1000);

    // MASTER on A, B and C, then the Sync timer from known writes
    env.reg_write(ADDR_BMCA_CTRL, 32'h0000_0307);
    env.reg_write(ADDR_ANNOUNCE_INTERVAL, ANNOUNCE_US);
    wait_masters();
    env.reg_write(ADDR_ANNOUNCE_INTERVAL, QUIET_ANNOUNCE_US);
    calibrate();
    env.delay_ns(SETTLE_US * 1000);
    for (int port = PORT_A; port <= PORT_C; port++)
      check_own("normal running", port, $time - SETTLE_US * 1_000_000, $time);

    for (int offset = FIRST_OFFSET_NS; offset <= LAST_OFFSET_NS; offset += STEP_NS)
      round(++number, offset);
    done_ps = $time;

    // VERDICT
    foreach (cases[i]) if (cases[i] == "not made") made++;
    $display("HELD %0d of %0d rounds dropped A between the request and the frame end", made,
             cases.size());
    if (made == 0) env.scoreboard.error("no link drop met an own Sync before its copy to A was made");
    check_own("rounds", PORT_B, first_hold_ps, done_ps);
    check_gaps(PORT_B, first_hold_ps, done_ps);

    // Own messages stopped, so that the ports fall quiet for the drain
    env.reg_write(ADDR_SYNC_INTERVAL, 0);
    env.reg_write(ADDR_ANNOUNCE_INTERVAL, 0);
    close(0);
  endtask
endclass
