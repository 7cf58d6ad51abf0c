// Cut-through in both directions at once: in each round a frame enters A and another enters B,
// with the start of the B frame swept over a few byte times around the start of the A frame, so
// that the two header decisions meet in either order and in one cycle. Both egress ports are idle
// at every decision, so every copy must cut through and leave within the 600 ns latency target.
class test_cut_both_ways extends tb_test;
  localparam longint LATENCY_LIMIT_PS = 600_000;
  localparam int ROUNDS = 72;

  task run();
    tb_frame frames[2];
    int seen_before[2];
    int seq = 0;
    int checked = 0;
    longint worst = 0;
    env.reset_all();
    env.configure(MODE_DANH);
    env.wait_reboot();

    for (int round = 0; round < ROUNDS; round++) begin
      int offset_bytes = round % 24 - 12;  // start of the B frame after the A frame
      int len = 100 + 37 * (round % 5);
      env.phy[PORT_A].wait_idle();
      env.phy[PORT_B].wait_idle();
      env.delay_ns(2000);
      for (int port = PORT_A; port <= PORT_B; port++) begin
        frames[port] = ring_frame(REMOTE_SA + port, 16'(seq++), OTHER_DA, len);
        seen_before[port] = env.phy[1-port].out_log.size();
      end
      frames[PORT_A].gap = 20 + (offset_bytes < 0 ? -offset_bytes : 0);
      frames[PORT_B].gap = 20 + (offset_bytes > 0 ? offset_bytes : 0);
      env.send_ring(PORT_A, frames[PORT_A]);
      env.send_ring(PORT_B, frames[PORT_B]);
      env.phy[PORT_A].wait_idle();
      env.phy[PORT_B].wait_idle();
      env.delay_ns(1500);

      for (int port = PORT_A; port <= PORT_B; port++) begin
        int egress = 1 - port;
        longint latency;
        if (env.phy[egress].out_log.size() != seen_before[port] + 1) begin
          env.scoreboard.error($sformatf("round %0d: %0d frames left %s for one from %s", round,
                                         env.phy[egress].out_log.size() - seen_before[port],
                                         port_name(egress), port_name(port)));
          continue;
        end
        latency = env.phy[egress].sfd_out_log[seen_before[port]] - frames[port].sfd_in_ps;
        checked++;
        if (latency > worst) worst = latency;
        if (latency > LATENCY_LIMIT_PS)
          env.scoreboard.error($sformatf(
                               "round %0d: %s to %s took %0d ps with %s idle, so it did not cut through",
                               round, port_name(port), port_name(egress), latency,
                               port_name(egress)));
      end
    end

    $display("CUT BOTH WAYS %0d copies, worst latency %0.1f ns (limit %0.1f ns)", checked,
             worst / 1000.0, LATENCY_LIMIT_PS / 1000.0);
    if (checked != 2 * ROUNDS) env.scoreboard.error("not every copy was measured");
    env.drain(50);
    env.check_counters(0);
  endtask
endclass
