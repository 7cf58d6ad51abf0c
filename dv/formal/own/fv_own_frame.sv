// Formal harness: no frame of the node's own or of a proxied source is reserved for a ring port.
module fv_own_frame
  import bnt_pkg::*;
  import bnt_ptp_pkg::*;
  import bnt_cfg_pkg::*;
  import bnt_fwd_pkg::*;
(
    input logic i_clk,
    input cfg_t i_cfg,
    input logic [NUM_RING-1:0] i_link_up,
    input hdr_rec_t [NUM_INGRESS-1:0] i_hdr,
    input logic [NUM_INGRESS-1:0] i_hdr_valid,
    input eof_rec_t [NUM_INGRESS-1:0] i_eof,
    input logic [NUM_INGRESS-1:0] i_eof_valid,
    input logic [NUM_INGRESS-1:0] i_wr_start,
    input logic [NUM_INGRESS-1:0] i_wr_admit,
    input handle_t [NUM_INGRESS-1:0] i_wr_handle,
    input logic [NUM_EGRESS-1:0] i_egress_idle,
    input logic i_dup_req_ready,
    input dup_rsp_t i_dup_rsp,
    input logic i_dup_rsp_valid,
    input logic i_dup_flush_busy,
    input logic i_rsv_ok,
    input logic [NUM_EGRESS-1:0] i_cut_end,
    input logic [NUM_EGRESS-1:0] i_cut_end_bad,
    input logic [NUM_EGRESS-1:0] i_cut_end_open,
    input logic [NUM_EGRESS-1:0][MAC_W-1:0] i_cut_end_sa,
    input logic [NUM_EGRESS-1:0][SEQ_W-1:0] i_cut_end_seq,
    input logic [NUM_EGRESS-1:0] i_cut_tail,
    input logic [NUM_EGRESS-1:0] i_cut_tail_bad,
    input logic [NUM_RING-1:0] i_tx_flush,
    input logic [NUM_INGRESS-1:0] i_ctx_avail,
    input ptp_ctx_t [NUM_INGRESS-1:0] i_ctx_next,
    input logic [PROXY_INDEX_W-1:0] i_proxy_index,
    input logic i_park_take,  // clock model takes a held Sync
    input logic i_unpark_give,  // clock model releases it
    input logic i_unpark_expire  // released with its copies cleared
);

  localparam int MARK = CELL_W - 1;  // handle bit that marks an own frame
  localparam int COUNT_W = CTX_W + 1;
  localparam int PEND_W = 4;
  localparam int PEND_MAX = 8;  // response FIFO of the commit stage
  localparam int RES_W = $clog2(RES_DEPTH);

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  logic init_r = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  assign rst_n = !init_r;

  // ---------------------------------------------------------------------------
  // ENGINE
  // ---------------------------------------------------------------------------
  dup_req_t                     dup_req;
  logic                         dup_req_valid;
  logic                         dup_flush;
  logic                         rsv_valid;
  enq_req_t                     rsv_req;
  logic                         rsv_done_r;
  logic                         enq_commit;
  logic                         enq_cancel;
  logic                         release_valid;
  handle_t                      release_handle;
  logic       [NUM_INGRESS-1:0] ctx_bind_valid;
  ctx_bind_t  [NUM_INGRESS-1:0] ctx_bind;
  logic                         park_valid;
  logic                         park_ready;
  ptp_ctx_t                     park_ctx;
  event_t                       park_event;
  logic                         unpark_valid;
  logic                         unpark_ready;
  event_t                       unpark_event;
  logic                         reboot_hold;
  status_t                      status;
  global_ev_t                   glb_ev;
  logic       [ NUM_EGRESS-1:0] own_drop;
  logic       [ NUM_EGRESS-1:0] wrong_lan;

  bnt_fwd #(
      .REBOOT_CYCLES(2)
  ) u_fwd (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_cfg           (i_cfg),
      .i_link_up       (i_link_up),
      .i_hdr           (i_hdr),
      .i_hdr_valid     (i_hdr_valid),
      .i_eof           (i_eof),
      .i_eof_valid     (i_eof_valid),
      .i_wr_start      (i_wr_start),
      .i_wr_admit      (i_wr_admit),
      .i_wr_handle     (i_wr_handle),
      .i_egress_idle   (i_egress_idle),
      .o_dup_req       (dup_req),
      .o_dup_req_valid (dup_req_valid),
      .i_dup_req_ready (i_dup_req_ready),
      .i_dup_rsp       (i_dup_rsp),
      .i_dup_rsp_valid (i_dup_rsp_valid),
      .o_dup_flush     (dup_flush),
      .i_dup_flush_busy(i_dup_flush_busy),
      .o_rsv_valid     (rsv_valid),
      .o_rsv_req       (rsv_req),
      .i_rsv_done      (rsv_done_r),
      .i_rsv_ok        (i_rsv_ok),
      .o_enq_commit    (enq_commit),
      .o_enq_cancel    (enq_cancel),
      .o_release_valid (release_valid),
      .o_release_handle(release_handle),
      .i_cut_end       (i_cut_end),
      .i_cut_end_bad   (i_cut_end_bad),
      .i_cut_end_open  (i_cut_end_open),
      .i_cut_end_sa    (i_cut_end_sa),
      .i_cut_end_seq   (i_cut_end_seq),
      .i_cut_tail      (i_cut_tail),
      .i_cut_tail_bad  (i_cut_tail_bad),
      .i_tx_flush      (i_tx_flush),
      .i_ctx_avail     (i_ctx_avail),
      .i_ctx_next      (i_ctx_next),
      .o_ctx_bind_valid(ctx_bind_valid),
      .o_ctx_bind      (ctx_bind),
      .o_park_valid    (park_valid),
      .i_park_ready    (park_ready),
      .o_park_ctx      (park_ctx),
      .o_park_event    (park_event),
      .i_unpark_valid  (unpark_valid),
      .o_unpark_ready  (unpark_ready),
      .i_unpark_event  (unpark_event),
      .o_reboot_hold   (reboot_hold),
      .o_status        (status),
      .o_glb_ev        (glb_ev),
      .o_own_drop      (own_drop),
      .o_wrong_lan     (wrong_lan),
      .o_nt_note       (nt_note),
      .o_nt_note_valid (nt_note_valid),
      .i_proxy_index   (i_proxy_index),
      .o_proxy_valid   (proxy_read_valid),
      .o_proxy_mac     (proxy_read_mac),
      .o_proxy_count   (proxy_count)
  );

  // ---------------------------------------------------------------------------
  // QUEUE MANAGER AND CLOCK MODELS
  // ---------------------------------------------------------------------------
  // The reservation answer comes one cycle after the request. The clock holds
  // one Sync at a time and gives back the work item it took, either whole or
  // with every copy cleared.
  logic   held_r;
  event_t held_event_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      rsv_done_r <= 1'b0;
      held_r     <= 1'b0;
    end else begin
      rsv_done_r <= rsv_valid;
      if (park_valid && park_ready) begin
        held_r <= 1'b1;
      end else if (unpark_valid && unpark_ready) begin
        held_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (park_valid && park_ready) begin
      held_event_r <= park_event;
    end
  end

  assign park_ready   = !held_r && i_park_take;
  assign unpark_valid = held_r && i_unpark_give;

  always_comb begin
    unpark_event = held_event_r;
    if (i_unpark_expire) begin
      unpark_event.copy[0].valid = 1'b0;
      unpark_event.copy[1].valid = 1'b0;
      unpark_event.fixed_valid   = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // DUPLICATE TABLE MODEL
  // ---------------------------------------------------------------------------
  // Any answer, in request order, for at most PEND_MAX requests in flight.
  logic [PEND_W-1:0] pend_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      pend_r <= '0;
    end else begin
      pend_r <= pend_r + PEND_W'(dup_req_valid && i_dup_req_ready) - PEND_W'(i_dup_rsp_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // FRAME ORDER AND OWN MARK
  // ---------------------------------------------------------------------------
  // Every ingress port takes its write starts, header records and end records
  // in frame order, with at most CTX_DEPTH frames between a start and the end
  // taken by the engine. The harness keeps the mark of each started frame and
  // compares it at the header decision with the source address, the own MAC and
  // the proxy node table of that cycle.
  logic [NUM_RING-1:0][COUNT_W-1:0] start_count_r;
  logic [NUM_RING-1:0][COUNT_W-1:0] hdr_count_r;
  logic [NUM_RING-1:0][CTX_DEPTH-1:0] mark_r;
  logic [NUM_RING-1:0] decide_r;
  logic [NUM_RING-1:0][MAC_W-1:0] sa_r;
  logic [NUM_RING-1:0] own_source;
  logic [NUM_RING-1:0] decide_mark;
  logic [NUM_RING-1:0] proxy_has;
  logic [PROXY_ENTRIES-1:0] proxy_valid;
  logic [PROXY_ENTRIES-1:0][MAC_W-1:0] proxy_mac;

  // The table itself is the reference for a proxied source.
  assign proxy_valid = u_fwd.u_proxy.valid_r;
  assign proxy_mac   = u_fwd.u_proxy.mac_r;

  for (genvar p = 0; p < NUM_RING; p++) begin : g_ring
    always_ff @(posedge i_clk) begin
      if (!rst_n) begin
        start_count_r[p] <= '0;
        hdr_count_r[p]   <= '0;
        decide_r[p]      <= 1'b0;
      end else begin
        start_count_r[p] <= start_count_r[p] + COUNT_W'(i_wr_start[p]);
        hdr_count_r[p]   <= hdr_count_r[p] + COUNT_W'(i_hdr_valid[p]);
        decide_r[p]      <= i_hdr_valid[p];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!rst_n) begin
        mark_r[p] <= '0;
      end else if (i_wr_start[p]) begin
        mark_r[p][start_count_r[p][CTX_W-1:0]] <= i_wr_handle[p][MARK];
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_hdr_valid[p]) begin
        sa_r[p] <= i_hdr[p].sa;
      end
    end

    // The header decided now is the one before the current header count.
    assign decide_mark[p] = mark_r[p][CTX_W'(hdr_count_r[p]-1'b1)];
    assign own_source[p] = (sa_r[p] == i_cfg.own_mac)
        || ((status.mode_active == MODE_HSR_SAN) && proxy_has[p]);

    always_comb begin
      proxy_has[p] = 1'b0;
      for (int e = 0; e < PROXY_ENTRIES; e++) begin
        proxy_has[p] |= proxy_valid[e] && (proxy_mac[e] == sa_r[p]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSUMPTIONS
  // ---------------------------------------------------------------------------
  logic [NUM_INGRESS-1:0][COUNT_W-1:0] open_frames;
  logic [NUM_INGRESS-1:0][COUNT_W-1:0] open_headers;
  logic [NUM_INGRESS-1:0][COUNT_W-1:0] open_ends;

  for (genvar p = 0; p < NUM_INGRESS; p++) begin : g_order
    assign open_frames[p] = u_fwd.g_port[p].u_port.start_ptr_r - u_fwd.g_port[p].u_port.eof_ptr_r;
    assign open_headers[p] = u_fwd.g_port[p].u_port.start_ptr_r
        - u_fwd.g_port[p].u_port.hdr_ptr_r - COUNT_W'(u_fwd.g_port[p].u_port.hdr_valid_r);
    assign open_ends[p] = open_frames[p] - u_fwd.g_port[p].u_port.end_count;

    always_comb begin
      if (rst_n) begin
        if (i_wr_start[p]) begin
          assume (open_frames[p] != COUNT_W'(CTX_DEPTH));
        end
        if (i_hdr_valid[p]) begin
          assume (open_headers[p] != '0);
          assume (i_hdr[p].port == port_e'(p));
        end
        if (i_eof_valid[p]) begin
          assume (open_ends[p] != '0);
          assume (i_eof[p].port == port_e'(p));
        end
      end
      // Only frames of A and B carry the mark.
      if ((p >= NUM_RING) && i_wr_start[p]) begin
        assume (!i_wr_handle[p][MARK]);
      end
    end
  end

  for (genvar p = 0; p < NUM_RING; p++) begin : g_mark
    always_comb begin
      if (rst_n && decide_r[p]) begin
        assume (decide_mark[p] == own_source[p]);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!i_cut_end[PORT_C]);
      assume (!i_cut_tail[PORT_C]);
      if (i_dup_rsp_valid) begin
        assume (pend_r != '0);
      end
      if (dup_req_valid && i_dup_req_ready) begin
        assume ((pend_r < PEND_W'(PEND_MAX)) || i_dup_rsp_valid);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  // The cut_key task defines FV_CUT_KEY, which swaps the own-frame property and
  // its lemmas for the cut-through key of the hold stage. Proved together, the
  // two sets took the induction from under a minute to about four.
  logic ring_reserve;

  assign ring_reserve = rsv_valid && ((rsv_req.port == PORT_A) || (rsv_req.port == PORT_B));

`ifndef FV_CUT_KEY
  always_comb begin
    if (rst_n) begin
      assert (!(ring_reserve && rsv_req.desc.handle[MARK]));
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // INDUCTION INVARIANTS
  // ---------------------------------------------------------------------------
  // Each lemma is proved along with the property of its task.

  // Ingress ports
  for (genvar p = 0; p < NUM_INGRESS; p++) begin : g_port_lemma
    logic [COUNT_W-1:0] started;
    logic [COUNT_W-1:0] decided;

    assign started = u_fwd.g_port[p].u_port.start_ptr_r - u_fwd.g_port[p].u_port.eof_ptr_r;
    assign decided = u_fwd.g_port[p].u_port.hdr_ptr_r - u_fwd.g_port[p].u_port.eof_ptr_r;

    always_comb begin
      if (rst_n) begin
        assert (started <= COUNT_W'(CTX_DEPTH));
        assert ((COUNT_W + 1)'(decided) + (COUNT_W + 1)'(u_fwd.g_port[p].u_port.hdr_valid_r)
                <= (COUNT_W + 1)'(started));
        if (p >= NUM_RING) begin
          assert (!u_fwd.g_port[p].u_port.o_cut_valid);
        end
      end
    end
  end

  // Result queue and hold slots
  logic [NUM_RING-1:0][RES_DEPTH-1:0] res_hold;  // queued copies that own a hold slot
  logic [RES_DEPTH-1:0][RES_W-1:0]    res_behind;

  for (genvar e = 0; e < RES_DEPTH; e++) begin : g_res
    assign res_behind[e] = RES_W'(e) - u_fwd.u_commit.res_rd_r;
  end

  always_comb begin
    res_hold = '0;
    for (int e = 0; e < RES_DEPTH; e++) begin
      if (((RES_W + 1)'(res_behind[e]) < u_fwd.u_commit.res_count_r)
          && u_fwd.u_commit.res_r[e].is_copy && u_fwd.u_commit.res_r[e].hold) begin
        res_hold[u_fwd.u_commit.res_r[e].dup_bit==BIT_FWD_B][e] = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert ((RES_W + 2)'(u_fwd.u_commit.res_count_r) + (RES_W + 2)'(u_fwd.u_commit.d_valid_r)
              <= (RES_W + 2)'(RES_DEPTH));
      assert (u_fwd.u_commit.res_wr_r == u_fwd.u_commit.res_rd_r
              + RES_W'(u_fwd.u_commit.res_count_r));
      for (int p = 0; p < NUM_RING; p++) begin
        assert (u_fwd.u_commit.u_hold.hold_state_r[p]
                inside {HOLD_FREE, HOLD_CLAIMED, HOLD_PARKED});
        assert ($countones(res_hold[p]) <= 1);
        if (res_hold[p] != '0) begin
          assert (u_fwd.u_commit.u_hold.hold_state_r[p] == HOLD_CLAIMED);
        end
      end
    end
  end

`ifndef FV_CUT_KEY
  // OWN MARK
  // Every place that can hold a copy between the header decision and the
  // reservation holds no forward copy of a marked frame.
  function automatic logic bad_copy(input copy_t copy);
    bad_copy = copy.valid && copy.req.desc.handle[MARK]
        && ((copy.req.port == PORT_A) || (copy.req.port == PORT_B) || (copy.dup_bit != BIT_DELIV));
  endfunction

  function automatic logic bad_event(input event_t item);
    bad_event = bad_copy(item.copy[0]) || bad_copy(item.copy[1]);
  endfunction

  for (genvar p = 0; p < NUM_INGRESS; p++) begin : g_mark_lemma
    logic       [  COUNT_W-1:0]            decided;
    frame_ctx_t [CTX_DEPTH-1:0]            ctx;
    logic       [CTX_DEPTH-1:0][CTX_W-1:0] behind;  // slot distance from the oldest open frame

    assign decided = u_fwd.g_port[p].u_port.hdr_ptr_r - u_fwd.g_port[p].u_port.eof_ptr_r;
    assign ctx     = u_fwd.g_port[p].u_port.ctx_r;

    for (genvar k = 0; k < CTX_DEPTH; k++) begin : g_slot
      assign behind[k] = CTX_W'(k) - u_fwd.g_port[p].u_port.eof_ptr_r[CTX_W-1:0];
    end

    always_comb begin
      if (rst_n) begin
        if (u_fwd.g_port[p].u_port.o_cut_valid) begin
          assert (!bad_event(u_fwd.g_port[p].u_port.o_cut_event));
        end
        if (u_fwd.g_port[p].u_port.o_eof_valid) begin
          assert (!bad_event(u_fwd.g_port[p].u_port.o_eof_event));
        end
        for (int k = 0; k < CTX_DEPTH; k++) begin
          if (p >= NUM_RING) begin
            assert (!ctx[k].handle[MARK]);
          end else if (COUNT_W'(behind[k]) < decided) begin
            assert (!ctx[k].handle[MARK] || ctx[k].drop || !ctx[k].fwd_ok);
          end
        end
      end
    end
  end

  // Harness bookkeeping against the ring ports
  for (genvar p = 0; p < NUM_RING; p++) begin : g_ring_lemma
    always_comb begin
      if (rst_n) begin
        assert (start_count_r[p] == u_fwd.g_port[p].u_port.start_ptr_r);
        assert (hdr_count_r[p] == u_fwd.g_port[p].u_port.hdr_ptr_r
                + COUNT_W'(u_fwd.g_port[p].u_port.hdr_valid_r));
        assert (decide_r[p] == u_fwd.g_port[p].u_port.hdr_valid_r);
        if (decide_r[p]) begin
          assert (sa_r[p] == u_fwd.g_port[p].u_port.hdr_r.sa);
        end
        for (int k = 0; k < CTX_DEPTH; k++) begin
          assert (mark_r[p][k] == u_fwd.g_port[p].u_port.ctx_r[k].handle[MARK]);
        end
      end
    end
  end

  // Park register, clock model, commit stages and hold slots
  always_comb begin
    if (rst_n) begin
      if (park_valid) begin
        assert (!bad_event(park_event));
      end
      if (held_r) begin
        assert (!bad_event(held_event_r));
      end
      if (u_fwd.u_commit.issue_valid_r) begin
        assert (!bad_event(u_fwd.u_commit.issue_r));
      end
      if (u_fwd.u_commit.d_valid_r && u_fwd.u_commit.d_copy_r) begin
        assert (!(u_fwd.u_commit.d_req_r.desc.handle[MARK]
                  && ((u_fwd.u_commit.d_req_r.port == PORT_A)
                      || (u_fwd.u_commit.d_req_r.port == PORT_B)
                      || (u_fwd.u_commit.d_dup_bit_r != BIT_DELIV))));
      end
      for (int p = 0; p < NUM_RING; p++) begin
        if (u_fwd.u_commit.u_hold.hold_state_r[p] != HOLD_FREE) begin
          assert (!u_fwd.u_commit.u_hold.hold_req_r[p].desc.handle[MARK]);
        end
      end
    end
  end
`else
  // CUT-THROUGH KEY
  // A cut-through claim of a ring port takes a key that neither its slot (while
  // taken), an own tail entry nor its clear register still holds.
  localparam int TAIL_DEPTH = 2;  // tail queue of bnt_fwd_hold
  localparam int TAIL_W = $clog2(TAIL_DEPTH + 1);

  function automatic logic key_owed(
      input logic clear_valid, input logic [KEY_W-1:0] clear_key, input logic [TAIL_W-1:0] count,
      input logic [TAIL_DEPTH-1:0] own, input logic [TAIL_DEPTH-1:0][KEY_W-1:0] tail_key,
      input logic [KEY_W-1:0] key);
    key_owed = clear_valid && (clear_key == key);
    for (int k = 0; k < TAIL_DEPTH; k++) begin
      key_owed |= (TAIL_W'(k) < count) && own[k] && (tail_key[k] == key);
    end
  endfunction

  function automatic logic cut_copy(input copy_t copy);
    cut_copy = copy.valid && copy.req.desc.cut;
  endfunction

  function automatic logic ring_cut(input port_e port, input dup_bit_e dup_bit);
    ring_cut = ((port == PORT_A) && (dup_bit == BIT_FWD_A))
        || ((port == PORT_B) && (dup_bit == BIT_FWD_B));
  endfunction

  logic [    NUM_RING-1:0]                             claim;
  logic [    NUM_RING-1:0]                             slot_busy;
  logic [    NUM_RING-1:0][     KEY_W-1:0]             slot_key;
  logic [    NUM_RING-1:0]                             clear_valid;
  logic [    NUM_RING-1:0][     KEY_W-1:0]             clear_key;
  logic [    NUM_RING-1:0][    TAIL_W-1:0]             tail_count;
  logic [    NUM_RING-1:0][TAIL_DEPTH-1:0]             tail_own;
  logic [    NUM_RING-1:0][TAIL_DEPTH-1:0][KEY_W-1:0] tail_key;
  logic [       KEY_W-1:0]                             claim_key;

  for (genvar p = 0; p < NUM_RING; p++) begin : g_hold
    assign claim[p]       = u_fwd.u_commit.u_hold.cut_claim[p];
    assign slot_busy[p]   = u_fwd.u_commit.u_hold.cut_busy[p];
    assign slot_key[p]    = u_fwd.u_commit.u_hold.cut_key_r[p];
    assign clear_valid[p] = u_fwd.u_commit.u_hold.clear_valid_r[p];
    assign clear_key[p]   = {u_fwd.u_commit.u_hold.clear_sa_r[p], u_fwd.u_commit.u_hold.clear_seq_r[p]};
    assign tail_count[p]  = u_fwd.u_commit.u_hold.tail_count_r[p];
    assign tail_own[p]    = u_fwd.u_commit.u_hold.tail_own_r[p];
    assign tail_key[p]    = u_fwd.u_commit.u_hold.tail_key_r[p];
  end

  assign claim_key = u_fwd.u_commit.u_hold.i_key;

  for (genvar p = 0; p < NUM_RING; p++) begin : g_cut_key
    always_comb begin
      if (rst_n && claim[p]) begin
        assert (!(slot_busy[p] && (slot_key[p] == claim_key)));
        assert (!key_owed(clear_valid[p], clear_key[p], tail_count[p], tail_own[p], tail_key[p],
                          claim_key));
      end
    end
  end

  // Only the cut-through event of A or B carries a cut copy, as its only copy.
  always_comb begin
    if (rst_n) begin
      if (u_fwd.u_commit.issue_valid_r) begin
        assert (!cut_copy(u_fwd.u_commit.issue_r.copy[1]));
        if (cut_copy(u_fwd.u_commit.issue_r.copy[0])) begin
          assert (ring_cut(u_fwd.u_commit.issue_r.copy[0].req.port, u_fwd.u_commit.issue_r.copy[0].dup_bit));
          assert (!u_fwd.u_commit.issue_r.copy[1].valid && !u_fwd.u_commit.issue_r.frame_end
                  && !u_fwd.u_commit.issue_r.fixed_valid && (u_fwd.u_commit.sent_r == '0));
        end
      end
      if (u_fwd.u_commit.d_valid_r && u_fwd.u_commit.d_copy_r && u_fwd.u_commit.d_req_r.desc.cut) begin
        assert (ring_cut(u_fwd.u_commit.d_req_r.port, u_fwd.u_commit.d_dup_bit_r));
      end
      if (park_valid) begin
        assert (!cut_copy(park_event.copy[0]) && !cut_copy(park_event.copy[1]));
      end
      if (held_r) begin
        assert (!cut_copy(held_event_r.copy[0]) && !cut_copy(held_event_r.copy[1]));
      end
      for (int p = 0; p < NUM_RING; p++) begin
        if (u_fwd.u_commit.u_hold.hold_state_r[p] != HOLD_FREE) begin
          assert (!u_fwd.u_commit.u_hold.hold_req_r[p].desc.cut);
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_INGRESS; p++) begin : g_end_lemma
    always_comb begin
      if (rst_n && u_fwd.g_port[p].u_port.o_eof_valid) begin
        assert (!cut_copy(u_fwd.g_port[p].u_port.o_eof_event.copy[0])
                && !cut_copy(u_fwd.g_port[p].u_port.o_eof_event.copy[1]));
      end
    end
  end

  // A cut-through copy for each egress waits in its ingress port, in the issue
  // stage or in the reservation stage, one at a time. Wherever it is, the slot
  // is free and its key is not owed. Once claimed it is the only cut copy of
  // its egress in the result queue.
  for (genvar p = 0; p < NUM_RING; p++) begin : g_cut_lemma
    localparam int IN = 1 - p;  // ingress that cuts through to egress p
    localparam dup_bit_e BIT = (p == 0) ? BIT_FWD_A : BIT_FWD_B;

    logic                 wait_cut;
    logic                 issue_cut;
    logic                 stage_cut;
    event_t               wait_event;
    logic [    KEY_W-1:0] wait_key;
    logic [    KEY_W-1:0] issue_key;
    logic [    KEY_W-1:0] stage_key;
    logic [RES_DEPTH-1:0] res_cut;

    assign wait_cut   = u_fwd.g_port[IN].u_port.o_cut_valid;
    assign wait_event = u_fwd.g_port[IN].u_port.o_cut_event;
    assign issue_cut  = u_fwd.u_commit.issue_cut[p];
    assign stage_cut  = u_fwd.u_commit.d_cut[p];
    assign wait_key   = {wait_event.sa, wait_event.seq};
    assign issue_key  = {u_fwd.u_commit.issue_r.sa, u_fwd.u_commit.issue_r.seq};
    assign stage_key  = {u_fwd.u_commit.d_sa_r, u_fwd.u_commit.d_seq_r};

    // The hold stage tells the egress of a queued copy by its bit alone.
    always_comb begin
      res_cut = '0;
      for (int e = 0; e < RES_DEPTH; e++) begin
        res_cut[e] = ((RES_W + 1)'(res_behind[e]) < u_fwd.u_commit.res_count_r)
            && u_fwd.u_commit.res_r[e].is_copy && u_fwd.u_commit.res_r[e].cut
            && (u_fwd.u_commit.res_r[e].dup_bit != BIT_DELIV)
            && ((u_fwd.u_commit.res_r[e].dup_bit == BIT_FWD_B) == 1'(p));
      end
    end

    always_comb begin
      if (rst_n) begin
        assert ($countones(res_cut) == 32'(u_fwd.u_commit.u_hold.cut_claim_r[p]));
        assert (32'(wait_cut) + 32'(issue_cut) + 32'(stage_cut) <= 1);
        if (wait_cut) begin
          assert (!slot_busy[p]);
          assert (wait_event.copy[0].valid && wait_event.copy[0].req.desc.cut
                  && (wait_event.copy[0].req.port == port_e'(p)) && (wait_event.copy[0].dup_bit == BIT));
          assert (!wait_event.copy[1].valid && !wait_event.frame_end && !wait_event.fixed_valid);
          assert (!key_owed(clear_valid[p], clear_key[p], tail_count[p], tail_own[p], tail_key[p],
                            wait_key));
        end
        if (issue_cut) begin
          assert (!slot_busy[p] && (u_fwd.u_commit.issue_r.copy[0].dup_bit == BIT));
          assert (!key_owed(clear_valid[p], clear_key[p], tail_count[p], tail_own[p], tail_key[p],
                            issue_key));
        end
        if (stage_cut) begin
          assert (!slot_busy[p] && (u_fwd.u_commit.d_dup_bit_r == BIT));
          assert (!key_owed(clear_valid[p], clear_key[p], tail_count[p], tail_own[p], tail_key[p],
                            stage_key));
        end
      end
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // COVER
  // ---------------------------------------------------------------------------
  // A frame from each ring port reserved for the other, an own frame decided on
  // each, a cut-through claim on each and a header decision that meets an owed
  // key
  always_comb begin
    if (rst_n) begin
      cover (ring_reserve && (rsv_req.desc.in_port == PORT_A));
      cover (ring_reserve && (rsv_req.desc.in_port == PORT_B));
      cover (decide_r[PORT_A] && decide_mark[PORT_A]);
      cover (decide_r[PORT_B] && decide_mark[PORT_B] && (status.mode_active == MODE_HSR_SAN)
             && (sa_r[PORT_B] != i_cfg.own_mac));
      cover (enq_commit);
      cover (u_fwd.u_commit.u_hold.cut_claim[PORT_A]);
      cover (u_fwd.u_commit.u_hold.cut_claim[PORT_B]);
      cover (u_fwd.g_port[PORT_A].u_port.hdr_fire && u_fwd.key_owed_in[PORT_A]);
    end
  end

endmodule
