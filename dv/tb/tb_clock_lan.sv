`timescale 1ps / 1ps

module tb_clock_lan #(
    parameter int REBOOT_CYCLES = 12000
);
  import tb_pkg::*;
  import tb_env_pkg::*;
  import tb_clock_pkg::*;
  import tb_clock_gm_pkg::*;
  import tb_clock_net_pkg::*;

  localparam int NODES = 2;  // the PRP pair, joined by LAN A and LAN B
  localparam int LANS = 2;

  // ---------------------------------------------------------------------------
  // CLOCK, RESETS AND PORTS
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic port_rst_n;

  tb_core_clock u_core_clock (.o_clk(clk));

  // Port A of node n on lan_a[n], port B on lan_b[n]
  tb_gmii_if lan_a[NODES] ();
  tb_gmii_if lan_b[NODES] ();

  for (genvar n = 0; n < NODES; n++) begin : g_node
    tb_ring_node #(
        .INDEX(n),
        .REBOOT_CYCLES(REBOOT_CYCLES)
    ) node (
        .i_clk          (clk),
        .i_rst_n        (rst_n),
        .i_port_rst_n   (port_rst_n),
        .i_a_rx_clk     (lan_a[n].rx_clk),
        .i_a_rxd        (lan_a[n].rxd),
        .i_a_rx_dv      (lan_a[n].rx_dv),
        .i_a_rx_er      (lan_a[n].rx_er),
        .i_a_link_up    (lan_a[n].link_up),
        .i_a_tx_clk     (lan_a[n].tx_clk),
        .o_a_txd        (lan_a[n].txd),
        .o_a_tx_en      (lan_a[n].tx_en),
        .o_a_tx_er      (lan_a[n].tx_er),
        .i_b_rx_clk     (lan_b[n].rx_clk),
        .i_b_rxd        (lan_b[n].rxd),
        .i_b_rx_dv      (lan_b[n].rx_dv),
        .i_b_rx_er      (lan_b[n].rx_er),
        .i_b_link_up    (lan_b[n].link_up),
        .i_b_tx_clk     (lan_b[n].tx_clk),
        .o_b_txd        (lan_b[n].txd),
        .o_b_tx_en      (lan_b[n].tx_en),
        .o_b_tx_er      (lan_b[n].tx_er),
        .i_s_axis_tdata (32'h0),
        .i_s_axis_tkeep (4'h0),
        .i_s_axis_tvalid(1'b0),
        .o_s_axis_tready(),
        .i_s_axis_tlast (1'b0),
        .i_s_axis_tuser (2'h0),
        .o_m_axis_tdata (),
        .o_m_axis_tkeep (),
        .o_m_axis_tvalid(),
        .i_m_axis_tready(1'b0),
        .o_m_axis_tlast (),
        .o_m_axis_tuser ()
    );
  end

  // ---------------------------------------------------------------------------
  // LANS
  // ---------------------------------------------------------------------------
  tb_scoreboard scoreboard;
  tb_lan lan[LANS];
  string prefix;

  initial begin
    string out_dir;
    prefix = "lan";
    if ($value$plusargs("out_dir=%s", out_dir)) prefix = {out_dir, "/lan"};
    scoreboard = tb_ring_top_scoreboard::get();
    lan[0] = new("lan_a");
    lan[1] = new("lan_b");
    void'(lan[0].add_port(lan_a[0], PORT_A, scoreboard, {prefix, "_a_node0"}));
    void'(lan[0].add_port(lan_a[1], PORT_A, scoreboard, {prefix, "_a_node1"}));
    void'(lan[1].add_port(lan_b[0], PORT_B, scoreboard, {prefix, "_b_node0"}));
    void'(lan[1].add_port(lan_b[1], PORT_B, scoreboard, {prefix, "_b_node1"}));
    lan_a[0].tx_ppm = 40;
    lan_a[1].tx_ppm = -30;
    lan_b[0].tx_ppm = -45;
    lan_b[1].tx_ppm = 25;
    #1;
    foreach (lan[l]) lan[l].start();
  end

  // ---------------------------------------------------------------------------
  // NODES AND GRANDMASTERS
  // ---------------------------------------------------------------------------
  localparam bit [47:0] NODE_MAC = 48'h0200_00AA_0020;
  localparam bit [47:0] SOURCE_SA = 48'h0200_0000_6000;
  localparam bit [63:0] NODE_ID = 64'h0200_00FF_FEAA_0020;
  localparam int SYNC_NS = 8_000;
  localparam int ANNOUNCE_NS = 32_000;
  localparam int SAMPLE_NS = 10_000;  // SAMPLE_PERIOD_NS of both nodes
  localparam int SETTLE_SYNCS = 32;
  localparam longint TICK_PS = 64'd244_140_625;  // BMCA age tick, 2^-12 s
  localparam longint ANNOUNCE_INTERVAL_PS = 64'd3_906_250_000;  // 2^-8 s, the shortest taken

  string test_name;
  int unsigned seed;
  tb_clock_history history[NODES];
  tb_time_error error[NODES];
  tb_servo_config servo;
  tb_axil axil[$];
  longint lock_ps[$];
  longint start_ps;

  // Background frames from the interlink of node n to the other node over both LANs
  task automatic background(int n, int count, int period_ns);
    for (int k = 0; k < count; k++) begin
      tb_frame_spec spec = new_spec(CLS_PLAIN, tb_rand::range(60, 400));
      tb_frame frame;
      spec.sa = SOURCE_SA + n;
      spec.da = 48'hFFFF_FFFF_FFFF;
      spec.id = (n << 24) | k;
      frame = make(spec);
      frame.to_model = 0;
      tb_slots::source[n].tx_queue.put(frame);
      #(longint'(period_ns) * 1000);
    end
  endtask

  function automatic tb_gm new_gm(string name, bit [63:0] identity, int priority1);
    tb_gm g = new(name, identity, identity[47:0]);
    g.dataset.priority1 = 8'(priority1);
    g.dataset.clock_class = 6;
    g.sync_ns = SYNC_NS;
    g.announce_ns = ANNOUNCE_NS;
    g.sync_log = 8'hEF;  // 2^-17 s
    g.trace = 0;
    return g;
  endfunction

  // A path from the grandmaster to port `port` of every node
  function automatic void add_lan(tb_gm g, int port, int delay_ns, int jitter_ns, int noise_ps);
    for (int n = 0; n < NODES; n++) begin
      tb_gm_path p = g.add_path($sformatf("%s%0d", port_name(port), n), port,
                                lan[port].phy[n].tx_queue, history[n], 0, 0);
      p.delay_ns = delay_ns + 50 * n;
      p.jitter_ns = jitter_ns;
      p.noise_ps = noise_ps;
    end
  endfunction

  task automatic start_clocks(bit [31:0] bmca_ctrl, tb_gm_time followed);
    if (servo == null) servo = new();
    for (int n = 0; n < NODES; n++) begin
      automatic int node = n;
      fork
        clock_setup(tb_slots::axil[node], NODE_ID + node, bmca_ctrl, SAMPLE_NS, servo);
      join_none
    end
    wait fork;
    start_ps = $time;
    for (int n = 0; n < NODES; n++) begin
      virtual tb_clock_if vif = tb_clock_probes::find($sformatf("g_node[%0d].", n));
      history[n] = new(vif);  // never started, the paths need the pin instants alone
      error[n] = new($sformatf("node %0d", n), vif, followed, SAMPLE_NS);
      error[n].start();
      axil.push_back(tb_slots::axil[n]);
    end
  endtask

  task automatic lock(longint from_ps, int limit_us, output longint last_ps);
    bit [31:0] status;
    wait_lock(axil, from_ps + longint'(limit_us) * 1_000_000, longint'(SYNC_NS) * 1000, lock_ps);
    last_ps = 0;
    for (int n = 0; n < NODES; n++) begin
      clock_status(tb_slots::axil[n], status);
      $display("CLOCK lan node %0d: A %s, B %s, LOCK after %.1f us", n,
               state_name(port_state(status, PORT_A)), state_name(port_state(status, PORT_B)),
               lock_ps[n] < 0 ? -1.0 : real'(lock_ps[n] - from_ps) / 1.0e6);
      if (lock_ps[n] < 0) scoreboard.error($sformatf("node %0d: no LOCK within %0d us", n, limit_us));
      else if (lock_ps[n] > last_ps) last_ps = lock_ps[n];
    end
  endtask

  // ---------------------------------------------------------------------------
  // ONE GRANDMASTER PER LAN WITH FAILOVER
  // ---------------------------------------------------------------------------
  // The better grandmaster, on LAN A, stops in mid-run. Both nodes must take the one on LAN B
  // within the Announce receipt timeout, holding over meanwhile, and keep the bound against the
  // grandmaster they follow while locked.
  localparam int FAILOVER_TIMEOUT = 2;  // ANNOUNCE_TIMEOUT
  localparam int FAILOVER_NOISE_PS = 2_000;
  localparam longint FAILOVER_PPS_PS = 64'd9_000_000_000;

  // Holdover runs the time of day at the addend kept at its entry, so against the stopped
  // grandmaster the time error moves by phi = F x 2^-32 - P (1 + ppb) ns per core cycle. The
  // error must follow that line, and stay within |x1| + t |phi| + t x 2^-32 of the Servo section,
  // counted from the last update, taken one Sync interval before the stop.
  localparam real HOLD_LINE_NS = 1.0;
  localparam int ADDR_ADDEND_FRAC_NOW = 'h184;
  localparam int ADDR_ADDEND_INT_NOW = 'h188;
  longint hold_first_ps[NODES];
  longint hold_last_ps[NODES];
  bit [35:0] hold_addend[NODES];
  bit hold_moved[NODES];

  task automatic check_holdover(int n, longint stop_ps, longint ppb);
    real period_ns = CORE_PERIOD_PS / 1000.0;
    real phi;
    real start_error = 0.0;
    real update_error = 0.0;
    real measure_ns = FAILOVER_NOISE_PS / 1000.0 + period_ns / 2.0;
    real line_worst = 0.0;
    real bound_margin = 1.0e9;
    real worst = 0.0;
    longint start_at = -1;
    longint update_ps = stop_ps - longint'(SYNC_NS) * 1000;
    int checked = 0;
    if (hold_first_ps[n] < 0) begin
      scoreboard.error($sformatf("node %0d: HOLDOVER never read high after the stop", n));
      return;
    end
    phi = real'(hold_addend[n]) / 4294967296.0 - period_ns * (1.0 + real'(ppb) * 1.0e-9);
    foreach (error[n].at_ps[k]) begin
      if (error[n].at_ps[k] <= update_ps) update_error = error[n].error_ns[k];
      if (error[n].at_ps[k] >= hold_first_ps[n] && start_at < 0) begin
        start_at = error[n].at_ps[k];
        start_error = error[n].error_ns[k];
      end
    end
    foreach (error[n].at_ps[k]) begin
      longint at = error[n].at_ps[k];
      real e = error[n].error_ns[k];
      real t_cycles = real'(at - update_ps) / CORE_PERIOD_PS;
      real bound = (update_error < 0 ? -update_error : update_error) + measure_ns +
          t_cycles * ((phi < 0 ? -phi : phi) + 1.0 / 4294967296.0);
      if (at < stop_ps || at > hold_last_ps[n]) continue;
      if ((e < 0 ? -e : e) > worst) worst = e < 0 ? -e : e;
      if (bound - (e < 0 ? -e : e) < bound_margin) bound_margin = bound - (e < 0 ? -e : e);
      if ((e < 0 ? -e : e) > bound)
        scoreboard.error($sformatf("node %0d: time error %.3f ns %.3f ms after the stop, holdover bound %.3f ns",
                                   n, e, real'(at - stop_ps) / 1.0e9, bound));
      if (at >= start_at) begin
        real line = start_error + real'(at - start_at) / CORE_PERIOD_PS * phi;
        real off = e - line;
        if (off < 0) off = -off;
        if (off > line_worst) line_worst = off;
        checked++;
      end
    end
    $display("CLOCK lan holdover node %0d: %.3f ms held at addend %h, phi %.4f ns/ms, max error %.3f ns, off the addend's line by at most %.3f ns over %0d samples, least margin to the bound %.3f ns",
             n, real'(hold_last_ps[n] - hold_first_ps[n]) / 1.0e9, hold_addend[n],
             phi / period_ns * 1.0e6, worst, line_worst, checked, bound_margin);
    if (checked < 100)
      scoreboard.error($sformatf("node %0d: only %0d holdover samples checked", n, checked));
    if (line_worst > HOLD_LINE_NS)
      scoreboard.error($sformatf("node %0d: holdover time error leaves the line of its addend by %.3f ns, limit %.1f ns",
                                 n, line_worst, HOLD_LINE_NS));
  endtask

  task automatic run_failover();
    tb_gm gm[LANS];
    longint last_lock_ps;
    longint from_ps;
    longint stop_ps;
    longint limit_ps;
    longint change_ps[NODES];
    longint to_ps;
    longint relock_ps;
    bit [31:0] value;
    bit [31:0] status;
    bit [63:0] parent;
    int left;

    gm[0] = new_gm("gm_a", 64'h0200_00FF_FE00_0A01, 100);
    gm[1] = new_gm("gm_b", 64'h0200_00FF_FE00_0B01, 110);
    start_clocks({20'h0, 4'(FAILOVER_TIMEOUT), 8'h13}, gm[0].clock);
    gm[0].clock.ppb = 5_000;
    gm[0].clock.base = second_at(1_700_000_000, start_ps + FAILOVER_PPS_PS, gm[0].clock.ppb);
    gm[1].clock.ppb = 4_900;
    gm[1].clock.base = tod_add(second_at(1_700_000_000, start_ps + FAILOVER_PPS_PS,
                                         gm[1].clock.ppb), 10 * SUB_PER_NS);
    add_lan(gm[0], PORT_A, 700, 100, FAILOVER_NOISE_PS);
    add_lan(gm[1], PORT_B, 650, 100, FAILOVER_NOISE_PS);
    gm[0].start();
    gm[1].start();
    fork
      background(0, 10, 50_000);
      background(1, 10, 50_000);
    join_none

    // LOCKED TO LAN A
    lock(start_ps, 600, last_lock_ps);
    from_ps = last_lock_ps + longint'(SETTLE_SYNCS) * SYNC_NS * 1000;
    if ($time < from_ps + 64'd100_000_000) #(from_ps + 64'd100_000_000 - $time);
    for (int n = 0; n < NODES; n++) begin
      tb_slots::axil[n].read(ADDR_GM_ID_HI, value);
      parent[63:32] = value;
      tb_slots::axil[n].read(ADDR_GM_ID_LO, value);
      parent[31:0] = value;
      if (parent != gm[0].dataset.identity)
        scoreboard.error($sformatf("node %0d follows %h, not LAN A's grandmaster", n, parent));
    end

    // LAN A'S GRANDMASTER STOPS
    gm[0].running = 0;
    stop_ps = $time;
    limit_ps = stop_ps + FAILOVER_TIMEOUT * ANNOUNCE_INTERVAL_PS + 2 * TICK_PS + 1_000_000;
    foreach (change_ps[n]) change_ps[n] = -1;
    left = NODES;
    foreach (hold_first_ps[n]) begin
      hold_first_ps[n] = -1;
      hold_last_ps[n] = -1;
      hold_moved[n] = 0;
    end
    while ($time < limit_ps && left != 0) begin
      for (int n = 0; n < NODES; n++) begin
        if (change_ps[n] >= 0) continue;
        tb_slots::axil[n].read(ADDR_GM_ID_LO, value);
        clock_status(tb_slots::axil[n], status);
        if (status[18]) begin
          bit [35:0] now_addend;
          tb_slots::axil[n].read(ADDR_ADDEND_FRAC_NOW, value);
          now_addend[31:0] = value;
          tb_slots::axil[n].read(ADDR_ADDEND_INT_NOW, value);
          now_addend[35:32] = value[3:0];
          if (hold_first_ps[n] < 0) begin
            hold_first_ps[n] = $time;
            hold_addend[n] = now_addend;
          end else if (now_addend != hold_addend[n] && !hold_moved[n]) begin
            hold_moved[n] = 1;
            scoreboard.error($sformatf("node %0d: addend %h in holdover, %h at its entry", n,
                                       now_addend, hold_addend[n]));
          end
          hold_last_ps[n] = $time;
        end
        if (value == gm[1].dataset.identity[31:0] && port_state(status, PORT_B) == STATE_SLAVE) begin
          change_ps[n] = $time;
          error[n].clock = gm[1].clock;
          left--;
        end
      end
      #(20_000_000);
    end
    for (int n = 0; n < NODES; n++) begin
      if (change_ps[n] < 0) begin
        scoreboard.error($sformatf("node %0d: no failover to LAN B within %.3f ms", n,
                                   real'(limit_ps - stop_ps) / 1.0e9));
        continue;
      end
      $display("CLOCK lan failover node %0d: LAN B's grandmaster followed %.3f ms after the stop, Announce receipt timeout %.3f ms",
               n, real'(change_ps[n] - stop_ps) / 1.0e9,
               real'(FAILOVER_TIMEOUT * ANNOUNCE_INTERVAL_PS) / 1.0e9);
    end

    for (int n = 0; n < NODES; n++) check_holdover(n, stop_ps, gm[0].clock.ppb);

    // FOLLOWING LAN B
    // LOCK is cleared in holdover, so the bound applies again from 32 Syncs after the new LOCK.
    // The holdover itself was checked against its own bound above.
    lock($time, 1000, relock_ps);
    to_ps = start_ps + FAILOVER_PPS_PS + 64'd50_000_000;
    if ($time + 64'd300_000_000 > to_ps) to_ps = $time + 64'd300_000_000;
    #(to_ps - $time);
    for (int n = 0; n < NODES; n++) begin
      real errors[$];
      real pps[$];
      real pulses[$];
      tb_error_stats_t held;
      clock_status(tb_slots::axil[n], status);
      if (!status[17]) scoreboard.error($sformatf("node %0d: no LOCK to LAN B's grandmaster", n));
      void'(error[n].check("lan failover, LAN A", from_ps, stop_ps,
                           TIME_ERROR_NS + FAILOVER_NOISE_PS / 1000.0, 0, scoreboard));
      error[n].window(stop_ps, relock_ps, errors, pps, pulses);
      held = error_stats(errors);
      $display("CLOCK lan failover node %0d: from the stop to the new LOCK (%.3f ms) time error max %.3f ns, mean %.3f ns",
               n, real'(relock_ps - stop_ps) / 1.0e9, held.worst, held.mean);
      void'(error[n].check("lan failover, LAN B",
                           relock_ps + longint'(SETTLE_SYNCS) * SYNC_NS * 1000, to_ps,
                           TIME_ERROR_NS + FAILOVER_NOISE_PS / 1000.0, 1, scoreboard));
    end
    gm[1].running = 0;
  endtask

  // ---------------------------------------------------------------------------
  // TWO PATHS AGAINST ONE
  // ---------------------------------------------------------------------------
  // One grandmaster on both LANs, with an uncorrected error drawn per path and Sync. The same
  // variation runs twice: once with both paths, then with LAN B's paths stopped. The combined
  // offset must give the smaller spread of the time error.
  //
  // At 8 us per Sync even the largest SERVO_KP removes under 5 % of an offset per Sync, so the
  // time error wanders with a correlation time of about 20 Syncs. Each phase therefore runs for
  // 500 Syncs, and the decision is taken on the variance pooled over both nodes. Each node's
  // figures are printed too.
  localparam int JITTER_NOISE_PS = 20_000;
  localparam int JITTER_SYNCS = 500;  // per phase, +SYNCS overrides
  localparam int JITTER_SETTLE_SYNCS = 64;
  localparam longint JITTER_PPS_PS = 64'd1_200_000_000;

  task automatic run_jitter();
    tb_gm gm;
    longint last_lock_ps;
    longint phase_ps[2];
    tb_error_stats_t s[2][NODES];
    bit [31:0] updates[2][NODES];  // servo updates (SAMPLE) in each phase
    real pooled[2];
    string label[2] = '{"two paths", "one path"};
    int syncs;

    if (!$value$plusargs("SYNCS=%d", syncs)) syncs = JITTER_SYNCS;
    if (syncs <= JITTER_SETTLE_SYNCS)
      scoreboard.error($sformatf(
          "+SYNCS=%0d leaves no Sync after the %0d of settling", syncs, JITTER_SETTLE_SYNCS));
    gm = new_gm("gm_ab", 64'h0200_00FF_FE00_0AB1, 100);
    servo = new();
    servo.kp = 32'hFFFF_0000;
    start_clocks(32'h0000_0313, gm.clock);
    gm.clock.ppb = -4_000;
    gm.clock.base = second_at(1_700_000_000, start_ps + JITTER_PPS_PS, gm.clock.ppb);
    add_lan(gm, PORT_A, 600, 200, JITTER_NOISE_PS);
    add_lan(gm, PORT_B, 800, 200, JITTER_NOISE_PS);
    gm.start();
    fork
      background(0, 10, 40_000);
      background(1, 10, 40_000);
    join_none
    lock(start_ps, 600, last_lock_ps);

    for (int phase = 0; phase < 2; phase++) begin
      #(longint'(SYNC_NS) * 1000 - ($time - start_ps) % (longint'(SYNC_NS) * 1000) + 64'd100_000);
      phase_ps[phase] = $time;
      for (int n = 0; n < NODES; n++)
        tb_slots::axil[n].read(ADDR_PTP_COUNTER + 4 * COUNT_SERVO_SAMPLE, updates[phase][n]);
      foreach (gm.paths[k]) begin
        gm.paths[k].replay(seed * 16 + k, gm.sync_seq);
        if (phase == 1 && gm.paths[k].port == PORT_B) gm.paths[k].up = 0;
      end
      #(longint'(syncs) * SYNC_NS * 1000);
      for (int n = 0; n < NODES; n++) begin
        bit [31:0] value;
        tb_slots::axil[n].read(ADDR_PTP_COUNTER + 4 * COUNT_SERVO_SAMPLE, value);
        updates[phase][n] = value - updates[phase][n];
      end
      pooled[phase] = 0.0;
      for (int n = 0; n < NODES; n++) begin
        s[phase][n] = error[n].check($sformatf("lan jitter, %s", label[phase]),
                                     phase_ps[phase] + longint'(JITTER_SETTLE_SYNCS) * SYNC_NS * 1000,
                                     $time, TIME_ERROR_NS + JITTER_NOISE_PS / 1000.0, 0,
                                     scoreboard);
        pooled[phase] += s[phase][n].deviation * s[phase][n].deviation / NODES;
      end
      pooled[phase] = $sqrt(pooled[phase]);
    end
    gm.running = 0;

    for (int n = 0; n < NODES; n++)
      $display("CLOCK jitter node %0d: two paths std %.3f ns p-p %.3f ns, one path std %.3f ns p-p %.3f ns, ratio %.3f, servo updates %0d and %0d",
               n, s[0][n].deviation, s[0][n].spread, s[1][n].deviation, s[1][n].spread,
               s[1][n].deviation == 0.0 ? 0.0 : s[0][n].deviation / s[1][n].deviation,
               updates[0][n], updates[1][n]);
    $display("CLOCK jitter pooled: two paths std %.3f ns, one path std %.3f ns, ratio %.3f, uncorrected error per path +-%0d ns, %0d Syncs per phase, %0d nodes",
             pooled[0], pooled[1], pooled[1] == 0.0 ? 0.0 : pooled[0] / pooled[1],
             JITTER_NOISE_PS / 1000, syncs - JITTER_SETTLE_SYNCS, NODES);
    if (pooled[0] >= pooled[1])
      scoreboard.error($sformatf(
                       "two paths give no smaller time error spread (%.3f ns) than one (%.3f ns)",
                       pooled[0], pooled[1]));
  endtask

  // ---------------------------------------------------------------------------
  // TEST
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "lan_clock_jitter";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    tb_rand::seed(seed);
    port_rst_n = 0;
    rst_n = 0;
    bnt_model_init(0);
    repeat (20) @(posedge clk);
    #100;
    port_rst_n = 1;
    rst_n = 1;
    repeat (10) @(posedge clk);
    for (int n = 0; n < NODES; n++) begin
      automatic int node = n;
      fork
        configure_node(tb_slots::axil[node], scoreboard, node, NODE_MAC + node, MODE_DANP, 0,
                       32'h2, 0, 0, 0, 0);
      join_none
    end
    wait fork;
    $display("%t PRP pair on two LANs configured, test %s seed %0d", $time, test_name, seed);

    case (test_name)
      "lan_clock_failover": run_failover();
      "lan_clock_jitter": run_jitter();
      default: scoreboard.error($sformatf("unknown test %s", test_name));
    endcase

    foreach (lan[l]) lan[l].close();
    for (int n = 0; n < NODES; n++) begin
      tb_slots::source[n].pcap.close();
      tb_slots::sink[n].pcap.close();
    end
    if (scoreboard.errors != 0) $error("TEST %s FAILED with %0d errors", test_name, scoreboard.errors);
    else $display("TEST %s PASSED", test_name);
    $finish;
  end

  initial begin
    longint limit_us;
    if (!$value$plusargs("TIMEOUT_US=%d", limit_us)) limit_us = 12000;
    #(limit_us * 1_000_000);
    $error("watchdog: LAN test still running after %0d us", limit_us);
    $finish;
  end
endmodule
