class test_hold extends tb_test;
  localparam bit [47:0] TWIN_SA = REMOTE_SA + 48'h40;
  localparam int FRAME_LEN = 1500;
  localparam int FRAGMENT_LEN = 296;  // 300 bytes on the wire with the broken FCS
  localparam longint BYTE_PS = 8000;
  localparam int SFD_LEAD_NS = 152;  // idle fill and preamble ahead of a ring frame sent now

  longint lan_ps;  // time an interlink frame of FRAME_LEN bytes takes from its first beat
  longint ring_end_ps;
  longint lan_end_ps;

  typedef enum int {
    DURING_FRAGMENT,
    AFTER_INGRESS_END,
    AFTER_FRAGMENT
  } arrival_e;

  // ---------------------------------------------------------------------------
  // TWIN COPIES OF ONE FRAME
  // ---------------------------------------------------------------------------
  // The ring copy comes from the twin RedBox on LAN B of our own network, so its path NetId
  // equals ours and it is never delivered to the interlink.
  function tb_frame ring_copy(bit [15:0] seq, bit fragment);
    tb_frame_spec spec = new_spec(CLS_PLAIN, FRAME_LEN);
    tb_frame frame;
    spec.sa   = TWIN_SA;
    spec.da   = BROADCAST;
    spec.hsr  = 1;
    spec.seq  = seq;
    spec.path = 4'h1;
    frame     = make(spec);
    if (fragment) begin
      frame.bytes = frame.bytes[0:FRAGMENT_LEN-1];
      frame.err   = ERR_FCS;
      frame.mark  = "lsdu";
    end
    return frame;
  endfunction

  function tb_frame lan_copy(bit [15:0] seq);
    return prp_frame(TWIN_SA, seq, 4'hA, BROADCAST, FRAME_LEN);
  endfunction

  // ---------------------------------------------------------------------------
  // ONE CASE
  // ---------------------------------------------------------------------------
  task run_case(string name, bit [15:0] seq, bit fragment, arrival_e arrival);
    tb_frame ring;
    tb_frame lan;
    longint b_sfd_ps[$];
    longint b_end_ps[$];
    int b_len[$];
    int a_count = 0;
    int b_good = 0;
    int b_bad = 0;
    int a_start;
    int b_start;
    longint first_b_sfd;
    longint first_b_end;
    bit timing_ok;
    longint lead_ns;
    longint sfd_ps;
    int size;

    $display("%t HOLD CASE %s: seq %0d", $time, name, seq);
    // Predictions left by a failed case would block the queues of this one
    bnt_model_flush_expect();
    env.reg_write(REG_CTRL, 1);
    a_start = env.phy[PORT_A].out_log.size();
    b_start = env.phy[PORT_B].out_log.size();
    ring = ring_copy(seq, fragment);
    lan = lan_copy(seq);
    ring_end_ps = 0;
    lan_end_ps = 0;
    fork
      begin
        while (!ring.sent) #(1000);
        ring_end_ps = $time;
      end
      begin
        while (!lan.sent) #(1000);
        lan_end_ps = $time;
      end
    join_none

    // Stimulus. The interlink frame is much longer than the fragment, so for the first two
    // arrivals it starts first and the ring frame is sent when its end is due.
    case (arrival)
      AFTER_FRAGMENT: begin
        ring.gap = 150;
        env.send_ring(PORT_A, ring);
        while (env.phy[PORT_B].out_log.size() == b_start) #(1000);
        env.delay_ns(200);
        env.send_c(lan);
      end
      default: begin
        env.send_c(lan);
        while (lan.first_fire_ps == 0) #(1000);
        if (arrival == DURING_FRAGMENT) lead_ns = lan_ps / 1000 - 1400 - SFD_LEAD_NS;
        else lead_ns = lan_ps / 1000 - (FRAGMENT_LEN + 4) * 8 - 150 - SFD_LEAD_NS;
        if (lead_ns > 0) env.delay_ns(lead_ns);
        env.send_ring(PORT_A, ring);
      end
    endcase
    while (ring_end_ps == 0 || lan_end_ps == 0) #(1000);
    env.drain(100);
    env.check_counters(0);

    // Copies of the key on both ring ports
    for (int i = a_start; i < env.phy[PORT_A].out_log.size(); i++)
      if (is_hsr_key(env.phy[PORT_A].out_log[i], TWIN_SA, seq)) a_count++;
    for (int i = b_start; i < env.phy[PORT_B].out_log.size(); i++) begin
      if (!is_hsr_key(env.phy[PORT_B].out_log[i], TWIN_SA, seq)) continue;
      size   = env.phy[PORT_B].out_log[i].size();
      sfd_ps = env.phy[PORT_B].sfd_out_log[i];
      b_len.push_back(size);
      b_sfd_ps.push_back(sfd_ps);
      b_end_ps.push_back(sfd_ps + longint'(size + 4) * BYTE_PS);
      if (size == FRAME_LEN) b_good++;
      else b_bad++;
    end

    // Times
    $display("  ring copy on A: SFD in %0d ns, end %0d ns, %0d bytes", ring.sfd_in_ps / 1000,
             ring_end_ps / 1000, ring.bytes.size());
    $display("  LAN copy on C: first beat %0d ns, end %0d ns", lan.first_fire_ps / 1000,
             lan_end_ps / 1000);
    foreach (b_len[i])
      $display(
          "  copy on B: SFD out %0d ns, end %0d ns, %0d bytes",
          b_sfd_ps[i] / 1000,
          b_end_ps[i] / 1000,
          b_len[i]
      );
    $display("  copies: A %0d, B good %0d bad %0d", a_count, b_good, b_bad);

    // Timing of the interlink frame end against the first copy on B
    first_b_sfd = b_sfd_ps.size() != 0 ? b_sfd_ps[0] : 0;
    first_b_end = b_end_ps.size() != 0 ? b_end_ps[0] : 0;
    case (arrival)
      DURING_FRAGMENT: timing_ok = lan_end_ps > first_b_sfd && lan_end_ps < ring_end_ps;
      AFTER_INGRESS_END: timing_ok = lan_end_ps > ring_end_ps && lan_end_ps < first_b_end;
      default: timing_ok = lan.first_fire_ps > first_b_end;
    endcase
    if (b_len.size() == 0) timing_ok = 0;
    $display("  timing %s", timing_ok ? "held" : "missed");
    if (!timing_ok) env.scoreboard.error($sformatf("%s: interlink frame end off its window", name));

    // Expected copies
    if (a_count != 1)
      env.scoreboard.error($sformatf(
                           "%s: %0d copies of seq %0d on A, expected 1", name, a_count, seq));
    if (b_good != 1)
      env.scoreboard.error($sformatf(
                           "%s: %0d good copies of seq %0d on B, expected 1", name, b_good, seq));
    if (b_bad != int'(fragment))
      env.scoreboard.error(
          $sformatf("%s: %0d bad copies of seq %0d on B, expected %0d", name, b_bad, seq, fragment
          ));
    if (fragment && b_len.size() == 2 && b_len[0] == FRAME_LEN)
      env.scoreboard.error($sformatf("%s: the complete copy left B before the fragment", name));
  endtask

  // ---------------------------------------------------------------------------
  // TEST
  // ---------------------------------------------------------------------------
  task run();
    env.reset_all();
    env.configure(MODE_HSR_PRP);
    env.wait_reboot();

    // Interlink frame duration
    begin
      tb_frame frame = plain_frame(LOCAL_SA, BROADCAST, FRAME_LEN);
      env.send_c(frame);
      while (!frame.sent) #(1000);
      lan_ps = $time - frame.first_fire_ps;
      $display("%t interlink frame of %0d bytes takes %0d ns", $time, FRAME_LEN, lan_ps / 1000);
      env.drain(50);
    end

    run_case("fragment, LAN copy during it", 16'd101, 1, DURING_FRAGMENT);
    run_case("complete, LAN copy during it", 16'd102, 0, DURING_FRAGMENT);
    run_case("fragment, LAN copy after it", 16'd103, 1, AFTER_FRAGMENT);
    run_case("fragment, LAN copy during its tail on B", 16'd104, 1, AFTER_INGRESS_END);
  endtask
endclass
