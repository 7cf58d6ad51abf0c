// A frame cut through to an idle port while the kept cells are full
class test_cut_buffer_full extends tb_test;
  localparam int FILL_LEN = 1900;  // 15 kept cells
  localparam int FILL_FRAMES = 16;
  localparam int SMALL_FRAMES = 16;  // one kept cell each
  int seq = 300;

  task run();
    tb_frame frame;
    bit [31:0] drops;
    int out_start;
    longint end_ps;
    env.reset_all();
    env.configure(MODE_DANH);
    env.wait_reboot();
    env.reg_write(REG_QUEUE_FRAME_LIMIT, 1023);
    env.reg_write(REG_PORT_CELL_LIMIT, 1023);

    // FILL: frames from B to this node only wait for the held interlink. Nothing is read or
    // freed, so the model decides which copies the kept cells refuse: 13 large frames and 13
    // small ones fill them to the 208 cells of priority 0.
    env.sink.hold = 1;
    for (int port = 0; port < 3; port++) bnt_model_stop_egress(port, 1);
    for (int n = 0; n < FILL_FRAMES + SMALL_FRAMES; n++) begin
      frame = ring_frame(REMOTE_SA + 3, 16'(seq++), env.own_mac, n < FILL_FRAMES ? FILL_LEN : 60);
      frame.gap = 20;
      env.send_ring(PORT_B, frame);
    end
    env.phy[PORT_B].wait_idle();
    env.delay_ns(2000);
    for (int port = 0; port < 3; port++) bnt_model_stop_egress(port, 0);
    if (bnt_model_undecided() != 0)
      env.scoreboard.error($sformatf(
                           "the model left %0d limit decisions undecided", bnt_model_undecided()));
    $display("%t %0d of %0d fill copies refused", $time, bnt_model_lossy_dropped(PORT_C),
             FILL_FRAMES + SMALL_FRAMES);

    // CUT-THROUGH: a frame from A to the idle B is admitted and cut through, because a
    // cut-through copy is never charged
    frame = ring_frame(REMOTE_SA + 4, 16'(seq++), OTHER_DA, 1000);
    out_start = env.phy[PORT_B].out_log.size();
    env.send_ring(PORT_A, frame);
    env.phy[PORT_A].wait_idle();
    end_ps = $time;
    env.delay_ns(20000);
    if (env.phy[PORT_B].out_log.size() == out_start)
      env.scoreboard.error("the frame from A did not leave B");
    else if (env.phy[PORT_B].sfd_out_log[out_start] >= end_ps)
      env.scoreboard.error("the frame from A left B store-and-forward, not cut through");
    env.reg_read(port_counter(PORT_A, CNT_RX_ADM_DROP), drops);
    if (drops != 0) env.scoreboard.error("the frame from A was dropped at admission");
    env.sink.hold = 0;
    env.drain(400, 10);

    // The check flushes the duplicate table, so the frame from A counts its one copy there
    env.check_counters(0);
  endtask
endclass
