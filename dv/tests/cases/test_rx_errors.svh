class test_rx_errors extends tb_test;
  task send_error(int port, tb_frame frame, err_e err, int at = 100);
    frame.err = err;
    frame.err_at = at;
    frame.gap = 300;
    env.send_ring(port, frame);
    env.phy[port].wait_idle();
  endtask

  task send_c_error(tb_frame frame, err_e err, int at = 40);
    frame.err = err;
    frame.err_at = at;
    env.send_c(frame);
    env.source.wait_idle();
  endtask

  task run();
    tb_frame frame;
    tb_frame_spec spec;
    bit [31:0] irq;
    int seq = 0;
    env.reset_all();
    env.configure(MODE_DANH);
    env.wait_reboot();

    // RING ERRORS AT 1 Gb/s, each followed by a good frame
    for (int port = 0; port < 2; port++) begin
      send_error(port, ring_frame(REMOTE_SA, 16'(seq++), BROADCAST, 200), ERR_FCS);
      send_error(port, ring_frame(REMOTE_SA, 16'(seq++), BROADCAST, 200), ERR_RXER, 120);
      send_error(port, ring_frame(REMOTE_SA, 16'(seq++), BROADCAST, 40), ERR_NONE);
      send_error(port, ring_frame(REMOTE_SA, 16'(seq++), BROADCAST, 59), ERR_NONE);
      send_error(port, ring_frame(REMOTE_SA, 16'(seq++), BROADCAST, 2045), ERR_NONE);
      send_error(port, ring_frame(REMOTE_SA, 16'(seq++), BROADCAST, 2100), ERR_NONE);
      spec = new_spec(CLS_PLAIN, 300);
      spec.sa = REMOTE_SA;
      spec.seq = 16'(seq++);
      spec.hsr = 1;
      spec.lsdu_delta = 2;
      frame = make(spec);
      frame.mark = "lsdu";
      send_error(port, frame, ERR_NONE);
      send_error(port, ring_frame(REMOTE_SA, 16'(seq++), BROADCAST, 120), ERR_NONE);
    end
    env.drain(100);
    env.check_counters(0);

    // INTERLINK ERRORS
    send_c_error(plain_frame(LOCAL_SA, BROADCAST, 200), ERR_ABORT);
    send_c_error(plain_frame(LOCAL_SA, BROADCAST, 59), ERR_NONE);
    send_c_error(plain_frame(LOCAL_SA, BROADCAST, 60), ERR_NONE);
    send_c_error(plain_frame(LOCAL_SA, BROADCAST, 2039), ERR_NONE);
    send_c_error(plain_frame(LOCAL_SA, BROADCAST, 2038), ERR_NONE);
    send_c_error(plain_frame(LOCAL_SA, BROADCAST, 300), ERR_TKEEP, 100);
    send_c_error(plain_frame(LOCAL_SA, BROADCAST, 100), ERR_NONE);
    env.drain(100);
    env.check_counters(0);

    // MII ERRORS AT 100 Mb/s
    env.set_speeds(SPEED_100, SPEED_100);
    for (int port = 0; port < 2; port++) begin
      send_error(port, ring_frame(REMOTE_SA, 16'(seq++), BROADCAST, 100), ERR_ODD_NIBBLE);
      send_error(port, ring_frame(REMOTE_SA, 16'(seq++), BROADCAST, 100), ERR_FCS);
      send_error(port, ring_frame(REMOTE_SA, 16'(seq++), BROADCAST, 100), ERR_RXER, 50);
      send_error(port, ring_frame(REMOTE_SA, 16'(seq++), BROADCAST, 80), ERR_NONE);
    end
    env.drain(200);
    env.check_counters(0);

    env.reg_read(REG_IRQ_STATUS, irq);
    if (!irq[6]) env.scoreboard.error($sformatf("IRQ_STATUS %h lacks RX_ERROR", irq));
  endtask
endclass
