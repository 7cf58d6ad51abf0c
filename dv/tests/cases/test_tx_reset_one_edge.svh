// Transmit resets of A one edge long, swept across the dequeue of a cut-through copy from B
class test_tx_reset_one_edge extends tb_test;
  localparam int FIRST_CYCLES = 95;  // reset edge after the SFD on B, in core cycles
  localparam int LAST_CYCLES = 130;
  localparam int DEQUEUE_FIRST = 109;  // A's queue takes the copy near here
  localparam int DEQUEUE_LAST = 122;
  localparam int TX_PPM_A = 100;
  localparam bit [47:0] SOURCE = REMOTE_SA + 16'h700;

  int lengths[$] = '{60, 156, 300};
  int on_wire_cycles[$] = '{145, 160, 180, 200};  // the copy is then on A's wire
  int seq = 16'h5000;
  int sent = 0;
  int cut = 0;
  int dropped = 0;
  int dropped_at_dequeue = 0;
  longint a_starts[$];
  longint a_ends[$];
  longint b_starts[$];

  // ---------------------------------------------------------------------------
  // WIRES
  // ---------------------------------------------------------------------------
  task automatic watch_wire(int port);
    bit was_en = 0;
    bit en;
    forever begin
      @(negedge env.gmii[port].tx_clk);
      en = env.gmii[port].tx_en === 1'b1;
      if (en && !was_en) begin
        if (port == PORT_A) a_starts.push_back($time);
        else b_starts.push_back($time);
      end
      if (!en && was_en && port == PORT_A) a_ends.push_back($time);
      was_en = en;
    end
  endtask

  // Low from just after the edge before the target to just after the edge at or past it, so the
  // reset is sampled low at exactly one rising edge of A's transmit clock
  task automatic reset_one_edge(longint target_ps, output longint edge_ps);
    longint lead_ps = target_ps - 8000;
    if (lead_ps > $time) #(lead_ps - $time);
    @(posedge env.gmii[PORT_A].tx_clk);
    #100;
    env.gmii[PORT_A].tx_rst_n = 0;
    @(posedge env.gmii[PORT_A].tx_clk);
    edge_ps = $time;
    #100;
    env.gmii[PORT_A].tx_rst_n = 1;
  endtask

  // ---------------------------------------------------------------------------
  // ONE POINT
  // ---------------------------------------------------------------------------
  function bit same(bytes_t seen, bytes_t expected);
    if (seen.size() != expected.size()) return 0;
    foreach (seen[i]) if (seen[i] != expected[i]) return 0;
    return 1;
  endfunction

  task automatic read_tx(int port, output bit [31:0] frames, output bit [31:0] tail,
                         output bit [31:0] bad);
    env.reg_read(port_counter(port, CNT_TX_FRAMES), frames);
    env.reg_read(port_counter(port, CNT_TX_TAIL_DROP), tail);
    env.reg_read(port_counter(port, CNT_TX_BAD), bad);
  endtask

  task automatic point(int len, int cycles);
    tb_frame frame;
    bit [31:0] frames_before;
    bit [31:0] tail_before;
    bit [31:0] bad_before;
    bit [31:0] frames_after;
    bit [31:0] tail_after;
    bit [31:0] bad_after;
    bit [31:0] c_before;
    bit [31:0] c_after;
    int a_logged = env.phy[PORT_A].out_log.size();
    int a_cut = env.phy[PORT_A].cut_frames;
    int a_started = a_starts.size();
    int a_ended = a_ends.size();
    int b_started = b_starts.size();
    int c_logged = env.sink.out_log.size();
    int whole;
    int cuts;
    int starts;
    longint edge_ps;
    longint start_ps;
    longint end_ps;
    real offset;
    string outcome;
    string what;

    env.reg_read(port_counter(PORT_C, CNT_TX_FRAMES), c_before);
    read_tx(PORT_A, frames_before, tail_before, bad_before);

    // Frame on B and the reset of A
    frame = ring_frame(SOURCE, 16'(seq++), BROADCAST, len);
    frame.gap = tb_rand::range(0, 24);
    bnt_model_tx_reset(PORT_A, 1);
    env.send_ring(PORT_B, frame);
    wait (frame.sfd_in_ps != 0);
    reset_one_edge(frame.sfd_in_ps + longint'(cycles * CORE_PERIOD_PS), edge_ps);
    env.phy[PORT_B].wait_idle();
    bnt_model_tx_reset(PORT_A, 0);
    env.drain(100, 2);
    env.delay_ns(300);

    offset = real'(edge_ps - frame.sfd_in_ps) / CORE_PERIOD_PS;
    what = $sformatf("%0d-byte frame seq %0d, reset edge %0.1f core cycles after its SFD on B",
                     len, seq - 1, offset);
    env.reg_read(port_counter(PORT_C, CNT_TX_FRAMES), c_after);
    read_tx(PORT_A, frames_after, tail_after, bad_after);

    // What left A
    whole = env.phy[PORT_A].out_log.size() - a_logged;
    cuts = env.phy[PORT_A].cut_frames - a_cut;
    starts = a_starts.size() - a_started;
    if (a_ends.size() - a_ended != starts)
      env.scoreboard.error($sformatf("%s: A still sends after the drain", what));
    if (starts != whole + cuts || starts > 1) begin
      env.scoreboard.error($sformatf("%s: %0d frames started on A, %0d whole and %0d cut",
                                     what, starts, whole, cuts));
      outcome = "wrong";
    end else if (whole == 1) begin
      start_ps = a_starts[a_started];
      end_ps = a_ends[a_started];
      outcome = "sent";
      if (env.phy[PORT_A].bad_log[a_logged] ||
          !same(env.phy[PORT_A].out_log[a_logged], frame.bytes)) begin
        env.scoreboard.error($sformatf(
                             "%s: A sent a %s frame of %0d bytes that is not the copy of the frame on B",
                             what, env.phy[PORT_A].bad_log[a_logged] ? "bad" : "good",
                             env.phy[PORT_A].out_log[a_logged].size()));
        outcome = "wrong";
      end
      if (start_ps < edge_ps && end_ps > edge_ps)
        env.scoreboard.error($sformatf("%s: the reset did not cut the frame on A", what));
    end else if (cuts == 1) begin
      start_ps = a_starts[a_started];
      end_ps = a_ends[a_started];
      outcome = "cut";
      if (start_ps > edge_ps)
        env.scoreboard.error($sformatf("%s: a frame started on A %0d ns after the reset and was cut",
                                       what, (start_ps - edge_ps) / 1000));
      else if (end_ps > edge_ps + 8000)
        env.scoreboard.error($sformatf("%s: tx_en of A fell %0d ns after the reset edge", what,
                                       (end_ps - edge_ps) / 1000));
    end else begin
      outcome = "dropped";
    end

    // Each copy for A counts once
    if (outcome == "sent" && (frames_after - frames_before != 1 || tail_after != tail_before))
      env.scoreboard.error($sformatf("%s: copy sent, TX_FRAMES +%0d, TX_TAIL_DROP +%0d", what,
                                     frames_after - frames_before, tail_after - tail_before));
    // A wrong frame is not the copy, so the copy itself never left
    if (outcome != "sent" &&
        (frames_after != frames_before || tail_after - tail_before != 1))
      env.scoreboard.error($sformatf("%s: copy %s, TX_FRAMES +%0d, TX_TAIL_DROP +%0d", what,
                                     outcome, frames_after - frames_before,
                                     tail_after - tail_before));
    if (bad_after != bad_before)
      env.scoreboard.error($sformatf("%s: TX_BAD of A +%0d", what, bad_after - bad_before));

    // C takes its copy and B sends nothing
    if (env.sink.out_log.size() - c_logged != 1 || c_after - c_before != 1)
      env.scoreboard.error($sformatf("%s: %0d frames on C, TX_FRAMES of C +%0d", what,
                                     env.sink.out_log.size() - c_logged, c_after - c_before));
    if (b_starts.size() != b_started)
      env.scoreboard.error($sformatf("%s: %0d frames on B", what, b_starts.size() - b_started));

    if (outcome == "sent") sent++;
    if (outcome == "cut") cut++;
    if (outcome == "dropped") begin
      dropped++;
      if (int'($floor(offset)) inside {[DEQUEUE_FIRST : DEQUEUE_LAST]}) dropped_at_dequeue++;
    end
    $display("%t %s: copy for A %s", $time, what, outcome);
  endtask

  // ---------------------------------------------------------------------------
  // RUN
  // ---------------------------------------------------------------------------
  // A's transmit clock runs slow against B's receive clock, so the reset edges drift across the
  // receive and core phases from one point to the next and not only in steps of 8 ns.
  task run();
    env.gmii[PORT_A].tx_ppm = TX_PPM_A;
    env.reset_all();
    env.configure(MODE_DANH);
    env.wait_reboot();
    env.phy[PORT_A].cut_allowed = 1;
    fork
      watch_wire(PORT_A);
      watch_wire(PORT_B);
    join_none

    lengths.push_back(tb_rand::range(61, 299));
    foreach (lengths[i]) begin
      for (int cycles = FIRST_CYCLES; cycles <= LAST_CYCLES; cycles++) point(lengths[i], cycles);
      foreach (on_wire_cycles[k]) point(lengths[i], on_wire_cycles[k]);
    end

    // VERDICT
    $display("%t %0d resets: copy for A sent %0d, cut %0d, dropped %0d (%0d of them %0d to %0d core cycles after the SFD)",
             $time, sent + cut + dropped, sent, cut, dropped, dropped_at_dequeue, DEQUEUE_FIRST,
             DEQUEUE_LAST);
    if (dropped_at_dequeue == 0)
      env.scoreboard.error($sformatf(
                           "no reset %0d to %0d core cycles after the SFD dropped the copy for A",
                           DEQUEUE_FIRST, DEQUEUE_LAST));
    if (cut == 0) env.scoreboard.error("no reset cut the copy for A on the wire");
    env.phy[PORT_A].cut_allowed = 0;
    env.check_counters(0);
  endtask
endclass
