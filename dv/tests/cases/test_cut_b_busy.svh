// Cut-through from B while the commit is busy: in each round A receives a burst of short frames
// for the node itself, for all nodes and for a remote node, none of which go back out of A, and
// C sends link-local frames, which end on C and go nowhere. Their frame ends keep the commit busy
// while A's egress stays idle. A frame for a remote node enters B during the burst, its start
// swept over two A frame times. The receive clocks of A and B run 60 ppm fast and slow, so that
// the header decision also drifts against the core clock and meets the frame ends at many
// phases. A is idle at every decision, so every B copy must cut through and leave A within the
// 600 ns latency target.
class test_cut_b_busy extends tb_test;
  localparam longint LATENCY_LIMIT_PS = 600_000;
  localparam int BURST = 6;
  localparam int LINK_FRAMES = 20;
  localparam int SHORT_LEN = 60;
  localparam int SLOT_BYTES = SHORT_LEN + 24;  // wire bytes of one A frame
  localparam int ROUNDS = 2 * SLOT_BYTES;

  task run();
    tb_frame frame;
    int seen_before;
    int seq = 0;
    int checked = 0;
    longint worst = 0;
    env.reset_all();
    env.configure(MODE_DANH);
    env.wait_reboot();
    env.gmii[PORT_A].rx_ppm = 60;
    env.gmii[PORT_B].rx_ppm = -60;

    for (int round = 0; round < ROUNDS; round++) begin
      longint latency;
      env.phy[PORT_A].wait_idle();
      env.phy[PORT_B].wait_idle();
      env.source.wait_idle();
      env.delay_ns(2000);

      // Load on A and C
      for (int n = 0; n < BURST; n++) begin
        bit [47:0] da = n % 3 == 0 ? env.own_mac : (n % 3 == 1 ? BROADCAST : OTHER_DA);
        env.send_ring(PORT_A, ring_frame(REMOTE_SA + 2, 16'(seq++), da,
                                         SHORT_LEN + (round / SLOT_BYTES) * (n % 2)));
      end
      for (int n = 0; n < LINK_FRAMES; n++) begin
        tb_frame_spec spec = new_spec(CLS_LINK_LOCAL, SHORT_LEN + (n * 13 + round) % 40);
        spec.sa = LOCAL_SA + 7;
        env.send_c(make(spec));
      end

      // One frame on B, one or two A frames into the burst
      frame = ring_frame(REMOTE_SA + 1, 16'(seq++), OTHER_DA, 100 + 29 * (round % 3));
      frame.gap = SLOT_BYTES + round;
      seen_before = env.phy[PORT_A].out_log.size();
      env.send_ring(PORT_B, frame);
      env.phy[PORT_A].wait_idle();
      env.phy[PORT_B].wait_idle();
      env.delay_ns(1500);

      if (env.phy[PORT_A].out_log.size() != seen_before + 1) begin
        env.scoreboard.error($sformatf("round %0d: %0d frames left A for one from B", round,
                                       env.phy[PORT_A].out_log.size() - seen_before));
        continue;
      end
      latency = env.phy[PORT_A].sfd_out_log[seen_before] - frame.sfd_in_ps;
      checked++;
      if (latency > worst) worst = latency;
      if (latency > LATENCY_LIMIT_PS)
        env.scoreboard.error($sformatf(
                             "round %0d: B to A took %0d ps with A idle, so it did not cut through",
                             round, latency));
    end

    $display("CUT B BUSY %0d copies, worst latency %0.1f ns (limit %0.1f ns)", checked,
             worst / 1000.0, LATENCY_LIMIT_PS / 1000.0);
    if (checked != ROUNDS) env.scoreboard.error("not every copy was measured");
    env.drain(50);
    env.check_counters(0);
  endtask
endclass
