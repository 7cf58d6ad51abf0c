class test_mode_change extends tb_test;
  int seq = 0;

  // Ring traffic that runs across a mode write: each frame may go either way or be dropped
  task unsure_traffic(int count, bit prp);
    tb_frame frame;
    for (int n = 0; n < count; n++) begin
      if (prp)
        frame = prp_frame(
            REMOTE_SA + n % 3, 16'(seq++), n % 2 ? 4'hB : 4'hA, BROADCAST, tb_rand::range(60, 300)
        );
      else frame = ring_frame(REMOTE_SA + n % 3, 16'(seq++), BROADCAST, tb_rand::range(60, 300));
      frame.flags = FL_MODE_UNSURE | FL_CUT_UNKNOWN;
      env.send_ring(n % 2, frame);
    end
  endtask

  task strict_traffic(bit prp);
    tb_frame frame;
    for (int n = 0; n < 10; n++) begin
      if (prp)
        frame = prp_frame(
            REMOTE_SA + 4, 16'(seq++), n % 2 ? 4'hB : 4'hA, BROADCAST, tb_rand::range(60, 300)
        );
      else frame = ring_frame(REMOTE_SA + 4, 16'(seq++), BROADCAST, tb_rand::range(60, 300));
      frame.gap = 150;
      env.send_ring(n % 2, frame);
      env.phy[n%2].wait_idle();
      if (n % 3 == 0) begin
        env.send_c(plain_frame(LOCAL_SA, BROADCAST, tb_rand::range(60, 300)));
        env.source.wait_idle();
      end
    end
  endtask

  task run();
    env.reset_all();
    env.configure(MODE_DANH);
    env.wait_reboot();
    strict_traffic(0);
    env.drain(50);

    // DANH TO DANP under ring traffic
    unsure_traffic(30, 0);
    env.delay_ns(4000);
    env.set_mode(MODE_DANP);
    env.wait_sent();
    env.drain(50);
    strict_traffic(1);
    env.drain(50);

    // DANP TO DANH
    unsure_traffic(30, 1);
    env.delay_ns(4000);
    env.set_mode(MODE_DANH);
    env.wait_sent();
    env.drain(50);
    strict_traffic(0);
    env.drain(50);

    // DANH TO HSR-PRP, NetId 3 on LAN B
    unsure_traffic(20, 0);
    env.delay_ns(3000);
    env.set_mode(MODE_HSR_PRP, 3, 1);
    env.wait_sent();
    env.drain(50);
    strict_traffic(0);
    env.drain(50);
    env.check_counters(0);
  endtask
endclass
