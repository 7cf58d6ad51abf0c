// Supervision rounds of a RedBox under PCP 7 load from the interlink at the ring line rate
class test_sup_turn_pcp7 extends tb_test;
  localparam int PROXIES = 64;
  localparam int LIFE_CHECK = 450;  // ticks of 1,024 cycles, about 1.2 ms
  localparam int ROUNDS = 3;
  localparam int SUP_MAC_AT = 26;  // MacAddressA behind the HSR tag

  bit stop = 0;
  int sent_load = 0;

  // PCP 7 frames from the proxied sources, injected into A and B back to back at the line rate
  task automatic interlink_load();
    tb_frame frame;
    int len;
    int k = 0;
    while (!stop) begin
      len = int'(tb_rand::range(200, 1500));
      frame = plain_frame(LOCAL_SA + k++ % PROXIES, OTHER_DA, len, CLS_PLAIN, 1, 7);
      frame.flags = FL_LOSSY;
      env.send_c(frame);
      sent_load++;
      // On a ring the copy takes its tag, FCS, preamble and gap on top
      #(longint'(len + 6 + 4 + 20) * 8000);
    end
  endtask

  function bit [47:0] mac_at(bytes_t frame, int offset);
    bit [47:0] mac;
    for (int i = 0; i < 6; i++) mac = {mac[39:0], frame[offset+i]};
    return mac;
  endfunction

  // Own supervision frames that left a ring port, by the MAC they announce
  function void collect(int port, ref longint seen[bit [47:0]][$]);
    bytes_t frame;
    foreach (env.phy[port].out_log[i]) begin
      frame = env.phy[port].out_log[i];
      if (env.phy[port].bad_log[i] || frame.size() < SUP_MAC_AT + 6) continue;
      if (mac_at(
              frame, 6
          ) != env.own_mac || get16(
              frame, 12
          ) != 16'h892F || get16(
              frame, 18
          ) != 16'h88FB)
        continue;
      seen[mac_at(frame, SUP_MAC_AT)].push_back(env.phy[port].sfd_out_log[i]);
    end
  endfunction

  task run();
    longint first_ps;
    longint interval_ps = longint'(LIFE_CHECK * 1024 * CORE_PERIOD_PS);
    bit [47:0] macs[$];
    int late = 0;
    int missing = 0;
    int extra = 0;
    longint worst_ps = 0;
    int left;

    env.reset_all();
    env.configure(MODE_HSR_SAN);
    env.wait_reboot();

    // A full proxy table
    for (int k = 0; k < PROXIES; k++) env.send_c(plain_frame(LOCAL_SA + k, BROADCAST, 64));
    env.drain(1000);
    macs.push_back(env.own_mac);
    for (int k = 0; k < PROXIES; k++) macs.push_back(LOCAL_SA + k);

    short_tick(env, 1024, LIFE_CHECK, 60000, 60000);
    fork
      interlink_load();
    join_none
    env.delay_ns(50_000);
    mid_tick(env);
    first_ps = bnt_model_tick_time($time, 1);
    env.reg_write(REG_SUP_CTRL, 1);
    $display("%t supervision on, first round at %0d ns, interval %0d ns", $time, first_ps / 1000,
             interval_ps / 1000);
    // Stops short of the tick of the round after the last
    #(first_ps + ROUNDS * interval_ps - 50_000_000 - $time);
    stop = 1;
    env.reg_write(REG_SUP_CTRL, 0);
    // Load frames still queued leave before the model takes the missing ones as dropped
    do begin
      left = env.phy[PORT_A].out_log.size() + env.phy[PORT_B].out_log.size();
      env.delay_ns(30_000);
    end while (env.phy[PORT_A].out_log.size() + env.phy[PORT_B].out_log.size() != left);
    env.drain(400);

    // Every round complete on both rings within its interval
    foreach (env.phy[p]) begin
      longint seen[bit [47:0]][$];
      collect(p, seen);
      foreach (macs[m]) begin
        int found[ROUNDS];
        foreach (found[r]) found[r] = 0;
        if (seen.exists(macs[m]))
          foreach (seen[macs[m]][i]) begin
            longint at = seen[macs[m]][i] - first_ps;
            int round = at < 0 ? -1 : int'(at / interval_ps);
            if (round < 0 || round >= ROUNDS) begin
              if (round >= ROUNDS) late++;
              continue;
            end
            found[round]++;
            if (at - round * interval_ps > worst_ps) worst_ps = at - round * interval_ps;
          end
        foreach (found[r]) begin
          if (found[r] == 0) begin
            missing++;
            if (missing <= 10)
              env.scoreboard.error($sformatf(
                                   "round %0d: no supervision frame for %h left %s within its interval",
                                   r,
                                   macs[m],
                                   port_name(
                                       p
                                   )
                                   ));
          end else if (found[r] > 1) extra++;
        end
      end
    end
    $display(
        "SUP_TURN %0d rounds of %0d frames on A and B: %0d missing in their interval, %0d extra, %0d after the last, latest %0d ns into its interval, %0d load frames",
        ROUNDS, macs.size(), missing, extra, late, worst_ps / 1000, sent_load);
    if (missing > 10) env.scoreboard.error($sformatf("%0d round frames missing in all", missing));
    if (extra != 0)
      env.scoreboard.error($sformatf("%0d frames sent twice within one round", extra));
    env.check_counters(0);
  endtask
endclass
