class test_filter extends tb_test;
  task run();
    bit [47:0] groups[4] = '{
        48'h0100_5E00_0001,
        48'h0100_5E00_0002,
        48'h0180_C200_0003,
        48'h0300_0000_0004
    };
    int seq = 0;
    tb_frame frame;
    env.reset_all();
    env.configure(MODE_DANH, SPEED_1000, SPEED_1000, 0, 0);
    env.wait_reboot();
    env.reg_write(REG_PRIO_CTRL, 5);

    // Two valid multicast entries, one written but not valid
    env.reg_write(REG_MCAST_LO0 + 0, groups[0][31:0]);
    env.reg_write(REG_MCAST_LO0 + 4, {1'b1, 15'h0, groups[0][47:32]});
    env.reg_write(REG_MCAST_LO0 + 8, groups[1][31:0]);
    env.reg_write(REG_MCAST_LO0 + 12, {1'b0, 15'h0, groups[1][47:32]});
    env.reg_write(REG_MCAST_LO0 + 24, groups[3][31:0]);
    env.reg_write(REG_MCAST_LO0 + 28, {1'b1, 15'h0, groups[3][47:32]});

    for (int pass = 0; pass < 3; pass++) begin
      if (pass == 1) env.reg_write(REG_FILTER_CTRL, 32'h2);
      if (pass == 2) env.reg_write(REG_FILTER_CTRL, 32'h1);
      foreach (groups[g]) begin
        frame = ring_frame(REMOTE_SA, 16'(seq++), groups[g], 90, CLS_PLAIN, g % 2);
        frame.gap = 150;
        env.send_ring(g % 2, frame);
        env.phy[g%2].wait_idle();
      end
      env.send_ring(PORT_A, ring_frame(REMOTE_SA, 16'(seq++), OTHER_DA, 70));
      env.send_ring(PORT_B, ring_frame(REMOTE_SA, 16'(seq++), env.own_mac, 70));
      env.send_ring(PORT_A, plain_frame(REMOTE_SA, OTHER_DA + 1, 70));
      env.drain(50);
    end

    // Byte strobes leave the other bytes of MAC_LO unchanged
    env.reg_write(REG_MAC_LO, 32'hFFFF_FF77, 4'b0001);
    env.reg_write(REG_MAC_LO, 32'hFF66_FFFF, 4'b0100);
    env.reg_write(REG_FILTER_CTRL, 32'h0);
    env.send_ring(PORT_A, ring_frame(REMOTE_SA, 16'(seq++), env.own_mac, 70));
    env.send_ring(PORT_A, ring_frame(
                  REMOTE_SA, 16'(seq++), {env.own_mac[47:24], 8'h66, env.own_mac[15:8], 8'h77}, 70
                  ));
    env.drain(50);
    env.check_counters(0);
  endtask
endclass
