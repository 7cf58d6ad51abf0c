class test_latency extends tb_test;
  task run();
    int lengths[$];
    int classes[$] = '{CLS_PLAIN, CLS_SUPERVISION, CLS_PTP_EVENT, CLS_PTP_GENERAL};
    string names[$] = '{"plain      ", "supervision", "ptp_event  ", "ptp_general"};
    tb_frame frame;
    int count_before;
    longint latency;
    longint worst[8];
    longint best[8];
    longint total = 0;
    longint longest = 0;
    int count = 0;
    int slot;
    int seq = 0;
    for (int len = 60; len <= 75; len++) lengths.push_back(len);
    for (int len = 128; len <= 2044; len += 193) lengths.push_back(len);
    lengths.push_back(2044);
    foreach (worst[i]) begin
      worst[i] = 0;
      best[i]  = 64'd1 << 40;
    end
    env.reset_all();
    env.configure(MODE_DANH);
    env.wait_reboot();

    // One frame at a time from A, so B is idle at every decision
    foreach (classes[c])
      for (int vlan = 0; vlan < 2; vlan++)
        foreach (lengths[l]) begin
          frame = ring_frame(REMOTE_SA, 16'(seq++), OTHER_DA, lengths[l], classes[c], vlan, 3'(l));
          frame.gap = 40;
          count_before = env.phy[PORT_B].out_log.size();
          env.send_ring(PORT_A, frame);
          env.phy[PORT_A].wait_idle();
          for (
              int wait_ns = 0;
              wait_ns < 5000 && env.phy[PORT_B].out_log.size() == count_before;
              wait_ns += 8
          )
          #(8000);
          if (env.phy[PORT_B].out_log.size() != count_before + 1) begin
            env.scoreboard.error($sformatf("latency: frame of %0d bytes did not leave B", lengths[l]
                                 ));
            continue;
          end
          latency = env.phy[PORT_B].sfd_out_log[count_before] - frame.sfd_in_ps;
          slot = 2 * c + vlan;
          if (latency > worst[slot]) worst[slot] = latency;
          if (latency < best[slot]) best[slot] = latency;
          if (latency > longest) longest = latency;
          total += latency;
          count++;
          if (latency > 600_000)
            env.scoreboard.error($sformatf(
                                 "latency %0d ps for %s vlan %0d len %0d exceeds 600 ns",
                                 latency,
                                 names[c],
                                 vlan,
                                 lengths[l]
                                 ));
        end

    $display("LATENCY ring A to B at 1 Gb/s, idle egress, SFD in to SFD out");
    $display("LATENCY class        vlan  frames  min_ns   max_ns");
    foreach (classes[c])
      for (int vlan = 0; vlan < 2; vlan++)
        $display(
            "LATENCY %s %4d  %6d  %7.1f  %7.1f",
            names[c],
            vlan,
            lengths.size(),
            best[2*c+vlan] / 1000.0,
            worst[2*c+vlan] / 1000.0
        );
    if (count != 0)
      $display(
          "LATENCY all %0d frames: mean %0.1f ns, max %0.1f ns (limit 600 ns)",
          count,
          total / 1000.0 / count,
          longest / 1000.0
      );
    env.drain(50);
    env.check_counters(0);
  endtask
endclass
