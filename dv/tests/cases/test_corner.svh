class test_corner extends tb_test;
  task send_wait(int port, tb_frame frame, int gap = 150);
    frame.gap = gap;
    env.send_ring(port, frame);
    env.phy[port].wait_idle();
  endtask

  task run();
    tb_frame frame;
    env.reset_all();
    env.configure(MODE_DANH);
    env.wait_reboot();

    // LINK CUT IN MID-FORWARD: the copy on B leaves bad
    send_wait(PORT_A, ring_frame(REMOTE_SA, 16'd10, BROADCAST, 400));
    frame = ring_frame(REMOTE_SA, 16'd11, BROADCAST, 1500);
    frame.err = ERR_LINK_CUT;
    frame.err_at = 700;
    send_wait(PORT_A, frame);
    env.delay_ns(5000);
    send_wait(PORT_A, ring_frame(REMOTE_SA, 16'd12, BROADCAST, 400));
    send_wait(PORT_B, ring_frame(REMOTE_SA, 16'd13, BROADCAST, 400));
    env.drain(100);
    env.check_counters(0);

    // STOPPED RECEIVE CLOCK IN MID-FORWARD
    env.reg_write(REG_CTRL, 1);
    frame = ring_frame(REMOTE_SA, 16'd20, BROADCAST, 1500);
    frame.err = ERR_CLOCK_STOP;
    frame.err_at = 600;
    frame.stop_ps = 10_000_000;
    for (int k = 0; k < 16; k++) bnt_model_dont_care(port_counter(PORT_A, k));
    bnt_model_dont_care(port_counter(PORT_B, CNT_TX_UNDERRUN));
    send_wait(PORT_A, frame);
    env.delay_ns(5000);
    send_wait(PORT_A, ring_frame(REMOTE_SA, 16'd21, BROADCAST, 300));
    env.drain(100);
    env.check_counters(0);

    // SEQUENCE WRAP AGAINST AGED ENTRIES: a window of 40 ticks of 100 cycles, about 10.4 us
    env.reg_write(REG_CTRL, 1);
    env.reg_write(REG_DUP_TICK, 100);
    env.reg_write(REG_DUP_FORGET, 40);
    for (int seq = 65533; seq <= 65538; seq++) begin
      send_wait(PORT_A, ring_frame(REMOTE_SA + 1, 16'(seq), BROADCAST, 80));
      env.delay_ns(300);
    end
    env.delay_ns(40000);
    for (int seq = 65534; seq <= 65537; seq++) begin
      // Aged out: forwarded and delivered again, then twins inside the window are discarded
      frame = ring_frame(REMOTE_SA + 1, 16'(seq), BROADCAST, 80);
      send_wait(PORT_A, frame);
      env.delay_ns(500);
      send_wait(PORT_B, copy_frame(frame));
      env.delay_ns(500);
      send_wait(PORT_A, copy_frame(frame));
      env.delay_ns(500);
    end
    env.drain(100);
    env.check_counters(0);
    env.reg_write(REG_DUP_TICK, 384000);
    env.reg_write(REG_DUP_FORGET, 400);

    // 100 Mb/s INTO 1 Gb/s: store-and-forward, bad frames stay behind
    env.reg_write(REG_CTRL, 1);
    env.set_speeds(SPEED_100, SPEED_1000);
    send_wait(PORT_A, ring_frame(REMOTE_SA + 2, 16'd30, BROADCAST, 300), 20);
    frame = ring_frame(REMOTE_SA + 2, 16'd31, BROADCAST, 300);
    frame.err = ERR_FCS;
    send_wait(PORT_A, frame, 20);
    send_wait(PORT_A, ring_frame(REMOTE_SA + 2, 16'd32, OTHER_DA, 1514), 20);
    for (int n = 0; n < 6; n++)
      send_wait(PORT_B, ring_frame(REMOTE_SA + 3, 16'(40 + n), BROADCAST, 60 + 200 * n), 20);
    env.drain(300);
    env.check_counters(0);
  endtask
endclass
