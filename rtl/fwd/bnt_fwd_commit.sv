// Reservation, duplicate test and in-order commit of frame copies.
module bnt_fwd_commit
  import bnt_pkg::*;
  import bnt_cfg_pkg::*;
  import bnt_fwd_pkg::*;
#(
    parameter int DUP_FIFO_DEPTH = 4,
    parameter int PEND_DEPTH = 8
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  event_t                               i_event,
    input  logic                                 i_event_valid,
    output logic                                 o_event_ready,
    output logic                                 o_rsv_valid,
    output enq_req_t                             o_rsv_req,
    input  logic                                 i_rsv_done,
    input  logic                                 i_rsv_ok,
    output logic                                 o_enq_commit,
    output logic                                 o_enq_cancel,
    output logic                                 o_release_valid,
    output handle_t                              o_release_handle,
    output dup_req_t                             o_dup_req,
    output logic                                 o_dup_req_valid,
    input  logic                                 i_dup_req_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // only the old bits decide
    input  dup_rsp_t                             i_dup_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 i_dup_rsp_valid,
    input  logic                                 i_dup_flush,
    /* verilator lint_off UNUSEDSIGNAL */  // the interlink egress never carries a cut-through copy
    input  logic     [NUM_EGRESS-1:0]            i_cut_end,
    input  logic     [NUM_EGRESS-1:0]            i_cut_end_bad,
    input  logic     [NUM_EGRESS-1:0]            i_cut_end_open,
    input  logic     [NUM_EGRESS-1:0][MAC_W-1:0] i_cut_end_sa,
    input  logic     [NUM_EGRESS-1:0][SEQ_W-1:0] i_cut_end_seq,
    input  logic     [NUM_EGRESS-1:0]            i_cut_tail,
    input  logic     [NUM_EGRESS-1:0]            i_cut_tail_bad,
    input  logic     [NUM_EGRESS-1:0]            i_egress_idle,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [  NUM_RING-1:0]            i_tx_flush,        // transmit path held in reset
    input  speed_e   [  NUM_RING-1:0]            i_speed,
    output logic                                 o_fwd_discard,
    output logic                                 o_deliv_discard,
    output logic                                 o_frame_done,      // end slot of a counted frame
    output logic                                 o_dup_idle,
    output logic     [  NUM_RING-1:0]            o_cut_slot_busy,   // key slot taken or about to be
    input  logic     [  NUM_RING-1:0][KEY_W-1:0] i_decide_key,      // key deciding per egress
    output logic     [  NUM_RING-1:0]            o_key_owed         // it still owes a verdict
);

  localparam int RES_W = $clog2(RES_DEPTH);
  localparam int DUP_COUNT_W = $clog2(DUP_FIFO_DEPTH + 1);
  localparam int PEND_COUNT_W = $clog2(PEND_DEPTH + 1);
  localparam int RSV_COUNT_W = $clog2(MAX_RSV + 1);
  // Cut-through copies whose frame end has not reached the reservation result yet:
  // four frame contexts, the end event waiting in the port and the one in issue.
  localparam int CUT_TEST_DEPTH = 8;

  typedef struct packed {
    dup_req_t              req;
    logic                  gated;
    logic [EVENT_ID_W-1:0] event_id;
  } dup_entry_t;

  typedef struct packed {
    logic [DUP_TAG_W-1:0]  tag;
    logic                  gated;
    logic [EVENT_ID_W-1:0] event_id;
  } pend_entry_t;

  // ---------------------------------------------------------------------------
  // ISSUE
  // ---------------------------------------------------------------------------
  event_t                   issue_r;
  logic                     issue_valid_r;
  logic   [            1:0] sent_r;
  logic                     remain0;
  logic                     remain1;
  logic                     slot_copy;
  logic                     slot_index;
  logic                     slot_last;
  logic                     slot_go;
  logic   [RSV_COUNT_W-1:0] rsv_count_r;
  logic   [        RES_W:0] res_count_r;
  logic   [DUP_COUNT_W-1:0] dup_count;
  logic                     d_valid_r;

  assign remain0 = issue_r.copy[0].valid && !sent_r[0];
  assign remain1 = issue_r.copy[1].valid && !sent_r[1];
  assign slot_copy = remain0 || remain1;
  assign slot_index = !remain0;
  assign slot_last = slot_copy ? !((remain0 && remain1) || issue_r.frame_end) : 1'b1;

  // Stall on the reservation limit, and while a slot issued now could find the
  // result queue or the request FIFO full when it lands next cycle.
  assign slot_go = issue_valid_r
      && (!slot_copy || (rsv_count_r < RSV_COUNT_W'(MAX_RSV)))
      && ((res_count_r + (RES_W + 1)'(d_valid_r)) < (RES_W + 1)'(RES_DEPTH))
      && ((dup_count + DUP_COUNT_W'(d_valid_r)) < DUP_COUNT_W'(DUP_FIFO_DEPTH - 1));

  // A parked copy that may try again goes ahead of new events.
  logic   issue_load;
  logic   retry_valid;
  logic   retry_go;
  event_t retry_event;

  assign issue_load = !issue_valid_r || (slot_go && slot_last);
  assign retry_go = issue_load && retry_valid;
  assign o_event_ready = issue_load && !retry_valid;
  assign o_rsv_valid = slot_go && slot_copy;
  assign o_rsv_req = issue_r.copy[slot_index].req;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_valid_r <= 1'b0;
      sent_r        <= '0;
    end else if (issue_load) begin
      issue_valid_r <= retry_valid || i_event_valid;
      sent_r        <= '0;
    end else if (slot_go) begin
      sent_r[slot_index] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (retry_go) begin
      issue_r <= retry_event;
    end else if (o_event_ready && i_event_valid) begin
      issue_r <= i_event;
    end
  end

  // ---------------------------------------------------------------------------
  // RESERVATION RESULT
  // ---------------------------------------------------------------------------
  logic                        d_copy_r;
  logic                        d_last_r;
  logic                        d_gated_r;
  dup_bit_e                    d_dup_bit_r;
  logic                        d_release_r;
  handle_t                     d_handle_r;
  logic                        d_counted_r;
  logic                        d_fixed_r;
  dup_bits_t                   d_fixed_mask_r;
  logic       [     MAC_W-1:0] d_sa_r;
  logic       [     SEQ_W-1:0] d_seq_r;
  enq_req_t                    d_req_r;
  port_e                       d_in_port_r;
  logic                        d_lre_first_r;
  logic                        d_lre_after_cut_r;
  logic                        d_lre_good_r;
  logic                        d_count;  // end request counts a copy of the frame
  logic                        d_hold;
  dup_bits_t                   acc_mask_r;
  dup_bits_t                   slot_mask;
  dup_bits_t                   gated_mask;
  dup_bits_t                   final_mask;
  logic                        d_ok;
  logic                        res_push;
  res_entry_t                  res_push_entry;
  logic                        dup_push_event;
  logic       [EVENT_ID_W-1:0] event_id_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
      d_copy_r  <= 1'b0;
      d_last_r  <= 1'b0;
    end else begin
      d_valid_r <= slot_go;
      d_copy_r  <= slot_copy;
      d_last_r  <= slot_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (slot_go) begin
      d_gated_r         <= issue_r.copy[slot_index].gated;
      d_dup_bit_r       <= issue_r.copy[slot_index].dup_bit;
      d_release_r       <= issue_r.release_valid;
      d_handle_r        <= issue_r.handle;
      d_counted_r       <= issue_r.counted;
      d_fixed_r         <= issue_r.fixed_valid;
      d_fixed_mask_r    <= issue_r.fixed_mask;
      d_sa_r            <= issue_r.sa;
      d_seq_r           <= issue_r.seq;
      d_req_r           <= issue_r.copy[slot_index].req;
      d_in_port_r       <= issue_r.in_port;
      d_lre_first_r     <= issue_r.lre_first;
      d_lre_after_cut_r <= issue_r.lre_after_cut;
      d_lre_good_r      <= issue_r.lre_good;
    end
  end

  assign d_ok = i_rsv_done && i_rsv_ok;

  always_comb begin
    slot_mask = '0;
    if (d_ok && d_gated_r) begin
      slot_mask = dup_mask(d_dup_bit_r);
    end
  end

  assign gated_mask = acc_mask_r | slot_mask;
  assign final_mask = gated_mask | (d_fixed_r ? d_fixed_mask_r : '0);
  assign dup_push_event = d_valid_r && d_last_r && ((final_mask != '0) || d_count);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_mask_r <= '0;
      event_id_r <= '0;
    end else if (d_valid_r) begin
      acc_mask_r <= d_last_r ? '0 : gated_mask;
      if (d_last_r && (gated_mask != '0)) begin
        event_id_r <= event_id_r + 1'b1;
      end
    end
  end

  assign res_push = d_valid_r && (!d_copy_r || d_ok);

  always_comb begin
    res_push_entry               = '0;
    res_push_entry.is_copy       = d_copy_r;
    res_push_entry.gated         = d_gated_r;
    res_push_entry.dup_bit       = d_dup_bit_r;
    res_push_entry.event_id      = event_id_r;
    res_push_entry.known         = !d_copy_r || !d_gated_r;
    res_push_entry.pass          = 1'b1;
    res_push_entry.release_valid = d_release_r;
    res_push_entry.handle        = d_handle_r;
    res_push_entry.counted       = d_counted_r;
    res_push_entry.cut           = d_req_r.desc.cut;
    res_push_entry.hold          = d_hold;
  end

  // ---------------------------------------------------------------------------
  // COPY COUNT OF A FRAME
  // ---------------------------------------------------------------------------
  // A good frame that made a test counts one copy in its entry, with the request
  // of its end. Whether its cut-through copy was tested at the header decision
  // (its reservation may have failed) waits here per ingress port, in frame
  // order, until the frame's end event reaches the same stage. A frame tested
  // only there sends a counted request with an empty mask.
  logic [NUM_RING-1:0] cut_tested;
  logic [NUM_RING-1:0] cut_test_push;
  logic [NUM_RING-1:0] cut_test_pop;
  logic                d_ring_in;
  logic                d_ring_index;
  logic                d_cut_tested;

  assign d_ring_in = (d_in_port_r == PORT_A) || (d_in_port_r == PORT_B);
  assign d_ring_index = (d_in_port_r == PORT_B);
  assign d_cut_tested = cut_tested[d_ring_index];

  for (genvar p = 0; p < NUM_RING; p++) begin : g_cut_test
    assign cut_test_push[p] = d_valid_r && d_copy_r && d_req_r.desc.cut
        && (d_in_port_r == port_e'(p));
    assign cut_test_pop[p] = d_valid_r && d_last_r && d_lre_after_cut_r
        && (d_in_port_r == port_e'(p));

    // The queue never fills, which the FIFO's own assertion checks.
    /* verilator lint_off UNUSEDSIGNAL */
    logic                                  full;
    logic                                  empty;
    logic [$clog2(CUT_TEST_DEPTH + 1)-1:0] count;
    /* verilator lint_on UNUSEDSIGNAL */

    bnt_fifo #(
        .WIDTH(1),
        .DEPTH(CUT_TEST_DEPTH)
    ) u_cut_test (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(1'b0),
        .i_push (cut_test_push[p]),
        .i_data (slot_mask != '0),
        .o_full (full),
        .i_pop  (cut_test_pop[p]),
        .o_data (cut_tested[p]),
        .o_empty(empty),
        .o_count(count)
    );
  end

  assign d_count = d_valid_r && d_last_r
      && ((d_lre_first_r && (gated_mask != '0))
          || (d_lre_after_cut_r && d_ring_in && d_lre_good_r
              && (d_cut_tested || (gated_mask != '0))));

  // ---------------------------------------------------------------------------
  // DUPLICATE REQUESTS
  // ---------------------------------------------------------------------------
  logic                       dup_push;
  logic                       dup_pop;
  dup_entry_t                 dup_push_entry;
  dup_entry_t                 dup_head;
  logic                       dup_full;
  logic                       dup_empty;
  logic       [DUP_TAG_W-1:0] tag_r;
  logic                       clear_valid;
  logic                       clear_index;
  logic       [    MAC_W-1:0] clear_sa;
  logic       [    SEQ_W-1:0] clear_seq;
  logic                       clear_take;

  // A bad cut-through end waits for a cycle without a frame's request.
  assign clear_take = clear_valid && !dup_push_event && !dup_full;

  always_comb begin
    dup_push_entry         = '0;
    dup_push_entry.req.tag = tag_r;
    if (dup_push_event) begin
      dup_push_entry.req.mac  = d_sa_r;
      dup_push_entry.req.seq  = d_seq_r;
      dup_push_entry.req.mask = final_mask;
      dup_push_entry.req.op   = DUP_OP_SET;
      dup_push_entry.req.count   = d_count;
      dup_push_entry.req.in_port = d_in_port_r;
      dup_push_entry.gated    = (gated_mask != '0);
      dup_push_entry.event_id = event_id_r;
    end else begin
      dup_push_entry.req.mac  = clear_sa;
      dup_push_entry.req.seq  = clear_seq;
      dup_push_entry.req.op   = DUP_OP_CLEAR;
      dup_push_entry.req.mask = dup_mask(clear_index ? BIT_FWD_B : BIT_FWD_A);
    end
  end

  assign dup_push = dup_push_event || clear_take;
  assign dup_pop = o_dup_req_valid && i_dup_req_ready;
  assign o_dup_req_valid = !dup_empty;
  assign o_dup_req = dup_head.req;

  bnt_fifo #(
      .WIDTH($bits(dup_entry_t)),
      .DEPTH(DUP_FIFO_DEPTH)
  ) u_dup_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (dup_push),
      .i_data (dup_push_entry),
      .o_full (dup_full),
      .i_pop  (dup_pop),
      .o_data (dup_head),
      .o_empty(dup_empty),
      .o_count(dup_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r <= '0;
    end else if (dup_push) begin
      tag_r <= tag_r + 1'b1;
    end
  end

  // RESPONSES
  pend_entry_t                    pend_push_entry;
  /* verilator lint_off UNUSEDSIGNAL */  // tag is checked by the assertions only
  pend_entry_t                    pend_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           pend_full;
  logic                           pend_empty;
  logic        [PEND_COUNT_W-1:0] pend_count;
  logic                           rsp_gated;

  assign rsp_gated = i_dup_rsp_valid && pend_head.gated;

  always_comb begin
    pend_push_entry.tag      = dup_head.req.tag;
    pend_push_entry.gated    = dup_head.gated;
    pend_push_entry.event_id = dup_head.event_id;
  end

  bnt_fifo #(
      .WIDTH($bits(pend_entry_t)),
      .DEPTH(PEND_DEPTH)
  ) u_pend_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (dup_pop),
      .i_data (pend_push_entry),
      .o_full (pend_full),
      .i_pop  (i_dup_rsp_valid),
      .o_data (pend_head),
      .o_empty(pend_empty),
      .o_count(pend_count)
  );

  // ---------------------------------------------------------------------------
  // RESULT QUEUE
  // ---------------------------------------------------------------------------
  res_entry_t [RES_DEPTH-1:0] res_r;
  logic       [    RES_W-1:0] res_wr_r;
  logic       [    RES_W-1:0] res_rd_r;
  /* verilator lint_off UNUSEDSIGNAL */  // wait fields of the head are not needed once it is known
  res_entry_t                 res_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       res_pop;

  assign res_head = res_r[res_rd_r];
  assign res_pop  = (res_count_r != '0) && res_head.known;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_wr_r    <= '0;
      res_rd_r    <= '0;
      res_count_r <= '0;
    end else begin
      if (res_push) begin
        res_wr_r <= res_wr_r + 1'b1;
      end
      if (res_pop) begin
        res_rd_r <= res_rd_r + 1'b1;
      end
      res_count_r <= res_count_r + (RES_W + 1)'(res_push) - (RES_W + 1)'(res_pop);
    end
  end

  // A response updates every waiting copy of its event at once.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_r <= '0;
    end else begin
      for (int e = 0; e < RES_DEPTH; e++) begin
        if (res_push && (res_wr_r == RES_W'(e))) begin
          res_r[e] <= res_push_entry;
        end else if (rsp_gated && res_r[e].is_copy && res_r[e].gated && !res_r[e].known
                     && (res_r[e].event_id == pend_head.event_id)) begin
          res_r[e].known <= 1'b1;
          res_r[e].pass  <= (i_dup_rsp.old_bits & dup_mask(res_r[e].dup_bit)) == '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // HOLD RULE
  // ---------------------------------------------------------------------------
  logic [NUM_RING-1:0]            cut_busy;
  logic [NUM_RING-1:0]            cut_live;
  logic [NUM_RING-1:0][KEY_W-1:0] cut_key;
  logic                           hold_idle;
  logic [   KEY_W-1:0]            d_key;
  logic                           d_forward;
  logic                           end_pop;
  logic                           release_taken;

  assign d_key = {d_sa_r, d_seq_r};
  assign d_forward = d_valid_r && d_copy_r && d_ok && (d_dup_bit_r != BIT_DELIV);
  assign end_pop = res_pop && !res_head.is_copy;

  bnt_fwd_hold u_hold (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_forward      (d_forward),
      .i_gated        (d_gated_r),
      .i_ring         (d_dup_bit_r == BIT_FWD_B),
      .i_req          (d_req_r),
      .i_key          (d_key),
      .o_hold         (d_hold),
      .i_res_pop      (res_pop),
      .i_res_head     (res_head),
      .i_enq_commit   (o_enq_commit),
      .o_release_taken(release_taken),
      .o_clear_valid  (clear_valid),
      .o_clear_ring   (clear_index),
      .o_clear_sa     (clear_sa),
      .o_clear_seq    (clear_seq),
      .i_clear_take   (clear_take),
      .o_retry_valid  (retry_valid),
      .o_retry_event  (retry_event),
      .i_retry_go     (retry_go),
      .i_dup_flush    (i_dup_flush),
      .i_cut_end      (i_cut_end[NUM_RING-1:0]),
      .i_cut_end_bad  (i_cut_end_bad[NUM_RING-1:0]),
      .i_cut_end_open (i_cut_end_open[NUM_RING-1:0]),
      .i_cut_end_sa   (i_cut_end_sa[NUM_RING-1:0]),
      .i_cut_end_seq  (i_cut_end_seq[NUM_RING-1:0]),
      .i_cut_tail     (i_cut_tail[NUM_RING-1:0]),
      .i_cut_tail_bad (i_cut_tail_bad[NUM_RING-1:0]),
      .i_egress_idle  (i_egress_idle[NUM_RING-1:0]),
      .i_tx_flush     (i_tx_flush),
      .i_speed        (i_speed),
      .o_cut_busy     (cut_busy),
      .o_cut_live     (cut_live),
      .o_cut_key      (cut_key),
      .i_decide_key   (i_decide_key),
      .o_key_owed     (o_key_owed),
      .o_hold_idle    (hold_idle)
  );

  // KEY SLOT
  // The slot counts as taken from the issue stage on, so that with the cut-through
  // event still waiting in the ingress port it is held from the header decision
  // until the end report. A port whose slot is taken does not cut through.
  logic [NUM_RING-1:0] issue_cut;
  logic [NUM_RING-1:0] d_cut;

  for (genvar p = 0; p < NUM_RING; p++) begin : g_key_slot
    assign issue_cut[p] = issue_valid_r && issue_r.copy[0].valid && issue_r.copy[0].req.desc.cut
        && (issue_r.copy[0].req.port == port_e'(p));
    assign d_cut[p] = d_valid_r && d_copy_r && d_req_r.desc.cut && (d_req_r.port == port_e'(p));
    assign o_cut_slot_busy[p] = issue_cut[p] || d_cut[p] || cut_busy[p];
  end

  // ---------------------------------------------------------------------------
  // COMMIT OUTPUTS
  // ---------------------------------------------------------------------------
  assign o_enq_commit = res_pop && res_head.is_copy && res_head.pass;
  assign o_enq_cancel = res_pop && res_head.is_copy && !res_head.pass;
  assign o_release_valid = end_pop && res_head.release_valid && !release_taken;
  assign o_release_handle = res_head.handle;
  assign o_frame_done = end_pop && res_head.counted && !release_taken;
  assign o_fwd_discard = o_enq_cancel && (res_head.dup_bit != BIT_DELIV) && !res_head.hold;
  assign o_deliv_discard = o_enq_cancel && (res_head.dup_bit == BIT_DELIV);

  // RESERVATION COUNT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsv_count_r <= '0;
    end else begin
      rsv_count_r <= rsv_count_r + RSV_COUNT_W'(o_rsv_valid)
          - RSV_COUNT_W'(i_rsv_done && !i_rsv_ok)
          - RSV_COUNT_W'(o_enq_commit || o_enq_cancel);
    end
  end

  assign o_dup_idle = dup_empty && (pend_count == '0) && hold_idle;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_rsv_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsv_count_r <= RSV_COUNT_W'(MAX_RSV));
  a_rsv_done_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsv_done == (d_valid_r && d_copy_r));
  a_commit_has_rsv :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_enq_commit || o_enq_cancel) |-> (rsv_count_r != '0));
  a_commit_or_cancel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_enq_commit && o_enq_cancel));
  a_dup_tag_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dup_rsp_valid |-> (!pend_empty && (i_dup_rsp.tag == pend_head.tag)));
  a_dup_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dup_push |-> !dup_full || dup_pop);
  a_pend_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dup_pop |-> !pend_full || i_dup_rsp_valid);
  a_res_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      res_push |-> (res_count_r < (RES_W + 1)'(RES_DEPTH)) || res_pop);
  a_dup_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_dup_req_valid && !i_dup_req_ready) |=> o_dup_req_valid && $stable(
      o_dup_req
  ));
  a_no_interlink_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_cut_end[PORT_C]);

  // Key of every result entry, for the enqueue check below.
  logic [KEY_W-1:0] res_key_r[RES_DEPTH];

  always_ff @(posedge i_clk) begin
    if (res_push) begin
      res_key_r[res_wr_r] <= d_key;
    end
  end

  for (genvar p = 0; p < NUM_RING; p++) begin : g_cut_assert
    a_no_enqueue_over_cut :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_enq_commit && !res_head.cut && (res_head.dup_bit != BIT_DELIV)
         && ((res_head.dup_bit == BIT_FWD_B) == 1'(p)) && cut_live[p])
        |-> (res_key_r[res_rd_r] != cut_key[p]));
  end

  a_event_has_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_event_valid |-> (i_event.frame_end || i_event.copy[0].valid || i_event.copy[1].valid));


  // COPY COUNTS
  // A frame counts at most one copy, and only after a test of its own.
  logic    lre_tested_r [NUM_CELLS];
  logic    lre_counted_r[NUM_CELLS];
  handle_t d_frame_handle;
  logic    d_counted_push;

  assign d_frame_handle = d_copy_r ? d_req_r.desc.handle : d_handle_r;
  assign d_counted_push = dup_push_event && d_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int h = 0; h < NUM_CELLS; h++) begin
        lre_tested_r[h]  <= 1'b0;
        lre_counted_r[h] <= 1'b0;
      end
    end else begin
      if (dup_push_event && (gated_mask != '0)) begin
        lre_tested_r[d_frame_handle] <= 1'b1;
      end
      if (d_counted_push) begin
        lre_counted_r[d_frame_handle] <= 1'b1;
      end
      if (o_release_valid) begin
        lre_tested_r[o_release_handle]  <= 1'b0;
        lre_counted_r[o_release_handle] <= 1'b0;
      end
    end
  end

  a_count_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      d_counted_push |-> !lre_counted_r[d_frame_handle]);
  a_count_after_test :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      d_counted_push |-> (lre_tested_r[d_frame_handle] || (gated_mask != '0)));
  a_count_not_local :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      d_counted_push |-> (d_in_port_r != PORT_LOCAL));

`endif

endmodule
