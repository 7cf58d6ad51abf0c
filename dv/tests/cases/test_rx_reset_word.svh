// Receive resets swept from the SFD of a frame to past the arrival of its first word in the core.
class test_rx_reset_word extends tb_test;
  // The first word reaches the core near offset 13 at 1 Gb/s and near offset 25 at 100 Mb/s
  localparam int LAST_OFFSET_1000 = 23;
  localparam int LAST_OFFSET_100 = 35;

  int seq = 0;

  task neighbours(int port, int step);
    tb_frame frame;
    frame = ring_frame(REMOTE_SA + 16'h200 + step, 16'(seq++), BROADCAST, 120);
    frame.gap = 40;
    env.send_ring(port, frame);
    frame = ring_frame(REMOTE_SA + 16'h300 + step, 16'(seq++), BROADCAST, 90);
    frame.gap = 40;
    env.send_ring(1 - port, frame);
  endtask

  // The reset is sampled low at receive edge offset + 2 after the edge that samples the SFD. The
  // SFD event enters its synchronizer at edge 2, so a reset at offset 0 stops the event and the
  // frame counts nowhere, and every later one counts RX_TRUNC.
  task cut(int port, int offset);
    tb_frame frame;
    bit [31:0] trunc_before;
    bit [31:0] trunc_after;
    bit [31:0] mismatch_before;
    bit [31:0] mismatch_after;
    int unsigned model_before;
    int unsigned model_after;
    string what = $sformatf(
        "receive reset of %s %0d receive clocks after the SFD", port_name(port), offset
    );

    env.reg_read(port_counter(port, CNT_RX_TRUNC), trunc_before);
    env.reg_read(port_counter(port, CNT_RX_TS_MISMATCH), mismatch_before);
    model_before = bnt_model_counter(port_counter(port, CNT_RX_TRUNC));
    neighbours(port, offset);
    frame = ring_frame(REMOTE_SA + 16'h400 + offset, 16'(seq++), env.own_mac, 200);
    frame.gap = 40;
    frame.to_model = 0;
    env.send_ring(port, frame);
    wait (frame.sfd_in_ps != 0);
    repeat (offset) @(posedge env.gmii[port].rx_clk);
    env.pulse_reset(port == PORT_A ? 1 : 3, 1);
    if (offset >= 1) env.scoreboard.ingress(port, frame.bytes, ST_TRUNC, $time, 0);
    env.phy[port].wait_idle();
    env.delay_ns(2000);
    neighbours(port, offset + 100);
    env.drain(100);

    env.reg_read(port_counter(port, CNT_RX_TRUNC), trunc_after);
    env.reg_read(port_counter(port, CNT_RX_TS_MISMATCH), mismatch_after);
    model_after = bnt_model_counter(port_counter(port, CNT_RX_TRUNC));
    $display("%t %s: RX_TRUNC +%0d, model +%0d, RX_TS_MISMATCH +%0d", $time, what,
             trunc_after - trunc_before, model_after - model_before,
             mismatch_after - mismatch_before);
    if (trunc_after - trunc_before != model_after - model_before)
      env.scoreboard.error($sformatf(
                           "%s: RX_TRUNC +%0d, model +%0d",
                           what,
                           trunc_after - trunc_before,
                           model_after - model_before
                           ));
    env.check_counters(1);
  endtask

  task run();
    env.reset_all();
    env.configure(MODE_DANH);
    env.wait_reboot();

    for (int port = PORT_A; port <= PORT_B; port++)
      for (int offset = 0; offset <= LAST_OFFSET_1000; offset++) cut(port, offset);

    env.set_speeds(SPEED_100, SPEED_100);
    for (int offset = 0; offset <= LAST_OFFSET_100; offset++) cut(PORT_A, offset);
    env.check_counters(0);
  endtask
endclass
