class test_cut_tx_reset extends tb_test;
  localparam int FIRST_LEN = 300;
  localparam int NEXT_LEN = 1500;
  int seq = 200;

  // Index of the copy of a key on B at or after start, -1 for none
  function int find_b(int start, bit [47:0] key_sa, bit [15:0] key_seq);
    for (int i = start; i < env.phy[PORT_B].out_log.size(); i++)
      if (is_hsr_key(env.phy[PORT_B].out_log[i], key_sa, key_seq)) return i;
    return -1;
  endfunction

  // B's transmit reset is asserted offset_ns after the SFD of a frame on A whose copy to B is cut
  // through, so over the sweep the reset meets the copy before its decision, between its decision
  // and its first read, and while it is sent. A copy decided while the crossing is inactive is
  // store-and-forward and leaves B after the frame. A long frame on A right after the reset, once
  // B's wire is idle, must then be cut through again: its copy must start on B before the frame
  // has ended on A. A second copy of the first frame must then leave B good exactly when the first
  // did not.
  task reset_case(int offset_ns, inout int lost, inout int late);
    tb_frame first;
    tb_frame next;
    tb_frame again;
    bit [15:0] first_seq;
    int good;
    int b_start;
    int cut_before;
    int index;
    longint out_ps;
    longint end_ps;

    // Predictions left by a failed case would block the queues of this one
    bnt_model_flush_expect();
    b_start = env.phy[PORT_B].out_log.size();
    cut_before = env.phy[PORT_B].cut_frames;
    first_seq = 16'(seq++);
    first = ring_frame(REMOTE_SA + 1, first_seq, OTHER_DA, FIRST_LEN);
    // A copy that the reset meets between its decision and its reservation is refused, and then
    // the frame may make no duplicate test
    first.flags = FL_LOSSY | FL_LINK_UNSURE;
    first.gap = 20;
    env.send_ring(PORT_A, first);
    while (first.sfd_in_ps == 0) #(1000);
    #(longint'(offset_ns) * 1000 - ($time - first.sfd_in_ps));
    bnt_model_tx_reset(PORT_B, 1);
    env.pulse_reset(4, 40);
    env.phy[PORT_A].wait_idle();
    bnt_model_tx_reset(PORT_B, 0);
    env.delay_ns(1000);
    env.phy[PORT_B].wait_out_closed();
    if (find_b(b_start, REMOTE_SA + 1, first_seq) < 0 &&
        env.phy[PORT_B].cut_frames == cut_before)
      lost++;

    next = ring_frame(REMOTE_SA + 2, 16'(seq++), OTHER_DA, NEXT_LEN);
    env.send_ring(PORT_A, next);
    env.phy[PORT_A].wait_idle();
    end_ps = $time;
    env.drain(200, 3);
    // The first frame left B good only if its copy was sent whole, else its second copy must leave
    again = copy_frame(first);
    again.gap = 20;
    env.send_ring(PORT_A, again);
    env.phy[PORT_A].wait_idle();
    env.drain(200, 3);
    good = 0;
    for (int i = b_start; i < env.phy[PORT_B].out_log.size(); i++)
      if (is_hsr_key(env.phy[PORT_B].out_log[i], REMOTE_SA + 1, first_seq) && !env.phy[PORT_B].bad_log[i])
        good++;
    if (good != 1)
      env.scoreboard.error($sformatf("reset %0d ns after the SFD: seq %0d left B good %0d times, expected once",
                                     offset_ns, first_seq, good));

    index = find_b(b_start, REMOTE_SA + 2, 16'(seq - 1));
    if (index < 0) return;
    out_ps = env.phy[PORT_B].sfd_out_log[index];
    if (out_ps >= end_ps) begin
      late++;
      if (late == 1)
        env.scoreboard.error($sformatf(
                             "reset %0d ns after the SFD: the next frame left B %0d ns after its SFD on A, %0d ns after its end, so it was not cut through",
                             offset_ns,
                             (out_ps - next.sfd_in_ps) / 1000,
                             (out_ps - end_ps) / 1000
                             ));
    end
  endtask

  task run();
    int lost = 0;
    int late = 0;
    int cases = 0;
    env.reset_all();
    env.configure(MODE_DANH);
    env.wait_reboot();
    env.phy[PORT_B].cut_allowed = 1;

    for (int offset_ns = 150; offset_ns <= 550; offset_ns += 5) begin
      reset_case(offset_ns, lost, late);
      cases++;
    end
    $display("%t %0d resets: %0d dropped the copy before it reached the wire, %0d times the next frame was not cut through",
             $time, cases, lost, late);
    if (lost == 0)
      env.scoreboard.error("no reset dropped the cut-through copy before it reached the wire");
    env.phy[PORT_B].cut_allowed = 0;

    // Counters of copies cut by a reset are not pinned by the model
    bnt_model_dont_care(port_counter(PORT_B, CNT_TX_FRAMES));
    bnt_model_dont_care(port_counter(PORT_B, CNT_TX_TAIL_DROP));
    bnt_model_dont_care(port_counter(PORT_B, CNT_TX_BAD));
    env.check_counters(0);
  endtask
endclass
