class test_basic_danh extends tb_test;
  task run();
    tb_frame frame;
    int port;
    int len;
    bit [47:0] da;
    int count;
    env.reset_all();
    env.configure(MODE_DANH);
    env.wait_reboot();

    // DIRECTED
    env.send_ring(PORT_A, ring_frame(REMOTE_SA, 16'd100, BROADCAST));
    env.send_ring(PORT_B, ring_frame(REMOTE_SA + 1, 16'd200, BROADCAST));
    env.send_ring(PORT_A, ring_frame(REMOTE_SA, 16'd101, env.own_mac));
    env.send_ring(PORT_B, ring_frame(REMOTE_SA + 1, 16'd201, OTHER_DA));
    env.send_ring(PORT_A, ring_frame(REMOTE_SA + 2, 16'd7, GROUP_DA, 64));
    env.send_c(plain_frame(LOCAL_SA, BROADCAST, 60));
    env.send_c(plain_frame(LOCAL_SA, OTHER_DA, 61));
    env.send_c(plain_frame(LOCAL_SA + 1, GROUP_DA, 300));
    env.drain(100);

    // RANDOM MIX, spaced so that every egress is idle at each decision
    if (!$value$plusargs("FRAMES=%d", count)) count = 60;
    for (int n = 0; n < count; n++) begin
      port = tb_rand::range(0, 2);
      len  = tb_rand::range(60, 1500);
      case (tb_rand::range(
          0, 3
      ))
        0: da = BROADCAST;
        1: da = env.own_mac;
        2: da = OTHER_DA + tb_rand::range(0, 9);
        default: da = GROUP_DA;
      endcase
      if (port == PORT_C) begin
        frame = plain_frame(
            LOCAL_SA + tb_rand::range(
                0, 3
            ),
            da,
            len,
            CLS_PLAIN,
            tb_rand::chance(
                30
            ),
            3'(tb_rand::range(
                0, 7))
        );
        env.send_c(frame);
        env.source.wait_idle();
      end else begin
        frame = ring_frame(
            REMOTE_SA + tb_rand::range(
                0, 5
            ),
            16'(1000 + n),
            da,
            len,
            CLS_PLAIN,
            tb_rand::chance(
                30
            ),
            3'(tb_rand::range(
                0, 7))
        );
        frame.gap = 150;
        env.send_ring(port, frame);
        env.phy[port].wait_idle();
      end
      env.delay_ns(tb_rand::range(200, 3000));
    end
    env.drain(200);
    env.check_counters(0);
  endtask
endclass
