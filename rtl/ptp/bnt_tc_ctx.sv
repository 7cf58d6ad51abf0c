// PTP context table: allocation, fill, fold, free and the transmit read ports.
module bnt_tc_ctx
  import bnt_pkg::*;
  import bnt_ptp_pkg::*;
  import bnt_cfg_pkg::*;
  import bnt_tc_pkg::*;
(
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the delay asymmetries are used
    input  cfg_t                                               i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [   NUM_RING-1:0][LINK_DELAY_W-1:0] i_link_delay,
    // parser records of A, B, C
    /* verilator lint_off UNUSEDSIGNAL */  // class, step flag, message type and timestamp only
    input  hdr_rec_t       [ NUM_EGRESS-1:0]                   i_hdr,
    input  logic           [ NUM_EGRESS-1:0]                   i_hdr_valid,
    input  ptp_fields_t    [ NUM_EGRESS-1:0]                   i_ptp,
    input  logic           [ NUM_EGRESS-1:0]                   i_ptp_valid,
    input  ptp_body_t      [ NUM_EGRESS-1:0]                   i_ptp_body,
    input  logic           [ NUM_EGRESS-1:0]                   i_ptp_body_valid,
    input  eof_rec_t       [ NUM_EGRESS-1:0]                   i_eof,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [ NUM_EGRESS-1:0]                   i_eof_valid,
    // allocation and release
    output logic           [NUM_INGRESS-1:0]                   o_ctx_avail,
    output ptp_ctx_t       [NUM_INGRESS-1:0]                   o_ctx_next,
    input  logic                                               i_gen_take,
    input  gen_ctx_t                                           i_gen_ctx,
    input  logic           [NUM_INGRESS-1:0]                   i_ctx_bind_valid,
    input  ctx_bind_t      [NUM_INGRESS-1:0]                   i_ctx_bind,
    input  logic                                               i_frame_free,
    input  handle_t                                            i_frame_free_handle,
    output logic                                               o_ctx_free_valid,
    output ptp_ctx_t                                           o_ctx_free,
    // held slots
    output logic           [ NUM_EGRESS-1:0]                   o_rsv_valid,
    output rsv_req_t       [ NUM_EGRESS-1:0]                   o_rsv,
    input  logic           [ NUM_EGRESS-1:0]                   i_fold_valid,
    input  fold_req_t      [ NUM_EGRESS-1:0]                   i_fold,
    input  logic                                               i_owed_valid,
    input  ptp_ctx_t                                           i_owed_ctx,
    input  egress_mask_t                                       i_owed_mask,
    // readers
    input  ptp_ctx_t       [ NUM_EGRESS-1:0]                   i_view_ctx,
    output entry_view_t    [ NUM_EGRESS-1:0]                   o_view,
    input  ptp_ctx_t       [ NUM_EGRESS-1:0]                   i_patch_ctx,
    output ptp_patch_t     [ NUM_EGRESS-1:0]                   o_patch,
    input  logic           [ NUM_EGRESS-1:0]                   i_report_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // context, port and step flag only
    input  egress_report_t [ NUM_EGRESS-1:0]                   i_report,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [ NUM_EGRESS-1:0]                   i_report_owed,
    input  logic           [ NUM_EGRESS-1:0][PTP_CTX_ENTRIES-1:0] i_ctx_hold,
    input  logic           [ NUM_EGRESS-1:0]                   i_fu_wait_valid,
    input  ptp_ctx_t       [ NUM_EGRESS-1:0]                   i_fu_wait_ctx,
    output logic           [ NUM_EGRESS-1:0]                   o_ctx_full,
    output logic                                               o_report_cancel,
    // frame events and folded bases for the servo samples
    output logic           [ NUM_EGRESS-1:0]                   o_take,
    output logic           [ NUM_EGRESS-1:0]                   o_fill,
    output logic           [ NUM_EGRESS-1:0]                   o_end,
    output ptp_ts_t        [ NUM_EGRESS-1:0]                   o_end_origin,
    output logic           [ NUM_EGRESS-1:0][        CF_W-1:0] o_link_asym,
    output logic           [ NUM_EGRESS-1:0]                   o_fold_good,
    output logic           [ NUM_EGRESS-1:0][        CF_W-1:0] o_fold_base
);

  localparam int ENTRIES = PTP_CTX_ENTRIES;
  localparam int HALF_W = CF_W / 2;

  typedef logic [CF_W-1:0] cf_t;
  typedef logic [HALF_W-1:0] half_t;

  // ---------------------------------------------------------------------------
  // DECLARATIONS
  // ---------------------------------------------------------------------------
  // entry control
  logic         [    ENTRIES-1:0]      alloc_r;  // pre-allocated or owned
  logic         [    ENTRIES-1:0]      owned_r;
  logic         [    ENTRIES-1:0]      bound_r;  // frame handle known
  logic         [    ENTRIES-1:0]      pend_r;  // to be freed
  logic         [    ENTRIES-1:0]      ready_r;
  logic         [    ENTRIES-1:0]      known_r;  // frame end seen
  logic         [    ENTRIES-1:0]      bad_r;
  egress_mask_t [    ENTRIES-1:0]      owed_r;  // reports owed for Follow_Ups
  patch_op_e    [    ENTRIES-1:0]      op_r;
  port_e        [    ENTRIES-1:0]      in_port_r;
  logic         [    ENTRIES-1:0][3:0] msg_type_r;
  logic         [    ENTRIES-1:0][5:0] hdr_offset_r;
  logic         [    ENTRIES-1:0][7:0] log_interval_r;  // the Sync's logMessageInterval

  // entry data
  handle_t      [    ENTRIES-1:0]      handle_r;
  cf_t          [    ENTRIES-1:0]      base_r;
  cf_t          [    ENTRIES-1:0]      fu_base_r;
  ptp_ts_t      [    ENTRIES-1:0]      origin_r;
  sync_key_t    [    ENTRIES-1:0]      key_r;

  // allocation
  logic         [NUM_INGRESS-1:0]      avail_r;
  ptp_ctx_t     [NUM_INGRESS-1:0]      next_r;
  logic         [NUM_INGRESS-1:0]      take;
  logic                                refill_need;
  port_e                               refill_port;
  logic                                refill_spare;
  ptp_ctx_t                            refill_entry;
  logic                                refill;

  // free
  logic         [    ENTRIES-1:0]      free_hit;
  logic         [    ENTRIES-1:0]      report_held;  // a path still owes its report
  logic         [    ENTRIES-1:0]      free_ready;
  logic                                free_go;
  ptp_ctx_t                            free_sel;
  logic                                free_valid_r;
  ptp_ctx_t                            free_ctx_r;
  logic                                cancel_r;

  // frame of each ingress port
  logic         [ NUM_EGRESS-1:0]      cur_valid_r;
  logic         [ NUM_EGRESS-1:0]      cur_filled_r;
  logic         [ NUM_EGRESS-1:0]      cur_hold_r;
  ptp_ctx_t     [ NUM_EGRESS-1:0]      cur_ctx_r;
  tstamp_t      [ NUM_EGRESS-1:0]      cur_ts_r;
  ptp_ts_t      [ NUM_EGRESS-1:0]      body_r;
  logic         [ NUM_EGRESS-1:0][7:0] body_interval_r;
  logic         [ NUM_EGRESS-1:0]      own_valid;
  logic         [ NUM_EGRESS-1:0]      own_filled;
  logic         [ NUM_EGRESS-1:0]      own_hold;
  ptp_ctx_t     [ NUM_EGRESS-1:0]      own_ctx;
  tstamp_t      [ NUM_EGRESS-1:0]      own_ts;
  logic         [ NUM_EGRESS-1:0]      fill_go;
  logic         [ NUM_EGRESS-1:0]      end_go;
  ptp_ts_t      [ NUM_EGRESS-1:0]      end_origin;
  logic         [ NUM_EGRESS-1:0][7:0] end_interval;
  logic         [ NUM_EGRESS-1:0]      rsv_valid_r;
  rsv_req_t     [ NUM_EGRESS-1:0]      rsv_r;

  // fill pipeline
  cf_t          [     NUM_RING:0]      link_asym_r;  // link delay plus asymmetry, A, B, C
  logic         [ NUM_EGRESS-1:0]      f1_valid_r;
  ptp_ctx_t     [ NUM_EGRESS-1:0]      f1_ctx_r;
  cf_t          [ NUM_EGRESS-1:0]      f1_la_r;
  cf_t          [ NUM_EGRESS-1:0]      f1_rtime_r;
  cf_t          [ NUM_EGRESS-1:0]      f1_nrt;
  cf_t          [ NUM_EGRESS-1:0]      f0_sum;
  cf_t          [ NUM_EGRESS-1:0]      f0_carry;
  cf_t          [ NUM_EGRESS-1:0]      f1_sum_r;  // carry-save form of cf + link delay - rtime
  cf_t          [ NUM_EGRESS-1:0]      f1_carry_r;
  logic         [ NUM_EGRESS-1:0]      f2_valid_r;
  ptp_ctx_t     [ NUM_EGRESS-1:0]      f2_ctx_r;
  half_t        [ NUM_EGRESS-1:0]      f2_base_lo_r;
  logic         [ NUM_EGRESS-1:0]      f2_base_cy_r;
  half_t        [ NUM_EGRESS-1:0]      f2_base_hi_r;  // high half without a carry in
  half_t        [ NUM_EGRESS-1:0]      f2_base_hi_inc_r;  // and with one
  half_t        [ NUM_EGRESS-1:0]      f2_fu_lo_r;
  logic         [ NUM_EGRESS-1:0]      f2_fu_cy_r;
  half_t        [ NUM_EGRESS-1:0]      f2_fu_hi_r;
  half_t        [ NUM_EGRESS-1:0]      f2_fu_hi_inc_r;
  cf_t          [ NUM_EGRESS-1:0]      fill_base;
  cf_t          [ NUM_EGRESS-1:0]      fill_fu_base;

  // fold pipeline
  logic         [ NUM_EGRESS-1:0]      v_valid_r;
  ptp_ctx_t     [ NUM_EGRESS-1:0]      v_ctx_r;
  ptp_ts_t      [ NUM_EGRESS-1:0]      v_origin_r;
  cf_t          [ NUM_EGRESS-1:0]      v_base_r;
  cf_t          [ NUM_EGRESS-1:0]      v_fu_base_r;
  cf_t          [ NUM_EGRESS-1:0]      v_cf_r;
  logic         [ NUM_EGRESS-1:0]      w_valid_r;
  ptp_ctx_t     [ NUM_EGRESS-1:0]      w_ctx_r;
  ptp_ts_t      [ NUM_EGRESS-1:0]      w_origin_r;
  half_t        [ NUM_EGRESS-1:0]      w_base_lo_r;
  logic         [ NUM_EGRESS-1:0]      w_base_cy_r;
  half_t        [ NUM_EGRESS-1:0]      w_base_hi_r;
  half_t        [ NUM_EGRESS-1:0]      w_base_hi_inc_r;
  half_t        [ NUM_EGRESS-1:0]      w_fu_lo_r;
  logic         [ NUM_EGRESS-1:0]      w_fu_cy_r;
  half_t        [ NUM_EGRESS-1:0]      w_fu_hi_r;
  half_t        [ NUM_EGRESS-1:0]      w_fu_hi_inc_r;
  cf_t          [ NUM_EGRESS-1:0]      fold_base;
  cf_t          [ NUM_EGRESS-1:0]      fold_fu_base;

  // read ports
  ptp_patch_t   [ NUM_EGRESS-1:0]      patch_r;
  logic         [ NUM_EGRESS-1:0]      view_fold;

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
  // Both high sums are prepared beside the low half, so the write stage only selects
  // one, because an add ahead of the write to every entry does not meet the clock.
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
        f2_valid_r[p] <= f1_valid_r[p] && !(free_go && (free_sel == f1_ctx_r[p]));
      end
    end
  end

  // The three operands are reduced to carry-save form ahead of the f1 registers, so
  // that the f1 stage holds one 32-bit carry chain per half and no more.
  always_comb begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      f1_nrt[p]   = ~f1_rtime_r[p];
      f0_sum[p]   = i_ptp[p].cf ^ link_asym_r[p] ^ ~own_ts[p].rtime;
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
  // FOLD
  // ---------------------------------------------------------------------------
  // The entry goes not ready when the match is known, one cycle ahead of the read,
  // and ready again with the folded base and origin. The read (v), the add (w) and
  // the write take a stage each, with the high half added both ways as in the fill.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v_valid_r <= '0;
      w_valid_r <= '0;
    end else begin
      for (int p = 0; p < NUM_EGRESS; p++) begin
        v_valid_r[p] <= i_fold_valid[p] && !(free_go && (free_sel == i_fold[p].ctx));
        w_valid_r[p] <= v_valid_r[p] && !(free_go && (free_sel == v_ctx_r[p]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      if (i_fold_valid[p]) begin
        v_ctx_r[p]     <= i_fold[p].ctx;
        v_origin_r[p]  <= i_fold[p].origin;
        v_base_r[p]    <= base_r[i_fold[p].ctx];
        v_fu_base_r[p] <= fu_base_r[i_fold[p].ctx];
        v_cf_r[p]      <= i_fold[p].cf;
      end
      if (v_valid_r[p]) begin
        w_ctx_r[p] <= v_ctx_r[p];
        w_origin_r[p] <= v_origin_r[p];
        {w_base_cy_r[p], w_base_lo_r[p]} <= {1'b0, v_base_r[p][HALF_W-1:0]}
            + {1'b0, v_cf_r[p][HALF_W-1:0]};
        {w_fu_cy_r[p], w_fu_lo_r[p]} <= {1'b0, v_fu_base_r[p][HALF_W-1:0]}
            + {1'b0, v_cf_r[p][HALF_W-1:0]};
        w_base_hi_r[p] <= v_base_r[p][CF_W-1:HALF_W] + v_cf_r[p][CF_W-1:HALF_W];
        w_base_hi_inc_r[p] <= v_base_r[p][CF_W-1:HALF_W] + v_cf_r[p][CF_W-1:HALF_W] + HALF_W'(1);
        w_fu_hi_r[p] <= v_fu_base_r[p][CF_W-1:HALF_W] + v_cf_r[p][CF_W-1:HALF_W];
        w_fu_hi_inc_r[p] <= v_fu_base_r[p][CF_W-1:HALF_W] + v_cf_r[p][CF_W-1:HALF_W] + HALF_W'(1);
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      fold_base[p] = {w_base_cy_r[p] ? w_base_hi_inc_r[p] : w_base_hi_r[p], w_base_lo_r[p]};
      fold_fu_base[p] = {w_fu_cy_r[p] ? w_fu_hi_inc_r[p] : w_fu_hi_r[p], w_fu_lo_r[p]};
    end
  end

  // ---------------------------------------------------------------------------
  // SAMPLE EVENTS
  // ---------------------------------------------------------------------------
  // A folded Sync gives a sample only if its own frame ended good.
  always_comb begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      o_take[p]      = take[p];
      o_fold_good[p] = w_valid_r[p] && known_r[w_ctx_r[p]] && !bad_r[w_ctx_r[p]];
    end
  end

  assign o_fill       = fill_go;
  assign o_end        = end_go;
  assign o_end_origin = end_origin;
  assign o_link_asym  = link_asym_r;
  assign o_fold_base  = fold_base;

  // ---------------------------------------------------------------------------
  // ENTRY CONTROL
  // ---------------------------------------------------------------------------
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
            owned_r[e]    <= 1'b1;
            bound_r[e]    <= 1'b0;
            ready_r[e]    <= 1'b0;
            known_r[e]    <= 1'b0;
            bad_r[e]      <= 1'b0;
            owed_r[e]     <= '0;
            op_r[e]       <= PATCH_NONE;
            in_port_r[e]  <= port_e'(p);
            msg_type_r[e] <= i_hdr[p].ptp_msg;
          end
        end
        if (take[PORT_LOCAL] && (next_r[PORT_LOCAL] == PTP_CTX_W'(e))) begin
          owned_r[e]      <= 1'b1;
          bound_r[e]      <= 1'b0;
          ready_r[e]      <= 1'b1;
          known_r[e]      <= 1'b1;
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
          if (f2_valid_r[p] && (f2_ctx_r[p] == PTP_CTX_W'(e))) begin
            op_r[e]    <= PATCH_CF;
            ready_r[e] <= 1'b1;
          end
          if (end_go[p] && (cur_ctx_r[p] == PTP_CTX_W'(e))) begin
            known_r[e] <= 1'b1;
            bad_r[e]   <= (i_eof[p].status != '0);
            if (!cur_filled_r[p] && !fill_go[p]) begin
              ready_r[e] <= 1'b1;
            end
          end
          if (i_fold_valid[p] && (i_fold[p].ctx == PTP_CTX_W'(e))) begin
            ready_r[e] <= 1'b0;
          end
          if (w_valid_r[p] && (w_ctx_r[p] == PTP_CTX_W'(e))) begin
            op_r[e]    <= PATCH_FOLD;
            ready_r[e] <= 1'b1;
            known_r[e] <= 1'b1;
          end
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

  // ---------------------------------------------------------------------------
  // ENTRY DATA
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (take[PORT_LOCAL] && (next_r[PORT_LOCAL] == PTP_CTX_W'(e))) begin
        base_r[e]    <= i_gen_ctx.base;
        fu_base_r[e] <= '0;
        origin_r[e]  <= '0;
        key_r[e]     <= '0;
      end
      for (int p = 0; p < NUM_INGRESS; p++) begin
        if (i_ctx_bind_valid[p] && (i_ctx_bind[p].ctx == PTP_CTX_W'(e))) begin
          handle_r[e] <= i_ctx_bind[p].handle;
        end
      end
      for (int p = 0; p < NUM_EGRESS; p++) begin
        if (fill_go[p] && (own_ctx[p] == PTP_CTX_W'(e))) begin
          key_r[e] <= '{
              domain: i_ptp[p].domain,
              src_port_id: i_ptp[p].src_port_id,
              seq_id: i_ptp[p].seq_id
          };
        end
        if (f2_valid_r[p] && (f2_ctx_r[p] == PTP_CTX_W'(e))) begin
          base_r[e]    <= fill_base[p];
          fu_base_r[e] <= fill_fu_base[p];
        end
        if (end_go[p] && (cur_ctx_r[p] == PTP_CTX_W'(e))) begin
          origin_r[e]       <= end_origin[p];
          log_interval_r[e] <= end_interval[p];
        end
        if (w_valid_r[p] && (w_ctx_r[p] == PTP_CTX_W'(e))) begin
          base_r[e]    <= fold_base[p];
          fu_base_r[e] <= fold_fu_base[p];
          origin_r[e]  <= w_origin_r[p];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // READ PORTS
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      patch_r <= '0;
    end else begin
      for (int p = 0; p < NUM_EGRESS; p++) begin
        patch_r[p].op         <= op_r[i_patch_ctx[p]];
        patch_r[p].ready      <= ready_r[i_patch_ctx[p]];
        patch_r[p].msg_type   <= msg_type_r[i_patch_ctx[p]];
        patch_r[p].hdr_offset <= hdr_offset_r[i_patch_ctx[p]];
        patch_r[p].base       <= base_r[i_patch_ctx[p]];
        patch_r[p].origin     <= origin_r[i_patch_ctx[p]];
      end
    end
  end

  assign o_patch = patch_r;

  // A fold in its request cycle has not cleared ready_r yet, so it is taken off here.
  always_comb begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      view_fold[p] = 1'b0;
      for (int q = 0; q < NUM_EGRESS; q++) begin
        if (i_fold_valid[q] && (i_fold[q].ctx == i_view_ctx[p])) begin
          view_fold[p] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      o_view[p].owned        = owned_r[i_view_ctx[p]];
      o_view[p].ready        = ready_r[i_view_ctx[p]] && !view_fold[p];
      o_view[p].origin_known = known_r[i_view_ctx[p]];
      o_view[p].bad          = bad_r[i_view_ctx[p]];
      o_view[p].in_port      = in_port_r[i_view_ctx[p]];
      o_view[p].msg_type     = msg_type_r[i_view_ctx[p]];
      o_view[p].key          = key_r[i_view_ctx[p]];
      o_view[p].origin       = origin_r[i_view_ctx[p]];
      o_view[p].log_interval = log_interval_r[i_view_ctx[p]];
      o_view[p].fu_base      = fu_base_r[i_view_ctx[p]];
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
    a_hold_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_ctx_hold[p] & ~owned_r) == '0);
    a_report_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_report_valid[p] |-> hold_past_r[p][i_report[p].ctx]);
  end

  for (genvar p = 0; p < NUM_EGRESS; p++) begin : g_fill_assert
    a_fold_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_fold_valid[p] |-> owned_r[i_fold[p].ctx]);
    a_fill_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        f2_valid_r[p] |-> owned_r[f2_ctx_r[p]]);
    for (genvar q = 0; q < NUM_EGRESS; q++) begin : g_view_fold
      a_view_ready_no_fold :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          o_view[p].ready |-> !(i_fold_valid[q] && (i_fold[q].ctx == i_view_ctx[p]))
          && !(v_valid_r[q] && (v_ctx_r[q] == i_view_ctx[p]))
          && !(w_valid_r[q] && (w_ctx_r[q] == i_view_ctx[p])));
    end
  end
`endif

endmodule
