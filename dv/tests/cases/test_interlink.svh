class test_interlink extends tb_test;
  task run();
    tb_frame held;
    tb_frame stray;
    tb_frame frame;
    bit [31:0] status;
    longint release_ps;
    longint hold_cycles;
    env.reset_all();
    release_ps = env.core_release_ps;

    // REBOOT HOLD: a stray frame without SOF and a proper one wait from the first cycle
    stray = plain_frame(LOCAL_SA, BROADCAST, 120);
    stray.err = ERR_NO_SOF;
    held = plain_frame(LOCAL_SA, BROADCAST, 100);
    env.send_c(stray);
    env.send_c(held);
    env.reg_write(REG_PORT_CTRL, 32'h7);
    env.reg_read(REG_PORT_STATUS, status);
    if (!status[4]) env.scoreboard.error("REBOOT_HOLD clear right after core reset");
    env.configure(MODE_DANH);
    env.wait_reboot();
    env.source.wait_idle();
    hold_cycles = longint'((stray.first_fire_ps - release_ps) / CORE_PERIOD_PS);
    $display(
        "REBOOT HOLD: first interlink beat taken %0d core cycles after reset (REBOOT_CYCLES %0d)",
        hold_cycles, env.reboot_cycles);
    env.drain(50);
    env.check_counters(0);

    // SOF INSIDE AN OPEN FRAME, ABORT, BAD TKEEP
    frame = plain_frame(LOCAL_SA, BROADCAST, 200);
    frame.err = ERR_NO_LAST;
    frame.err_at = 40;
    env.send_c(frame);
    env.send_c(plain_frame(LOCAL_SA, BROADCAST, 90));
    frame = plain_frame(LOCAL_SA, BROADCAST, 150);
    frame.err = ERR_ABORT;
    env.send_c(frame);
    env.send_c(plain_frame(LOCAL_SA, OTHER_DA, 64));
    frame = plain_frame(LOCAL_SA, BROADCAST, 150);
    frame.err = ERR_TKEEP;
    frame.err_at = 20;
    env.send_c(frame);
    env.send_c(plain_frame(LOCAL_SA, BROADCAST, 61));
    env.drain(50);
    env.check_counters(0);

    // C_EN LOW: beats are taken and dropped uncounted, nothing is delivered
    env.reg_write(REG_PORT_CTRL, 32'h0000_0003);
    env.delay_ns(200);
    env.source.idle_percent = 30;
    for (int n = 0; n < 4; n++) env.send_c(plain_frame(LOCAL_SA, BROADCAST, 60 + 40 * n));
    env.send_ring(PORT_A, ring_frame(REMOTE_SA, 16'd5, BROADCAST, 100));
    env.drain(50);
    env.check_counters(0);
    env.reg_write(REG_PORT_CTRL, 32'h0000_0007);
    env.delay_ns(200);
    for (int n = 0; n < 4; n++) env.send_c(plain_frame(LOCAL_SA, BROADCAST, 70 + 40 * n));
    env.send_ring(PORT_B, ring_frame(REMOTE_SA, 16'd6, BROADCAST, 100));
    env.drain(50);
    env.check_counters(0);

    if (hold_cycles < env.reboot_cycles)
      env.scoreboard.error($sformatf(
                           "interlink taken after %0d cycles, before REBOOT_CYCLES", hold_cycles));
    if (hold_cycles > env.reboot_cycles + 200)
      env.scoreboard.error(
          $sformatf("interlink taken %0d cycles after reset, long after the hold", hold_cycles));
  endtask
endclass
