  // ---------------------------------------------------------------------------
  // CLOSED CLOCK LOOP
  // ---------------------------------------------------------------------------
  // A grandmaster model behind the interlink of node 0 feeds the ring, and another one behind
  // node 4 feeds the PRP pair. Nodes 1 to 3 follow the first through both ring directions and
  // node 5 the second through both LANs. Nodes 0 and 4 follow them through their interlinks.
  // Every node is slave only, so no node sends Sync or Announce of its own.
  localparam int CLOCK_SYNC_NS = 8_000;
  localparam int CLOCK_ANNOUNCE_NS = 32_000;
  localparam int CLOCK_SAMPLE_NS = 10_000;  // SAMPLE_PERIOD_NS of every node
  localparam int CLOCK_SETTLE_SYNCS = 32;
  localparam int CLOCK_NOISE_PS = 2_000;  // uncorrected error ahead of the interlink
  localparam int CLOCK_PDELAY_US = 16;
  localparam longint CLOCK_PPS_PS = 64'd450_000_000;  // grandmaster second boundary
  localparam bit [63:0] CLOCK_NODE_ID = 64'h0200_00FF_FEAA_0010;

  task automatic run_ring_clock();
    tb_clock_history history[2];
    tb_gm gm[2];
    tb_time_error error[NODES];
    tb_servo_config servo;
    tb_gm_path path;
    tb_axil axil[$];
    longint lock_ps[$];
    longint start_ps;
    longint from_ps;
    longint to_ps;
    longint last_lock_ps;
    int entry[NODES];
    int limit_us;
    bit [31:0] status;
    bit [31:0] delay[2];
    int polls;

    // SLAVE NODES
    servo = new();
    for (int n = 0; n < NODES; n++) begin
      automatic int node = n;
      automatic bit [31:0] ports = node == 0 || node == HSR_NODES ? 32'h4 : 32'h3;
      fork
        clock_setup(tb_slots::axil[node], CLOCK_NODE_ID + node, 32'h0000_0310 | ports,
                    CLOCK_SAMPLE_NS, servo);
      join_none
    end
    wait fork;

    // LINK DELAYS
    // A link of this top is a wire, so the receiver samples the SFD one GMII clock after the
    // sender launched it. Peer delay on every port measures that clock as the link delay.
    for (int n = 0; n < NODES; n++) begin
      tb_slots::axil[n].write(ADDR_PDELAY_INTERVAL, CLOCK_PDELAY_US);
      tb_slots::axil[n].write(ADDR_PTP_CTRL, 32'h30);
    end
    for (int n = 0; n < NODES; n++) begin
      polls = 0;
      do begin
        #(longint'(CLOCK_PDELAY_US) * 1_000_000);
        tb_slots::axil[n].read(ADDR_PDELAY_STATUS, status);
      end while (status[1:0] != 2'b11 && ++polls < 20);
      if (status[1:0] != 2'b11) scoreboard.error($sformatf("node %0d: no link delay measured", n));
    end
    #(longint'(CLOCK_PDELAY_US) * 4_000_000);
    for (int n = 0; n < NODES; n++) begin
      tb_slots::axil[n].read(ADDR_A_LINK_DELAY, delay[0]);
      tb_slots::axil[n].read(ADDR_B_LINK_DELAY, delay[1]);
      $display("CLOCK ring node %0d: link delay A %.3f ns, B %.3f ns", n,
               real'(delay[0]) / 65536.0, real'(delay[1]) / 65536.0);
    end

    // GRANDMASTERS BEHIND NODES 0 AND 4
    for (int n = 0; n < NODES; n++) entry[n] = n < HSR_NODES ? 0 : 1;
    start_ps = $time;
    for (int g = 0; g < 2; g++) begin
      int node = g == 0 ? 0 : HSR_NODES;
      history[g] = new(tb_clock_probes::find($sformatf("g_node[%0d].", node)));  // never started
      gm[g] = new($sformatf("gm_%0d", node), 64'h0200_00FF_FE00_0D01 + g, 48'h0200_0000_0D01 + g);
      gm[g].dataset.priority1 = 100;
      gm[g].dataset.clock_class = 6;
      gm[g].sync_ns = CLOCK_SYNC_NS;
      gm[g].announce_ns = CLOCK_ANNOUNCE_NS;
      gm[g].sync_log = 8'hEF;  // 2^-17 s
      gm[g].trace = 0;
      gm[g].clock.ppb = g == 0 ? 3_000 : -2_000;
      gm[g].clock.base = second_at(1_700_000_000 + g, start_ps + CLOCK_PPS_PS, gm[g].clock.ppb);
      path = gm[g].add_path($sformatf("c%0d", node), PORT_C, tb_slots::source[node].tx_queue,
                            history[g], 1, 0);
      path.delay_ns = 400;
      path.jitter_ns = 100;
      path.noise_ps = CLOCK_NOISE_PS;
    end
    for (int n = 0; n < NODES; n++) begin
      error[n] = new($sformatf("node %0d", n), tb_clock_probes::find($sformatf("g_node[%0d].", n)),
                     gm[entry[n]].clock, CLOCK_SAMPLE_NS);
      error[n].start();
    end
    gm[0].start();
    gm[1].start();
    for (int n = 1; n < NODES; n++) begin
      automatic int node = n;
      if (node == HSR_NODES) continue;
      fork
        inject(node, 12, 40_000, 60, 400);
      join_none
    end

    // LOCK
    if (!$value$plusargs("LOCK_US=%d", limit_us)) limit_us = 600;
    for (int n = 0; n < NODES; n++) axil.push_back(tb_slots::axil[n]);
    wait_lock(axil, start_ps + longint'(limit_us) * 1_000_000, longint'(CLOCK_SYNC_NS) * 1000,
              lock_ps);
    last_lock_ps = 0;
    for (int n = 0; n < NODES; n++) begin
      tb_slots::axil[n].read(ADDR_PTP_STATUS, status);
      $display("CLOCK ring node %0d: A %s, B %s, C %s, LOCK after %.1f us", n,
               state_name(port_state(status, PORT_A)), state_name(port_state(status, PORT_B)),
               state_name(port_state(status, PORT_C)),
               lock_ps[n] < 0 ? -1.0 : real'(lock_ps[n] - start_ps) / 1.0e6);
      if (lock_ps[n] < 0) scoreboard.error($sformatf("node %0d: no LOCK within %0d us", n, limit_us));
      else if (lock_ps[n] > last_lock_ps) last_lock_ps = lock_ps[n];
    end

    // TIME ERROR AFTER LOCK
    from_ps = last_lock_ps + longint'(CLOCK_SETTLE_SYNCS) * CLOCK_SYNC_NS * 1000;
    to_ps = from_ps + 64'd150_000_000;
    if (to_ps < start_ps + CLOCK_PPS_PS + 64'd20_000_000) to_ps = start_ps + CLOCK_PPS_PS + 64'd20_000_000;
    if ($time < to_ps) #(to_ps - $time);
    for (int n = 0; n < NODES; n++)
      void'(error[n].check("ring", from_ps, to_ps, TIME_ERROR_NS + CLOCK_NOISE_PS / 1000.0,
                           from_ps <= start_ps + CLOCK_PPS_PS, scoreboard));
    gm[0].running = 0;
    gm[1].running = 0;
    for (int n = 0; n < NODES; n++) tb_slots::source[n].wait_idle();
  endtask
