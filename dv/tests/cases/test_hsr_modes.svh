class test_hsr_modes extends tb_test;
  task send_wait(int port, tb_frame frame);
    frame.gap = 150;
    env.send_ring(port, frame);
    env.phy[port].wait_idle();
    env.delay_ns(1000);
  endtask

  task send_c_wait(tb_frame frame);
    env.send_c(frame);
    env.source.wait_idle();
    env.delay_ns(3000);
  endtask

  function tb_frame path_frame(bit [47:0] sa, bit [15:0] seq, bit [3:0] path, int len = 100);
    tb_frame_spec spec = new_spec(CLS_PLAIN, len);
    spec.sa   = sa;
    spec.da   = BROADCAST;
    spec.hsr  = 1;
    spec.seq  = seq;
    spec.path = path;
    return make(spec);
  endfunction

  task run();
    bit [47:0] proxied = LOCAL_SA + 16;
    env.reset_all();

    // HSR-SAN: the proxy node table learns interlink sources. PROMISC is set because the
    // address filter does not look at the proxy table.
    env.configure(MODE_HSR_SAN, SPEED_1000, SPEED_1000, 1);
    env.wait_reboot();
    send_c_wait(plain_frame(proxied, BROADCAST, 80));
    send_c_wait(plain_frame(proxied + 1, GROUP_DA, 120));
    send_wait(PORT_A, ring_frame(proxied, 16'd40, BROADCAST));
    send_wait(PORT_B, ring_frame(proxied + 1, 16'd41, GROUP_DA));
    send_wait(PORT_A, ring_frame(REMOTE_SA, 16'd42, proxied));
    send_wait(PORT_B, ring_frame(REMOTE_SA, 16'd43, BROADCAST));
    send_wait(PORT_A, ring_frame(REMOTE_SA, 16'd44, OTHER_DA));
    env.drain(100);
    env.check_counters(0);

    // HSR-PRP: NetId 2 on LAN A
    env.reg_write(REG_CTRL, 1);
    env.reg_write(REG_FILTER_CTRL, 32'h2);
    env.set_mode(MODE_HSR_PRP, 2, 0);

    // Injection keeps the trailer sequence number, and the twin's copy from the ring is not
    // forwarded again or delivered
    send_c_wait(prp_frame(REMOTE_SA + 1, 16'd100, 4'hA, BROADCAST, 120));
    send_wait(PORT_A, path_frame(REMOTE_SA + 1, 16'd100, 4'h5, 114));

    // The twin was first: the injection goes only to the port whose bit is clear
    send_wait(PORT_A, path_frame(REMOTE_SA + 2, 16'd200, 4'h5, 114));
    send_c_wait(prp_frame(REMOTE_SA + 2, 16'd200, 4'hA, BROADCAST, 120));

    // Ring frames of other networks are delivered with a trailer of own LAN
    send_wait(PORT_B, path_frame(REMOTE_SA + 3, 16'd300, 4'h0, 60));
    send_wait(PORT_A, path_frame(REMOTE_SA + 3, 16'd301, 4'h2, 200));
    send_wait(PORT_B, path_frame(REMOTE_SA + 3, 16'd301, 4'h2, 200));

    // Without a trailer the own sequence number is used
    send_c_wait(plain_frame(LOCAL_SA, BROADCAST, 90));
    env.drain(100);
    env.check_counters(0);

    // LAN B
    env.set_mode(MODE_HSR_PRP, 2, 1);
    send_c_wait(prp_frame(REMOTE_SA + 4, 16'd400, 4'hB, BROADCAST, 70));
    send_wait(PORT_A, path_frame(REMOTE_SA + 5, 16'd500, 4'h7, 80));
    env.drain(100);
    env.check_counters(0);
  endtask
endclass
