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
    input  logic     [NUM_EGRESS-1:0][MAC_W-1:0] i_cut_end_sa,
    input  logic     [NUM_EGRESS-1:0][SEQ_W-1:0] i_cut_end_seq,
    input  logic     [NUM_EGRESS-1:0]            i_egress_idle,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [  NUM_RING-1:0]            i_tx_flush,        // transmit path held in reset
    input  logic     [  NUM_RING-1:0]            i_underrun,
    input  speed_e   [  NUM_RING-1:0]            i_speed,
    output logic                                 o_fwd_discard,
    output logic                                 o_deliv_discard,
    output logic                                 o_frame_done,      // end slot of a counted frame
    output logic                                 o_dup_idle,
    output logic     [  NUM_RING-1:0]            o_cut_slot_busy    // key slot taken or about to be
);

  localparam int RES_W = $clog2(RES_DEPTH);
  localparam int DUP_COUNT_W = $clog2(DUP_FIFO_DEPTH + 1);
  localparam int PEND_COUNT_W = $clog2(PEND_DEPTH + 1);
  localparam int RSV_COUNT_W = $clog2(MAX_RSV + 1);
  // After a good end report the slot waits for an underrun of the copy to come
  // through the transmit crossing, about four transmit clocks and a few core
  // cycles, with margin. A copy met by a transmit reset is let go after the
  // same time with its port idle, which also covers the report of a copy read
  // just before the reset.
  localparam int SETTLE_1000 = 64;
  localparam int SETTLE_100 = 256;
  localparam int SETTLE_10 = 2048;
  localparam int CUT_TIMER_W = $clog2(SETTLE_10 + 1);
  localparam int KEY_W = MAC_W + SEQ_W;
  // Cut-through copies whose frame end has not reached the reservation result yet:
  // four frame contexts, the end event waiting in the port and the one in issue.
  localparam int CUT_TEST_DEPTH = 8;

  typedef struct packed {
    logic                  is_copy;        // else the end slot of a frame
    logic                  gated;
    dup_bit_e              dup_bit;
    logic [EVENT_ID_W-1:0] event_id;
    logic                  known;          // outcome known
    logic                  pass;           // commit, else cancel
    logic                  release_valid;
    handle_t               handle;
    logic                  counted;
    logic                  cut;            // cut-through copy
    logic                  hold;           // copy owns the hold slot of its port
  } res_entry_t;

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
  logic     [NUM_RING-1:0]                     cut_tested;
  logic     [NUM_RING-1:0]                     cut_test_push;
  logic     [NUM_RING-1:0]                     cut_test_pop;
  logic                                        d_ring_in;
  logic                                        d_ring_index;
  logic                                        d_cut_tested;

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
    logic                                 full;
    logic                                 empty;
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
  logic                                  dup_push;
  logic                                  dup_pop;
  dup_entry_t                            dup_push_entry;
  dup_entry_t                            dup_head;
  logic                                  dup_full;
  logic                                  dup_empty;
  logic       [DUP_TAG_W-1:0]            tag_r;
  logic       [ NUM_RING-1:0]            clear_valid_r;
  logic       [ NUM_RING-1:0][MAC_W-1:0] clear_sa_r;
  logic       [ NUM_RING-1:0][SEQ_W-1:0] clear_seq_r;
  logic                                  clear_take;
  logic                                  clear_index;

  // CUT-THROUGH CLEARS
  // A bad end report clears the bit of its copy. So does a copy that left bad
  // without one (an underrun, or a drop by a transmit reset), from its slot.
  logic [NUM_RING-1:0] cut_kill_r;  // slot's copy left bad, its clear not queued yet
  logic [NUM_RING-1:0] cut_done;  // end report of the slot's copy
  logic [NUM_RING-1:0] kill_take;
  logic [NUM_RING-1:0][KEY_W-1:0] cut_key_r;

  assign clear_index = !clear_valid_r[0];
  assign clear_take  = (|clear_valid_r) && !dup_push_event && !dup_full;

  for (genvar p = 0; p < NUM_RING; p++) begin : g_clear
    assign kill_take[p] = cut_kill_r[p] && !clear_valid_r[p] && !(cut_done[p] && i_cut_end_bad[p]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        clear_valid_r[p] <= 1'b0;
      end else if ((cut_done[p] && i_cut_end_bad[p]) || kill_take[p]) begin
        clear_valid_r[p] <= 1'b1;
      end else if (clear_take && (clear_index == 1'(p))) begin
        clear_valid_r[p] <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if ((cut_done[p] && i_cut_end_bad[p]) || kill_take[p]) begin
        {clear_sa_r[p], clear_seq_r[p]} <= cut_key_r[p];
      end
    end
  end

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
      dup_push_entry.req.mac  = clear_sa_r[clear_index];
      dup_push_entry.req.seq  = clear_seq_r[clear_index];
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
  // A forward copy whose test-and-set meets the bit of a cut-through copy still
  // being sent on its port gives back its reservation and parks in the port's
  // slot. Once that copy has ended and any clear it caused is queued, the
  // parked copy goes round the pipeline again, so its second test-and-set
  // decides. The frame's release waits in the slot meanwhile.
  logic        [NUM_RING-1:0]                  cut_claim_r;  // cut-through copy in the result queue
  logic        [NUM_RING-1:0]                  cut_live_r;  // committed, end not seen yet
  logic        [NUM_RING-1:0]                  cut_settle_r;  // good end seen, an underrun may follow
  logic        [NUM_RING-1:0]                  cut_underrun_r;  // underrun seen while live
  logic        [NUM_RING-1:0]                  cut_dropped_r;  // met by a transmit reset
  logic        [NUM_RING-1:0][CUT_TIMER_W-1:0] cut_timer_r;
  logic        [NUM_RING-1:0][CUT_TIMER_W-1:0] cut_limit;
  logic        [NUM_RING-1:0][            1:0] cut_owed_r;  // committed copies not yet reported
  logic        [NUM_RING-1:0]                  cut_let_go;
  logic        [NUM_RING-1:0]                  cut_busy;
  logic        [NUM_RING-1:0]                  cut_claim;
  logic        [NUM_RING-1:0]                  cut_pop;
  hold_state_e [NUM_RING-1:0]                  hold_state_r;
  enq_req_t    [NUM_RING-1:0]                  hold_req_r;
  logic        [NUM_RING-1:0][      KEY_W-1:0] hold_key_r;
  logic        [NUM_RING-1:0]                  hold_release_r;  // owns the frame's release
  logic        [NUM_RING-1:0]                  hold_counted_r;
  logic        [NUM_RING-1:0]                  hold_match;
  logic        [NUM_RING-1:0]                  hold_claim;
  logic        [NUM_RING-1:0]                  hold_pop;
  logic        [NUM_RING-1:0]                  hold_waiting;  // its cut-through copy still runs
  logic        [NUM_RING-1:0]                  hold_ready;
  logic        [NUM_RING-1:0]                  hold_take;
  logic        [NUM_RING-1:0]                  hold_same;  // parked copy of the head's frame
  logic        [   KEY_W-1:0]                  d_key;
  logic                                        d_ring;
  logic                                        d_forward;
  logic                                        head_ring;
  logic                                        end_pop;
  logic                                        release_taken;
  logic                                        retry_index;
  logic                                        retry_other;  // other slot parks the same frame
  logic                                        retry_hand_over;

  assign d_key = {d_sa_r, d_seq_r};
  assign d_ring = (d_dup_bit_r == BIT_FWD_B);
  assign d_forward = d_valid_r && d_copy_r && d_ok && (d_dup_bit_r != BIT_DELIV);
  assign head_ring = (res_head.dup_bit == BIT_FWD_B);
  assign end_pop = res_pop && !res_head.is_copy;

  for (genvar p = 0; p < NUM_RING; p++) begin : g_hold_match
    assign cut_busy[p] = cut_claim_r[p] || cut_live_r[p] || cut_settle_r[p] || cut_kill_r[p];
    assign cut_claim[p] = d_forward && d_req_r.desc.cut && (d_ring == 1'(p));
    assign cut_pop[p] = res_pop && res_head.is_copy && res_head.cut
        && (res_head.dup_bit != BIT_DELIV) && (head_ring == 1'(p));
    assign cut_done[p] = cut_live_r[p] && i_cut_end[p] && (cut_owed_r[p] == 2'd1);
    assign cut_limit[p] = (i_speed[p] == SPEED_1000) ? CUT_TIMER_W'(SETTLE_1000)
        : (i_speed[p] == SPEED_100) ? CUT_TIMER_W'(SETTLE_100) : CUT_TIMER_W'(SETTLE_10);
    assign cut_let_go[p] = cut_live_r[p] && cut_dropped_r[p] && !i_cut_end[p]
        && (cut_timer_r[p] >= cut_limit[p]);

    // A bad end whose clear is not queued yet still owns the bit.
    assign hold_match[p] = (cut_busy[p] && (cut_key_r[p] == d_key))
        || (clear_valid_r[p] && ({clear_sa_r[p], clear_seq_r[p]} == d_key));
    assign hold_claim[p] = d_forward && d_gated_r && !d_req_r.desc.cut && (d_ring == 1'(p))
        && hold_match[p] && (hold_state_r[p] == HOLD_FREE);
    assign hold_pop[p] = res_pop && res_head.is_copy && res_head.hold && (head_ring == 1'(p));
    assign hold_waiting[p] = cut_busy[p] && (cut_key_r[p] == hold_key_r[p]);
    assign hold_ready[p] = (hold_state_r[p] == HOLD_PARKED) && !hold_waiting[p]
        && !clear_valid_r[p] && !end_pop;
    assign hold_same[p] = (hold_state_r[p] == HOLD_PARKED) && !hold_release_r[p]
        && (hold_req_r[p].desc.handle == res_head.handle);
  end

  assign d_hold = (hold_claim != '0);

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

  // An end slot hands its release to a slot parking a copy of the same frame.
  assign hold_take[0]  = end_pop && res_head.release_valid && hold_same[0];
  assign hold_take[1]  = end_pop && res_head.release_valid && hold_same[1] && !hold_same[0];
  assign release_taken = (hold_take != '0);

  // END REPORTS
  // Reports of one port come in commit order. The key in a report is not to be
  // trusted, because a copy cut short before its sequence number never had it,
  // so a report belongs to the copy in the slot when that is the only copy owed.
  // More are owed only after a flush forgot a copy still being sent.
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_RING; p++) begin
      if (!i_rst_n) begin
        cut_owed_r[p] <= '0;
      end else begin
        cut_owed_r[p] <= cut_owed_r[p] + 2'(cut_pop[p] && o_enq_commit) - 2'(i_cut_end[p])
            - 2'(cut_let_go[p] && !i_dup_flush);
      end
    end
  end

  // CUT-THROUGH COPY IN PROGRESS
  // A good end report holds the slot a little longer, because an underrun of
  // the copy crosses from the transmit clock after it. An underrun turns the
  // copy bad. A copy met by a transmit reset may be dropped unread and then
  // never reports, so once its port has stayed idle for the settle time it is
  // taken as dropped.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_claim_r    <= '0;
      cut_live_r     <= '0;
      cut_settle_r   <= '0;
      cut_underrun_r <= '0;
      cut_dropped_r  <= '0;
      cut_kill_r     <= '0;
      cut_timer_r    <= '0;
    end else begin
      for (int p = 0; p < NUM_RING; p++) begin
        if (cut_claim[p]) begin
          cut_claim_r[p] <= 1'b1;
        end else if (cut_pop[p]) begin
          cut_claim_r[p] <= 1'b0;
        end

        if (kill_take[p]) begin
          cut_kill_r[p] <= 1'b0;
        end

        // A flush forgets the bit, so the copy no longer owns it.
        if (i_dup_flush) begin
          cut_live_r[p]     <= 1'b0;
          cut_settle_r[p]   <= 1'b0;
          cut_underrun_r[p] <= 1'b0;
          cut_dropped_r[p]  <= 1'b0;
          cut_kill_r[p]     <= 1'b0;
          cut_timer_r[p]    <= '0;
        end else if (cut_pop[p] && o_enq_commit) begin
          cut_live_r[p]     <= 1'b1;
          cut_underrun_r[p] <= 1'b0;
          cut_dropped_r[p]  <= i_tx_flush[p];
          cut_timer_r[p]    <= '0;
        end else if (cut_done[p]) begin
          cut_live_r[p]  <= 1'b0;
          cut_timer_r[p] <= '0;
          if (!i_cut_end_bad[p]) begin
            cut_settle_r[p] <= !(cut_underrun_r[p] || i_underrun[p]);
            cut_kill_r[p]   <= cut_underrun_r[p] || i_underrun[p];
          end
        end else if (cut_let_go[p]) begin
          cut_live_r[p]  <= 1'b0;
          cut_kill_r[p]  <= 1'b1;
          cut_timer_r[p] <= '0;
        end else if (cut_live_r[p]) begin
          if (i_underrun[p]) begin
            cut_underrun_r[p] <= 1'b1;
          end
          if (i_tx_flush[p]) begin
            cut_dropped_r[p] <= 1'b1;
          end
          cut_timer_r[p] <= (cut_dropped_r[p] && i_egress_idle[p]) ? cut_timer_r[p] + 1'b1 : '0;
        end else if (cut_settle_r[p]) begin
          if (i_underrun[p]) begin
            cut_settle_r[p] <= 1'b0;
            cut_kill_r[p]   <= 1'b1;
            cut_timer_r[p]  <= '0;
          end else if (cut_timer_r[p] >= cut_limit[p]) begin
            cut_settle_r[p] <= 1'b0;
            cut_timer_r[p]  <= '0;
          end else begin
            cut_timer_r[p] <= cut_timer_r[p] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_RING; p++) begin
      if (cut_claim[p]) begin
        cut_key_r[p] <= d_key;
      end
    end
  end

  // RETRY
  assign retry_index = !hold_ready[0];
  assign retry_valid = (hold_ready != '0);
  assign retry_other = (hold_state_r[!retry_index] == HOLD_PARKED)
      && (hold_req_r[!retry_index].desc.handle == hold_req_r[retry_index].desc.handle);
  assign retry_hand_over = retry_go && hold_release_r[retry_index] && retry_other;

  always_comb begin
    retry_event                       = '0;
    retry_event.copy[0].valid         = 1'b1;
    retry_event.copy[0].gated         = 1'b1;
    retry_event.copy[0].dup_bit       = retry_index ? BIT_FWD_B : BIT_FWD_A;
    retry_event.copy[0].req           = hold_req_r[retry_index];
    retry_event.frame_end             = hold_release_r[retry_index] && !retry_other;
    retry_event.counted               = hold_counted_r[retry_index];
    retry_event.release_valid         = 1'b1;
    retry_event.handle                = hold_req_r[retry_index].desc.handle;
    {retry_event.sa, retry_event.seq} = hold_key_r[retry_index];
  end

  // HOLD SLOTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_state_r   <= {NUM_RING{HOLD_FREE}};
      hold_release_r <= '0;
    end else begin
      for (int p = 0; p < NUM_RING; p++) begin
        if (hold_claim[p]) begin
          hold_state_r[p]   <= HOLD_CLAIMED;
          hold_release_r[p] <= 1'b0;
        end else if (hold_pop[p]) begin
          hold_state_r[p] <= res_head.pass ? HOLD_FREE : HOLD_PARKED;
        end else if (retry_go && (retry_index == 1'(p))) begin
          hold_state_r[p]   <= HOLD_FREE;
          hold_release_r[p] <= 1'b0;
        end

        if (hold_take[p] || (retry_hand_over && (retry_index != 1'(p)))) begin
          hold_release_r[p] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_RING; p++) begin
      if (hold_claim[p]) begin
        hold_req_r[p] <= d_req_r;
        hold_key_r[p] <= d_key;
      end
      if (hold_take[p]) begin
        hold_counted_r[p] <= res_head.counted;
      end else if (retry_hand_over && (retry_index != 1'(p))) begin
        hold_counted_r[p] <= hold_counted_r[retry_index];
      end
    end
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

  assign o_dup_idle = dup_empty && (pend_count == '0)
      && (hold_state_r[0] == HOLD_FREE) && (hold_state_r[1] == HOLD_FREE);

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
  a_clear_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cut_done[0] && i_cut_end_bad[0]) |-> (!clear_valid_r[0] || (clear_take && !clear_index)));
  a_clear_not_lost_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cut_done[1] && i_cut_end_bad[1])
      |-> (!clear_valid_r[1] || (clear_take && clear_index)));
  a_no_interlink_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_cut_end[PORT_C]);
  a_flush_no_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dup_flush |-> ((cut_claim_r == '0) && (hold_state_r[0] == HOLD_FREE)
                       && (hold_state_r[1] == HOLD_FREE)));
  a_hold_release_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (hold_release_r[0] && hold_release_r[1])
      |-> (hold_req_r[0].desc.handle != hold_req_r[1].desc.handle));

  // Key of every result entry, for the enqueue check below.
  localparam int HOLD_BOUND = 128;  // cycles from the cut-through end to the second try
  localparam int HOLD_WAIT_W = $clog2(HOLD_BOUND + 1);
  logic [      KEY_W-1:0] res_key_r  [RES_DEPTH];
  logic [HOLD_WAIT_W-1:0] hold_wait_r[ NUM_RING];

  always_ff @(posedge i_clk) begin
    if (res_push) begin
      res_key_r[res_wr_r] <= d_key;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_RING; p++) begin
      if (!i_rst_n || (hold_state_r[p] != HOLD_PARKED) || hold_waiting[p]) begin
        hold_wait_r[p] <= '0;
      end else if (hold_wait_r[p] != HOLD_WAIT_W'(HOLD_BOUND)) begin
        hold_wait_r[p] <= hold_wait_r[p] + 1'b1;
      end
    end
  end

  for (genvar p = 0; p < NUM_RING; p++) begin : g_hold_assert
    a_hold_resolved :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hold_wait_r[p] < HOLD_WAIT_W'(HOLD_BOUND));
    a_no_enqueue_over_cut :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_enq_commit && !res_head.cut && (res_head.dup_bit != BIT_DELIV) && (head_ring == 1'(p))
         && cut_live_r[p]) |-> (res_key_r[res_rd_r] != cut_key_r[p]));
    a_cut_key_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) cut_claim[p] |-> !cut_busy[p]);
    a_hold_is_forward :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hold_pop[p] |-> (res_head.gated && !res_head.cut));
    a_hold_pop_claimed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hold_pop[p] |-> (hold_state_r[p] == HOLD_CLAIMED));
    a_retry_parked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (retry_go && (retry_index == 1'(p))) |-> (hold_state_r[p] == HOLD_PARKED));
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

  // CUT-THROUGH ENDS
  // Every end report belongs to a committed copy, so a copy let go after a
  // transmit reset never reports later. Every underrun of a ring port hits a
  // cut-through copy still in its slot, or one whose bad end was reported
  // within the settle time (the stall timeout can end a copy whose transmit
  // FIFO is already running dry), so the settle time covers the crossing.
  logic [NUM_RING-1:0][CUT_TIMER_W-1:0] bad_window_r;  // settle time after a bad end report

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_RING; p++) begin
      if (!i_rst_n) begin
        bad_window_r[p] <= '0;
      end else if (cut_done[p] && i_cut_end_bad[p]) begin
        bad_window_r[p] <= cut_limit[p];
      end else if (bad_window_r[p] != '0) begin
        bad_window_r[p] <= bad_window_r[p] - 1'b1;
      end
    end
  end

  for (genvar p = 0; p < NUM_RING; p++) begin : g_cut_end_assert
    a_cut_end_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cut_end[p] |-> (cut_owed_r[p] != '0));
    a_underrun_on_cut :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_underrun[p] |-> (cut_live_r[p] || cut_settle_r[p] || (bad_window_r[p] != '0)
                           || (cut_owed_r[p] != '0)));
    a_cut_owed_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) cut_owed_r[p] != 2'd3);
    a_good_end_key :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (cut_done[p] && !i_cut_end_bad[p])
        |-> ({i_cut_end_sa[p], i_cut_end_seq[p]} == cut_key_r[p]));
  end
`endif

endmodule
