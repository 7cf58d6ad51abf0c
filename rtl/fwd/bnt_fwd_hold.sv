// Cut-through key slots, their clears and the hold rule of the two ring egress ports.
module bnt_fwd_hold
  import bnt_pkg::*;
  import bnt_cfg_pkg::*;
  import bnt_fwd_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_forward,        // forward copy reserved
    input  logic                                 i_gated,
    input  logic                                 i_ring,           // that copy goes to B
    input  enq_req_t                             i_req,
    input  logic       [   KEY_W-1:0]            i_key,
    output logic                                 o_hold,           // that copy claims its hold slot
    input  logic                                 i_res_pop,
    /* verilator lint_off UNUSEDSIGNAL */  // wait fields of the head are not needed once it is known
    input  res_entry_t                           i_res_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 i_enq_commit,
    output logic                                 o_release_taken,
    output logic                                 o_clear_valid,
    output logic                                 o_clear_ring,     // clear of the fwd_b bit
    output logic       [   MAC_W-1:0]            o_clear_sa,
    output logic       [   SEQ_W-1:0]            o_clear_seq,
    input  logic                                 i_clear_take,
    output logic                                 o_retry_valid,
    output event_t                               o_retry_event,
    input  logic                                 i_retry_go,
    input  logic                                 i_dup_flush,
    input  logic       [NUM_RING-1:0]            i_cut_end,
    input  logic       [NUM_RING-1:0]            i_cut_end_bad,
    input  logic       [NUM_RING-1:0]            i_cut_end_open,   // its MAC verdict follows
    input  logic       [NUM_RING-1:0][MAC_W-1:0] i_cut_end_sa,
    input  logic       [NUM_RING-1:0][SEQ_W-1:0] i_cut_end_seq,
    input  logic       [NUM_RING-1:0]            i_cut_tail,       // verdict of the oldest open end
    input  logic       [NUM_RING-1:0]            i_cut_tail_bad,
    input  logic       [NUM_RING-1:0]            i_egress_idle,
    input  logic       [NUM_RING-1:0]            i_tx_flush,       // transmit path held in reset
    input  speed_e     [NUM_RING-1:0]            i_speed,
    output logic       [NUM_RING-1:0]            o_cut_busy,       // key slot taken
    output logic       [NUM_RING-1:0]            o_cut_live,
    output logic       [NUM_RING-1:0][KEY_W-1:0] o_cut_key,
    input  logic       [NUM_RING-1:0][KEY_W-1:0] i_decide_key,     // key deciding per port
    output logic       [NUM_RING-1:0]            o_key_owed,       // it still owes a verdict
    output logic                                 o_hold_idle       // both hold slots free
);

  // A copy met by a transmit reset is let go once its port has been idle for
  // the settle time, which covers the report of a copy read just before the
  // reset.
  localparam int SETTLE_1000 = 64;
  localparam int SETTLE_100 = 256;
  localparam int SETTLE_10 = 2048;
  localparam int CUT_TIMER_W = $clog2(SETTLE_10 + 1);
  localparam int TAIL_DEPTH = 2;  // open end reports of one port
  localparam int TAIL_W = $clog2(TAIL_DEPTH + 1);
  localparam int TAIL_IDX_W = $clog2(TAIL_DEPTH);

  // ---------------------------------------------------------------------------
  // CUT-THROUGH CLEARS
  // ---------------------------------------------------------------------------
  // A copy that left bad clears its bit. The slot's copy does so from its bad end
  // report or when it is let go, and a copy past its slot from a bad verdict of
  // the MAC. Each waits for the port's clear register, the slot's copy first.
  logic [NUM_RING-1:0] clear_valid_r;
  logic [NUM_RING-1:0][MAC_W-1:0] clear_sa_r;
  logic [NUM_RING-1:0][SEQ_W-1:0] clear_seq_r;
  logic clear_index;
  logic [NUM_RING-1:0] cut_kill_r;  // slot's copy left bad, its clear not queued yet
  logic [NUM_RING-1:0] cut_done;  // end report of the slot's copy
  logic [NUM_RING-1:0] kill_take;
  logic [NUM_RING-1:0] tail_take;
  logic [NUM_RING-1:0][KEY_W-1:0] cut_key_r;
  logic [NUM_RING-1:0][TAIL_DEPTH-1:0][KEY_W-1:0] tail_key_r;  // keys past their slot

  assign clear_index   = !clear_valid_r[0];
  assign o_clear_valid = (|clear_valid_r);
  assign o_clear_ring  = clear_index;
  assign o_clear_sa    = clear_sa_r[clear_index];
  assign o_clear_seq   = clear_seq_r[clear_index];

  for (genvar p = 0; p < NUM_RING; p++) begin : g_clear
    assign kill_take[p] = cut_kill_r[p] && !clear_valid_r[p];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        clear_valid_r[p] <= 1'b0;
      end else if (kill_take[p] || tail_take[p]) begin
        clear_valid_r[p] <= 1'b1;
      end else if (i_clear_take && (clear_index == 1'(p))) begin
        clear_valid_r[p] <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (kill_take[p]) begin
        {clear_sa_r[p], clear_seq_r[p]} <= cut_key_r[p];
      end else if (tail_take[p]) begin
        {clear_sa_r[p], clear_seq_r[p]} <= tail_key_r[p][0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // TAIL REPORTS
  // ---------------------------------------------------------------------------
  // A good end report frees the slot at once, so the next copy can be cut through
  // while the MAC still sends this one. Its key waits here, in report order, for
  // the verdict, and a bad one leaves only once its clear is queued. A report that
  // the slot did not take (a bad end, or a copy that a flush forgot) still owes
  // its verdict and keeps an entry that clears nothing. A header decision whose
  // key is queued here or waits in the clear register does not cut through, so
  // its copy goes store-and-forward and the hold rule makes it wait.
  logic [NUM_RING-1:0][TAIL_DEPTH-1:0] tail_own_r;  // a bad verdict clears the key
  logic [NUM_RING-1:0][TAIL_DEPTH-1:0] tail_known_r;  // verdict come
  logic [NUM_RING-1:0][TAIL_DEPTH-1:0] tail_bad_r;
  logic [NUM_RING-1:0][    TAIL_W-1:0] tail_count_r;
  logic [NUM_RING-1:0][TAIL_DEPTH-1:0] tail_known;
  logic [NUM_RING-1:0][TAIL_DEPTH-1:0] tail_bad;
  logic [NUM_RING-1:0]                 tail_marked;  // the verdict found its entry
  logic [NUM_RING-1:0]                 tail_head_kill;
  logic [NUM_RING-1:0]                 tail_pop;
  logic [NUM_RING-1:0]                 tail_push;
  logic [NUM_RING-1:0]                 tail_push_own;
  logic [NUM_RING-1:0][    TAIL_W-1:0] tail_slot;  // place of a push after the pop

  // The oldest entry without a verdict takes it.
  always_comb begin
    tail_known  = tail_known_r;
    tail_bad    = tail_bad_r;
    tail_marked = '0;
    for (int p = 0; p < NUM_RING; p++) begin
      for (int k = 0; k < TAIL_DEPTH; k++) begin
        if (i_cut_tail[p] && !tail_marked[p] && (TAIL_W'(k) < tail_count_r[p])
            && !tail_known_r[p][k]) begin
          tail_known[p][k] = 1'b1;
          tail_bad[p][k]   = i_cut_tail_bad[p];
          tail_marked[p]   = 1'b1;
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_RING; p++) begin : g_tail
    assign tail_head_kill[p] = (tail_count_r[p] != '0) && tail_known_r[p][0] && tail_bad_r[p][0]
        && tail_own_r[p][0];
    assign tail_take[p] = tail_head_kill[p] && !clear_valid_r[p] && !cut_kill_r[p];
    assign tail_pop[p] = (tail_count_r[p] != '0) && tail_known_r[p][0]
        && (!tail_head_kill[p] || tail_take[p]);
    assign tail_push[p] = i_cut_end[p] && i_cut_end_open[p];
    assign tail_push_own[p] = cut_done[p] && !i_cut_end_bad[p] && !i_dup_flush;
    assign tail_slot[p] = tail_count_r[p] - TAIL_W'(tail_pop[p]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        tail_count_r[p] <= '0;
        tail_own_r[p]   <= '0;
        tail_known_r[p] <= '0;
      end else begin
        tail_count_r[p] <= tail_slot[p] + TAIL_W'(tail_push[p]);
        tail_own_r[p]   <= tail_pop[p] ? (tail_own_r[p] >> 1) : tail_own_r[p];
        tail_known_r[p] <= tail_pop[p] ? (tail_known[p] >> 1) : tail_known[p];
        if (tail_push[p]) begin
          tail_own_r[p][tail_slot[p][TAIL_IDX_W-1:0]]   <= tail_push_own[p];
          tail_known_r[p][tail_slot[p][TAIL_IDX_W-1:0]] <= 1'b0;
        end
        // A flush forgets the bits, so no open report clears one any more.
        if (i_dup_flush) begin
          tail_own_r[p] <= '0;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      tail_bad_r[p] <= tail_pop[p] ? (tail_bad[p] >> 1) : tail_bad[p];
      if (tail_pop[p]) begin
        for (int k = 0; k < TAIL_DEPTH - 1; k++) begin
          tail_key_r[p][k] <= tail_key_r[p][k+1];
        end
      end
      if (tail_push[p]) begin
        tail_key_r[p][tail_slot[p][TAIL_IDX_W-1:0]] <= cut_key_r[p];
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
  logic [NUM_RING-1:0] cut_claim_r;  // cut-through copy in the result queue
  logic [NUM_RING-1:0] cut_live_r;  // committed, end not seen yet
  logic [NUM_RING-1:0] cut_dropped_r;  // met by a transmit reset
  logic [NUM_RING-1:0][CUT_TIMER_W-1:0] cut_timer_r;
  logic [NUM_RING-1:0][CUT_TIMER_W-1:0] cut_limit;
  logic [NUM_RING-1:0][1:0] cut_owed_r;  // committed copies not yet reported
  logic [NUM_RING-1:0] cut_let_go;
  logic [NUM_RING-1:0] cut_busy;
  logic [NUM_RING-1:0] cut_claim;
  logic [NUM_RING-1:0] cut_pop;
  hold_state_e [NUM_RING-1:0] hold_state_r;
  enq_req_t [NUM_RING-1:0] hold_req_r;
  logic [NUM_RING-1:0][KEY_W-1:0] hold_key_r;
  logic [NUM_RING-1:0] hold_release_r;  // owns the frame's release
  logic [NUM_RING-1:0] hold_counted_r;
  logic [NUM_RING-1:0] hold_match;
  logic [NUM_RING-1:0] hold_claim;
  logic [NUM_RING-1:0] hold_pop;
  logic [NUM_RING-1:0] hold_waiting;  // its cut-through copy still runs
  logic [NUM_RING-1:0] hold_ready;
  logic [NUM_RING-1:0] hold_take;
  logic [NUM_RING-1:0] hold_same;  // parked copy of the head's frame
  logic head_ring;
  logic end_pop;
  logic retry_index;
  logic retry_other;  // other slot parks the same frame
  logic retry_hand_over;

  assign head_ring = (i_res_head.dup_bit == BIT_FWD_B);
  assign end_pop   = i_res_pop && !i_res_head.is_copy;

  // Keys still owned by copies past their slot, against the copy being decided and
  // the parked copy
  logic [NUM_RING-1:0] tail_match;
  logic [NUM_RING-1:0] tail_match_held;

  always_comb begin
    for (int p = 0; p < NUM_RING; p++) begin
      tail_match[p]      = 1'b0;
      tail_match_held[p] = 1'b0;
      o_key_owed[p]      = clear_valid_r[p] && ({clear_sa_r[p], clear_seq_r[p]} == i_decide_key[p]);
      for (int k = 0; k < TAIL_DEPTH; k++) begin
        if ((TAIL_W'(k) < tail_count_r[p]) && tail_own_r[p][k]) begin
          tail_match[p]      = tail_match[p] || (tail_key_r[p][k] == i_key);
          tail_match_held[p] = tail_match_held[p] || (tail_key_r[p][k] == hold_key_r[p]);
          o_key_owed[p]      = o_key_owed[p] || (tail_key_r[p][k] == i_decide_key[p]);
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_RING; p++) begin : g_hold_match
    assign cut_busy[p] = cut_claim_r[p] || cut_live_r[p] || cut_kill_r[p];
    assign cut_claim[p] = i_forward && i_req.desc.cut && (i_ring == 1'(p));
    assign cut_pop[p] = i_res_pop && i_res_head.is_copy && i_res_head.cut
        && (i_res_head.dup_bit != BIT_DELIV) && (head_ring == 1'(p));
    assign cut_done[p] = cut_live_r[p] && i_cut_end[p] && (cut_owed_r[p] == 2'd1);
    assign cut_limit[p] = (i_speed[p] == SPEED_1000) ? CUT_TIMER_W'(SETTLE_1000)
        : (i_speed[p] == SPEED_100) ? CUT_TIMER_W'(SETTLE_100) : CUT_TIMER_W'(SETTLE_10);
    assign cut_let_go[p] = cut_live_r[p] && cut_dropped_r[p] && !i_cut_end[p]
        && (cut_timer_r[p] >= cut_limit[p]);

    // A bad end whose clear is not queued yet still owns the bit.
    assign hold_match[p] = (cut_busy[p] && (cut_key_r[p] == i_key))
        || (clear_valid_r[p] && ({clear_sa_r[p], clear_seq_r[p]} == i_key)) || tail_match[p];
    assign hold_claim[p] = i_forward && i_gated && !i_req.desc.cut && (i_ring == 1'(p))
        && hold_match[p] && (hold_state_r[p] == HOLD_FREE);
    assign hold_pop[p] = i_res_pop && i_res_head.is_copy && i_res_head.hold && (head_ring == 1'(p));
    assign hold_waiting[p] = (cut_busy[p] && (cut_key_r[p] == hold_key_r[p])) || tail_match_held[p];
    assign hold_ready[p] = (hold_state_r[p] == HOLD_PARKED) && !hold_waiting[p]
        && !clear_valid_r[p] && !end_pop;
    assign hold_same[p] = (hold_state_r[p] == HOLD_PARKED) && !hold_release_r[p]
        && (hold_req_r[p].desc.handle == i_res_head.handle);
  end

  assign o_hold = (hold_claim != '0);
  assign o_cut_busy = cut_busy;
  assign o_cut_live = cut_live_r;
  assign o_cut_key = cut_key_r;
  assign o_hold_idle = (hold_state_r[0] == HOLD_FREE) && (hold_state_r[1] == HOLD_FREE);

  // An end slot hands its release to a slot parking a copy of the same frame.
  assign hold_take[0]    = end_pop && i_res_head.release_valid && hold_same[0];
  assign hold_take[1]    = end_pop && i_res_head.release_valid && hold_same[1] && !hold_same[0];
  assign o_release_taken = (hold_take != '0);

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
        cut_owed_r[p] <= cut_owed_r[p] + 2'(cut_pop[p] && i_enq_commit) - 2'(i_cut_end[p])
            - 2'(cut_let_go[p] && !i_dup_flush);
      end
    end
  end

  // CUT-THROUGH COPY IN PROGRESS
  // A copy met by a transmit reset may be dropped unread and then never reports,
  // so once its port has stayed idle for the settle time it is taken as dropped.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_claim_r   <= '0;
      cut_live_r    <= '0;
      cut_dropped_r <= '0;
      cut_kill_r    <= '0;
      cut_timer_r   <= '0;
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
          cut_live_r[p]    <= 1'b0;
          cut_dropped_r[p] <= 1'b0;
          cut_kill_r[p]    <= 1'b0;
          cut_timer_r[p]   <= '0;
        end else if (cut_pop[p] && i_enq_commit) begin
          cut_live_r[p]    <= 1'b1;
          cut_dropped_r[p] <= i_tx_flush[p];
          cut_timer_r[p]   <= '0;
        end else if (cut_done[p]) begin
          cut_live_r[p]  <= 1'b0;
          cut_kill_r[p]  <= i_cut_end_bad[p];
          cut_timer_r[p] <= '0;
        end else if (cut_let_go[p]) begin
          cut_live_r[p]  <= 1'b0;
          cut_kill_r[p]  <= 1'b1;
          cut_timer_r[p] <= '0;
        end else if (cut_live_r[p]) begin
          if (i_tx_flush[p]) begin
            cut_dropped_r[p] <= 1'b1;
          end
          cut_timer_r[p] <= (cut_dropped_r[p] && i_egress_idle[p]) ? cut_timer_r[p] + 1'b1 : '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_RING; p++) begin
      if (cut_claim[p]) begin
        cut_key_r[p] <= i_key;
      end
    end
  end

  // RETRY
  assign retry_index = !hold_ready[0];
  assign o_retry_valid = (hold_ready != '0);
  assign retry_other = (hold_state_r[!retry_index] == HOLD_PARKED)
      && (hold_req_r[!retry_index].desc.handle == hold_req_r[retry_index].desc.handle);
  assign retry_hand_over = i_retry_go && hold_release_r[retry_index] && retry_other;

  always_comb begin
    o_retry_event                         = '0;
    o_retry_event.copy[0].valid           = 1'b1;
    o_retry_event.copy[0].gated           = 1'b1;
    o_retry_event.copy[0].dup_bit         = retry_index ? BIT_FWD_B : BIT_FWD_A;
    o_retry_event.copy[0].req             = hold_req_r[retry_index];
    o_retry_event.frame_end               = hold_release_r[retry_index] && !retry_other;
    o_retry_event.counted                 = hold_counted_r[retry_index];
    o_retry_event.release_valid           = 1'b1;
    o_retry_event.handle                  = hold_req_r[retry_index].desc.handle;
    {o_retry_event.sa, o_retry_event.seq} = hold_key_r[retry_index];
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
          hold_state_r[p] <= i_res_head.pass ? HOLD_FREE : HOLD_PARKED;
        end else if (i_retry_go && (retry_index == 1'(p))) begin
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
        hold_req_r[p] <= i_req;
        hold_key_r[p] <= i_key;
      end
      if (hold_take[p]) begin
        hold_counted_r[p] <= i_res_head.counted;
      end else if (retry_hand_over && (retry_index != 1'(p))) begin
        hold_counted_r[p] <= hold_counted_r[retry_index];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_flush_no_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dup_flush |-> ((cut_claim_r == '0) && (hold_state_r[0] == HOLD_FREE)
                       && (hold_state_r[1] == HOLD_FREE)));
  a_hold_release_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (hold_release_r[0] && hold_release_r[1])
      |-> (hold_req_r[0].desc.handle != hold_req_r[1].desc.handle));

  localparam int HOLD_BOUND = 128;  // cycles from the cut-through end to the second try
  localparam int HOLD_WAIT_W = $clog2(HOLD_BOUND + 1);
  logic [HOLD_WAIT_W-1:0] hold_wait_r[NUM_RING];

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
    a_cut_key_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) cut_claim[p] |-> !cut_busy[p]);
    // Nothing queues a key for the port between its decision and its claim.
    a_cut_key_not_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) cut_claim[p] |-> !hold_match[p]);
    a_hold_is_forward :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hold_pop[p] |-> (i_res_head.gated && !i_res_head.cut));
    a_hold_pop_claimed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hold_pop[p] |-> (hold_state_r[p] == HOLD_CLAIMED));
    a_retry_parked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_retry_go && (retry_index == 1'(p))) |-> (hold_state_r[p] == HOLD_PARKED));
  end

  // CUT-THROUGH ENDS
  // Every end report belongs to a committed copy, so a copy let go after a
  // transmit reset never reports later. A good end always waits for its verdict.
  for (genvar p = 0; p < NUM_RING; p++) begin : g_cut_end_assert
    a_cut_end_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cut_end[p] |-> (cut_owed_r[p] != '0));
    a_cut_owed_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) cut_owed_r[p] != 2'd3);
    a_good_end_key :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (cut_done[p] && !i_cut_end_bad[p])
        |-> ({i_cut_end_sa[p], i_cut_end_seq[p]} == cut_key_r[p]));
    a_good_end_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_cut_end[p] && !i_cut_end_bad[p] |-> i_cut_end_open[p]);
    a_tail_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cut_tail[p] |-> tail_marked[p]);
    a_tail_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        tail_push[p] |-> (tail_slot[p] != TAIL_W'(TAIL_DEPTH)));
  end
`endif

endmodule
