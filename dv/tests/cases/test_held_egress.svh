// Frames seen at the egress pins and the setup to MASTER on A, B and C, shared by the tests
// that hold an egress port
virtual class test_held_base extends test_ptp_base;
  int sync_us;
  int gap_limit_us;  // longest gap between own Syncs on a port that takes them

  // ---------------------------------------------------------------------------
  // FRAMES SEEN
  // ---------------------------------------------------------------------------
  function int log_size(int port);
    return port == PORT_C ? env.sink.out_log.size() : env.phy[port].out_log.size();
  endfunction

  // A frame on C is timed by its first beat, a ring frame by its SFD-out
  function bytes_t log_frame(int port, int index, output longint at_ps);
    at_ps = port == PORT_C ? env.sink.start_log[index] : env.phy[port].sfd_out_log[index];
    return port == PORT_C ? env.sink.out_log[index] : env.phy[port].out_log[index];
  endfunction

  // EtherType of a PTP frame, after its HSR tag if it has one
  function int type_at(bytes_t frame);
    return get16(frame, 12) == 16'h892F ? 18 : 12;
  endfunction

  function bit is_sync(bytes_t frame, bit [47:0] sa);
    int at;
    bit [47:0] source;
    if (frame.size() < 60) return 0;
    for (int i = 0; i < 6; i++) source = {source[39:0], frame[6+i]};
    at = type_at(frame);
    return source == sa && get16(frame, at) == 16'h88F7 && frame[at+2][3:0] == 4'(MSG_SYNC);
  endfunction

  function int syncs_in(int port, bit [47:0] sa, longint from_ps, longint to_ps);
    int count = 0;
    longint at_ps;
    bytes_t frame;
    for (int i = 0; i < log_size(port); i++) begin
      frame = log_frame(port, i, at_ps);
      if (at_ps >= from_ps && at_ps < to_ps && is_sync(frame, sa)) count++;
    end
    return count;
  endfunction

  function bit [15:0] sync_seq(bytes_t frame);
    return get16(frame, type_at(frame) + 32);
  endfunction

  // Index of the first own Sync on a port with its time at or after from_ps, -1 for none
  function int first_sync(int port, longint from_ps, output longint at_ps);
    bytes_t frame;
    for (int i = 0; i < log_size(port); i++) begin
      frame = log_frame(port, i, at_ps);
      if (at_ps >= from_ps && is_sync(frame, env.own_mac)) return i;
    end
    at_ps = -1;
    return -1;
  endfunction

  // Waits for an own Sync on a port whose time is at or after from_ps
  task next_sync(int port, longint from_ps, output longint at_ps);
    longint limit_ps = $time + 4 * longint'(sync_us) * 1_000_000;
    while ($time < limit_ps) begin
      if (first_sync(port, from_ps, at_ps) >= 0) return;
      env.delay_ns(100);
    end
    env.scoreboard.error($sformatf("no own Sync left %s in %0d us", port_name(port),
                                   4 * sync_us));
  endtask

  // The timer runs free of the window, so one Sync more or less than the window holds is in
  // phase with it
  function void check_own(string step, int port, longint from_ps, longint to_ps);
    int seen = syncs_in(port, env.own_mac, from_ps, to_ps);
    int due = int'((to_ps - from_ps) / (longint'(sync_us) * 1_000_000));
    $display("HELD %s: %0d own Syncs left %s in %0d us, %0d due", step, seen, port_name(port),
             (to_ps - from_ps) / 1_000_000, due);
    if (seen < due - 1 || seen > due + 1)
      env.scoreboard.error($sformatf("%s: %0d own Syncs left %s in %0d us, %0d due", step, seen,
                                     port_name(port), (to_ps - from_ps) / 1_000_000, due));
  endfunction

  // Longest time between own Syncs on a port within a window, its ends included
  function void check_gaps(int port, longint from_ps, longint to_ps);
    longint last_ps = from_ps;
    longint worst_ps = 0;
    longint at_ps;
    bytes_t frame;
    for (int i = 0; i < log_size(port); i++) begin
      frame = log_frame(port, i, at_ps);
      if (at_ps < from_ps || at_ps >= to_ps || !is_sync(frame, env.own_mac)) continue;
      if (at_ps - last_ps > worst_ps) worst_ps = at_ps - last_ps;
      last_ps = at_ps;
    end
    if (to_ps - last_ps > worst_ps) worst_ps = to_ps - last_ps;
    $display("HELD longest gap between own Syncs on %s: %0d ns", port_name(port),
             worst_ps / 1000);
    if (worst_ps > longint'(gap_limit_us) * 1_000_000)
      env.scoreboard.error($sformatf("no own Sync left %s for %0d ns", port_name(port),
                                     worst_ps / 1000));
  endfunction

  // ---------------------------------------------------------------------------
  // SETUP
  // ---------------------------------------------------------------------------
  task start_node(int speed_a, int speed_b);
    env.reset_all();
    env.configure(MODE_DANH, speed_a, speed_b);
    env.wait_reboot();
    env.reg_write(REG_CLOCK_ID_HI, NODE_CLOCK_ID[63:32]);
    env.reg_write(REG_CLOCK_ID_LO, NODE_CLOCK_ID[31:0]);
    residence = new(env);
    residence.start();
  endtask

  // MASTER on A, B and C, then Announces far apart
  task take_master(int announce_us, int quiet_announce_us);
    env.reg_write(ADDR_BMCA_CTRL, 32'h0000_0307);
    env.reg_write(ADDR_SYNC_INTERVAL, sync_us);
    env.reg_write(ADDR_ANNOUNCE_INTERVAL, announce_us);
    wait_masters();
    env.reg_write(ADDR_ANNOUNCE_INTERVAL, quiet_announce_us);
  endtask

  task wait_masters();
    bit [31:0] status;
    int polls = 0;
    forever begin
      clock_status(env.axil, status);
      if (port_state(status, PORT_A) == STATE_MASTER && port_state(status, PORT_B) == STATE_MASTER
          && port_state(status, PORT_C) == STATE_MASTER)
        break;
      if (++polls > 500) begin
        env.scoreboard.error($sformatf("PTP_STATUS %h: A, B and C never all MASTER", status));
        return;
      end
      env.delay_ns(2000);
    end
  endtask
endclass

// An egress port that stops taking frames may cost its own copies and nothing else: the
// interlink with tready low, or ring port B with its transmit clock stopped.
class test_held_egress extends test_held_base;
  localparam int SYNC_US = 8;
  localparam int ANNOUNCE_US = 12;
  localparam int QUIET_ANNOUNCE_US = 1000;
  localparam int SYNCS = 45;
  localparam int SYNC_GAP_BYTES = 150;  // 1.2 us at 1 Gb/s
  localparam int PLAIN_LEN = 60;  // with its tag, without FCS
  localparam int PLAIN_EVERY = 3;  // Syncs per plain frame while the Syncs arrive
  localparam int LOAD_GAP_NS = 5000;
  localparam bit [47:0] CLOCK_SA = 48'h0200_0000_4100;
  localparam bit [79:0] CLOCK_SOURCE = {64'h0200_00FF_FE00_4100, 16'h0001};

  int held;  // PORT_C or PORT_B
  int other;  // the port that takes the second copy of each Sync from A
  int masters[2];  // the MASTER ports that keep taking frames
  bit [47:0] plain_da;
  bit load_stop = 0;
  bit [15:0] plain_seq = 16'h2000;
  longint watch_from_ps;

  function new(int held);
    this.held = held;
    sync_us = SYNC_US;
    gap_limit_us = 10;
    other = held == PORT_C ? PORT_B : PORT_C;
    masters[0] = PORT_A;
    masters[1] = other;
  endfunction

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  function tb_frame plain();
    return ring_frame(REMOTE_SA + 5, plain_seq++, plain_da, PLAIN_LEN);
  endfunction

  task load();
    while (!load_stop) begin
      env.send_ring(PORT_A, plain());
      env.delay_ns(LOAD_GAP_NS);
    end
  endtask

  // One-step Syncs of another clock on A, each 1.2 us of idle after the one before. Every third
  // is followed by a plain frame inside that idle time.
  task foreign_syncs();
    tb_ptp_msg m;
    tb_frame frame;
    int idle = SYNC_GAP_BYTES;
    for (int n = 0; n < SYNCS; n++) begin
      m = new();
      m.msg = MSG_SYNC;
      m.src = CLOCK_SOURCE;
      m.sa = CLOCK_SA;
      m.seq = 16'(n);
      m.hsr = 1;
      m.hsr_seq = 16'(n);
      m.cf = longint'(tb_rand::range(0, 2000)) * 65536 + tb_rand::range(0, 65535);
      m.ts = ptp_time($time / 1000 + 2_000_000_000);
      frame = new(build_ptp(m));
      frame.gap = n == 0 ? 0 : idle - 12;
      env.send_ring(PORT_A, frame);
      idle = SYNC_GAP_BYTES;
      if (n % PLAIN_EVERY == PLAIN_EVERY - 1) begin
        frame = plain();
        env.send_ring(PORT_A, frame);
        idle = SYNC_GAP_BYTES - 12 - (PLAIN_LEN + 4 + 8);
      end
    end
    env.phy[PORT_A].wait_idle();
  endtask

  // The transmit clock of B stops right after a frame has left it, so no frame stands half sent
  task hold_ring();
    int count = log_size(PORT_B);
    while (log_size(PORT_B) == count || env.phy[PORT_B].out_open) env.delay_ns(50);
    env.gmii[PORT_B].tx_stop = 1;
  endtask

  task set_c_en(bit enable);
    bit [31:0] value;
    env.reg_read(REG_PORT_CTRL, value);
    value[2] = enable;
    env.reg_write(REG_PORT_CTRL, value);
  endtask

  // ---------------------------------------------------------------------------
  // RUN
  // ---------------------------------------------------------------------------
  task run();
    longint step_ps[5];
    bit [31:0] value;
    int forwarded;
    int full;

    start_node(SPEED_1000, SPEED_1000);
    plain_da = held == PORT_C ? OTHER_DA : env.own_mac;
    fork
      load();
    join_none

    // 1. MASTER on A, B and C, then normal running
    take_master(ANNOUNCE_US, QUIET_ANNOUNCE_US);
    step_ps[0] = $time;
    env.delay_ns(24_000);

    // 2. The port stops taking frames, to the end
    step_ps[1] = $time;
    if (held == PORT_C) env.sink.hold = 1;
    else hold_ring();
    env.delay_ns(64_000);

    // 3. C_EN cleared while the interlink is held
    step_ps[2] = $time;
    if (held == PORT_C) begin
      set_c_en(0);
      env.delay_ns(48_000);
    end

    // 4. C_EN set again and Syncs of another clock on A
    step_ps[3] = $time;
    if (held == PORT_C) set_c_en(1);
    load_stop = 1;
    env.phy[PORT_A].wait_idle();
    foreign_syncs();
    env.delay_ns(2 * SYNC_US * 1000);
    step_ps[4] = $time;

    // VERDICT, while the port is still held
    foreach (masters[m]) check_own("normal running", masters[m], step_ps[0], step_ps[1]);
    check_own("normal running", held, step_ps[0], step_ps[1]);
    foreach (masters[m]) begin
      check_own("held", masters[m], step_ps[1], step_ps[2]);
      if (held == PORT_C) check_own("C_EN clear", masters[m], step_ps[2], step_ps[3]);
      check_own("Syncs from A", masters[m], step_ps[3], step_ps[4]);
      check_gaps(masters[m], step_ps[1], step_ps[4]);
    end
    forwarded = syncs_in(other, CLOCK_SA, step_ps[3], step_ps[4]);
    env.reg_read(REG_PTP_CNT + 4 * PTP_CNT_CTX_FULL, value);
    full = int'(value);
    $display("HELD %0d of %0d Syncs from A left %s, CTX_FULL %0d", forwarded, SYNCS,
             port_name(other), full);
    if (forwarded != SYNCS)
      env.scoreboard.error($sformatf("%0d of %0d Syncs from A left %s", forwarded, SYNCS,
                                     port_name(other)));
    if (full != 0) env.scoreboard.error($sformatf("CTX_FULL counts %0d", full));
    for (int port = PORT_A; port <= PORT_C; port++) begin
      if (port == held) continue;
      env.reg_read(port_counter(port, CNT_TX_TAIL_DROP), value);
      if (value != 0)
        env.scoreboard.error($sformatf("TX_TAIL_DROP %s counts %0d, only %s is held",
                                       port_name(port), value, port_name(held)));
    end
    if (bnt_model_ctx_limited(held) == 0)
      env.scoreboard.error($sformatf("the model never limited the context copies to %s",
                                     port_name(held)));

    // RELEASE: what the held port kept leaves, and the rest counts TX_TAIL_DROP
    if (held == PORT_C) env.sink.hold = 0;
    else env.gmii[PORT_B].tx_stop = 0;
    bnt_ptp_released(held, $time);
    env.reg_read(port_counter(held, CNT_TX_TAIL_DROP), value);
    $display("HELD %s: TX_TAIL_DROP %0d at the release, %0d copies left open by the model's context count",
             port_name(held), value, bnt_model_ctx_limited(held));
    close(SYNCS, 400);
  endtask
endclass
