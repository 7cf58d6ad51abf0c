class test_resets extends tb_test;
  string names[5] = '{"core", "A rx", "A tx", "B rx", "B tx"};
  int seq = 0;

  task background(int count);
    tb_frame frame;
    for (int n = 0; n < count; n++) begin
      frame = ring_frame(REMOTE_SA + n % 3, 16'(seq++), BROADCAST, tb_rand::range(60, 900));
      frame.flags = FL_UNSURE;
      env.send_ring(n % 2, frame);
      if (n % 3 == 0) begin
        frame = plain_frame(LOCAL_SA, BROADCAST, tb_rand::range(60, 500));
        frame.flags = FL_UNSURE;
        env.send_c(frame);
      end
    end
  endtask

  task strict_burst();
    tb_frame frame;
    for (int n = 0; n < 12; n++) begin
      frame = ring_frame(REMOTE_SA + 5, 16'(seq++), n % 2 ? BROADCAST : env.own_mac,
                         tb_rand::range(60, 700));
      frame.gap = 150;
      env.send_ring(n % 2, frame);
      env.phy[n%2].wait_idle();
      if (n % 4 == 0) begin
        env.send_c(plain_frame(LOCAL_SA + 1, BROADCAST, tb_rand::range(60, 400)));
        env.source.wait_idle();
      end
    end
  endtask

  // Core reset whose release meets an AXI4-Lite read and an interlink beat in the same cycle
  task core_reset_with_access();
    bit [31:0] id;
    int cycles = 0;
    tb_frame frame;
    @(posedge env.core.clk);
    #100;
    env.core.rst_n = 0;
    bnt_model_core_reset();
    $display("%t core reset asserted", $time);
    repeat (24) @(posedge env.core.clk);
    frame = plain_frame(LOCAL_SA + 2, BROADCAST, 100);
    frame.flags = FL_UNSURE;
    env.source.tx_queue.put(frame);
    #100;
    env.core.rst_n = 1;
    env.axil.vif.araddr = 16'(REG_ID);
    env.axil.vif.arvalid = 1;
    env.axil.vif.rready = 1;
    do begin
      @(negedge env.core.clk);
      cycles++;
    end while (env.axil.vif.arready !== 1'b1 && cycles < 1000);
    @(posedge env.core.clk);
    #100;
    env.axil.vif.arvalid = 0;
    while (env.axil.vif.rvalid !== 1'b1 && cycles < 1000) begin
      @(negedge env.core.clk);
      cycles++;
    end
    id = env.axil.vif.rdata;
    @(posedge env.core.clk);
    #100;
    env.axil.vif.rready = 0;
    if (id != 32'h424E_5448)
      env.scoreboard.error($sformatf("ID read in the first cycle after core reset: %h", id));

    // Copies the core held when it was reset are gone
    env.delay_ns(1000);
    bnt_model_flush_expect();
    $display("%t predictions made before the core reset dropped", $time);
  endtask

  task run();
    tb_frame frame;
    int only = -1;
    env.reset_all();
    env.configure(MODE_DANH);
    env.wait_reboot();

    void'($value$plusargs("RESET_ONLY=%d", only));
    for (int which = 0; which < 5; which++) begin
      if (only >= 0 && which != only) continue;
      $display("%t reset %s in mid-traffic", $time, names[which]);
      background(24);
      env.delay_ns(tb_rand::range(3000, 8000));
      env.phy[0].cut_allowed = 1;
      env.phy[1].cut_allowed = 1;
      env.sink.cut_allowed   = which == 0;
      case (which)
        0: core_reset_with_access();
        // Line-rate traffic goes on, so the port sees data in the first cycle after the reset
        1, 3: env.pulse_reset(which, 10);
        default: begin
          // Copies keep arriving for the port while its transmit side is in reset
          bnt_model_tx_reset((which - 2) / 2, 1);
          fork
            env.pulse_reset(which, 40);
            begin
              repeat (4) begin
                frame = plain_frame(LOCAL_SA + 3, BROADCAST, 80);
                frame.flags = FL_UNSURE;
                env.send_c(frame);
              end
            end
          join
          bnt_model_tx_reset((which - 2) / 2, 0);
        end
      endcase

      env.wait_sent();
      env.delay_ns(20000);
      env.drain(100);
      env.phy[0].cut_allowed = 0;
      env.phy[1].cut_allowed = 0;
      env.sink.cut_allowed   = 0;
      $display("%t reset %s: frames cut on the wire A %0d B %0d, on m_axis %0d", $time,
               names[which], env.phy[0].cut_frames, env.phy[1].cut_frames, env.sink.cut_frames);
      env.phy[0].cut_frames = 0;
      env.phy[1].cut_frames = 0;
      env.sink.cut_frames   = 0;
      if (which == 0) begin
        env.configure(MODE_DANH);
        env.wait_reboot();
      end

      // Recovery, checked strictly
      env.reg_write(REG_CTRL, 1);
      strict_burst();
      env.drain(100);
      env.check_counters(0);
    end
  endtask
endclass
