module tb_tc;

  import bnt_pkg::*;
  import bnt_ptp_pkg::*;
  import bnt_cfg_pkg::*;

  typedef bnt_fwd_pkg::event_t event_t;

  localparam longint WATCHDOG_CYCLES = 200_000;
  localparam int US_CYCLES = 384;
  localparam logic [31:0] LINK_A = 32'd1_000_000;  // 2^-16 ns
  localparam logic [31:0] LINK_B = 32'd2_500_000;
  localparam logic signed [31:0] ASYM_A = -32'sd30_000;
  localparam logic signed [31:0] ASYM_B = 32'sd70_000;
  localparam int TIMEOUT_US = 3;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                               clk;
  logic                                               rst_n;
  cfg_t                                               cfg;
  logic           [   NUM_RING-1:0][LINK_DELAY_W-1:0] link_delay;
  hdr_rec_t       [ NUM_EGRESS-1:0]                   hdr;
  logic           [ NUM_EGRESS-1:0]                   hdr_valid;
  ptp_fields_t    [ NUM_EGRESS-1:0]                   ptp;
  logic           [ NUM_EGRESS-1:0]                   ptp_valid;
  ptp_body_t      [ NUM_EGRESS-1:0]                   body;
  logic           [ NUM_EGRESS-1:0]                   body_valid;
  eof_rec_t       [ NUM_EGRESS-1:0]                   eof;
  logic           [ NUM_EGRESS-1:0]                   eof_valid;
  logic           [NUM_INGRESS-1:0]                   ctx_avail;
  ptp_ctx_t       [NUM_INGRESS-1:0]                   ctx_next;
  logic                                               gen_take;
  gen_ctx_t                                           gen_ctx;
  logic           [NUM_INGRESS-1:0]                   bind_valid;
  ctx_bind_t      [NUM_INGRESS-1:0]                   ctx_bind;
  logic                                               frame_free;
  handle_t                                            frame_free_handle;
  logic                                               ctx_free_valid;
  ptp_ctx_t                                           ctx_free;
  logic                                               park_valid;
  logic                                               park_ready;
  ptp_ctx_t                                           park_ctx;
  event_t                                             park_event;
  logic                                               unpark_valid;
  logic                                               unpark_ready;
  event_t                                             unpark_event;
  ptp_ctx_t       [ NUM_EGRESS-1:0]                   patch_ctx;
  ptp_patch_t     [ NUM_EGRESS-1:0]                   patch;
  logic           [ NUM_EGRESS-1:0]                   report_valid;
  egress_report_t [ NUM_EGRESS-1:0]                   report;
  logic           [ NUM_EGRESS-1:0]                   report_owed;
  logic           [ NUM_EGRESS-1:0][PTP_CTX_ENTRIES-1:0] ctx_hold;
  logic                                               gen_valid;
  logic                                               gen_ready;
  gen_req_t                                           gen_req;
  logic                                               sample_valid;
  sync_sample_t                                       sample;
  tc_ev_t                                             ev;

  bnt_tc u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_cfg              (cfg),
      .i_link_delay       (link_delay),
      .i_hdr              (hdr),
      .i_hdr_valid        (hdr_valid),
      .i_ptp              (ptp),
      .i_ptp_valid        (ptp_valid),
      .i_ptp_body         (body),
      .i_ptp_body_valid   (body_valid),
      .i_eof              (eof),
      .i_eof_valid        (eof_valid),
      .o_ctx_avail        (ctx_avail),
      .o_ctx_next         (ctx_next),
      .i_gen_take         (gen_take),
      .i_gen_ctx          (gen_ctx),
      .i_ctx_bind_valid   (bind_valid),
      .i_ctx_bind         (ctx_bind),
      .i_frame_free       (frame_free),
      .i_frame_free_handle(frame_free_handle),
      .o_ctx_free_valid   (ctx_free_valid),
      .o_ctx_free         (ctx_free),
      .i_park_valid       (park_valid),
      .o_park_ready       (park_ready),
      .i_park_ctx         (park_ctx),
      .i_park_event       (park_event),
      .o_unpark_valid     (unpark_valid),
      .i_unpark_ready     (unpark_ready),
      .o_unpark_event     (unpark_event),
      .i_patch_ctx        (patch_ctx),
      .o_patch            (patch),
      .i_report_valid     (report_valid),
      .i_report           (report),
      .i_report_owed      (report_owed),
      .i_ctx_hold         (ctx_hold),
      .o_gen_valid        (gen_valid),
      .i_gen_ready        (gen_ready),
      .o_gen_req          (gen_req),
      .o_sample_valid     (sample_valid),
      .o_sample           (sample),
      .o_ev               (ev)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // MONITORS
  // ---------------------------------------------------------------------------
  int       errors;
  longint   cycle;
  event_t   unpark_q        [$];
  longint   unpark_cycle_q  [$];
  gen_req_t gen_q           [$];
  ptp_ctx_t free_q          [$];
  sync_sample_t sample_q    [$];
  sync_sample_t empty_samples[$];
  int       n_samples;
  int       n_sync_held;
  int       n_fu_matched;
  int       n_fu_unmatched;
  int       n_fu_timeout;
  int       n_ctx_full;
  int       n_held_full;
  int       n_report_cancel;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (unpark_valid && unpark_ready) begin
        unpark_q.push_back(unpark_event);
        unpark_cycle_q.push_back(cycle);
      end
      if (gen_valid && gen_ready) begin
        gen_q.push_back(gen_req);
      end
      if (ctx_free_valid) begin
        free_q.push_back(ctx_free);
      end
      if (sample_valid) begin
        sample_q.push_back(sample);
        n_samples <= n_samples + 1;
      end
      n_sync_held     <= n_sync_held + int'(ev.sync_held);
      n_fu_matched    <= n_fu_matched + int'(ev.fu_matched);
      n_fu_unmatched  <= n_fu_unmatched + int'(ev.fu_unmatched);
      n_fu_timeout    <= n_fu_timeout + int'(ev.fu_timeout);
      n_ctx_full      <= n_ctx_full + int'(ev.ctx_full);
      n_held_full     <= n_held_full + int'(ev.held_full);
      n_report_cancel <= n_report_cancel + int'(ev.report_cancel);
      if (cycle > WATCHDOG_CYCLES) begin
        $fatal(1, "watchdog: %0d cycles", WATCHDOG_CYCLES);
      end
    end
  end

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  task automatic step(input int n = 1);
    repeat (n) @(posedge clk);
    #0.5;
  endtask

  // ---------------------------------------------------------------------------
  // STIMULUS HELPERS
  // ---------------------------------------------------------------------------
  typedef struct {
    port_e       port;
    logic [3:0]  msg;
    bit          two_step;
    rtime_t      rtime;
    tod_t        tod;
    logic [3:0]  epoch;
    logic [63:0] cf;
    logic [7:0]  domain;
    logic [79:0] src;
    logic [15:0] seq;
    logic [5:0]  offset;
    ptp_ts_t     origin;
    logic [7:0]  log_interval;
    bit          bad;
  } frame_t;

  function automatic frame_t make_frame(input port_e port, input logic [3:0] msg,
                                        input bit two_step, input logic [15:0] seq);
    frame_t f;
    f.port     = port;
    f.msg      = msg;
    f.two_step = two_step;
    f.rtime    = {$urandom(), $urandom()};
    f.tod      = '{sec: {16'($urandom()), $urandom()}, ns: 30'($urandom_range(999_999_999)),
                   subns: 16'($urandom())};
    f.epoch    = 4'($urandom());
    f.cf       = {16'h0, $urandom(), 16'h0};
    f.domain   = 8'(port) + 8'd4;
    f.src      = {48'hAC_DE_48_00_11_22, 16'(port), 16'h0001};
    f.seq      = seq;
    f.offset   = 6'd20;
    f.origin   = '{sec: 48'(1000 + seq), ns: $urandom_range(999_999_999)};
    f.log_interval = 8'($urandom_range(250));
    f.bad      = 1'b0;
    return f;
  endfunction

  // Header record; returns the context the frame took.
  task automatic send_hdr(input frame_t f, output ptp_ctx_t ctx, output bit took);
    int p = int'(f.port);
    hdr[p]          = '0;
    hdr[p].port     = f.port;
    hdr[p].cls      = (f.msg == PTP_FOLLOW_UP) ? CLASS_PTP_GENERAL : CLASS_PTP_EVENT;
    hdr[p].two_step = f.two_step;
    hdr[p].ptp_msg  = f.msg;
    hdr[p].ts.rtime = f.rtime;
    hdr[p].ts.tod   = f.tod;
    hdr[p].ts.epoch = f.epoch;
    hdr[p].ts_valid = 1'b1;
    ctx             = ctx_next[p];
    took            = ctx_avail[p] && (hdr[p].cls == CLASS_PTP_EVENT);
    hdr_valid[p]    = 1'b1;
    step();
    hdr_valid[p] = 1'b0;
  endtask

  task automatic send_bind(input int p, input ptp_ctx_t ctx, input handle_t handle,
                           input bit admit);
    ctx_bind[p]   = '{ctx: ctx, handle: handle, admit: admit};
    bind_valid[p] = 1'b1;
    step();
    bind_valid[p] = 1'b0;
  endtask

  task automatic send_ptp(input frame_t f);
    int p = int'(f.port);
    ptp[p]             = '0;
    ptp[p].msg_type    = f.msg;
    ptp[p].domain      = f.domain;
    ptp[p].flags       = f.two_step ? 16'h0200 : 16'h0;
    ptp[p].cf          = f.cf;
    ptp[p].src_port_id = f.src;
    ptp[p].seq_id      = f.seq;
    ptp[p].hdr_offset  = f.offset;
    ptp_valid[p]       = 1'b1;
    step();
    ptp_valid[p] = 1'b0;
  endtask

  task automatic send_end(input frame_t f);
    int p = int'(f.port);
    body[p]               = '0;
    body[p].ts            = f.origin;
    body[p].log_interval  = f.log_interval;
    eof[p]                = '0;
    eof[p].port           = f.port;
    eof[p].len            = 12'd80;
    eof[p].status.fcs_err = f.bad;
    body_valid[p]         = 1'b1;
    eof_valid[p]          = 1'b1;
    step();
    body_valid[p] = 1'b0;
    eof_valid[p]  = 1'b0;
  endtask

  // A whole event frame from A, B or C with its bind.
  task automatic send_event(input frame_t f, input handle_t handle, output ptp_ctx_t ctx,
                            output bit took);
    send_hdr(f, ctx, took);
    if (took) begin
      send_bind(int'(f.port), ctx, handle, 1'b1);
    end
    step(3);
    send_ptp(f);
    step(3);
    send_end(f);
  endtask

  task automatic send_follow_up(input frame_t f);
    ptp_ctx_t unused_ctx;
    bit       unused_took;
    send_hdr(f, unused_ctx, unused_took);
    step(2);
    send_ptp(f);
    step(2);
    send_end(f);
  endtask

  task automatic park(input ptp_ctx_t ctx, input event_t event_item);
    park_ctx   = ctx;
    park_event = event_item;
    park_valid = 1'b1;
    do step(); while (!park_ready);
    park_valid = 1'b0;
  endtask

  function automatic event_t make_event(input handle_t handle);
    event_t e;
    e                         = '0;
    e.copy[0].valid           = 1'b1;
    e.copy[0].req.port        = PORT_B;
    e.copy[0].req.desc.handle = handle;
    e.copy[1].valid           = 1'b1;
    e.copy[1].req.port        = PORT_C;
    e.copy[1].req.desc.handle = handle;
    e.frame_end               = 1'b1;
    e.release_valid           = 1'b1;
    e.handle                  = handle;
    return e;
  endfunction

  function automatic logic [63:0] link_asym(input port_e port);
    case (port)
      PORT_A:  return 64'(LINK_A) + 64'(signed'(ASYM_A));
      PORT_B:  return 64'(LINK_B) + 64'(signed'(ASYM_B));
      default: return 64'd0;
    endcase
  endfunction

  // The table answers a patch read within six cycles of its shared read port.
  task automatic read_patch(input int q, input ptp_ctx_t ctx, output ptp_patch_t value);
    patch_ctx[q] = ctx;
    step(8);
    value = patch[q];
  endtask

  // Reports of the ports in mask, each held by its path in the cycle before.
  task automatic present_reports(input egress_mask_t mask);
    for (int q = 0; q < NUM_EGRESS; q++) begin
      if (mask[q]) begin
        ctx_hold[q][report[q].ctx] = 1'b1;
      end
    end
    step();
    report_valid = mask;
    for (int q = 0; q < NUM_EGRESS; q++) begin
      if (mask[q]) begin
        ctx_hold[q][report[q].ctx] = 1'b0;
      end
    end
    step();
    report_valid = '0;
  endtask

  task automatic free_frame(input handle_t handle);
    frame_free_handle = handle;
    frame_free        = 1'b1;
    step();
    frame_free = 1'b0;
  endtask

  task automatic expect_free(input ptp_ctx_t ctx);
    step(4);
    check(free_q.size() == 1 && free_q[0] == ctx, $sformatf(
          "expected one free of ctx %0d, saw %0d frees", ctx, free_q.size()));
    free_q.delete();
  endtask

  // Expected servo sample of a Sync, with the Follow_Up's cf and origin if it was folded.
  function automatic sync_sample_t expected_sample(input frame_t sync_f, input bit folded,
                                                   input frame_t fu_f);
    sync_sample_t want;
    want.in_port     = sync_f.port;
    want.domain      = sync_f.domain;
    want.src_port_id = sync_f.src;
    want.seq_id      = sync_f.seq;
    want.in_tod      = sync_f.tod;
    want.in_epoch    = sync_f.epoch;
    want.origin      = folded ? fu_f.origin : sync_f.origin;
    want.corr        = sync_f.cf + (folded ? fu_f.cf : 64'd0) + link_asym(sync_f.port);
    return want;
  endfunction

  // The samples seen since the last call must be exactly those expected, in any order.
  task automatic expect_samples(input sync_sample_t want[$], input string what);
    step(24);
    check(sample_q.size() == want.size(), $sformatf(
          "%s: %0d samples, expected %0d", what, sample_q.size(), want.size()));
    foreach (want[i]) begin
      int found[$];
      found = sample_q.find_first_index(x) with (x == want[i]);
      check(found.size() == 1, $sformatf(
            "%s: no sample port %0d seq %0d corr %h origin %h tod %h epoch %0d", what,
            want[i].in_port, want[i].seq_id, want[i].corr, want[i].origin, want[i].in_tod,
            want[i].in_epoch));
      if (found.size() == 1) begin
        sample_q.delete(found[0]);
      end
    end
    sample_q.delete();
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  // Allocation, fill and free on every ingress port, the local take included.
  task automatic test_alloc_free();
    frame_t            f;
    ptp_ctx_t          ctx;
    ptp_ctx_t          seen  [$];
    bit                took;
    ptp_patch_t        value;
    logic       [63:0] want;
    sync_sample_t      samples[$];

    for (int p = 0; p < NUM_EGRESS; p++) begin
      f = make_frame(port_e'(p), PTP_SYNC, 1'b0, 16'(100 + p));
      send_event(f, handle_t'(10 + p), ctx, took);
      samples.push_back(expected_sample(f, 1'b0, f));
      check(took, "event frame found no entry");
      foreach (seen[i]) check(seen[i] != ctx, "entry handed out twice");
      seen.push_back(ctx);
      read_patch(p, ctx, value);
      want = f.cf + link_asym(f.port) - f.rtime;
      check(
          value.ready && value.op == PATCH_CF && value.base == want && value.hdr_offset == f.offset
            && value.msg_type == PTP_SYNC,
          $sformatf(
          "port %0d fill: ready %0b op %0d base %h, expected %h",
          p,
          value.ready,
          value.op,
          value.base,
          want
          ));
    end

    // local take
    check(ctx_avail[PORT_LOCAL], "no local entry");
    ctx = ctx_next[PORT_LOCAL];
    gen_ctx = '{op: PATCH_ORIGIN, msg_type: PTP_SYNC, hdr_offset: 6'd14, base: 64'h1234};
    gen_take = 1'b1;
    step();
    gen_take = 1'b0;
    foreach (seen[i]) check(seen[i] != ctx, "local entry handed out twice");
    send_bind(PORT_LOCAL, ctx, handle_t'(40), 1'b1);
    read_patch(0, ctx, value);
    check(value.ready && value.op == PATCH_ORIGIN && value.base == 64'h1234, "local entry data");
    expect_samples(samples, "one-step Syncs of A, B and C");

    // frees by handle
    for (int p = 0; p < NUM_EGRESS; p++) begin
      free_frame(handle_t'(10 + p));
      expect_free(seen[p]);
    end
    free_frame(handle_t'(40));
    expect_free(ctx);

    // a frame whose handle is not bound frees nothing
    free_frame(handle_t'(300));
    step(4);
    check(free_q.size() == 0, "free of an unbound handle");

    // admit low gives the entry back at once
    f = make_frame(PORT_B, PTP_DELAY_REQ, 1'b0, 16'd7);
    send_hdr(f, ctx, took);
    send_bind(PORT_B, ctx, handle_t'(55), 1'b0);
    expect_free(ctx);
    step(2);
    send_ptp(f);
    step(2);
    send_end(f);
    step(4);
    samples.delete();
    expect_samples(samples, "Delay_Req");
  endtask

  // Every entry taken: the next event frame counts ctx_full. The local port keeps its
  // pre-allocated entry, so A, B and C get one entry fewer than the table holds.
  task automatic test_ctx_full();
    frame_t   f;
    ptp_ctx_t ctx;
    bit       took;
    int       taken;
    int       full_before;

    taken = 0;
    full_before = n_ctx_full;
    for (int i = 0; i < PTP_CTX_ENTRIES + 2; i++) begin
      f = make_frame(port_e'(i % 3), PTP_DELAY_REQ, 1'b0, 16'(i));
      send_hdr(f, ctx, took);
      if (took) begin
        send_bind(i % 3, ctx, handle_t'(100 + i), 1'b1);
        taken++;
      end
      step(4);
      send_end(f);
      step(2);
    end
    step(4);
    check(taken == PTP_CTX_ENTRIES - 1, $sformatf(
          "%0d entries taken, expected %0d", taken, PTP_CTX_ENTRIES - 1));
    check(n_ctx_full - full_before == 3, $sformatf(
          "ctx_full counted %0d, expected 3", n_ctx_full - full_before));
    for (int i = 0; i < PTP_CTX_ENTRIES + 2; i++) begin
      free_frame(handle_t'(100 + i));
    end
    step(40);
    check(free_q.size() == PTP_CTX_ENTRIES - 1, $sformatf(
          "%0d frees, expected %0d", free_q.size(), PTP_CTX_ENTRIES - 1));
    free_q.delete();
    expect_samples(empty_samples, "Delay_Reqs");
  endtask

  // Two-step Sync, park, Follow_Up on the same port: folded and released with its copies.
  task automatic test_fold();
    frame_t            sync_f;
    frame_t            fu_f;
    frame_t            other_f;
    ptp_ctx_t          ctx;
    bit                took;
    ptp_patch_t        value;
    event_t            item;
    logic       [63:0] want;
    sync_sample_t      samples[$];

    sync_f = make_frame(PORT_A, PTP_SYNC, 1'b1, 16'd500);
    send_event(sync_f, handle_t'(200), ctx, took);
    item = make_event(handle_t'(200));
    park(ctx, item);
    step(10);
    check(unpark_q.size() == 0, "held Sync released before its Follow_Up");

    // the same key from the other ring port never matches
    other_f = sync_f;
    other_f.port = PORT_B;
    other_f.msg = PTP_FOLLOW_UP;
    send_follow_up(other_f);
    step(6);
    check(unpark_q.size() == 0, "Follow_Up from the other port matched");
    expect_samples(samples, "two-step Sync before its Follow_Up");

    fu_f = sync_f;
    fu_f.msg = PTP_FOLLOW_UP;
    fu_f.two_step = 1'b0;
    fu_f.cf = 64'h0000_0000_0123_4567;
    fu_f.origin = '{sec: 48'd777, ns: 32'd123_456_789};
    send_follow_up(fu_f);
    step(6);
    check(unpark_q.size() == 1 && unpark_q[0] == item, "matched Sync not released as parked");
    unpark_q.delete();
    unpark_cycle_q.delete();

    read_patch(1, ctx, value);
    want = sync_f.cf + link_asym(PORT_A) - sync_f.rtime + fu_f.cf;
    check(
        value.ready && value.op == PATCH_FOLD && value.base == want && value.origin == fu_f.origin,
        $sformatf(
        "fold: ready %0b op %0d base %h origin %h, expected base %h origin %h",
        value.ready,
        value.op,
        value.base,
        value.origin,
        want,
        fu_f.origin
        ));
    samples.push_back(expected_sample(sync_f, 1'b1, fu_f));
    expect_samples(samples, "folded two-step Sync");
    samples.delete();

    // Follow_Up seen before the park
    sync_f = make_frame(PORT_B, PTP_SYNC, 1'b1, 16'd501);
    send_event(sync_f, handle_t'(201), ctx, took);
    fu_f = sync_f;
    fu_f.msg = PTP_FOLLOW_UP;
    fu_f.cf = 64'h10;
    send_follow_up(fu_f);
    step(4);
    item = make_event(handle_t'(201));
    park(ctx, item);
    step(6);
    check(unpark_q.size() == 1 && unpark_q[0] == item, "early Follow_Up: Sync not released");
    samples.push_back(expected_sample(sync_f, 1'b1, fu_f));
    expect_samples(samples, "Sync folded before its park");
    unpark_q.delete();
    unpark_cycle_q.delete();

    free_frame(handle_t'(200));
    free_frame(handle_t'(201));
    step(6);
    free_q.delete();
  endtask

  // A held Sync whose Follow_Up never comes is released with every copy cleared.
  task automatic test_timeout();
    frame_t   sync_f;
    ptp_ctx_t ctx;
    bit       took;
    event_t   item;
    longint   start;
    longint   waited;

    sync_f = make_frame(PORT_C, PTP_SYNC, 1'b1, 16'd600);
    hdr_valid = '0;
    send_hdr(sync_f, ctx, took);
    send_bind(PORT_C, ctx, handle_t'(210), 1'b1);
    step(2);
    start = cycle;
    send_ptp(sync_f);
    step(3);
    send_end(sync_f);
    item = make_event(handle_t'(210));
    park(ctx, item);
    while (unpark_q.size() == 0 && cycle - start < (TIMEOUT_US + 2) * US_CYCLES) step();
    check(unpark_q.size() == 1, "held Sync not released by the timeout");
    if (unpark_q.size() == 1) begin
      waited = unpark_cycle_q[0] - start;
      check(
          !unpark_q[0].copy[0].valid && !unpark_q[0].copy[1].valid && unpark_q[0].release_valid
            && unpark_q[0].handle == handle_t'(210),
          "timed-out Sync keeps a copy");
      check(waited >= (TIMEOUT_US - 1) * US_CYCLES && waited <= TIMEOUT_US * US_CYCLES + 8,
            $sformatf(
            "timeout after %0d cycles, expected %0d to %0d",
            waited,
            (TIMEOUT_US - 1) * US_CYCLES,
            TIMEOUT_US * US_CYCLES + 8
            ));
    end
    unpark_q.delete();
    unpark_cycle_q.delete();
    free_frame(handle_t'(210));
    step(6);
    free_q.delete();
    expect_samples(empty_samples, "timed-out Sync");
  endtask

  // Nine held Syncs: the ninth finds no slot and its work item comes back cleared.
  task automatic test_held_full();
    frame_t   f              [NUM_HELD+1];
    ptp_ctx_t ctx            [NUM_HELD+1];
    bit       took;
    int       held_before;
    int       full_before;
    int       matched_before;
    sync_sample_t samples[$];

    held_before = n_sync_held;
    full_before = n_held_full;
    matched_before = n_fu_matched;
    cfg.fu_timeout_us = 16'd1000;
    for (int i = 0; i <= NUM_HELD; i++) begin
      f[i] = make_frame(port_e'(i % 3), PTP_SYNC, 1'b1, 16'(700 + i));
      send_event(f[i], handle_t'(220 + i), ctx[i], took);
    end
    step(4);
    check(n_sync_held - held_before == NUM_HELD, "sync_held count");
    check(n_held_full - full_before == 1, "held_full count");
    park(ctx[NUM_HELD], make_event(handle_t'(220 + NUM_HELD)));
    step(4);
    check(unpark_q.size() == 1 && !unpark_q[0].copy[0].valid && !unpark_q[0].copy[1].valid,
          "Sync without a slot not returned cleared");
    unpark_q.delete();
    unpark_cycle_q.delete();

    // Follow_Ups of all three ports in one cycle, then the parks
    for (int i = 0; i < 3; i++) begin
      frame_t fu_f = f[i];
      fu_f.msg = PTP_FOLLOW_UP;
      hdr[i] = '0;
      hdr[i].port = port_e'(i);
      hdr[i].cls = CLASS_PTP_GENERAL;
      hdr[i].ptp_msg = PTP_FOLLOW_UP;
      ptp[i] = '0;
      ptp[i].msg_type = PTP_FOLLOW_UP;
      ptp[i].domain = fu_f.domain;
      ptp[i].src_port_id = fu_f.src;
      ptp[i].seq_id = fu_f.seq;
      body[i] = '0;
      eof[i] = '0;
      fu_f.cf = '0;
      fu_f.origin = '0;
      samples.push_back(expected_sample(f[i], 1'b1, fu_f));
    end
    hdr_valid = '1;
    step();
    hdr_valid = '0;
    ptp_valid = '1;
    step();
    ptp_valid  = '0;
    body_valid = '1;
    eof_valid  = '1;
    step();
    body_valid = '0;
    eof_valid  = '0;
    step(4);
    check(n_fu_matched - matched_before == 3, $sformatf(
          "%0d of 3 Follow_Ups matched", n_fu_matched - matched_before));
    expect_samples(samples, "three folds in one cycle");
    for (int i = 0; i < NUM_HELD; i++) begin
      park(ctx[i], make_event(handle_t'(220 + i)));
    end
    step(6);
    check(unpark_q.size() == 3, $sformatf("%0d released, expected 3", unpark_q.size()));
    unpark_q.delete();
    unpark_cycle_q.delete();

    // the rest time out together
    cfg.fu_timeout_us = 16'd1;
    step(3 * US_CYCLES);
    check(unpark_q.size() == NUM_HELD - 3, $sformatf(
          "%0d timed out, expected %0d", unpark_q.size(), NUM_HELD - 3));
    foreach (unpark_q[i]) check(!unpark_q[i].copy[0].valid, "timed-out Sync keeps a copy");
    unpark_q.delete();
    unpark_cycle_q.delete();
    cfg.fu_timeout_us = 16'(TIMEOUT_US);
    for (int i = 0; i <= NUM_HELD; i++) begin
      free_frame(handle_t'(220 + i));
    end
    step(20);
    free_q.delete();
    expect_samples(empty_samples, "timed-out and slotless Syncs");
  endtask

  // One-step Sync leaving two-step ports: one Follow_Up request per port, even
  // when the three reports come in one cycle.
  task automatic test_reports();
    frame_t          f;
    ptp_ctx_t        ctx;
    bit              took;
    rtime_t          out_rtime[NUM_EGRESS];
    bit              got      [NUM_EGRESS];
    logic     [63:0] want;

    f = make_frame(PORT_A, PTP_SYNC, 1'b0, 16'd800);
    send_event(f, handle_t'(250), ctx, took);
    expect_samples('{expected_sample(f, 1'b0, f)}, "one-step Sync");
    gen_ready = 1'b0;
    for (int q = 0; q < NUM_EGRESS; q++) begin
      out_rtime[q] = f.rtime + rtime_t'(5_000_000 * (q + 1));
      report[q] = '{ctx: ctx, port: port_e'(q), two_step: 1'b1, ts: '0};
      report[q].ts.rtime = out_rtime[q];
    end
    present_reports(3'b111);
    step(12);
    check(gen_valid, "no Follow_Up request");
    for (int i = 0; i < 6; i++) begin
      gen_ready = (i % 2 == 1);
      step();
    end
    gen_ready = 1'b1;
    step(10);
    check(gen_q.size() == NUM_EGRESS, $sformatf("%0d Follow_Up requests, expected 3", gen_q.size()
          ));
    got = '{default: 0};
    foreach (gen_q[i]) begin
      int q;
      q = (gen_q[i].egress == 3'b001) ? 0 : (gen_q[i].egress == 3'b010) ? 1 :
          (gen_q[i].egress == 3'b100) ? 2 : -1;
      check(q >= 0, $sformatf("Follow_Up egress %b is not one port", gen_q[i].egress));
      if (q >= 0) begin
        got[q] = 1;
        want   = link_asym(PORT_A) - f.rtime + out_rtime[q];
        check(
            gen_q[i].kind == GEN_FOLLOW_UP && gen_q[i].cf == want && gen_q[i].ts == f.origin
              && gen_q[i].seq_id == f.seq && gen_q[i].src_port_id == f.src
              && gen_q[i].domain == f.domain && !gen_q[i].ctx_want
              && gen_q[i].log_interval == f.log_interval,
            $sformatf(
            "Follow_Up to %0d: cf %h ts %h, expected cf %h ts %h",
            q,
            gen_q[i].cf,
            gen_q[i].ts,
            want,
            f.origin
            ));
      end
    end
    check(got[0] && got[1] && got[2], "a port got no Follow_Up request");
    gen_q.delete();

    // a report without the step flag asks for nothing
    report[1].two_step = 1'b0;
    present_reports(3'b010);
    step(10);
    check(gen_q.size() == 0, "Follow_Up for a one-step copy");
    free_frame(handle_t'(250));
    step(6);
    free_q.delete();
  endtask

  // Two-step Sync from A, held, folded with its Follow_Up and released
  task automatic release_held_sync(input logic [15:0] seq, input handle_t handle,
                                   output ptp_ctx_t ctx);
    frame_t sync_f;
    frame_t fu_f;
    bit     took;

    sync_f = make_frame(PORT_A, PTP_SYNC, 1'b1, seq);
    send_event(sync_f, handle, ctx, took);
    park(ctx, make_event(handle));
    fu_f = sync_f;
    fu_f.msg = PTP_FOLLOW_UP;
    send_follow_up(fu_f);
    step(6);
    check(unpark_q.size() == 1, "held Sync not released");
    unpark_q.delete();
    unpark_cycle_q.delete();
    expect_samples('{expected_sample(sync_f, 1'b1, fu_f)}, "folded Sync");
  endtask

  // A released held Sync owes a report per two-step egress port; a free without
  // it counts report_cancel.
  task automatic test_report_cancel();
    ptp_ctx_t ctx;
    int       cancel_before;

    cancel_before = n_report_cancel;
    release_held_sync(16'd900, handle_t'(260), ctx);
    free_frame(handle_t'(260));
    step(6);
    check(n_report_cancel - cancel_before == 1, "report_cancel not counted");
    free_q.delete();
  endtask

  // With every owed report in, the free counts no report_cancel.
  task automatic test_report_none_owed();
    ptp_ctx_t ctx;
    int       cancel_before;

    cancel_before = n_report_cancel;
    release_held_sync(16'd1200, handle_t'(340), ctx);
    for (int q = 1; q < NUM_EGRESS; q++) begin
      report[q] = '{ctx: ctx, port: port_e'(q), two_step: 1'b1, ts: '0};
    end
    present_reports(3'b110);
    step(30);
    check(gen_q.size() == 2, $sformatf("%0d Follow_Up requests for two reports", gen_q.size()));
    gen_q.delete();
    free_frame(handle_t'(340));
    step(6);
    check(n_report_cancel == cancel_before, "report_cancel counted with every owed report in");
    free_q.delete();
  endtask

  // Report of a cut-through Sync before its end; bad park; superseded Sync; admit low
  // of a held Sync; release under backpressure.
  task automatic test_edges();
    frame_t   f;
    frame_t   g;
    frame_t   fu_f;
    ptp_ctx_t ctx;
    ptp_ctx_t ctx2;
    bit       took;
    event_t   item;
    event_t   empty;
    int       timeout_before;
    logic     [2:0] released;
    sync_sample_t samples[$];

    // the request waits for the Sync's origin
    f = make_frame(PORT_B, PTP_SYNC, 1'b0, 16'd1000);
    send_hdr(f, ctx, took);
    send_bind(PORT_B, ctx, handle_t'(300), 1'b1);
    step(2);
    send_ptp(f);
    step(3);
    report[2] = '{ctx: ctx, port: PORT_C, two_step: 1'b1, ts: '0};
    report[2].ts.rtime = f.rtime + 64'd9_000_000;
    present_reports(3'b100);
    step(20);
    check(gen_q.size() == 0, "Follow_Up asked before the Sync's origin was known");
    expect_samples(empty_samples, "Sync before its end");
    send_end(f);
    step(8);
    check(
        gen_q.size() == 1 && gen_q[0].ts == f.origin && gen_q[0].egress == 3'b100
          && gen_q[0].cf == link_asym(
        PORT_B) - f.rtime + f.rtime + 64'd9_000_000, "Follow_Up after the Sync's end");
    gen_q.delete();
    expect_samples('{expected_sample(f, 1'b0, f)}, "one-step Sync at its end");
    free_frame(handle_t'(300));

    // a bad Sync's park comes back at once and frees its slot
    f = make_frame(PORT_A, PTP_SYNC, 1'b1, 16'd1001);
    f.bad = 1'b1;
    send_event(f, handle_t'(301), ctx, took);
    empty = '0;
    empty.frame_end = 1'b1;
    empty.release_valid = 1'b1;
    empty.handle = handle_t'(301);
    park(ctx, empty);
    step(4);
    check(unpark_q.size() == 1 && unpark_q[0] == empty, "bad Sync not returned at once");
    expect_samples(empty_samples, "bad two-step Sync");
    unpark_q.delete();
    unpark_cycle_q.delete();
    free_frame(handle_t'(301));

    // a second Sync with the same key replaces the first
    timeout_before = n_fu_timeout;
    f = make_frame(PORT_C, PTP_SYNC, 1'b1, 16'd1002);
    send_event(f, handle_t'(302), ctx, took);
    item = make_event(handle_t'(302));
    park(ctx, item);
    g = f;
    g.rtime = f.rtime + 64'd1000;
    send_event(g, handle_t'(303), ctx2, took);
    step(4);
    check(
        unpark_q.size() == 1 && unpark_q[0].handle == handle_t'(302) && !unpark_q[0].copy[0].valid,
        "replaced Sync not released cleared");
    check(n_fu_timeout - timeout_before == 1, "replaced Sync not counted");
    unpark_q.delete();
    unpark_cycle_q.delete();
    fu_f = g;
    fu_f.msg = PTP_FOLLOW_UP;
    send_follow_up(fu_f);
    step(4);
    item = make_event(handle_t'(303));
    park(ctx2, item);
    step(4);
    check(unpark_q.size() == 1 && unpark_q[0] == item, "replacing Sync not released");
    expect_samples('{expected_sample(g, 1'b1, fu_f)}, "replacing Sync");
    unpark_q.delete();
    unpark_cycle_q.delete();
    free_frame(handle_t'(302));
    free_frame(handle_t'(303));

    // admit low after the reservation frees the slot
    f = make_frame(PORT_B, PTP_SYNC, 1'b1, 16'd1003);
    send_hdr(f, ctx, took);
    step(2);
    send_ptp(f);
    step(2);
    send_bind(PORT_B, ctx, handle_t'(304), 1'b0);
    step(2);
    send_end(f);
    step(6);
    expect_samples(empty_samples, "Sync not admitted");

    // releases under backpressure keep their order and values
    unpark_ready = 1'b0;
    for (int i = 0; i < 3; i++) begin
      f = make_frame(port_e'(i), PTP_SYNC, 1'b1, 16'(1010 + i));
      send_event(f, handle_t'(310 + i), ctx, took);
      park(ctx, make_event(handle_t'(310 + i)));
      fu_f = f;
      fu_f.msg = PTP_FOLLOW_UP;
      send_follow_up(fu_f);
      samples.push_back(expected_sample(f, 1'b1, fu_f));
    end
    step(10);
    for (int i = 0; i < 12; i++) begin
      unpark_ready = (i % 3 == 2);
      step();
    end
    unpark_ready = 1'b1;
    step(4);
    check(unpark_q.size() == 3, $sformatf("%0d of 3 released under backpressure", unpark_q.size()));
    foreach (unpark_q[i]) check(unpark_q[i].copy[0].valid, "released Sync lost its copies");
    released = '0;
    foreach (unpark_q[i]) begin
      int k = int'(unpark_q[i].handle) - 310;
      check(k >= 0 && k < 3 && !released[k] && unpark_q[i] == make_event(unpark_q[i].handle),
            $sformatf("work item of handle %0d changed under backpressure", unpark_q[i].handle));
      if (k >= 0 && k < 3) released[k] = 1'b1;
    end
    expect_samples(samples, "folds under release backpressure");
    unpark_q.delete();
    unpark_cycle_q.delete();
    for (int i = 0; i < 3; i++) begin
      free_frame(handle_t'(310 + i));
    end
    step(10);
    free_q.delete();
  endtask

  // An entry whose report a transmit path still owes is freed only after the report;
  // another entry freed meanwhile is not held up.
  task automatic test_report_owed();
    frame_t   f;
    frame_t   g;
    ptp_ctx_t ctx;
    ptp_ctx_t ctx2;
    bit       took;

    f = make_frame(PORT_A, PTP_SYNC, 1'b0, 16'd1100);
    send_event(f, handle_t'(320), ctx, took);
    g = make_frame(PORT_B, PTP_DELAY_REQ, 1'b0, 16'd1101);
    send_event(g, handle_t'(321), ctx2, took);
    expect_samples('{expected_sample(f, 1'b0, f)}, "Sync with a report owed");
    patch_ctx[2] = ctx;
    report_owed[2] = 1'b1;
    free_frame(handle_t'(320));
    free_frame(handle_t'(321));
    step(12);
    check(free_q.size() == 1 && free_q[0] == ctx2, $sformatf(
          "owed entry: %0d frees while the report was owed", free_q.size()));
    free_q.delete();
    report_owed[2] = 1'b0;
    expect_free(ctx);
  endtask

  // An entry that a transmit path still holds is neither freed nor handed out again
  // until the path lets it go, however long that takes.
  task automatic test_ctx_hold();
    frame_t   f;
    frame_t   g;
    ptp_ctx_t ctx;
    ptp_ctx_t ctx2;
    bit       took;

    f = make_frame(PORT_A, PTP_DELAY_REQ, 1'b0, 16'd1300);
    send_event(f, handle_t'(350), ctx, took);
    ctx_hold[0][ctx] = 1'b1;
    free_frame(handle_t'(350));
    for (int i = 0; i < 40; i++) begin
      g = make_frame(port_e'(i % 3), PTP_DELAY_REQ, 1'b0, 16'(1301 + i));
      send_event(g, handle_t'(351), ctx2, took);
      check(took && ctx2 != ctx, "held entry handed out again");
      free_frame(handle_t'(351));
      step(4);
    end
    check(free_q.find_first_index(x) with (x == ctx) .size() == 0, "held entry freed");
    free_q.delete();
    ctx_hold[0][ctx] = 1'b0;
    expect_free(ctx);
  endtask

  // A Follow_Up request whose entry read falls in any cycle around the fold of its
  // Sync carries the folded base; only a read before the fold request may see the
  // base without the Follow_Up's cf.
  localparam int FOLD_SWEEP = 12;

  task automatic test_fold_window();
    frame_t          sync_f;
    frame_t          fu_f;
    ptp_ctx_t        ctx;
    bit              took;
    longint          fold_cycle;
    longint          report_cycle;
    logic     [63:0] out_rtime;
    logic     [63:0] folded;
    logic     [63:0] unfolded;
    sync_sample_t    samples[$];

    gen_q.delete();
    for (int k = 0; k < FOLD_SWEEP; k++) begin
      sync_f = make_frame(PORT_A, PTP_SYNC, 1'b1, 16'(1200 + k));
      send_event(sync_f, handle_t'(330 + k), ctx, took);
      park(ctx, make_event(handle_t'(330 + k)));
      fu_f = sync_f;
      fu_f.msg = PTP_FOLLOW_UP;
      fu_f.two_step = 1'b0;
      fu_f.cf = 64'h0000_0000_0777_0000 + 64'(k);
      out_rtime = sync_f.rtime + 64'd4_000_000 + 64'(k);
      folded = link_asym(PORT_A) - sync_f.rtime + fu_f.cf + out_rtime;
      unfolded = link_asym(PORT_A) - sync_f.rtime + out_rtime;
      fold_cycle = -1;
      report_cycle = -1;
      ctx_hold[1][ctx] = 1'b1;
      fork
        send_follow_up(fu_f);
        begin
          @(posedge clk iff ptp_valid[0]);
          step(k);
          report[1] = '{ctx: ctx, port: PORT_B, two_step: 1'b1, ts: '0};
          report[1].ts.rtime = out_rtime;
          report_valid[1] = 1'b1;
          report_cycle = cycle;
          step();
          report_valid[1] = 1'b0;
          ctx_hold[1][ctx] = 1'b0;
        end
        begin
          // fold_valid as sampled at this edge, so cycle still names its cycle
          @(posedge clk iff u_dut.fold_valid[0]);
          fold_cycle = cycle;
        end
      join
      step(40);
      check(fold_cycle >= 0 && report_cycle >= 0, "fold window: no fold or no report");
      check(gen_q.size() == 1, $sformatf(
            "fold window %0d: %0d Follow_Up requests, expected 1", k, gen_q.size()));
      $display("fold window: report %0d cycles after the fold request", report_cycle - fold_cycle);
      if (gen_q.size() == 1) begin
        // the request reads the entry in the cycle after its report at the earliest
        if (report_cycle + 1 >= fold_cycle) begin
          check(gen_q[0].cf == folded, $sformatf(
                "fold window: report %0d cycles after the fold request, cf %h, expected %h",
                report_cycle - fold_cycle, gen_q[0].cf, folded));
        end else begin
          check(gen_q[0].cf == folded || gen_q[0].cf == unfolded, $sformatf(
                "fold window: report before the fold request, cf %h", gen_q[0].cf));
        end
      end
      gen_q.delete();
      check(unpark_q.size() == 1, "fold window: held Sync not released");
      unpark_q.delete();
      unpark_cycle_q.delete();
      samples.push_back(expected_sample(sync_f, 1'b1, fu_f));
      expect_samples(samples, "fold window");
      samples.delete();
      free_frame(handle_t'(330 + k));
      step(6);
      free_q.delete();
    end
  endtask

  // A runt Sync whose PTP header never came whole is ready at its bad end, so the
  // report of its copy to a two-step port is dropped and the entry goes free.
  task automatic test_runt_report();
    frame_t     f;
    ptp_ctx_t   ctx;
    bit         took;
    ptp_patch_t value;

    gen_q.delete();
    f = make_frame(PORT_A, PTP_SYNC, 1'b0, 16'd1400);
    f.bad = 1'b1;
    send_hdr(f, ctx, took);
    send_bind(PORT_A, ctx, handle_t'(360), 1'b1);
    report[1] = '{ctx: ctx, port: PORT_B, two_step: 1'b1, ts: '0};
    present_reports(3'b010);
    step(6);
    send_end(f);
    read_patch(1, ctx, value);
    check(value.ready && value.op == PATCH_NONE && value.hdr_offset == 6'd14, $sformatf(
          "runt Sync entry: ready %0b op %0d header offset %0d, expected 1, %0d, 14", value.ready,
          value.op, value.hdr_offset, PATCH_NONE));
    free_frame(handle_t'(360));
    step(40);
    check(gen_q.size() == 0, "Follow_Up asked for a runt Sync that ended bad");
    check(free_q.size() == 1 && free_q[0] == ctx, "runt Sync's entry not freed");
    free_q.delete();
    expect_samples(empty_samples, "runt Sync");
  endtask

  // Nothing stays allocated once every frame is freed.
  task automatic check_idle();
    step(10);
    check(u_dut.u_ctx.owned_r == '0, $sformatf("entries still owned: %h", u_dut.u_ctx.owned_r));
    for (int s = 0; s < NUM_HELD; s++) begin
      check(u_dut.u_held.state_r[s] == bnt_tc_pkg::SLOT_FREE, $sformatf("held slot %0d not free", s
            ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    errors            = 0;
    rst_n             = 1'b0;
    cfg               = '0;
    cfg.asym_a        = ASYM_A;
    cfg.asym_b        = ASYM_B;
    cfg.fu_timeout_us = 16'(TIMEOUT_US);
    cfg.two_step      = 3'b110;
    link_delay[0]     = LINK_A;
    link_delay[1]     = LINK_B;
    hdr               = '0;
    hdr_valid         = '0;
    ptp               = '0;
    ptp_valid         = '0;
    body              = '0;
    body_valid        = '0;
    eof               = '0;
    eof_valid         = '0;
    gen_take          = 1'b0;
    gen_ctx           = '0;
    bind_valid        = '0;
    ctx_bind          = '0;
    frame_free        = 1'b0;
    frame_free_handle = '0;
    park_valid        = 1'b0;
    park_ctx          = '0;
    park_event        = '0;
    unpark_ready      = 1'b1;
    patch_ctx         = '0;
    report_valid      = '0;
    report            = '0;
    report_owed       = '0;
    ctx_hold          = '0;
    gen_ready         = 1'b1;
    n_sync_held       = 0;
    n_fu_matched      = 0;
    n_fu_unmatched    = 0;
    n_fu_timeout      = 0;
    n_ctx_full        = 0;
    n_held_full       = 0;
    n_report_cancel   = 0;
    n_samples         = 0;
    step(5);
    rst_n = 1'b1;
    step(10);
    check(ctx_avail == '1, "entries not pre-allocated after reset");

    test_alloc_free();
    test_ctx_full();
    test_fold();
    test_timeout();
    test_held_full();
    test_reports();
    test_report_cancel();
    test_edges();
    test_report_owed();
    test_fold_window();
    test_ctx_hold();
    test_runt_report();
    test_report_none_owed();
    check_idle();

    step(10);
    check(n_samples == 17 + FOLD_SWEEP, $sformatf(
          "%0d servo samples, expected %0d", n_samples, 17 + FOLD_SWEEP));
    check(n_fu_unmatched == 1, $sformatf("fu_unmatched counted %0d, expected 1", n_fu_unmatched));
    check(n_fu_timeout == 2 + NUM_HELD - 3, $sformatf(
          "fu_timeout counted %0d, expected %0d", n_fu_timeout, 2 + NUM_HELD - 3));
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
