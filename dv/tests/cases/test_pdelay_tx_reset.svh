// Pdelay_Req messages into B, each followed by a transmit reset of B at a swept delay, so the
// response owed on B may be dropped or cut. Exchanges without a reset must then all be answered.
class test_pdelay_tx_reset extends test_ptp_base;
  task run();
    tb_ptp_peer peer_b;
    bit [31:0] sent_before;
    bit [31:0] sent;
    bit [31:0] dropped_before;
    bit [31:0] dropped;
    int seen_before;
    int cut_before;
    setup(SPEED_1000, 3'b010);
    peer_b = new(env, residence, PORT_B);
    // Checked per reset below
    bnt_model_dont_care(port_counter(PORT_B, CNT_TX_TAIL_DROP));
    bnt_model_dont_care(port_counter(PORT_B, CNT_TX_FRAMES));
    env.phy[PORT_B].cut_allowed = 1;
    for (int n = 0; n < 12; n++) begin
      env.reg_read(port_counter(PORT_B, CNT_TX_FRAMES), sent_before);
      env.reg_read(port_counter(PORT_B, CNT_TX_TAIL_DROP), dropped_before);
      seen_before = env.phy[PORT_B].out_log.size();
      cut_before = env.phy[PORT_B].cut_frames;
      peer_b.request();
      env.phy[PORT_B].wait_idle();
      env.delay_ns(40 * n);
      bnt_model_tx_reset(PORT_B, 1);
      env.pulse_reset(4, 40);
      bnt_model_tx_reset(PORT_B, 0);
      env.delay_ns(20000);
      env.reg_read(port_counter(PORT_B, CNT_TX_FRAMES), sent);
      env.reg_read(port_counter(PORT_B, CNT_TX_TAIL_DROP), dropped);
      $display("%t reset %0d ns after the request: TX_FRAMES +%0d, TX_TAIL_DROP +%0d, %0d frames whole and %0d cut on B",
               $time, 40 * n, sent - sent_before, dropped - dropped_before,
               env.phy[PORT_B].out_log.size() - seen_before, env.phy[PORT_B].cut_frames - cut_before);
      // A copy cut on the wire counts TX_TAIL_DROP, not TX_FRAMES
      if (sent - sent_before != env.phy[PORT_B].out_log.size() - seen_before)
        env.scoreboard.error($sformatf("reset %0d ns after the request: TX_FRAMES of B rose by %0d, %0d frames left whole",
                                       40 * n, sent - sent_before,
                                       env.phy[PORT_B].out_log.size() - seen_before));
    end
    env.phy[PORT_B].cut_allowed = 0;
    $display("%t %0d responses cut on the wire", $time, env.phy[PORT_B].cut_frames);

    for (int n = 0; n < 4; n++) begin
      peer_b.request();
      env.delay_ns(20000);
    end
    close(0);
  endtask
endclass
