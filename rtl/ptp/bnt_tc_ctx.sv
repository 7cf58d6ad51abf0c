// PTP context table: allocation, fill, fold, free and the shared read port.
module bnt_tc_ctx
  import bnt_pkg::*;
  import bnt_ptp_pkg::*;
  import bnt_cfg_pkg::*;
  import bnt_tc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the delay asymmetries are used
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_RING-1:0][LINK_DELAY_W-1:0] i_link_delay,
    // parser records of A, B, C
    /* verilator lint_off UNUSEDSIGNAL */  // class, step flag, message type and timestamp only
    input hdr_rec_t [NUM_EGRESS-1:0] i_hdr,
    input logic [NUM_EGRESS-1:0] i_hdr_valid,
    input ptp_fields_t [NUM_EGRESS-1:0] i_ptp,
    input logic [NUM_EGRESS-1:0] i_ptp_valid,
    input ptp_body_t [NUM_EGRESS-1:0] i_ptp_body,
    input logic [NUM_EGRESS-1:0] i_ptp_body_valid,
    input eof_rec_t [NUM_EGRESS-1:0] i_eof,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_EGRESS-1:0] i_eof_valid,
    // allocation and release
    output logic [NUM_INGRESS-1:0] o_ctx_avail,
    output ptp_ctx_t [NUM_INGRESS-1:0] o_ctx_next,
    input logic i_gen_take,
    input gen_ctx_t i_gen_ctx,
    input logic [NUM_INGRESS-1:0] i_ctx_bind_valid,
    input ctx_bind_t [NUM_INGRESS-1:0] i_ctx_bind,
    input logic i_frame_free,
    input handle_t i_frame_free_handle,
    output logic o_ctx_free_valid,
    output ptp_ctx_t o_ctx_free,
    // held slots
    output logic [NUM_EGRESS-1:0] o_rsv_valid,
    output rsv_req_t [NUM_EGRESS-1:0] o_rsv,
    input logic [NUM_EGRESS-1:0] i_fold_valid,
    input fold_req_t [NUM_EGRESS-1:0] i_fold,
    input logic i_owed_valid,
    input ptp_ctx_t i_owed_ctx,
    input egress_mask_t i_owed_mask,
    // Follow_Up requests, read through the shared port
    input logic [NUM_EGRESS-1:0] i_view_req,
    input ptp_ctx_t [NUM_EGRESS-1:0] i_view_ctx,
    output logic [NUM_EGRESS-1:0] o_view_grant,
    output logic [NUM_EGRESS-1:0] o_view_valid,
    output entry_view_t o_view,
    // transmit paths
    input ptp_ctx_t [NUM_EGRESS-1:0] i_patch_ctx,
    output ptp_patch_t [NUM_EGRESS-1:0] o_patch,
    input logic [NUM_EGRESS-1:0] i_report_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // context, port and step flag only
    input egress_report_t [NUM_EGRESS-1:0] i_report,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_EGRESS-1:0] i_report_owed,
    input logic [NUM_EGRESS-1:0][PTP_CTX_ENTRIES-1:0] i_ctx_hold,
    input logic [NUM_EGRESS-1:0] i_fu_wait_valid,
    input ptp_ctx_t [NUM_EGRESS-1:0] i_fu_wait_ctx,
    output logic [NUM_EGRESS-1:0] o_ctx_full,
    output logic o_report_cancel,
    // frame events and folds for the servo samples
    output logic [NUM_EGRESS-1:0] o_take,
    output logic [NUM_EGRESS-1:0] o_fill,
    output logic [NUM_EGRESS-1:0] o_end,
    output ptp_ts_t [NUM_EGRESS-1:0] o_end_origin,
    output logic [NUM_EGRESS-1:0][CF_W-1:0] o_link_asym,
    output logic [NUM_EGRESS-1:0] o_fold_valid,  // fold done
    output fold_req_t o_fold,
    output logic [NUM_EGRESS-1:0] o_fold_good,  // a cycle later
    output logic [CF_W-1:0] o_fold_base
);

  localparam int ENTRIES = PTP_CTX_ENTRIES;
  localparam int HALF_W = CF_W / 2;
  localparam int SLOT_W = 2;
  localparam logic [SLOT_W-1:0] SLOT_OWN = SLOT_W'(NUM_EGRESS);  // fold or Follow_Up read

  typedef logic [CF_W-1:0] cf_t;
  typedef logic [HALF_W-1:0] half_t;

  typedef enum logic [1:0] {
    READ_PATCH = 2'd0,
    READ_FOLD  = 2'd1,
    READ_VIEW  = 2'd2
  } read_kind_e;

  // ---------------------------------------------------------------------------
  // DECLARATIONS
  // ---------------------------------------------------------------------------
  // entry control
  logic [ENTRIES-1:0] alloc_r;  // pre-allocated or owned
  logic [ENTRIES-1:0] owned_r;
  logic [ENTRIES-1:0] bound_r;  // frame handle known
  logic [ENTRIES-1:0] pend_r;  // to be freed
  logic [ENTRIES-1:0] ready_r;  // base and origin written
  logic [ENTRIES-1:0] known_r;  // frame end seen and its origin written
  logic [ENTRIES-1:0] bad_r;
  egress_mask_t [ENTRIES-1:0] owed_r;  // reports owed for Follow_Ups
  patch_op_e [ENTRIES-1:0] op_r;
  port_e [ENTRIES-1:0] in_port_r;
  logic [ENTRIES-1:0][3:0] msg_type_r;
  logic [ENTRIES-1:0][5:0] hdr_offset_r;
  logic [ENTRIES-1:0][7:0] log_interval_r;  // the Sync's logMessageInterval
  handle_t [ENTRIES-1:0] handle_r;

  // allocation
  logic [NUM_INGRESS-1:0] avail_r;
  ptp_ctx_t [NUM_INGRESS-1:0] next_r;
  logic [NUM_INGRESS-1:0] take;
  logic refill_need;
  port_e refill_port;
  logic refill_spare;
  ptp_ctx_t refill_entry;
  logic refill;
  logic [NUM_EGRESS-1:0][5:0] take_offset;

  // free
  logic [ENTRIES-1:0] free_hit;
  logic [ENTRIES-1:0] report_held;  // a path or the Follow_Up stage still needs it
  logic [ENTRIES-1:0] free_ready;
  logic free_go;
  ptp_ctx_t free_sel;
  logic free_valid_r;
  ptp_ctx_t free_ctx_r;
  logic cancel_r;

  // frame of each ingress port
  logic [NUM_EGRESS-1:0] cur_valid_r;
  logic [NUM_EGRESS-1:0] cur_filled_r;
  logic [NUM_EGRESS-1:0] cur_hold_r;
  ptp_ctx_t [NUM_EGRESS-1:0] cur_ctx_r;
  tstamp_t [NUM_EGRESS-1:0] cur_ts_r;
  ptp_ts_t [NUM_EGRESS-1:0] body_r;
  logic [NUM_EGRESS-1:0][7:0] body_interval_r;
  logic [NUM_EGRESS-1:0] own_valid;
  logic [NUM_EGRESS-1:0] own_filled;
  logic [NUM_EGRESS-1:0] own_hold;
  ptp_ctx_t [NUM_EGRESS-1:0] own_ctx;
  tstamp_t [NUM_EGRESS-1:0] own_ts;
  logic [NUM_EGRESS-1:0] fill_go;
  logic [NUM_EGRESS-1:0] end_go;
  ptp_ts_t [NUM_EGRESS-1:0] end_origin;
  logic [NUM_EGRESS-1:0][7:0] end_interval;
  logic [NUM_EGRESS-1:0] rsv_valid_r;
  rsv_req_t [NUM_EGRESS-1:0] rsv_r;

  // fill pipeline
  cf_t [NUM_RING:0] link_asym_r;  // link delay plus asymmetry, A, B, C
  logic [NUM_EGRESS-1:0] f1_valid_r;
  ptp_ctx_t [NUM_EGRESS-1:0] f1_ctx_r;
  cf_t [NUM_EGRESS-1:0] f1_la_r;
  cf_t [NUM_EGRESS-1:0] f1_rtime_r;
  cf_t [NUM_EGRESS-1:0] f1_nrt;
  cf_t [NUM_EGRESS-1:0] f0_sum;
  cf_t [NUM_EGRESS-1:0] f0_carry;
  cf_t [NUM_EGRESS-1:0] f1_sum_r;  // carry-save form of cf + link delay - rtime
  cf_t [NUM_EGRESS-1:0] f1_carry_r;
  logic [NUM_EGRESS-1:0] f2_valid_r;  // base write waiting for its port
  ptp_ctx_t [NUM_EGRESS-1:0] f2_ctx_r;
  half_t [NUM_EGRESS-1:0] f2_base_lo_r;
  logic [NUM_EGRESS-1:0] f2_base_cy_r;
  half_t [NUM_EGRESS-1:0] f2_base_hi_r;  // high half without a carry in
  half_t [NUM_EGRESS-1:0] f2_base_hi_inc_r;  // and with one
  half_t [NUM_EGRESS-1:0] f2_fu_lo_r;
  logic [NUM_EGRESS-1:0] f2_fu_cy_r;
  half_t [NUM_EGRESS-1:0] f2_fu_hi_r;
  half_t [NUM_EGRESS-1:0] f2_fu_hi_inc_r;
  cf_t [NUM_EGRESS-1:0] fill_base;
  cf_t [NUM_EGRESS-1:0] fill_fu_base;

  // frame end writes
  logic [NUM_EGRESS-1:0] end_pend_r;  // origin write waiting for its port
  ptp_ctx_t [NUM_EGRESS-1:0] end_ctx_r;

  // generator take
  logic gen_pend_r;
  ptp_ctx_t gen_ctx_r;
  cf_t gen_base_r;

  // fold pipeline
  logic [NUM_EGRESS-1:0] fp_valid_r;  // fold waiting or in flight
  fold_req_t [NUM_EGRESS-1:0] fp_r;
  logic [NUM_EGRESS-1:0] fp_wait;  // not yet read
  logic [NUM_EGRESS-1:0] fp_issued_r;
  cf_t rd1_cf_r;  // Follow_Up cf of the fold being read
  cf_t fold_cf;
  fold_req_t w_fold;
  ptp_ctx_t fold_ctx;  // entry of the next fold to read
  logic w_valid_r;
  port_e w_port_r;
  ptp_ctx_t w_ctx_r;
  half_t w_base_lo_r;
  logic w_base_cy_r;
  half_t w_base_hi_r;
  half_t w_base_hi_inc_r;
  half_t w_fu_lo_r;
  logic w_fu_cy_r;
  half_t w_fu_hi_r;
  half_t w_fu_hi_inc_r;
  cf_t fold_base;
  cf_t fold_fu_base;
  logic [NUM_EGRESS-1:0] fold_good_r;
  cf_t fold_base_r;

  // data parts and their write requests
  logic [NUM_WR-1:0] base_req;
  ptp_ctx_t [NUM_WR-1:0] base_req_ctx;
  logic [NUM_WR-1:0][BASE_W-1:0] base_req_data;
  logic [NUM_WR-1:0] base_grant;
  logic [BASE_W-1:0] base_rdata;
  logic [NUM_WR-1:0] origin_req;
  ptp_ctx_t [NUM_WR-1:0] origin_req_ctx;
  logic [NUM_WR-1:0][ORIGIN_W-1:0] origin_req_data;
  logic [NUM_WR-1:0] origin_grant;
  logic [ORIGIN_W-1:0] origin_rdata;
  cf_t rd_base;
  cf_t rd_fu_base;
  ptp_ts_t rd_origin;
  sync_key_t rd_key;

  // shared read port
  logic [SLOT_W-1:0] slot_r;
  logic own_slot;
  logic fold_issue;
  port_e fold_sel;
  logic [NUM_EGRESS-1:0] view_want;
  egress_mask_t view_pick;
  logic view_issue;
  port_e view_sel;
  logic [PORT_W-1:0] view_last_r;
  logic [NUM_EGRESS-1:0] view_busy_r;  // read granted, answer not yet given
  ptp_ctx_t view_ctx;
  ptp_ctx_t patch_ctx;
  logic rd_en;
  ptp_ctx_t rd_ctx;
  read_kind_e rd_kind;
  port_e rd_port;
  logic rd1_valid_r;
  read_kind_e rd1_kind_r;
  port_e rd1_port_r;
  ptp_ctx_t rd1_ctx_r;
  logic rd1_ready_r;
  logic rd1_owned_r;
  logic rd1_known_r;
  logic rd1_bad_r;
  patch_op_e rd1_op_r;
  port_e rd1_in_port_r;
  logic [3:0] rd1_msg_type_r;
  logic [5:0] rd1_hdr_offset_r;
  logic [7:0] rd1_log_interval_r;
  logic rd1_ready;
  ptp_patch_t [NUM_EGRESS-1:0] patch_r;
  ptp_ctx_t [NUM_EGRESS-1:0] patch_ctx_r;
  logic view_valid_r;
  port_e view_port_r;
  ptp_ctx_t view_ctx_r;
  entry_view_t view_r;

  // an entry goes not ready or away in this cycle
  function automatic logic drop_now(
      input ptp_ctx_t ctx, input logic free_go_now, input ptp_ctx_t free_ctx,
      input logic [NUM_EGRESS-1:0] fold_valid, input fold_req_t [NUM_EGRESS-1:0] fold);
    drop_now = free_go_now && (free_ctx == ctx);
    for (int q = 0; q < NUM_EGRESS; q++) begin
      if (fold_valid[q] && (fold[q].ctx == ctx)) begin
        drop_now = 1'b1;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // PRE-ALLOCATION
  // ---------------------------------------------------------------------------
  // One port is refilled per cycle. Event frames of a port are far more than four
  // cycles apart, so a port never finds its entry missing because of this.
  for (genvar p = 0; p < NUM_EGRESS; p++) begin : g_take
    assign take[p] = i_hdr_valid[p] && (i_hdr[p].cls == CLASS_PTP_EVENT) && i_hdr[p].ts_valid
        && avail_r[p];
    assign o_ctx_full[p] = i_hdr_valid[p] && (i_hdr[p].cls == CLASS_PTP_EVENT)
        && i_hdr[p].ts_valid && !avail_r[p];
  end
  assign take[PORT_LOCAL] = i_gen_take && avail_r[PORT_LOCAL];

  always_comb begin
    refill_need = 1'b0;
    refill_port = PORT_A;
    for (int p = NUM_INGRESS - 1; p >= 0; p--) begin
      if (!avail_r[p]) begin
        refill_need = 1'b1;
        refill_port = port_e'(p);
      end
    end
    refill_spare = 1'b0;
    refill_entry = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!alloc_r[e]) begin
        refill_spare = 1'b1;
        refill_entry = PTP_CTX_W'(e);
      end
    end
  end

  assign refill = refill_need && refill_spare;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      avail_r <= '0;
      next_r  <= '0;
    end else begin
      for (int p = 0; p < NUM_INGRESS; p++) begin
        if (take[p]) begin
          avail_r[p] <= 1'b0;
        end
        if (refill && (refill_port == port_e'(p))) begin
          avail_r[p] <= 1'b1;
          next_r[p]  <= refill_entry;
        end
      end
    end
  end

  assign o_ctx_avail = avail_r;
  assign o_ctx_next  = next_r;

  // The PTP header's place is known from the tags at the take, so a runt whose header
  // never comes whole still shows the patch stage where its flagField lies.
  always_comb begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      take_offset[p] = 6'd14 + (i_hdr[p].vlan ? 6'd4 : 6'd0) + (i_hdr[p].hsr ? 6'd6 : 6'd0);
    end
  end

  // ---------------------------------------------------------------------------
  // FREE
  // ---------------------------------------------------------------------------
  // Frees are collected in pend_r and go out one per cycle, so that the entry stays
  // out of the free vector until every listener has seen its strobe. The buffer can
  // free a short frame before its copies have left the transmit paths, so an entry
  // that a path still holds waits in pend_r until the path lets it go. A two-step
  // report then holds the entry until the Follow_Up request has read it, because
  // the hold drops in the cycle the report is issued.
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      free_hit[e] = i_frame_free && bound_r[e] && !pend_r[e]
          && (handle_r[e] == i_frame_free_handle);
      report_held[e] = 1'b0;
      for (int p = 0; p < NUM_EGRESS; p++) begin
        if (i_ctx_hold[p][e]) begin
          report_held[e] = 1'b1;
        end
        if (i_report_owed[p] && (i_patch_ctx[p] == PTP_CTX_W'(e))) begin
          report_held[e] = 1'b1;
        end
        if (i_report_valid[p] && i_report[p].two_step && (i_report[p].ctx == PTP_CTX_W'(e))) begin
          report_held[e] = 1'b1;
        end
        if (i_fu_wait_valid[p] && (i_fu_wait_ctx[p] == PTP_CTX_W'(e))) begin
          report_held[e] = 1'b1;
        end
      end
    end
    free_ready = pend_r & ~report_held;
    free_go    = |free_ready;
    free_sel   = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (free_ready[e]) begin
        free_sel = PTP_CTX_W'(e);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_valid_r <= 1'b0;
      free_ctx_r   <= '0;
      cancel_r     <= 1'b0;
    end else begin
      free_valid_r <= free_go;
      free_ctx_r   <= free_sel;
      cancel_r     <= free_go && (owed_r[free_sel] != '0);
    end
  end

  assign o_ctx_free_valid = free_valid_r;
  assign o_ctx_free       = free_ctx_r;
  assign o_report_cancel  = cancel_r;

  // ---------------------------------------------------------------------------
  // FRAME OF EACH INGRESS PORT
  // ---------------------------------------------------------------------------
  // A record that comes with the header record of a new frame belongs to the new
  // frame, except the end record, which always closes the frame before.
  always_comb begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      own_valid[p] = take[p] || (cur_valid_r[p] && !i_hdr_valid[p]);
      own_ctx[p] = take[p] ? next_r[p] : cur_ctx_r[p];
      own_filled[p] = !take[p] && cur_filled_r[p];
      own_hold[p] = take[p] ? (i_hdr[p].two_step && (i_hdr[p].ptp_msg == PTP_SYNC)) : cur_hold_r[p];
      own_ts[p] = take[p] ? i_hdr[p].ts : cur_ts_r[p];
      fill_go[p]    = i_ptp_valid[p] && own_valid[p] && !own_filled[p]
          && !(free_go && (free_sel == own_ctx[p]));
      end_go[p] = i_eof_valid[p] && cur_valid_r[p] && !(free_go && (free_sel == cur_ctx_r[p]));
      end_origin[p] = i_ptp_body_valid[p] ? i_ptp_body[p].ts : body_r[p];
      end_interval[p] = i_ptp_body_valid[p] ? i_ptp_body[p].log_interval : body_interval_r[p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r  <= '0;
      cur_filled_r <= '0;
      cur_hold_r   <= '0;
      rsv_valid_r  <= '0;
    end else begin
      for (int p = 0; p < NUM_EGRESS; p++) begin
        if (take[p]) begin
          cur_valid_r[p]  <= 1'b1;
          cur_filled_r[p] <= fill_go[p];
          cur_hold_r[p]   <= own_hold[p];
        end else if (i_hdr_valid[p] || i_eof_valid[p]) begin
          cur_valid_r[p] <= 1'b0;
        end else if (fill_go[p]) begin
          cur_filled_r[p] <= 1'b1;
        end
        if (!take[p] && free_go && (free_sel == cur_ctx_r[p])) begin
          cur_valid_r[p] <= 1'b0;
        end
        rsv_valid_r[p] <= fill_go[p] && own_hold[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      if (take[p]) begin
        cur_ctx_r[p] <= next_r[p];
        cur_ts_r[p]  <= i_hdr[p].ts;
      end
      if (i_ptp_body_valid[p]) begin
        body_r[p]          <= i_ptp_body[p].ts;
        body_interval_r[p] <= i_ptp_body[p].log_interval;
      end
      if (fill_go[p]) begin
        rsv_r[p].ctx <= own_ctx[p];
        rsv_r[p].key <= '{
            domain: i_ptp[p].domain,
            src_port_id: i_ptp[p].src_port_id,
            seq_id: i_ptp[p].seq_id
        };
        rsv_r[p].ts <= own_ts[p];
      end
    end
  end

  assign o_rsv_valid = rsv_valid_r;
  assign o_rsv       = rsv_r;

  // ---------------------------------------------------------------------------
  // FILL
  // ---------------------------------------------------------------------------
  // base = cf + link delay + asymmetry - ingress time, and the Follow_Up base without
  // the cf. The three operands are reduced by a carry-save row, then added in halves.
  // Both high sums are prepared beside the low half, so the write only selects one.
  always_ff @(posedge i_clk) begin
    link_asym_r[PORT_A] <= CF_W'($signed({1'b0, i_link_delay[PORT_A]}) + $signed(i_cfg.asym_a));
    link_asym_r[PORT_B] <= CF_W'($signed({1'b0, i_link_delay[PORT_B]}) + $signed(i_cfg.asym_b));
    link_asym_r[PORT_C] <= '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f1_valid_r <= '0;
      f2_valid_r <= '0;
    end else begin
      for (int p = 0; p < NUM_EGRESS; p++) begin
        f1_valid_r[p] <= fill_go[p];
        f2_valid_r[p] <= (f1_valid_r[p] && !(free_go && (free_sel == f1_ctx_r[p])))
            || (f2_valid_r[p] && !base_grant[p] && !(free_go && (free_sel == f2_ctx_r[p])));
      end
    end
  end

  // The three operands are reduced to carry-save form ahead of the f1 registers, so
  // that the f1 stage holds one 32-bit carry chain per half and no more.
  always_comb begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      f1_nrt[p] = ~f1_rtime_r[p];
      f0_sum[p] = i_ptp[p].cf ^ link_asym_r[p] ^ ~own_ts[p].rtime;
      f0_carry[p] = ((i_ptp[p].cf & link_asym_r[p]) | (i_ptp[p].cf & ~own_ts[p].rtime)
          | (link_asym_r[p] & ~own_ts[p].rtime)) << 1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      if (fill_go[p]) begin
        f1_ctx_r[p]   <= own_ctx[p];
        f1_la_r[p]    <= link_asym_r[p];
        f1_rtime_r[p] <= own_ts[p].rtime;
        f1_sum_r[p]   <= f0_sum[p];
        f1_carry_r[p] <= f0_carry[p];
      end
      if (f1_valid_r[p]) begin
        f2_ctx_r[p] <= f1_ctx_r[p];
        {f2_base_cy_r[p], f2_base_lo_r[p]} <= {1'b0, f1_sum_r[p][HALF_W-1:0]}
            + {1'b0, f1_carry_r[p][HALF_W-1:0]} + (HALF_W + 1)'(1);
        {f2_fu_cy_r[p], f2_fu_lo_r[p]} <= {1'b0, f1_la_r[p][HALF_W-1:0]}
            + {1'b0, f1_nrt[p][HALF_W-1:0]} + (HALF_W + 1)'(1);
        f2_base_hi_r[p] <= f1_sum_r[p][CF_W-1:HALF_W] + f1_carry_r[p][CF_W-1:HALF_W];
        f2_base_hi_inc_r[p] <= f1_sum_r[p][CF_W-1:HALF_W] + f1_carry_r[p][CF_W-1:HALF_W]
            + HALF_W'(1);
        f2_fu_hi_r[p] <= f1_la_r[p][CF_W-1:HALF_W] + f1_nrt[p][CF_W-1:HALF_W];
        f2_fu_hi_inc_r[p] <= f1_la_r[p][CF_W-1:HALF_W] + f1_nrt[p][CF_W-1:HALF_W] + HALF_W'(1);
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      fill_base[p] = {f2_base_cy_r[p] ? f2_base_hi_inc_r[p] : f2_base_hi_r[p], f2_base_lo_r[p]};
      fill_fu_base[p] = {f2_fu_cy_r[p] ? f2_fu_hi_inc_r[p] : f2_fu_hi_r[p], f2_fu_lo_r[p]};
    end
  end

  // ---------------------------------------------------------------------------
  // FRAME END AND GENERATOR WRITES
  // ---------------------------------------------------------------------------
  // The origin and the key wait in body_r and rsv_r until the write port takes them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_pend_r <= '0;
      gen_pend_r <= 1'b0;
    end else begin
      for (int p = 0; p < NUM_EGRESS; p++) begin
        end_pend_r[p] <= end_go[p]
            || (end_pend_r[p] && !origin_grant[p] && !(free_go && (free_sel == end_ctx_r[p])));
      end
      gen_pend_r <= take[PORT_LOCAL]
          || (gen_pend_r && !base_grant[WR_GEN] && !(free_go && (free_sel == gen_ctx_r)));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      if (end_go[p]) begin
        end_ctx_r[p] <= cur_ctx_r[p];
      end
    end
    if (take[PORT_LOCAL]) begin
      gen_ctx_r  <= next_r[PORT_LOCAL];
      gen_base_r <= i_gen_ctx.base;
    end
  end

  // ---------------------------------------------------------------------------
  // FOLD
  // ---------------------------------------------------------------------------
  // The entry goes not ready with the request. The fold waits for the transparent
  // clock's read slot, adds the Follow_Up's cf to both bases with the high half
  // added both ways, and writes both data parts in one cycle, ahead of every other
  // writer. One fold per port is in flight, because Follow_Ups of a port are a
  // minimum frame apart.
  always_comb begin
    fold_sel = PORT_A;
    for (int p = NUM_EGRESS - 1; p >= 0; p--) begin
      fp_wait[p] = fp_valid_r[p] && !fp_issued_r[p];
      if (fp_wait[p]) begin
        fold_sel = port_e'(p);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fp_valid_r  <= '0;
      fp_issued_r <= '0;
    end else begin
      for (int p = 0; p < NUM_EGRESS; p++) begin
        if (i_fold_valid[p]) begin
          fp_valid_r[p]  <= 1'b1;
          fp_issued_r[p] <= 1'b0;
        end else if (w_valid_r && (w_port_r == port_e'(p))) begin
          fp_valid_r[p] <= 1'b0;
        end else if (rd1_valid_r && (rd1_kind_r == READ_FOLD) && (rd1_port_r == port_e'(p))
                     && free_go && (free_sel == rd1_ctx_r)) begin
          fp_valid_r[p] <= 1'b0;
        end else if (fp_wait[p] && free_go && (free_sel == fp_r[p].ctx)) begin
          fp_valid_r[p] <= 1'b0;
        end
        if (fold_issue && (fold_sel == port_e'(p))) begin
          fp_issued_r[p] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      if (i_fold_valid[p]) begin
        fp_r[p] <= i_fold[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r   <= 1'b0;
      fold_good_r <= '0;
    end else begin
      w_valid_r <= rd1_valid_r && (rd1_kind_r == READ_FOLD)
          && !(free_go && (free_sel == rd1_ctx_r));
      for (int p = 0; p < NUM_EGRESS; p++) begin
        fold_good_r[p] <= w_valid_r && (w_port_r == port_e'(p)) && known_r[w_ctx_r]
            && !bad_r[w_ctx_r] && !(free_go && (free_sel == w_ctx_r));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd1_valid_r && (rd1_kind_r == READ_FOLD)) begin
      w_port_r <= rd1_port_r;
      w_ctx_r <= rd1_ctx_r;
      {w_base_cy_r, w_base_lo_r} <= {1'b0, rd_base[HALF_W-1:0]} + {1'b0, rd1_cf_r[HALF_W-1:0]};
      {w_fu_cy_r, w_fu_lo_r} <= {1'b0, rd_fu_base[HALF_W-1:0]} + {1'b0, rd1_cf_r[HALF_W-1:0]};
      w_base_hi_r <= rd_base[CF_W-1:HALF_W] + rd1_cf_r[CF_W-1:HALF_W];
      w_base_hi_inc_r <= rd_base[CF_W-1:HALF_W] + rd1_cf_r[CF_W-1:HALF_W] + HALF_W'(1);
      w_fu_hi_r <= rd_fu_base[CF_W-1:HALF_W] + rd1_cf_r[CF_W-1:HALF_W];
      w_fu_hi_inc_r <= rd_fu_base[CF_W-1:HALF_W] + rd1_cf_r[CF_W-1:HALF_W] + HALF_W'(1);
    end
    if (w_valid_r) begin
      fold_base_r <= fold_base;
    end
  end

  // fold of each stage, by port
  always_comb begin
    w_fold   = '0;
    fold_ctx = '0;
    fold_cf  = '0;
    for (int p = 0; p < NUM_EGRESS; p++) begin
      if (w_port_r == port_e'(p)) begin
        w_fold = fp_r[p];
      end
      if (fold_sel == port_e'(p)) begin
        fold_ctx = fp_r[p].ctx;
        fold_cf  = fp_r[p].cf;
      end
    end
  end

  assign fold_base    = {w_base_cy_r ? w_base_hi_inc_r : w_base_hi_r, w_base_lo_r};
  assign fold_fu_base = {w_fu_cy_r ? w_fu_hi_inc_r : w_fu_hi_r, w_fu_lo_r};

  // ---------------------------------------------------------------------------
  // SAMPLE EVENTS
  // ---------------------------------------------------------------------------
  // A folded Sync gives a sample only if its own frame ended good.
  always_comb begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      o_fold_valid[p] = w_valid_r && (w_port_r == port_e'(p));
    end
  end

  assign o_take       = take[NUM_EGRESS-1:0];
  assign o_fill       = fill_go;
  assign o_end        = end_go;
  assign o_end_origin = end_origin;
  assign o_link_asym  = link_asym_r;
  assign o_fold       = w_fold;
  assign o_fold_good  = fold_good_r;
  assign o_fold_base  = fold_base_r;

  // ---------------------------------------------------------------------------
  // DATA PARTS
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      base_req[p]        = f2_valid_r[p];
      base_req_ctx[p]    = f2_ctx_r[p];
      base_req_data[p]   = {fill_base[p], fill_fu_base[p]};
      origin_req[p]      = end_pend_r[p];
      origin_req_ctx[p]  = end_ctx_r[p];
      origin_req_data[p] = {body_r[p], rsv_r[p].key};
    end
    base_req[WR_FOLD]        = w_valid_r;
    base_req_ctx[WR_FOLD]    = w_ctx_r;
    base_req_data[WR_FOLD]   = {fold_base, fold_fu_base};
    origin_req[WR_FOLD]      = w_valid_r;
    origin_req_ctx[WR_FOLD]  = w_ctx_r;
    origin_req_data[WR_FOLD] = {w_fold.origin, w_fold.key};
    base_req[WR_GEN]         = gen_pend_r;
    base_req_ctx[WR_GEN]     = gen_ctx_r;
    base_req_data[WR_GEN]    = {gen_base_r, CF_W'(0)};
    origin_req[WR_GEN]       = gen_pend_r;
    origin_req_ctx[WR_GEN]   = gen_ctx_r;
    origin_req_data[WR_GEN]  = '0;
  end

  bnt_tc_store u_store (
      .i_clk         (i_clk),
      .i_base_req    (base_req),
      .i_base_ctx    (base_req_ctx),
      .i_base_data   (base_req_data),
      .o_base_grant  (base_grant),
      .i_origin_req  (origin_req),
      .i_origin_ctx  (origin_req_ctx),
      .i_origin_data (origin_req_data),
      .o_origin_grant(origin_grant),
      .i_rd_en       (rd_en),
      .i_rd_ctx      (rd_ctx),
      .o_base        (base_rdata),
      .o_origin      (origin_rdata)
  );

  assign {rd_base, rd_fu_base} = base_rdata;
  assign {rd_origin, rd_key} = origin_rdata;

  // ---------------------------------------------------------------------------
  // SHARED READ PORT
  // ---------------------------------------------------------------------------
  // Four slots: the patch reads of A, B and C, then one for a fold or a Follow_Up
  // request. The control state is taken in the slot cycle, the data a cycle later,
  // and the answer is registered. An answer whose entry is freed or folded after
  // its slot is given as not ready.
  assign own_slot = slot_r == SLOT_OWN;
  assign view_want = i_view_req & ~view_busy_r;
  assign view_pick = rr_pick(view_want, view_last_r);

  always_comb begin
    fold_issue = own_slot && (fp_wait != '0);
    view_issue = own_slot && !fold_issue && (view_want != '0);
    view_sel   = PORT_A;
    for (int p = 0; p < NUM_EGRESS; p++) begin
      if (view_pick[p]) begin
        view_sel = port_e'(p);
      end
    end
    view_ctx  = '0;
    patch_ctx = '0;
    for (int p = 0; p < NUM_EGRESS; p++) begin
      if (view_sel == port_e'(p)) begin
        view_ctx = i_view_ctx[p];
      end
      if (slot_r == SLOT_W'(p)) begin
        patch_ctx = i_patch_ctx[p];
      end
    end
    rd_en   = !own_slot || fold_issue || view_issue;
    rd_kind = own_slot ? (fold_issue ? READ_FOLD : READ_VIEW) : READ_PATCH;
    rd_port = own_slot ? (fold_issue ? fold_sel : view_sel) : port_e'(slot_r);
    rd_ctx  = own_slot ? (fold_issue ? fold_ctx : view_ctx) : patch_ctx;
  end

  assign o_view_grant = view_issue ? view_pick : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r       <= '0;
      view_last_r  <= PORT_W'(NUM_EGRESS - 1);
      view_busy_r  <= '0;
      rd1_valid_r  <= 1'b0;
      view_valid_r <= 1'b0;
      patch_r      <= '0;
      patch_ctx_r  <= '0;
    end else begin
      slot_r <= own_slot ? '0 : slot_r + SLOT_W'(1);
      rd1_valid_r <= rd_en;
      view_valid_r <= rd1_valid_r && (rd1_kind_r == READ_VIEW);
      if (view_issue) begin
        view_last_r <= PORT_W'(view_sel);
      end
      for (int p = 0; p < NUM_EGRESS; p++) begin
        if (view_issue && (view_sel == port_e'(p))) begin
          view_busy_r[p] <= 1'b1;
        end else if (view_valid_r && (view_port_r == port_e'(p))) begin
          view_busy_r[p] <= 1'b0;
        end
        if (drop_now(patch_ctx_r[p], free_go, free_sel, i_fold_valid, i_fold)) begin
          patch_r[p].ready <= 1'b0;
        end
      end
      for (int p = 0; p < NUM_EGRESS; p++) begin
        if (rd1_valid_r && (rd1_kind_r == READ_PATCH) && (rd1_port_r == port_e'(p))) begin
          patch_ctx_r[p] <= rd1_ctx_r;
          patch_r[p] <= '{
              op: rd1_op_r,
              ready: rd1_ready,
              msg_type: rd1_msg_type_r,
              hdr_offset: rd1_hdr_offset_r,
              base: rd_base,
              origin: rd_origin
          };
        end
      end
    end
  end

  assign rd1_ready = rd1_ready_r && !drop_now(rd1_ctx_r, free_go, free_sel, i_fold_valid, i_fold);

  always_ff @(posedge i_clk) begin
    if (fold_issue) begin
      rd1_cf_r <= fold_cf;
    end
    if (rd_en) begin
      rd1_kind_r <= rd_kind;
      rd1_port_r <= rd_port;
      rd1_ctx_r <= rd_ctx;
      rd1_ready_r <= ready_r[rd_ctx] && !drop_now(rd_ctx, free_go, free_sel, i_fold_valid, i_fold);
      rd1_owned_r <= owned_r[rd_ctx];
      rd1_known_r <= known_r[rd_ctx];
      rd1_bad_r <= bad_r[rd_ctx];
      rd1_op_r <= op_r[rd_ctx];
      rd1_in_port_r <= in_port_r[rd_ctx];
      rd1_msg_type_r <= msg_type_r[rd_ctx];
      rd1_hdr_offset_r <= hdr_offset_r[rd_ctx];
      rd1_log_interval_r <= log_interval_r[rd_ctx];
    end
    if (rd1_valid_r && (rd1_kind_r == READ_VIEW)) begin
      view_port_r <= rd1_port_r;
      view_ctx_r <= rd1_ctx_r;
      view_r <= '{
          owned: rd1_owned_r,
          ready: rd1_ready,
          origin_known: rd1_known_r,
          bad: rd1_bad_r,
          in_port: rd1_in_port_r,
          msg_type: rd1_msg_type_r,
          key: rd_key,
          origin: rd_origin,
          log_interval: rd1_log_interval_r,
          fu_base: rd_fu_base
      };
    end
  end

  // A path and the Follow_Up stage hold the entries they read, so no free can meet an
  // answer as it is taken. A fold request can, and is taken off here.
  always_comb begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      o_patch[p] = patch_r[p];
      o_patch[p].ready = patch_r[p].ready && (patch_ctx_r[p] == i_patch_ctx[p]) &&
          !drop_now(i_patch_ctx[p], 1'b0, free_sel, i_fold_valid, i_fold);
      o_view_valid[p] = view_valid_r && (view_port_r == port_e'(p));
    end
    o_view = view_r;
    o_view.ready = view_r.ready && !drop_now(view_ctx_r, 1'b0, free_sel, i_fold_valid, i_fold);
  end

  // ---------------------------------------------------------------------------
  // ENTRY CONTROL
  // ---------------------------------------------------------------------------
  // An entry is ready from the cycle its base write lands, and its end is known from
  // the cycle its origin write lands.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r      <= '0;
      owned_r      <= '0;
      bound_r      <= '0;
      pend_r       <= '0;
      ready_r      <= '0;
      known_r      <= '0;
      bad_r        <= '0;
      owed_r       <= '0;
      op_r         <= '{default: PATCH_NONE};
      in_port_r    <= '{default: PORT_A};
      msg_type_r   <= '0;
      hdr_offset_r <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        // allocation
        if (refill && (refill_entry == PTP_CTX_W'(e))) begin
          alloc_r[e] <= 1'b1;
        end
        for (int p = 0; p < NUM_EGRESS; p++) begin
          if (take[p] && (next_r[p] == PTP_CTX_W'(e))) begin
            owned_r[e]      <= 1'b1;
            bound_r[e]      <= 1'b0;
            ready_r[e]      <= 1'b0;
            known_r[e]      <= 1'b0;
            bad_r[e]        <= 1'b0;
            owed_r[e]       <= '0;
            op_r[e]         <= PATCH_NONE;
            in_port_r[e]    <= port_e'(p);
            msg_type_r[e]   <= i_hdr[p].ptp_msg;
            hdr_offset_r[e] <= take_offset[p];
          end
        end
        if (take[PORT_LOCAL] && (next_r[PORT_LOCAL] == PTP_CTX_W'(e))) begin
          owned_r[e]      <= 1'b1;
          bound_r[e]      <= 1'b0;
          ready_r[e]      <= 1'b0;
          known_r[e]      <= 1'b0;
          bad_r[e]        <= 1'b0;
          owed_r[e]       <= '0;
          op_r[e]         <= i_gen_ctx.op;
          in_port_r[e]    <= PORT_LOCAL;
          msg_type_r[e]   <= i_gen_ctx.msg_type;
          hdr_offset_r[e] <= i_gen_ctx.hdr_offset;
        end

        // bind and free requests
        for (int p = 0; p < NUM_INGRESS; p++) begin
          if (i_ctx_bind_valid[p] && (i_ctx_bind[p].ctx == PTP_CTX_W'(e))) begin
            if (i_ctx_bind[p].admit) begin
              bound_r[e] <= 1'b1;
            end else begin
              pend_r[e] <= 1'b1;
            end
          end
        end
        if (free_hit[e]) begin
          pend_r[e] <= 1'b1;
        end

        // fill, frame end and fold
        for (int p = 0; p < NUM_EGRESS; p++) begin
          if (fill_go[p] && (own_ctx[p] == PTP_CTX_W'(e))) begin
            hdr_offset_r[e] <= i_ptp[p].hdr_offset;
          end
          if (base_grant[p] && (f2_ctx_r[p] == PTP_CTX_W'(e))) begin
            op_r[e]    <= PATCH_CF;
            ready_r[e] <= 1'b1;
          end
          if (end_go[p] && (cur_ctx_r[p] == PTP_CTX_W'(e))) begin
            bad_r[e]          <= (i_eof[p].status != '0);
            log_interval_r[e] <= end_interval[p];
            if (!cur_filled_r[p] && !fill_go[p]) begin
              ready_r[e] <= 1'b1;
            end
          end
          if (origin_grant[p] && (end_ctx_r[p] == PTP_CTX_W'(e))) begin
            known_r[e] <= 1'b1;
          end
          if (i_fold_valid[p] && (i_fold[p].ctx == PTP_CTX_W'(e))) begin
            ready_r[e] <= 1'b0;
          end
        end
        if (base_grant[WR_FOLD] && (w_ctx_r == PTP_CTX_W'(e))) begin
          op_r[e]    <= PATCH_FOLD;
          ready_r[e] <= 1'b1;
          known_r[e] <= 1'b1;
        end
        if (base_grant[WR_GEN] && (gen_ctx_r == PTP_CTX_W'(e))) begin
          ready_r[e] <= 1'b1;
          known_r[e] <= 1'b1;
        end

        // reports owed to the Follow_Up requests
        if (i_owed_valid && (i_owed_ctx == PTP_CTX_W'(e))) begin
          owed_r[e] <= owed_r[e] | i_owed_mask;
        end
        for (int q = 0; q < NUM_EGRESS; q++) begin
          for (int r = 0; r < NUM_EGRESS; r++) begin
            if (i_report_valid[q] && (i_report[q].ctx == PTP_CTX_W'(e))
                && (i_report[q].port == port_e'(r))) begin
              owed_r[e][r] <= 1'b0;
            end
          end
        end

        // release
        if (free_go && (free_sel == PTP_CTX_W'(e))) begin
          alloc_r[e] <= 1'b0;
          owned_r[e] <= 1'b0;
          bound_r[e] <= 1'b0;
          pend_r[e]  <= 1'b0;
          ready_r[e] <= 1'b0;
          known_r[e] <= 1'b0;
          owed_r[e]  <= '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      for (int p = 0; p < NUM_INGRESS; p++) begin
        if (i_ctx_bind_valid[p] && (i_ctx_bind[p].ctx == PTP_CTX_W'(e))) begin
          handle_r[e] <= i_ctx_bind[p].handle;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_refill_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refill |-> !alloc_r[refill_entry]);
  a_pend_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pend_r & ~owned_r) == '0);
  a_owned_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (owned_r & ~alloc_r) == '0);
  a_free_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_go |-> owned_r[free_sel]);
  a_frame_free_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(free_hit));
  a_gen_take_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_gen_take |-> avail_r[PORT_LOCAL]);
  a_gen_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take[PORT_LOCAL] |-> !gen_pend_r || base_grant[WR_GEN]);
  a_fold_write_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      base_grant[WR_FOLD] == origin_grant[WR_FOLD] && base_grant[WR_GEN] == origin_grant[WR_GEN]);
  a_fold_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fold_issue |-> !(rd1_valid_r && (rd1_kind_r == READ_FOLD)) && !w_valid_r);
  a_view_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_view_grant & view_busy_r) == '0);

  for (genvar p = 0; p < NUM_INGRESS; p++) begin : g_port_assert
    a_take_unowned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        take[p] |-> (alloc_r[next_r[p]] && !owned_r[next_r[p]]));
    a_bind_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ctx_bind_valid[p] |-> ((owned_r[i_ctx_bind[p].ctx] || (take[p] && (next_r[p] ==
        i_ctx_bind[p].ctx))) && !bound_r[i_ctx_bind[p].ctx] && !pend_r[i_ctx_bind[p].ctx]));
    for (genvar q = p + 1; q < NUM_INGRESS; q++) begin : g_pair
      a_next_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (avail_r[p] && avail_r[q]) |-> (next_r[p] != next_r[q]));
    end
  end

  // A path never starts to hold an entry that is free, and every report names an
  // entry that its path held in the cycle before.
  logic [NUM_EGRESS-1:0][ENTRIES-1:0] hold_past_r;

  always_ff @(posedge i_clk) begin
    hold_past_r <= i_ctx_hold;
  end

  for (genvar p = 0; p < NUM_EGRESS; p++) begin : g_hold_assert
    a_release_no_report :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        free_go |-> !(i_report_valid[p] && i_report[p].two_step && (i_report[p].ctx == free_sel))
        && !(i_fu_wait_valid[p] && (i_fu_wait_ctx[p] == free_sel)));
    a_hold_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_ctx_hold[p] & ~owned_r) == '0);
    a_report_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_report_valid[p] |-> hold_past_r[p][i_report[p].ctx]);
  end

  logic view_folding;  // a fold of the viewed entry is waiting or in flight

  always_comb begin
    view_folding = w_valid_r && (w_ctx_r == view_ctx_r);
    for (int q = 0; q < NUM_EGRESS; q++) begin
      if (fp_valid_r[q] && (fp_r[q].ctx == view_ctx_r)) begin
        view_folding = 1'b1;
      end
    end
  end

  // A fold reads and writes after the fill and end writes of its Sync have landed.
  for (genvar q = 0; q < NUM_EGRESS; q++) begin : g_fold_order_assert
    a_fold_after_fill :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        fold_issue |-> !(f1_valid_r[q] && (f1_ctx_r[q] == fold_ctx))
        && !(f2_valid_r[q] && (f2_ctx_r[q] == fold_ctx))
        && !(end_pend_r[q] && (end_ctx_r[q] == fold_ctx)));
  end

  for (genvar p = 0; p < NUM_EGRESS; p++) begin : g_fill_assert
    a_fold_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_fold_valid[p] |-> owned_r[i_fold[p].ctx]);
    a_fold_one_per_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_fold_valid[p] |-> !fp_valid_r[p] || (w_valid_r && (w_port_r == port_e'(p))));
    a_fill_write_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        f1_valid_r[p] |-> !f2_valid_r[p] || base_grant[p]);
    a_fill_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        f2_valid_r[p] |-> owned_r[f2_ctx_r[p]]);
    a_end_write_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        end_go[p] |-> !end_pend_r[p] || origin_grant[p]);
    a_end_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        end_pend_r[p] |-> owned_r[end_ctx_r[p]]);
    // Every answer given as ready is still the entry's current base and origin.
    a_patch_current :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_patch[p].ready |-> ready_r[i_patch_ctx[p]] && owned_r[i_patch_ctx[p]]);
    a_view_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_view_valid[p] |-> !(free_go && (free_sel == view_ctx_r)));
    a_view_current :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_view_valid[p] && o_view.ready |-> ready_r[view_ctx_r] && !view_folding);
  end
`endif

endmodule
