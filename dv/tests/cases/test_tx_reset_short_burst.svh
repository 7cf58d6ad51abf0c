// Transmit resets of A of one or two edges in the gap after its frames, under bursts from B and C
class test_tx_reset_short_burst extends tb_test;
  localparam int BURSTS = 60;
  localparam int MIN_LEN = 60;
  localparam int SHORT_LEN = 128;
  localparam int MAX_LEN = 300;
  localparam int SHORT_PERCENT = 60;  // frames no longer than SHORT_LEN
  localparam int GAP_PERCENT = 70;  // frame ends on A followed by a reset
  localparam int FIRST_CYCLE = 36;  // drawn delay after the fall of o_a_tx_en, core cycles
  localparam int LAST_CYCLE = 79;
  localparam longint LEAD_PS = 6_000;  // reset sampled 2 ns early to 6 ns late
  localparam longint PREAMBLE_PS = 64_000;
  localparam longint DECIDE_PS = 500_000;  // ingress end to the copy's decision, with margin
  localparam longint RECOVER_PS = 1_000_000;  // last reset edge to an active crossing, with margin

  typedef struct {
    longint first_ps;  // first tx_clk edge that samples the reset low
    longint last_ps;
    longint fall_ps;  // end of the frame before a reset in the gap, -1 for one at a random point
    int edges;
    int queued;  // copies for A decided before the reset that never left A
    bit cut;  // the reset cut a frame on the wire
    bit preamble;  // and met it in its preamble
  } reset_t;

  typedef struct {
    int port;  // B or C
    longint end_ps;  // ingress end
    int on_a;
    int delivered;  // on C for a frame of B, on B for a frame of C
    int seq_b;  // own sequence number of a frame of C as seen on B, -1 until seen
  } copy_t;

  reset_t resets[$];
  copy_t copies[$];
  tb_frame frames[$];
  int index_of[int];  // frame id, 16 bits, to its index in copies
  longint first_edges[$];
  longint a_rise[$];
  longint a_fall[$];
  bit a_whole[$];
  longint c_end_ps[$];
  int c_order[$];  // indices of the frames of C in the order sent
  bit stop = 0;
  bit resetting = 0;
  int seq = 0;

  // ---------------------------------------------------------------------------
  // FRAME CONTENT
  // ---------------------------------------------------------------------------
  function int frame_id(bytes_t frame, bit has_tag);
    int at = has_tag ? 24 : 18;
    if (frame.size() < at + 2) return -1;
    return int'(get16(frame, at));
  endfunction

  // A copy on a ring port: a frame of B unchanged, a frame of C with the own tag after the SA,
  // whose sequence number is left out of the comparison
  function bytes_t ring_bytes(int index);
    bytes_t data = frames[index].bytes;
    bytes_t out;
    int lsdu;
    if (copies[index].port == PORT_B) return data;
    lsdu = data.size() + 6 - 14;
    for (int i = 0; i < 12; i++) out.push_back(data[i]);
    out.push_back(8'h89);
    out.push_back(8'h2F);
    out.push_back({4'h0, 4'(lsdu >> 8)});
    out.push_back(8'(lsdu));
    out.push_back(8'h00);
    out.push_back(8'h00);
    for (int i = 12; i < data.size(); i++) out.push_back(data[i]);
    return out;
  endfunction

  function bytes_t delivery_bytes(int index);
    bytes_t data = frames[index].bytes;
    bytes_t out;
    for (int i = 0; i < data.size(); i++) if (i < 12 || i >= 18) out.push_back(data[i]);
    while (out.size() < 60) out.push_back(8'h00);
    return out;
  endfunction

  function bit same(bytes_t seen, bytes_t expected, bit skip_seq);
    if (seen.size() != expected.size()) return 0;
    foreach (seen[i]) if (!(skip_seq && (i == 16 || i == 17)) && seen[i] != expected[i]) return 0;
    return 1;
  endfunction

  function string describe(bytes_t frame);
    int zeros = 0;
    for (int i = 18; i < frame.size(); i++) if (frame[i] == 0) zeros++;
    if (frame.size() < 18)
      return $sformatf("%0d byte%s", frame.size(), frame.size() == 1 ? "" : "s");
    return $sformatf("%0d bytes, bytes 12 to 17 %h %h %h, %0d of the %0d bytes after them zero",
                     frame.size(), get16(frame, 12), get16(frame, 14), get16(frame, 16), zeros,
                     frame.size() - 18);
  endfunction

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  function int add_copy(tb_frame frame, int port);
    copy_t copy;
    int id = int'(frame.id[15:0]);
    if (index_of.exists(id)) env.scoreboard.error($sformatf("frame id %0d used twice", id));
    copy.port = port;
    copy.end_ps = -1;
    copy.on_a = 0;
    copy.delivered = 0;
    copy.seq_b = -1;
    index_of[id] = copies.size();
    copies.push_back(copy);
    frames.push_back(frame);
    return copies.size() - 1;
  endfunction

  function int draw_len(tb_rand_stream rng);
    return rng.range(MIN_LEN, rng.chance(SHORT_PERCENT) ? SHORT_LEN : MAX_LEN);
  endfunction

  // Frames of B at the line rate and frames of C at about 0.7 to 2.5 Gb/s, together more than A
  // can send
  task burst(tb_rand_stream rng);
    tb_frame frame;
    int len;
    repeat (rng.range(3, 12)) begin
      frame = ring_frame(REMOTE_SA + rng.range(0, 3), 16'(seq++), BROADCAST, draw_len(rng));
      frame.flags = FL_LOSSY;
      frame.gap = rng.range(0, 24);
      void'(add_copy(frame, PORT_B));
      env.send_ring(PORT_B, frame);
    end
    repeat (rng.range(2, 12)) begin
      len = draw_len(rng);
      frame = plain_frame(LOCAL_SA + rng.range(0, 3), BROADCAST, len);
      frame.flags = FL_LOSSY;
      frame.gap = len * rng.range(1, 4);
      c_order.push_back(add_copy(frame, PORT_C));
      env.send_c(frame);
    end
    env.phy[PORT_B].wait_idle();
    env.source.wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // RESETS OF A
  // ---------------------------------------------------------------------------
  // The reset goes low at a falling edge of i_a_tx_clk, so it is sampled at exactly the given
  // number of rising edges
  task automatic pulse(int edges, longint fall_ps);
    virtual tb_gmii_if gmii = env.gmii[PORT_A];
    reset_t record;
    resetting = 1;
    @(negedge gmii.tx_clk);
    bnt_model_tx_reset(PORT_A, 1);
    gmii.tx_rst_n = 0;
    for (int n = 0; n < edges; n++) begin
      @(posedge gmii.tx_clk);
      if (n == 0) begin
        record.first_ps = $time;
        first_edges.push_back($time);
      end
    end
    record.last_ps = $time;
    @(negedge gmii.tx_clk);
    gmii.tx_rst_n = 1;
    record.fall_ps = fall_ps;
    record.edges = edges;
    record.queued = 0;
    record.cut = 0;
    record.preamble = 0;
    resets.push_back(record);
    env.delay_ns(400);
    bnt_model_tx_reset(PORT_A, 0);
    resetting = 0;
  endtask

  task automatic gap_resets();
    virtual tb_gmii_if gmii = env.gmii[PORT_A];
    tb_rand_stream rng = new(1);
    longint fall_ps;
    int cycles;
    int edges;
    forever begin
      @(negedge gmii.tx_en);
      if (stop) return;
      fall_ps = $time;
      if (resetting || !rng.chance(GAP_PERCENT)) continue;
      resetting = 1;
      cycles = rng.range(FIRST_CYCLE, LAST_CYCLE);
      edges = rng.range(1, 2);
      #(fall_ps + longint'(cycles * CORE_PERIOD_PS) - LEAD_PS - $time);
      pulse(edges, fall_ps);
    end
  endtask

  task automatic random_resets();
    tb_rand_stream rng = new(2);
    int edges;
    forever begin
      env.delay_ns(rng.range(10_000, 70_000));
      if (stop) return;
      edges = rng.chance(80) ? rng.range(1, 2) : rng.range(3, 40);
      if (!resetting) pulse(edges, -1);
    end
  endtask

  // ---------------------------------------------------------------------------
  // WATCHERS
  // ---------------------------------------------------------------------------
  function bit reset_within(longint from_ps, longint to_ps);
    for (int i = first_edges.size() - 1; i >= 0; i--) begin
      if (first_edges[i] < from_ps) return 0;
      if (first_edges[i] <= to_ps) return 1;
    end
    return 0;
  endfunction

  // A frame cut on A must have met the first edge of a reset
  task automatic wire_watch();
    virtual tb_gmii_if gmii = env.gmii[PORT_A];
    tb_phy phy = env.phy[PORT_A];
    longint rise_ps;
    longint fall_ps;
    int whole_before;
    int cut_before;
    int whole;
    int cut;
    forever begin
      @(posedge gmii.tx_en);
      rise_ps = $time;
      whole_before = phy.out_log.size();
      cut_before = phy.cut_frames;
      @(negedge gmii.tx_en);
      fall_ps = $time;
      repeat (2) @(negedge gmii.tx_clk);
      whole = phy.out_log.size() - whole_before;
      cut = phy.cut_frames - cut_before;
      a_rise.push_back(rise_ps);
      a_fall.push_back(fall_ps);
      a_whole.push_back(whole == 1);
      if (whole + cut != 1)
        env.scoreboard.error($sformatf("A: frame from %0d to %0d ns seen whole %0d times, cut %0d",
                                       rise_ps / 1000, fall_ps / 1000, whole, cut));
      else if (cut == 1 && !reset_within(rise_ps, fall_ps))
        env.scoreboard.error($sformatf(
                             "A: frame of %0d ns that started at %0d ns ended without a good or inverted FCS, and no reset met it",
                             (fall_ps - rise_ps) / 1000, rise_ps / 1000));
    end
  endtask

  // Last beats of C, in the order of the frames
  task automatic c_end_watch();
    virtual tb_axis_if #(2) vif = env.source.vif;
    forever begin
      @(negedge vif.clk);
      if (vif.tvalid === 1'b1 && vif.tready === 1'b1 && vif.tlast === 1'b1)
        c_end_ps.push_back($time);
    end
  endtask

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  function void check_a(int a_start);
    tb_phy phy = env.phy[PORT_A];
    bytes_t frame;
    int id;
    int index;
    for (int i = a_start; i < phy.out_log.size(); i++) begin
      frame = phy.out_log[i];
      id = frame_id(frame, 1);
      if (phy.bad_log[i] || get16(frame, 12) != 16'h892F || !index_of.exists(id)) begin
        env.scoreboard.error($sformatf("A: %s frame at %0d ns that no copy for A matches: %s",
                                       phy.bad_log[i] ? "bad" : "good", phy.sfd_out_log[i] / 1000,
                                       describe(frame)));
        continue;
      end
      index = index_of[id];
      if (!same(frame, ring_bytes(index), copies[index].port == PORT_C))
        env.scoreboard.error($sformatf("A: frame at %0d ns differs from the copy of frame %0d of %s: %s",
                                       phy.sfd_out_log[i] / 1000, id,
                                       port_name(copies[index].port), describe(frame)));
      else if (copies[index].port == PORT_C && copies[index].seq_b >= 0 &&
               get16(frame, 16) != 16'(copies[index].seq_b))
        env.scoreboard.error($sformatf("A: frame %0d of C carries sequence number %0d, on B %0d",
                                       id, get16(frame, 16), copies[index].seq_b));
      copies[index].on_a++;
      if (copies[index].on_a > 1)
        env.scoreboard.error($sformatf("A: frame %0d of %s left %0d times", id,
                                       port_name(copies[index].port), copies[index].on_a));
    end
  endfunction

  function void check_b_c(int b_start, int c_start);
    tb_phy phy = env.phy[PORT_B];
    bytes_t frame;
    int id;
    int index;
    for (int i = b_start; i < phy.out_log.size(); i++) begin
      frame = phy.out_log[i];
      id = frame_id(frame, 1);
      if (phy.bad_log[i] || !index_of.exists(id) || copies[index_of[id]].port != PORT_C ||
          !same(frame, ring_bytes(index_of[id]), 1)) begin
        env.scoreboard.error($sformatf("B: frame at %0d ns that no frame of C matches: %s",
                                       phy.sfd_out_log[i] / 1000, describe(frame)));
        continue;
      end
      index = index_of[id];
      copies[index].delivered++;
      copies[index].seq_b = int'(get16(frame, 16));
    end
    for (int i = c_start; i < env.sink.out_log.size(); i++) begin
      frame = env.sink.out_log[i];
      id = frame_id(frame, 0);
      if (!index_of.exists(id) || copies[index_of[id]].port != PORT_B ||
          !same(frame, delivery_bytes(index_of[id]), 0)) begin
        env.scoreboard.error($sformatf("C: delivery at %0d ns that no frame of B matches: %0d bytes",
                                       env.sink.start_log[i] / 1000, frame.size()));
        continue;
      end
      copies[index_of[id]].delivered++;
    end
    foreach (copies[i])
      if (copies[i].delivered != 1)
        env.scoreboard.error($sformatf("frame %0d of %s left %s %0d times, expected once",
                                       frame_id(frames[i].bytes, copies[i].port == PORT_B),
                                       port_name(copies[i].port),
                                       copies[i].port == PORT_B ? "C" : "B", copies[i].delivered));
  endfunction

  // A copy that never left A is charged to the first reset whose inactive window does not end
  // before its ingress end. When that reset came after the copy's decision as well, the copy was
  // queued and then dropped or cut by it. Otherwise the copy was decided near the reset and may
  // have been dropped as one decided while the crossing was inactive.
  function void charge_missing(output int near);
    int index;
    near = 0;
    foreach (copies[i]) begin
      if (copies[i].on_a != 0) continue;
      index = -1;
      foreach (resets[r])
        if (resets[r].last_ps + RECOVER_PS > copies[i].end_ps) begin
          index = r;
          break;
        end
      if (index < 0) begin
        env.scoreboard.error($sformatf("A: frame %0d of %s ended at %0d ns, never left A, and no reset followed",
                                       frame_id(frames[i].bytes, copies[i].port == PORT_B),
                                       port_name(copies[i].port), copies[i].end_ps / 1000));
      end else if (resets[index].first_ps > copies[i].end_ps + DECIDE_PS) begin
        resets[index].queued++;
      end else begin
        near++;
      end
    end
  endfunction

  // What each reset met on the wire of A
  function void classify_resets();
    foreach (resets[r])
      foreach (a_rise[f])
        if (a_rise[f] < resets[r].first_ps && a_fall[f] >= resets[r].first_ps && !a_whole[f]) begin
          resets[r].cut = 1;
          resets[r].preamble = resets[r].first_ps - a_rise[f] <= PREAMBLE_PS;
        end
  endfunction

  task check_port_counters(int whole_a);
    bit [31:0] frames_a;
    bit [31:0] drops_a;
    bit [31:0] bad_a;
    bit [31:0] underrun_a;
    bit [31:0] frames_b;
    bit [31:0] drops_b;
    bit [31:0] frames_c;
    bit [31:0] drops_c;
    int from_b = 0;
    int from_c = 0;
    foreach (copies[i])
      if (copies[i].port == PORT_B) from_b++;
      else from_c++;
    env.reg_read(port_counter(PORT_A, CNT_TX_FRAMES), frames_a);
    env.reg_read(port_counter(PORT_A, CNT_TX_TAIL_DROP), drops_a);
    env.reg_read(port_counter(PORT_A, CNT_TX_BAD), bad_a);
    env.reg_read(port_counter(PORT_A, CNT_TX_UNDERRUN), underrun_a);
    env.reg_read(port_counter(PORT_B, CNT_TX_FRAMES), frames_b);
    env.reg_read(port_counter(PORT_B, CNT_TX_TAIL_DROP), drops_b);
    env.reg_read(port_counter(PORT_C, CNT_TX_FRAMES), frames_c);
    env.reg_read(port_counter(PORT_C, CNT_TX_TAIL_DROP), drops_c);
    $display("%t A: TX_FRAMES %0d, TX_TAIL_DROP %0d, TX_BAD %0d, TX_UNDERRUN %0d for %0d copies, %0d left whole",
             $time, frames_a, drops_a, bad_a, underrun_a, from_b + from_c, whole_a);
    if (frames_a != whole_a)
      env.scoreboard.error($sformatf("A: TX_FRAMES %0d, %0d frames left whole", frames_a, whole_a));
    if (frames_a + drops_a != from_b + from_c)
      env.scoreboard.error($sformatf("A: TX_FRAMES %0d and TX_TAIL_DROP %0d for %0d copies",
                                     frames_a, drops_a, from_b + from_c));
    if (bad_a != 0 || underrun_a != 0)
      env.scoreboard.error($sformatf("A: TX_BAD %0d, TX_UNDERRUN %0d", bad_a, underrun_a));
    if (frames_b != from_c || drops_b != 0)
      env.scoreboard.error($sformatf("B: TX_FRAMES %0d, TX_TAIL_DROP %0d for %0d frames of C",
                                     frames_b, drops_b, from_c));
    if (frames_c != from_b || drops_c != 0)
      env.scoreboard.error($sformatf("C: TX_FRAMES %0d, TX_TAIL_DROP %0d for %0d frames of B",
                                     frames_c, drops_c, from_b));
  endtask

  // ---------------------------------------------------------------------------
  // RUN
  // ---------------------------------------------------------------------------
  task run();
    tb_rand_stream rng = new(0);
    int a_start;
    int b_start;
    int c_start;
    int near;
    int gap_count[3] = '{0, 0, 0};
    int hits[3] = '{0, 0, 0};
    int preamble[3] = '{0, 0, 0};
    int queued_short = 0;
    int random_count = 0;
    int cut_count = 0;
    int low_cycles = 1000;
    int high_cycles = 0;
    int cycles;
    int c_frames = 0;

    env.reset_all();
    env.configure(MODE_DANH);
    env.wait_reboot();
    env.phy[PORT_A].cut_allowed = 1;
    a_start = env.phy[PORT_A].out_log.size();
    b_start = env.phy[PORT_B].out_log.size();
    c_start = env.sink.out_log.size();

    fork
      wire_watch();
      c_end_watch();
      gap_resets();
      random_resets();
    join_none
    for (int n = 0; n < BURSTS; n++) begin
      burst(rng);
      env.delay_ns(rng.range(0, 2000));
    end
    stop = 1;
    wait (!resetting);
    env.drain(200);
    env.phy[PORT_A].cut_allowed = 0;

    // Ingress ends
    foreach (copies[i])
      if (copies[i].port == PORT_B)
        copies[i].end_ps = frames[i].sfd_in_ps + longint'(frames[i].bytes.size() + 4) * 8000;
    foreach (c_order[k]) if (frames[c_order[k]].sent) c_frames++;
    if (c_end_ps.size() != c_order.size() || c_frames != c_order.size())
      env.scoreboard.error($sformatf("C: %0d frames sent, %0d last beats seen", c_order.size(),
                                     c_end_ps.size()));
    foreach (c_order[k]) if (k < c_end_ps.size()) copies[c_order[k]].end_ps = c_end_ps[k];

    // VERDICT
    check_b_c(b_start, c_start);
    check_a(a_start);
    classify_resets();
    charge_missing(near);
    foreach (resets[r]) begin
      if (resets[r].cut) cut_count++;
      // A cut frame is one of the copies charged to its reset
      if (resets[r].cut && resets[r].queued > 0) resets[r].queued--;
      if (resets[r].edges <= 2) queued_short += resets[r].queued;
      if (resets[r].fall_ps < 0) begin
        random_count++;
        continue;
      end
      cycles = int'((resets[r].first_ps - resets[r].fall_ps) / CORE_PERIOD_PS);
      if (cycles < low_cycles) low_cycles = cycles;
      if (cycles > high_cycles) high_cycles = cycles;
      gap_count[resets[r].edges]++;
      if (resets[r].preamble) preamble[resets[r].edges]++;
      if (resets[r].queued > 0) hits[resets[r].edges]++;
    end
    $display("%t %0d resets of A: %0d in the gap (%0d of one edge, %0d of two) %0d to %0d core cycles after o_a_tx_en fell, %0d at random points, %0d cut a frame",
             $time, resets.size(), gap_count[1] + gap_count[2], gap_count[1], gap_count[2],
             low_cycles, high_cycles, random_count, cut_count);
    $display("%t %0d copies for A, %0d left whole. Resets of one or two edges dropped %0d copies after their decision, and %0d copies were decided near a reset",
             $time, copies.size(), env.phy[PORT_A].out_log.size() - a_start, queued_short, near);
    $display("%t resets in the gap that cut the next frame in its preamble: %0d of one edge, %0d of two",
             $time, preamble[1], preamble[2]);
    $display("%t resets in the gap that dropped a copy decided before them: %0d of one edge, %0d of two",
             $time, hits[1], hits[2]);
    if (queued_short == 0)
      env.scoreboard.error("no reset of one or two edges dropped a copy for A after its decision");
    if (hits[1] == 0)
      env.scoreboard.error("no reset of one edge in the gap dropped a copy for A decided before it");
    if (hits[2] == 0)
      env.scoreboard.error("no reset of two edges in the gap dropped a copy for A decided before it");
    if (preamble[1] == 0 || preamble[2] == 0)
      env.scoreboard.error($sformatf("resets in the gap cut the next frame in its preamble %0d times with one edge, %0d with two",
                                     preamble[1], preamble[2]));
    check_port_counters(env.phy[PORT_A].out_log.size() - a_start);
    env.check_counters(0);
  endtask
endclass
