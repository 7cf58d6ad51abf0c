class test_danp extends tb_test;
  // Builds both LAN copies of one PRP frame
  function void twins(bit [47:0] sa, bit [15:0] seq, bit [47:0] da, int len, output tb_frame on_a,
                      output tb_frame on_b);
    tb_frame_spec spec = new_spec(CLS_PLAIN, len);
    spec.sa = sa;
    spec.da = da;
    spec.rct = 1;
    spec.rct_seq = seq;
    spec.rct_lan = 4'hA;
    on_a = make(spec);
    spec.rct_lan = 4'hB;
    on_b = make(spec);
  endfunction

  task run();
    tb_frame on_a;
    tb_frame on_b;
    tb_frame frame;
    bit [47:0] da;
    env.reset_all();
    env.configure(MODE_DANP);
    env.wait_reboot();

    // TWINS ONE AFTER THE OTHER
    for (int n = 0; n < 12; n++) begin
      da = n % 3 == 0 ? BROADCAST : (n % 3 == 1 ? env.own_mac : GROUP_DA);
      twins(REMOTE_SA + n % 3, 16'(500 + n), da, n < 2 ? 60 : tb_rand::range(60, 1500), on_a, on_b);
      env.send_ring(n % 2 ? PORT_B : PORT_A, n % 2 ? on_b : on_a);
      env.phy[n%2].wait_idle();
      env.delay_ns(1000);
      env.send_ring(n % 2 ? PORT_A : PORT_B, n % 2 ? on_a : on_b);
      env.phy[1-n%2].wait_idle();
      env.delay_ns(1000);
    end

    // TWINS SIDE BY SIDE, either may win
    for (int n = 0; n < 12; n++) begin
      twins(REMOTE_SA + 4, 16'(700 + n), BROADCAST, tb_rand::range(60, 400), on_a, on_b);
      on_a.flags = FL_ANY_INPORT;
      on_b.flags = FL_ANY_INPORT;
      on_b.gap   = tb_rand::range(0, 4);
      env.send_ring(PORT_A, on_a);
      env.send_ring(PORT_B, on_b);
    end
    env.drain(100);

    // WRONG LAN, NO TRAILER, OWN SOURCE, NOT ADDRESSED
    env.send_ring(PORT_A, prp_frame(REMOTE_SA, 16'd900, 4'hB, BROADCAST, 100));
    env.send_ring(PORT_B, prp_frame(REMOTE_SA, 16'd901, 4'hA, BROADCAST, 100));
    env.send_ring(PORT_A, plain_frame(REMOTE_SA, BROADCAST, 90));
    env.send_ring(PORT_B, plain_frame(REMOTE_SA, env.own_mac, 60));
    env.send_ring(PORT_A, prp_frame(env.own_mac, 16'd902, 4'hA, BROADCAST, 100));
    env.send_ring(PORT_B, prp_frame(REMOTE_SA, 16'd903, 4'hB, OTHER_DA, 100));
    env.drain(100);

    // INTERLINK TO BOTH LANS, trailer appended
    for (int n = 0; n < 16; n++) begin
      frame = plain_frame(
          LOCAL_SA + n % 2,
          n % 2 ? BROADCAST : OTHER_DA,
          n < 4 ? 60 + n : tb_rand::range(
              60, 1500
          ),
          CLS_PLAIN,
          n % 4 == 3,
          3'(n)
      );
      env.send_c(frame);
    end
    env.drain(200);
    env.check_counters(0);
  endtask
endclass
