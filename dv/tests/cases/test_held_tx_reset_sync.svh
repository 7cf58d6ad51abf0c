// Transmit resets of A that drop its copy of an own Sync whose copy to C waits on a held interlink
class test_held_tx_reset_sync extends test_held_egress;
  localparam int INTERVAL_US = 16;
  localparam int LONG_LEN = 1500;  // with its tag, without FCS
  localparam int RESET_CLOCKS = 100;  // 4 us at 100 Mb/s
  localparam int SYNC_WIRE_US = 8;  // own Sync on A at 100 Mb/s, with preamble and gap
  localparam int RECOVER_US = 2 * INTERVAL_US + SYNC_WIRE_US;
  localparam int B_GAP_US = INTERVAL_US + 2;
  localparam int SETTLE_US = 4 * INTERVAL_US;

  // Reset offsets from the SFD of the round's Sync on B. A's copy waits behind the long frame
  // until about 117.8 us and then in the transmit path for the gap. Its preamble starts at about
  // 118.7 us and it ends at about 124.9 us.
  int offsets_ns[$] = '{3000, 60000, 110000, 118000, 118400, 119200, 121000, 123000};
  string cases[$];
  bit [15:0] long_seq = 16'h3000;
  longint rise_ps;  // last rise of o_a_tx_en

  function new();
    super.new(PORT_C);
    sync_us = INTERVAL_US;
    gap_limit_us = B_GAP_US;
  endfunction

  // ---------------------------------------------------------------------------
  // FRAMES SEEN
  // ---------------------------------------------------------------------------
  function bit long_left_a(bit [15:0] seq);
    bytes_t frame;
    bit [47:0] source;
    for (int i = 0; i < log_size(PORT_A); i++) begin
      frame = env.phy[PORT_A].out_log[i];
      for (int k = 0; k < 6; k++) source = {source[39:0], frame[6+k]};
      if (source == REMOTE_SA + 6 && get16(frame, 16) == seq) return 1;
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // ROUND
  // ---------------------------------------------------------------------------
  // C takes the first two Syncs after the hold and no more, because the first is presented and so
  // reported, and the second then owes. Each round therefore holds the interlink again, right after
  // an own Sync on C. The long frame enters B together with the hold and reaches A's queue about
  // 2 us before the round's Sync is requested. B is idle at 1 Gb/s, so the SFD of the Sync on B
  // stands for its request.
  task round(int number, int offset_ns, inout longint first_hold_ps);
    tb_frame long_frame;
    longint c_ps;
    longint sync_ps;
    longint before_ps;
    longint whole_ps;
    longint reset_ps;
    longint end_ps;
    longint back_ps;
    longint c_sync_ps;
    longint release_ps;
    bytes_t frame;
    bit [15:0] seq;
    bit long_done;
    bit on_wire;
    longint sending_ps;
    int cut_before;
    int c_frames;
    longint c_beats;
    int index;
    string seen;

    // Hold and long frame
    next_sync(PORT_C, $time, c_ps);
    if (c_ps < 0) return;
    env.delay_ns(200);
    env.sink.hold = 1;
    if (first_hold_ps < 0) first_hold_ps = $time;
    c_frames = log_size(PORT_C);
    c_beats = env.sink.fired_beats;
    long_frame = ring_frame(REMOTE_SA + 6, long_seq, OTHER_DA, LONG_LEN);
    long_frame.flags = FL_LOSSY;
    env.send_ring(PORT_B, long_frame);
    next_sync(PORT_B, c_ps + INTERVAL_US * 500_000, sync_ps);
    if (sync_ps < 0) return;
    index = first_sync(PORT_B, sync_ps, sync_ps);
    seq = sync_seq(env.phy[PORT_B].out_log[index]);

    // Transmit reset of A
    #(sync_ps + longint'(offset_ns) * 1000 - $time);
    reset_ps = $time;
    long_done = long_left_a(long_seq);
    on_wire = env.phy[PORT_A].out_open;
    cut_before = env.phy[PORT_A].cut_frames;
    sending_ps = reset_ps - rise_ps;
    bnt_model_tx_reset(PORT_A, 1);
    env.pulse_reset(2, RESET_CLOCKS);
    bnt_model_tx_reset(PORT_A, 0);
    end_ps = $time;
    env.delay_ns(RECOVER_US * 1000);
    env.phy[PORT_A].wait_out_closed();
    long_seq++;

    // What the reset met, from A's wire
    void'(first_sync(PORT_A, sync_ps - INTERVAL_US * 1_000_000, before_ps));
    void'(first_sync(PORT_A, sync_ps, whole_ps));
    if (before_ps < 0 || before_ps >= sync_ps)
      env.scoreboard.error($sformatf("round %0d: A took no own Sync in the interval before",
                                     number));
    if (whole_ps >= 0 && whole_ps < reset_ps) seen = "whole";
    else if (!long_done) seen = "queued";
    else if (!on_wire) seen = "path";
    else if (sending_ps < 8 * 80_000) seen = "preamble";
    else seen = "cut";
    if (on_wire && env.phy[PORT_A].cut_frames == cut_before)
      env.scoreboard.error($sformatf("round %0d: the reset cut no frame on A", number));
    cases.push_back(seen);
    void'(first_sync(PORT_A, end_ps, back_ps));
    $display("%t ROUND %0d Sync seq %0d, reset %0d ns after its SFD on B: long frame %s, Sync on A %s",
             $time, number, seq, offset_ns, long_done ? "sent" : "cut", seen);
    if (back_ps < 0 || back_ps - end_ps > longint'(RECOVER_US) * 1_000_000)
      env.scoreboard.error($sformatf(
                           "round %0d, Sync seq %0d %s on A: no own Sync left A in the %0d us after the transmit reset",
                           number, seq, seen, RECOVER_US));
    if (log_size(PORT_C) != c_frames || env.sink.fired_beats != c_beats)
      env.scoreboard.error($sformatf("round %0d: %0d beats left C while tready was low", number,
                                     env.sink.fired_beats - c_beats));

    // Release, and the copy C kept must be of the round's Sync
    env.sink.hold = 0;
    release_ps = $time;
    bnt_ptp_released(PORT_C, release_ps);
    next_sync(PORT_C, release_ps, c_sync_ps);
    index = first_sync(PORT_C, release_ps, c_sync_ps);
    if (index >= 0) frame = env.sink.out_log[index];
    if (index < 0 || sync_seq(frame) != seq)
      env.scoreboard.error($sformatf("round %0d: C kept no copy of Sync seq %0d", number, seq));
    next_sync(PORT_A, end_ps, back_ps);
    $display("%t ROUND %0d own Syncs on A again %0d ns after the reset, tready high %0d ns after it",
             $time, number, (back_ps - end_ps) / 1000, (release_ps - end_ps) / 1000);

    // The next hold must follow a Sync of the timer, not a copy flushed by this release
    env.delay_ns(INTERVAL_US * 1000);
  endtask

  // ---------------------------------------------------------------------------
  // RUN
  // ---------------------------------------------------------------------------
  task run();
    longint first_hold_ps = -1;
    longint done_ps;
    bit queued = 0;
    bit sending = 0;

    env.reset_all();
    env.configure(MODE_DANH, SPEED_100, SPEED_1000);
    env.wait_reboot();
    env.reg_write(REG_CLOCK_ID_HI, NODE_CLOCK_ID[63:32]);
    env.reg_write(REG_CLOCK_ID_LO, NODE_CLOCK_ID[31:0]);
    residence = new(env);
    residence.start();
    env.phy[PORT_A].cut_allowed = 1;

    // MASTER on A, B and C, then normal running
    env.reg_write(ADDR_BMCA_CTRL, 32'h0000_0307);
    env.reg_write(ADDR_SYNC_INTERVAL, INTERVAL_US);
    env.reg_write(ADDR_ANNOUNCE_INTERVAL, ANNOUNCE_US);
    wait_masters();
    env.reg_write(ADDR_ANNOUNCE_INTERVAL, QUIET_ANNOUNCE_US);
    env.delay_ns(SETTLE_US * 1000);
    foreach (masters[m]) check_own("normal running", masters[m], $time - SETTLE_US * 1_000_000,
                                   $time);

    fork
      forever begin
        @(posedge env.gmii[PORT_A].tx_en);
        rise_ps = $time;
      end
    join_none
    foreach (offsets_ns[i]) round(i + 1, offsets_ns[i], first_hold_ps);
    done_ps = $time;

    // VERDICT
    foreach (cases[i]) begin
      if (cases[i] == "queued") queued = 1;
      if (cases[i] == "path" || cases[i] == "preamble") sending = 1;
    end
    if (!queued) env.scoreboard.error("no reset dropped A's copy of a Sync while it was queued");
    if (!sending)
      env.scoreboard.error("no reset dropped A's copy of a Sync in its transmit path or preamble");
    check_own("rounds", PORT_B, first_hold_ps, done_ps);
    check_gaps(PORT_B, first_hold_ps, done_ps);

    // Own messages stopped, so that the ports fall quiet for the drain
    env.reg_write(ADDR_SYNC_INTERVAL, 0);
    env.reg_write(ADDR_ANNOUNCE_INTERVAL, 0);

    // Copies dropped by the resets are not pinned by the model
    env.phy[PORT_A].cut_allowed = 0;
    bnt_model_dont_care(port_counter(PORT_A, CNT_TX_FRAMES));
    bnt_model_dont_care(port_counter(PORT_A, CNT_TX_TAIL_DROP));
    close(0);
  endtask
endclass
