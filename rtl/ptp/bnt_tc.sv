// Transparent clock: context table, held two-step Syncs and Follow_Up requests.
module bnt_tc
  import bnt_pkg::*;
  import bnt_ptp_pkg::*;
  import bnt_cfg_pkg::*;
  import bnt_tc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input logic [NUM_RING-1:0][LINK_DELAY_W-1:0] i_link_delay,  // bnt_pdelay A, B
    // parser records of A, B, C
    input hdr_rec_t [NUM_EGRESS-1:0] i_hdr,
    input logic [NUM_EGRESS-1:0] i_hdr_valid,
    input ptp_fields_t [NUM_EGRESS-1:0] i_ptp,
    input logic [NUM_EGRESS-1:0] i_ptp_valid,
    input ptp_body_t [NUM_EGRESS-1:0] i_ptp_body,
    input logic [NUM_EGRESS-1:0] i_ptp_body_valid,
    input eof_rec_t [NUM_EGRESS-1:0] i_eof,
    input logic [NUM_EGRESS-1:0] i_eof_valid,
    // context allocation and release
    output logic [NUM_INGRESS-1:0] o_ctx_avail,
    output ptp_ctx_t [NUM_INGRESS-1:0] o_ctx_next,
    input logic i_gen_take,  // generator takes o_ctx_next[PORT_LOCAL]
    input gen_ctx_t i_gen_ctx,
    input logic [NUM_INGRESS-1:0] i_ctx_bind_valid,
    input ctx_bind_t [NUM_INGRESS-1:0] i_ctx_bind,
    input logic i_frame_free,
    input handle_t i_frame_free_handle,
    output logic o_ctx_free_valid,
    output ptp_ctx_t o_ctx_free,
    // held Syncs
    input logic i_park_valid,
    output logic o_park_ready,
    input ptp_ctx_t i_park_ctx,
    input bnt_fwd_pkg::event_t i_park_event,
    output logic o_unpark_valid,
    input logic i_unpark_ready,
    output bnt_fwd_pkg::event_t o_unpark_event,
    // transmit paths of A, B, C
    input ptp_ctx_t [NUM_EGRESS-1:0] i_patch_ctx,
    output ptp_patch_t [NUM_EGRESS-1:0] o_patch,
    input logic [NUM_EGRESS-1:0] i_report_valid,
    input egress_report_t [NUM_EGRESS-1:0] i_report,
    input logic [NUM_EGRESS-1:0] i_report_owed,  // path owes a report for i_patch_ctx
    input logic [NUM_EGRESS-1:0][PTP_CTX_ENTRIES-1:0] i_ctx_hold,  // entries a path can still report
    // Follow_Ups for two-step egress ports
    output logic o_gen_valid,
    input logic i_gen_ready,
    output gen_req_t o_gen_req,
    // servo samples
    output logic o_sample_valid,
    output sync_sample_t o_sample,
    output tc_ev_t o_ev
);

  // ---------------------------------------------------------------------------
  // DECLARATIONS
  // ---------------------------------------------------------------------------
  logic         [NUM_EGRESS-1:0]           rsv_valid;
  rsv_req_t     [NUM_EGRESS-1:0]           rsv;
  logic         [NUM_EGRESS-1:0]           fold_valid;
  fold_req_t    [NUM_EGRESS-1:0]           fold;
  logic         [NUM_EGRESS-1:0]           fu_wait_valid;
  ptp_ctx_t     [NUM_EGRESS-1:0]           fu_wait_ctx;
  logic                                    owed_valid;
  ptp_ctx_t                                owed_ctx;
  egress_mask_t                            owed_mask;
  logic         [NUM_EGRESS-1:0]           view_req;
  ptp_ctx_t     [NUM_EGRESS-1:0]           view_ctx;
  logic         [NUM_EGRESS-1:0]           view_grant;
  logic         [NUM_EGRESS-1:0]           view_valid;
  entry_view_t                             view;
  logic                                    ctx_free_valid;
  ptp_ctx_t                                ctx_free;
  logic         [NUM_EGRESS-1:0]           take;
  logic         [NUM_EGRESS-1:0]           fill;
  logic         [NUM_EGRESS-1:0]           frame_end;
  ptp_ts_t      [NUM_EGRESS-1:0]           end_origin;
  logic         [NUM_EGRESS-1:0][CF_W-1:0] link_asym;
  logic         [NUM_EGRESS-1:0]           fold_done;
  fold_req_t                               fold_done_req;
  logic         [NUM_EGRESS-1:0]           fold_good;
  logic         [          CF_W-1:0]       fold_done_base;
  fold_req_t    [NUM_EGRESS-1:0]           sample_fold;
  logic         [NUM_EGRESS-1:0][CF_W-1:0] sample_base;

  logic         [NUM_EGRESS-1:0]           ctx_full;
  logic                                    report_cancel;
  logic         [NUM_EGRESS-1:0]           sync_held;
  logic         [NUM_EGRESS-1:0]           held_full;
  logic         [NUM_EGRESS-1:0]           fu_matched;
  logic         [NUM_EGRESS-1:0]           fu_unmatched;
  logic         [  NUM_HELD-1:0]           fu_timeout;

  // ---------------------------------------------------------------------------
  // CONTEXT TABLE
  // ---------------------------------------------------------------------------
  bnt_tc_ctx u_ctx (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cfg              (i_cfg),
      .i_link_delay       (i_link_delay),
      .i_hdr              (i_hdr),
      .i_hdr_valid        (i_hdr_valid),
      .i_ptp              (i_ptp),
      .i_ptp_valid        (i_ptp_valid),
      .i_ptp_body         (i_ptp_body),
      .i_ptp_body_valid   (i_ptp_body_valid),
      .i_eof              (i_eof),
      .i_eof_valid        (i_eof_valid),
      .o_ctx_avail        (o_ctx_avail),
      .o_ctx_next         (o_ctx_next),
      .i_gen_take         (i_gen_take),
      .i_gen_ctx          (i_gen_ctx),
      .i_ctx_bind_valid   (i_ctx_bind_valid),
      .i_ctx_bind         (i_ctx_bind),
      .i_frame_free       (i_frame_free),
      .i_frame_free_handle(i_frame_free_handle),
      .o_ctx_free_valid   (ctx_free_valid),
      .o_ctx_free         (ctx_free),
      .o_rsv_valid        (rsv_valid),
      .o_rsv              (rsv),
      .i_fold_valid       (fold_valid),
      .i_fold             (fold),
      .i_owed_valid       (owed_valid),
      .i_owed_ctx         (owed_ctx),
      .i_owed_mask        (owed_mask),
      .i_view_req         (view_req),
      .i_view_ctx         (view_ctx),
      .o_view_grant       (view_grant),
      .o_view_valid       (view_valid),
      .o_view             (view),
      .i_patch_ctx        (i_patch_ctx),
      .o_patch            (o_patch),
      .i_report_valid     (i_report_valid),
      .i_report           (i_report),
      .i_report_owed      (i_report_owed),
      .i_ctx_hold         (i_ctx_hold),
      .i_fu_wait_valid    (fu_wait_valid),
      .i_fu_wait_ctx      (fu_wait_ctx),
      .o_ctx_full         (ctx_full),
      .o_report_cancel    (report_cancel),
      .o_take             (take),
      .o_fill             (fill),
      .o_end              (frame_end),
      .o_end_origin       (end_origin),
      .o_link_asym        (link_asym),
      .o_fold_valid       (fold_done),
      .o_fold             (fold_done_req),
      .o_fold_good        (fold_good),
      .o_fold_base        (fold_done_base)
  );

  assign o_ctx_free_valid = ctx_free_valid;
  assign o_ctx_free       = ctx_free;

  // ---------------------------------------------------------------------------
  // HELD SYNCS
  // ---------------------------------------------------------------------------
  bnt_tc_held u_held (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_hdr           (i_hdr),
      .i_hdr_valid     (i_hdr_valid),
      .i_ptp           (i_ptp),
      .i_ptp_valid     (i_ptp_valid),
      .i_ptp_body      (i_ptp_body),
      .i_ptp_body_valid(i_ptp_body_valid),
      .i_eof           (i_eof),
      .i_eof_valid     (i_eof_valid),
      .i_rsv_valid     (rsv_valid),
      .i_rsv           (rsv),
      .i_ctx_free_valid(ctx_free_valid),
      .i_ctx_free      (ctx_free),
      .i_park_valid    (i_park_valid),
      .o_park_ready    (o_park_ready),
      .i_park_ctx      (i_park_ctx),
      .i_park_event    (i_park_event),
      .o_unpark_valid  (o_unpark_valid),
      .i_unpark_ready  (i_unpark_ready),
      .o_unpark_event  (o_unpark_event),
      .o_fold_valid    (fold_valid),
      .o_fold          (fold),
      .o_owed_valid    (owed_valid),
      .o_owed_ctx      (owed_ctx),
      .o_owed_mask     (owed_mask),
      .o_sync_held     (sync_held),
      .o_held_full     (held_full),
      .o_fu_matched    (fu_matched),
      .o_fu_unmatched  (fu_unmatched),
      .o_fu_timeout    (fu_timeout)
  );

  // ---------------------------------------------------------------------------
  // FOLLOW_UP REQUESTS
  // ---------------------------------------------------------------------------
  bnt_tc_fu u_fu (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_report_valid  (i_report_valid),
      .i_report        (i_report),
      .i_ctx_free_valid(ctx_free_valid),
      .i_ctx_free      (ctx_free),
      .o_view_req      (view_req),
      .o_view_ctx      (view_ctx),
      .i_view_grant    (view_grant),
      .i_view_valid    (view_valid),
      .i_view          (view),
      .o_wait_valid    (fu_wait_valid),
      .o_wait_ctx      (fu_wait_ctx),
      .o_gen_valid     (o_gen_valid),
      .i_gen_ready     (i_gen_ready),
      .o_gen_req       (o_gen_req)
  );

  // ---------------------------------------------------------------------------
  // SERVO SAMPLES
  // ---------------------------------------------------------------------------
  // The table finishes one fold at a time, so every port sees the same fold data.
  always_comb begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      sample_fold[p] = fold_done_req;
      sample_base[p] = fold_done_base;
    end
  end

  bnt_tc_sample u_sample (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_hdr         (i_hdr),
      .i_ptp         (i_ptp),
      .i_eof         (i_eof),
      .i_take        (take),
      .i_fill        (fill),
      .i_end         (frame_end),
      .i_end_origin  (end_origin),
      .i_link_asym   (link_asym),
      .i_fold_valid  (fold_done),
      .i_fold        (sample_fold),
      .i_fold_good   (fold_good),
      .i_fold_base   (sample_base),
      .o_sample_valid(o_sample_valid),
      .o_sample      (o_sample)
  );

  // ---------------------------------------------------------------------------
  // COUNTER EVENTS
  // ---------------------------------------------------------------------------
  // Events of several ports or slots in one cycle are owed and paid out one strobe
  // per cycle, because each counter takes one strobe per cycle.
  localparam int NUM_EV = 7;
  localparam int EV_SYNC_HELD = 0;
  localparam int EV_FU_MATCHED = 1;
  localparam int EV_FU_TIMEOUT = 2;
  localparam int EV_FU_UNMATCHED = 3;
  localparam int EV_CTX_FULL = 4;
  localparam int EV_HELD_FULL = 5;
  localparam int EV_REPORT_CANCEL = 6;
  localparam int ARRIVE_W = $clog2(NUM_HELD + 1);
  localparam logic [EV_PEND_W-1:0] PEND_MAX = '1;

  function automatic logic [ARRIVE_W-1:0] count_ones(input logic [NUM_HELD-1:0] bits);
    count_ones = '0;
    for (int i = 0; i < NUM_HELD; i++) begin
      count_ones = count_ones + ARRIVE_W'(bits[i]);
    end
  endfunction

  logic [NUM_EV-1:0][ ARRIVE_W-1:0] arrive;
  logic [NUM_EV-1:0][EV_PEND_W-1:0] pend_r;
  logic [NUM_EV-1:0][  EV_PEND_W:0] total;

  always_comb begin
    arrive[EV_SYNC_HELD]     = count_ones(NUM_HELD'(sync_held));
    arrive[EV_FU_MATCHED]    = count_ones(NUM_HELD'(fu_matched));
    arrive[EV_FU_TIMEOUT]    = count_ones(fu_timeout);
    arrive[EV_FU_UNMATCHED]  = count_ones(NUM_HELD'(fu_unmatched));
    arrive[EV_CTX_FULL]      = count_ones(NUM_HELD'(ctx_full));
    arrive[EV_HELD_FULL]     = count_ones(NUM_HELD'(held_full));
    arrive[EV_REPORT_CANCEL] = ARRIVE_W'(report_cancel);
  end

  always_comb begin
    for (int k = 0; k < NUM_EV; k++) begin
      total[k] = (EV_PEND_W + 1)'(pend_r[k]) + (EV_PEND_W + 1)'(arrive[k])
          - (EV_PEND_W + 1)'(pend_r[k] != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
    end else begin
      for (int k = 0; k < NUM_EV; k++) begin
        pend_r[k] <= (total[k] > (EV_PEND_W + 1)'(PEND_MAX)) ? PEND_MAX : total[k][EV_PEND_W-1:0];
      end
    end
  end

  always_comb begin
    o_ev               = '0;
    o_ev.sync_held     = pend_r[EV_SYNC_HELD] != '0;
    o_ev.fu_matched    = pend_r[EV_FU_MATCHED] != '0;
    o_ev.fu_timeout    = pend_r[EV_FU_TIMEOUT] != '0;
    o_ev.fu_unmatched  = pend_r[EV_FU_UNMATCHED] != '0;
    o_ev.ctx_full      = pend_r[EV_CTX_FULL] != '0;
    o_ev.held_full     = pend_r[EV_HELD_FULL] != '0;
    o_ev.report_cancel = pend_r[EV_REPORT_CANCEL] != '0;
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar k = 0; k < NUM_EV; k++) begin : g_ev_assert
    a_event_not_lost :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        total[k] <= (EV_PEND_W + 1)'(PEND_MAX));
  end
`endif

endmodule
