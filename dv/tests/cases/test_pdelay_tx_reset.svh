// Pdelay_Req messages into B, each followed by a transmit reset of B at a swept delay, so the
// response owed on B may be dropped or cut. Exchanges without a reset must then all be answered.
class test_pdelay_tx_reset extends test_ptp_base;
  task run();
    tb_ptp_peer peer_b;
    setup(SPEED_1000, 3'b010);
    peer_b = new(env, residence, PORT_B);
    bnt_model_dont_care(port_counter(PORT_B, CNT_TX_TAIL_DROP));
    env.phy[PORT_B].cut_allowed = 1;
    for (int n = 0; n < 12; n++) begin
      peer_b.request();
      env.phy[PORT_B].wait_idle();
      env.delay_ns(40 * n);
      bnt_model_tx_reset(PORT_B, 1);
      env.pulse_reset(4, 40);
      bnt_model_tx_reset(PORT_B, 0);
      env.delay_ns(20000);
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
