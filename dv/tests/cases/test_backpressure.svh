class test_backpressure extends tb_test;
  task run();
    tb_frame frame;
    bit [31:0] value;
    int seq = 0;
    int unsigned dropped_b;
    int unsigned dropped_c;
    bit [31:0] adm_a;
    bit [31:0] tail_b;
    bit [31:0] tail_c;
    int delivered;
    longint release_ps;
    env.reset_all();
    env.configure(MODE_DANH);
    env.wait_reboot();

    // RANDOM BACKPRESSURE, nothing may be lost
    env.sink.ready_percent = 20;
    for (int n = 0; n < 80; n++) begin
      frame = ring_frame(
          REMOTE_SA + n % 4,
          16'(
          seq++
          ),
          BROADCAST,
          tb_rand::range(
              60, 600
          ),
          CLS_PLAIN,
          n % 3 == 0,
          3'(tb_rand::range(
              0, 7))
      );
      frame.flags = FL_CUT_UNKNOWN;
      env.send_ring(n % 2, frame);
      if (n % 5 == 0) env.send_c(plain_frame(LOCAL_SA, BROADCAST, tb_rand::range(60, 300)));
    end
    env.drain(400);
    env.sink.ready_percent = 100;
    env.check_counters(0);

    // FULL QUEUE: interlink stalled, eight frames per queue
    env.reg_write(REG_CTRL, 1);
    env.reg_write(REG_QUEUE_FRAME_LIMIT, 8);
    env.sink.hold = 1;
    for (int n = 0; n < 40; n++) begin
      frame = ring_frame(REMOTE_SA, 16'(seq++), BROADCAST, 100);
      frame.flags = FL_LOSSY;
      frame.gap = 150;
      env.send_ring(PORT_A, frame);
    end
    env.wait_sent();
    env.delay_ns(5000);
    env.sink.hold = 0;
    env.drain(200);
    $display("FULL QUEUE: 40 frames offered to a stalled interlink, %0d tail drops predicted",
             bnt_model_lossy_dropped(PORT_C));
    env.check_counters(0);

    // FULL BUFFER: large frames pile up behind the stalled interlink until the kept cells refuse
    // their copies, and none is dropped at admission
    env.reg_write(REG_CTRL, 1);
    env.reg_write(REG_QUEUE_FRAME_LIMIT, 1023);
    env.reg_write(REG_PORT_CELL_LIMIT, 1023);
    bnt_model_dont_care(port_counter(PORT_B, CNT_TX_TAIL_DROP));
    bnt_model_dont_care(port_counter(PORT_C, CNT_TX_TAIL_DROP));
    bnt_model_dont_care(port_counter(PORT_B, CNT_TX_FRAMES));
    env.sink.hold = 1;
    for (int n = 0; n < 52; n++) begin
      frame = ring_frame(REMOTE_SA, 16'(seq++), BROADCAST, 1500);
      frame.flags = FL_LOSSY;
      env.send_ring(PORT_A, frame);
    end
    env.wait_sent();
    env.delay_ns(5000);
    delivered = env.sink.out_log.size();
    release_ps = $time;
    env.sink.hold = 0;
    while (env.sink.out_log.size() == delivered && $time - release_ps < 300_000_000) #(100_000);
    $display("FULL BUFFER: first delivery %0d ns after the interlink was released",
             ($time - release_ps) / 1000);
    // Then until the interlink has been quiet for 20 us
    do begin
      delivered = env.sink.out_log.size();
      env.delay_ns(20000);
    end while (env.sink.out_log.size() != delivered);
    env.drain(600, 12);
    dropped_b = bnt_model_lossy_dropped(PORT_B);
    dropped_c = bnt_model_lossy_dropped(PORT_C);
    env.reg_read(port_counter(PORT_A, CNT_RX_ADM_DROP), adm_a);
    env.reg_read(port_counter(PORT_B, CNT_TX_TAIL_DROP), tail_b);
    env.reg_read(port_counter(PORT_C, CNT_TX_TAIL_DROP), tail_c);
    $display(
        "FULL BUFFER: 52 frames, missing on B %0d, on C %0d; RX_ADM_DROP A %0d, TX_TAIL_DROP B %0d C %0d",
        dropped_b, dropped_c, adm_a, tail_b, tail_c);
    if (adm_a != 0) env.scoreboard.error("full buffer: a frame was dropped at admission");
    if (tail_c == 0) env.scoreboard.error("full buffer: the kept cells refused no copy to C");
    if (dropped_b != adm_a + tail_b)
      env.scoreboard.error(
          $sformatf(
          "full buffer: %0d frames missing on B, counters explain %0d", dropped_b, adm_a + tail_b));
    if (dropped_c != adm_a + tail_c)
      env.scoreboard.error(
          $sformatf(
          "full buffer: %0d frames missing on C, counters explain %0d", dropped_c, adm_a + tail_c));
    env.check_counters(0);
  endtask
endclass
