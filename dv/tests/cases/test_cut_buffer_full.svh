class test_cut_buffer_full extends tb_test;
  localparam int FILL_LEN = 1900;  // 15 cells with its FCS
  localparam int FILL_FRAMES = 30;
  int seq = 300;

  // Frames from B to this node only, which wait in the buffer for the held interlink. Returns
  // how many one-cell frames were admitted before the first admission drop, or stops after
  // small_frames of them when that is not negative.
  task fill(int small_frames, output int admitted);
    tb_frame frame;
    bit [31:0] drops;
    bit [31:0] drops_before;
    admitted = 0;
    env.reg_read(port_counter(PORT_B, CNT_RX_ADM_DROP), drops_before);
    for (int n = 0; n < FILL_FRAMES; n++) begin
      frame = ring_frame(REMOTE_SA + 3, 16'(seq++), env.own_mac, FILL_LEN);
      frame.flags = FL_LOSSY;
      frame.gap = 20;
      env.send_ring(PORT_B, frame);
    end
    env.phy[PORT_B].wait_idle();
    forever begin
      if (small_frames >= 0 && admitted == small_frames) break;
      frame = ring_frame(REMOTE_SA + 3, 16'(seq++), env.own_mac, 60);
      frame.flags = FL_LOSSY;
      frame.gap = 40;
      env.send_ring(PORT_B, frame);
      env.phy[PORT_B].wait_idle();
      env.delay_ns(500);
      env.reg_read(port_counter(PORT_B, CNT_RX_ADM_DROP), drops);
      if (drops != drops_before) break;
      admitted++;
      if (admitted > 600) begin
        env.scoreboard.error("the buffer never refused a frame");
        break;
      end
    end
  endtask

  task release_sink();
    env.sink.hold = 0;
    env.drain(400, 10);
    env.sink.hold = 1;
  endtask

  task run();
    tb_frame frame;
    int admitted;
    int again;
    bit [31:0] drops;
    int out_start;
    longint end_ps;
    env.reset_all();
    env.configure(MODE_DANH);
    env.wait_reboot();
    env.reg_write(REG_QUEUE_FRAME_LIMIT, 1023);
    env.reg_write(REG_PORT_CELL_LIMIT, 1023);
    // The probe frame dropped at admission stands in the model as a lossy copy to C
    bnt_model_dont_care(port_counter(PORT_B, CNT_RX_ADM_DROP));
    bnt_model_dont_care(port_counter(PORT_C, CNT_TX_TAIL_DROP));

    // Count the one-cell frames that fit behind the large ones: the buffer then has 15 free
    // cells, one short of an admission.
    env.sink.hold = 1;
    fill(-1, admitted);
    $display("%t %0d one-cell frames admitted behind %0d of %0d bytes", $time, admitted,
             FILL_FRAMES, FILL_LEN);
    release_sink();

    // The same fill less one frame leaves exactly 16 free cells, so the frame from A is admitted
    // and its reservation takes the last free cells before its cut-through decision.
    env.sink.hold = 1;
    fill(admitted - 1, again);
    env.delay_ns(2000);
    frame = ring_frame(REMOTE_SA + 4, 16'(seq++), OTHER_DA, 1000);
    out_start = env.phy[PORT_B].out_log.size();
    env.send_ring(PORT_A, frame);
    env.phy[PORT_A].wait_idle();
    end_ps = $time;
    env.delay_ns(20000);
    if (env.phy[PORT_B].out_log.size() == out_start)
      env.scoreboard.error("the frame from A did not leave B");
    else
      $display("%t frame from A left B %s", $time,
               env.phy[PORT_B].sfd_out_log[out_start] < end_ps ? "cut through" : "store-and-forward");
    env.reg_read(port_counter(PORT_A, CNT_RX_ADM_DROP), drops);
    if (drops != 0) env.scoreboard.error("the frame from A was not admitted, so the case was missed");
    release_sink();
    env.sink.hold = 0;

    // The check flushes the duplicate table, so the frame from A counts its one copy there
    env.check_counters(0);
  endtask
endclass
