class test_interlink_hsr extends tb_test;
  // Sent beat by beat, past the source and its capture, because the capture check has no mark
  // for an interlink frame whose LSDU size is wrong on purpose.
  task automatic send_c_raw(bytes_t bytes);
    int size = bytes.size();
    int beats = (size + 3) / 4;
    env.source.wait_idle();
    @(posedge env.core.clk);
    for (int n = 0; n < beats; n++) begin
      bit [31:0] data = 0;
      bit [ 3:0] keep = 0;
      for (int i = 0; i < 4; i++)
      if (4 * n + i < size) begin
        data[8*i+:8] = bytes[4*n+i];
        keep[i] = 1;
      end
      env.source.beat(data, keep, n == beats - 1, {n == 0, 1'b0});
    end
    env.scoreboard.ingress(PORT_C, bytes, 0, $time, 0);
  endtask

  // Each frame with a wrong LSDU size is followed by a good one
  task automatic send_wrong_sizes(ref int seq);
    int deltas[4] = '{2, -4, 2048, -2048};
    tb_frame_spec spec;
    for (int vlan = 0; vlan < 2; vlan++) begin
      foreach (deltas[n]) begin
        spec = new_spec(CLS_PLAIN, 90 + 16 * n);
        spec.sa = LOCAL_SA + 1;
        spec.hsr = 1;
        spec.vlan = 1'(vlan);
        spec.seq = 16'(seq++);
        spec.lsdu_delta = deltas[n];
        send_c_raw(build_frame(spec));
        env.delay_ns(300);
        env.send_c(plain_frame(LOCAL_SA, BROADCAST, 70 + n, CLS_PLAIN, 1'(vlan)));
        env.source.wait_idle();
        env.delay_ns(500);
      end
    end
    env.drain(50);
    env.check_counters(0);
  endtask

  task run();
    int lens[3] = '{60, 97, 301};
    int seq = 0;
    env.reset_all();
    env.configure(MODE_DANH);
    env.wait_reboot();

    // CORRECT LSDU SIZES: injected with a tag of their own in front
    for (int vlan = 0; vlan < 2; vlan++) begin
      foreach (lens[n]) begin
        env.send_c(ring_frame(LOCAL_SA, 16'(seq++), BROADCAST, lens[n], CLS_PLAIN, 1'(vlan), 3'(n)
                   ));
        env.source.wait_idle();
        env.delay_ns(500);
      end
    end
    env.drain(50);
    env.check_counters(0);

    // WRONG LSDU SIZES: counted and dropped
    send_wrong_sizes(seq);

    // The same in DANP, whose forwarding rules do not look at the HSR tag
    env.set_mode(MODE_DANP);
    send_wrong_sizes(seq);
  endtask
endclass
