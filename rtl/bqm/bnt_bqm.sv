// Buffer and queue manager: shared frame buffer, admission, reservations and egress queues.
module bnt_bqm
  import bnt_pkg::*;
  import bnt_bqm_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the limits and ring speeds are used here
    input  bnt_cfg_pkg::cfg_t                   i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // writers
    input  rx_word_t          [NUM_INGRESS-1:0] i_wr_word,
    input  logic              [NUM_INGRESS-1:0] i_wr_valid,
    output logic              [NUM_INGRESS-1:0] o_wr_ready,
    output logic              [NUM_INGRESS-1:0] o_wr_start,
    output logic              [NUM_INGRESS-1:0] o_wr_admit,
    output handle_t           [NUM_INGRESS-1:0] o_wr_handle,
    // enqueue
    input  logic                                i_rsv_valid,
    input  enq_req_t                            i_rsv_req,
    output logic                                o_rsv_done,
    output logic                                o_rsv_ok,
    input  logic                                i_enq_commit,
    input  logic                                i_enq_cancel,
    input  logic                                i_release_valid,
    input  handle_t                             i_release_handle,
    output logic              [ NUM_EGRESS-1:0] o_egress_idle,
    output logic              [ NUM_EGRESS-1:0] o_egress_busy,  // a copy is being read out
    // readers
    output tx_word_t          [ NUM_EGRESS-1:0] o_rd_word,
    output logic              [ NUM_EGRESS-1:0] o_rd_valid,
    input  logic              [ NUM_EGRESS-1:0] i_rd_ready,
    output tx_desc_t          [ NUM_EGRESS-1:0] o_rd_desc,
    input  logic              [ NUM_EGRESS-1:0] i_egress_flush,
    output logic              [ NUM_EGRESS-1:0] o_tail_drop,
    output logic              [ NUM_EGRESS-1:0][PTP_CTX_ENTRIES-1:0] o_ctx_lost,
    output logic              [NUM_INGRESS-1:0] o_adm_drop,
    output logic                                o_frame_free,
    output handle_t                             o_frame_free_handle,
    output logic              [   NUM_RING-1:0] o_sup_held
);

  localparam int LIMIT_W = QLIM_W + 1;
  localparam int DROP_W = 3;
  localparam int RELEASE_W = 2;  // a cancel and a read end in one cycle

  // ---------------------------------------------------------------------------
  // DECLARATIONS
  // ---------------------------------------------------------------------------
  slot_mask_t slot_hot;

  // buffer
  logic [NUM_INGRESS-1:0] buf_we;
  logic [NUM_INGRESS-1:0][BUF_ADDR_W-1:0] buf_waddr;
  logic [NUM_INGRESS-1:0][WORD_W-1:0] buf_wdata;
  logic [NUM_EGRESS-1:0] buf_rd;
  logic [NUM_EGRESS-1:0][BUF_ADDR_W-1:0] buf_raddr;
  logic [WORD_W-1:0] buf_rdata;

  // writer state and lookups
  logic [NUM_INGRESS-1:0] live_open;
  handle_t [NUM_INGRESS-1:0] live_head;
  logic [NUM_INGRESS-1:0][WCOUNT_W-1:0] live_words;
  logic [NUM_EGRESS-1:0] link_rd;
  handle_t [NUM_EGRESS-1:0] link_addr;
  handle_t link_data;
  logic [NUM_EGRESS-1:0] info_rd;
  handle_t [NUM_EGRESS-1:0] info_addr;
  logic [LEN_W-1:0] info_len;
  logic info_bad;
  logic splice;
  handle_t splice_handle;
  logic [LEN_W-1:0] splice_len;
  logic [NUM_EGRESS-1:0] ref_dec;
  handle_t [NUM_EGRESS-1:0] ref_dec_handle;

  // egress queues
  logic [NUM_EGRESS-1:0] app_valid;
  logic [NUM_EGRESS-1:0] app_block;
  logic [NUM_EGRESS-1:0] deq;
  logic [NUM_EGRESS-1:0][QUEUE_W-1:0] deq_queue;
  logic [NUM_EGRESS-1:0] cells_ret;
  logic [NUM_EGRESS-1:0][NCELL_W-1:0] cells_ret_count;
  logic [NUM_EGRESS-1:0] cells_ret_ptp;
  logic [NUM_EGRESS-1:0] cells_ret_sup;
  logic [NUM_EGRESS-1:0] cells_ret_ctx;
  /* verilator lint_off UNUSEDSIGNAL */  // rounds are paced by the ring ports only
  logic [NUM_EGRESS-1:0] sup_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_EGRESS-1:0] flush_drop;
  logic [NUM_EGRESS-1:0] flush_ctx_valid;
  ptp_ctx_t [NUM_EGRESS-1:0] flush_ctx;
  logic [NUM_EGRESS-1:0] busy;

  // reservations
  rsv_entry_t [RSV_DEPTH-1:0] rsv_mem_r;
  logic [RSV_PTR_W:0] rsv_wptr_r;  // next free entry
  logic [RSV_PTR_W:0] rsv_cptr_r;  // oldest open reservation
  logic [RSV_PTR_W:0] rsv_rptr_r;  // oldest entry not yet applied
  logic rsv_done_r;
  logic rsv_ok_r;
  logic [NUM_EGRESS-1:0][NUM_QUEUES-1:0][QLIM_W-1:0] qframes_r;
  logic [NUM_EGRESS-1:0][QLIM_W-1:0] pcells_r;  // PORT_CELL_LIMIT, PTP copies not included
  logic [NUM_EGRESS-1:0][QLIM_W-1:0] ptp_cells_r;  // cells of frames held by the PTP share
  logic [NUM_EGRESS-1:0][CTX_COPY_W-1:0] ctx_copies_r;  // PTP copies with a context entry
  logic [NUM_RING-1:0][QLIM_W-1:0] sup_held_r;  // copies of own supervision frames
  logic [NUM_EGRESS-1:0][QLIM_W-1:0] pframes_r;
  logic [NUM_EGRESS-1:0][DROP_W-1:0] drop_pend_r;
  port_e rsv_drop_port_r;
  logic charge_valid_r;  // accepted reservation not yet in the counters
  port_e charge_port_r;
  logic [QUEUE_W-1:0] charge_queue_r;
  logic [NCELL_W-1:0] charge_cells_r;
  logic charge_ptp_r;
  logic charge_ctx_r;
  logic charge_sup_r;
  handle_t charge_handle_r;
  logic [NCELL_W-1:0] charge_frame_cells_r;
  logic charge_keep_r;  // first copy that keeps its frame
  logic charge_ptp_new_r;  // first PTP copy of its frame to its port
  logic [NUM_EGRESS-1:0][NUM_QUEUES-1:0][QLIM_W-1:0] qframes;  // counts with the charge
  logic [NUM_EGRESS-1:0][QLIM_W-1:0] pcells;
  logic [NUM_EGRESS-1:0][QLIM_W-1:0] ptp_cells;
  logic [NUM_EGRESS-1:0][CTX_COPY_W-1:0] ctx_copies;
  logic [NUM_EGRESS-1:0] ctx_room;
  logic [NUM_EGRESS-1:0][RELEASE_W-1:0] ctx_release;
  logic [NUM_RING-1:0][QLIM_W-1:0] sup_held;
  logic [NUM_EGRESS-1:0][QLIM_W-1:0] pframes;
  logic [NUM_EGRESS-1:0][NUM_QUEUES-1:0] queue_room;
  logic [NUM_EGRESS-1:0][LIMIT_W-1:0] cell_room;
  logic [QLIM_W-1:0] low_limit_r;  // cell limit of priorities 0 to 6
  logic [LIMIT_W-1:0] low_limit;
  logic [NUM_EGRESS-1:0][LIMIT_W-1:0] low_room;
  logic [NUM_EGRESS-1:0][LIMIT_W-1:0] ptp_room;
  logic [NUM_EGRESS-1:0][QLIM_W-1:0] ptp_frames;  // both halves of the PTP queue

  logic [QUEUE_W-1:0] rsv_queue;
  logic [NCELL_W-1:0] rsv_cells;
  logic [NCELL_W-1:0] rsv_frame_cells;
  logic rsv_top;  // priority 7, may use the reserve
  logic rsv_ptp;  // PTP queue and share
  logic rsv_ctx;  // counted in PTP_CTX_COPIES
  logic rsv_sup;  // supervision queue and share
  logic rsv_keep;  // subject to the kept cells
  logic rsv_kept_hit;
  logic rsv_keep_room;
  logic rsv_ptp_hit;
  logic rsv_sup_room;
  logic rsv_ptp_room;
  logic rsv_room;
  logic rsv_low_room;  // room below the reserve
  logic rsv_full;
  logic rsv_accept;
  rsv_entry_t open_entry;
  logic [QUEUE_W-1:0] open_queue;
  logic [NCELL_W-1:0] open_cells;
  logic open_ptp;
  logic open_ctx;
  logic open_sup;
  logic commit_drop;
  logic give_back;
  rsv_entry_t apply_entry;
  logic [QUEUE_W-1:0] apply_queue;
  logic apply_pending;
  logic apply_fire;
  logic apply_skip;
  logic [NUM_EGRESS-1:0][DROP_W-1:0] drop_events;

  // buffer split
  logic [NUM_CELLS-1:0] kept_r;  // frame counted in the kept cells, by head cell
  logic [NUM_CELLS-1:0][NUM_EGRESS-1:0] ptp_held_r;  // frame charged to each PTP share
  logic [FREE_W-1:0] keep_cells_r;
  logic [FREE_W-1:0] keep_cells;  // with the charge
  logic [FREE_W:0] keep_room;
  logic [FREE_W:0] keep_low_room;
  logic splice_kept;
  logic [NUM_EGRESS-1:0] splice_ptp;
  logic [NCELL_W-1:0] splice_cells;

  // ---------------------------------------------------------------------------
  // UNITS
  // ---------------------------------------------------------------------------
  bnt_buf_ram u_buf_ram (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .o_slot_hot(slot_hot),
      .i_wr_en   (buf_we),
      .i_wr_addr (buf_waddr),
      .i_wr_data (buf_wdata),
      .i_rd_en   (buf_rd),
      .i_rd_addr (buf_raddr),
      .o_rd_data (buf_rdata)
  );

  bnt_cell_alloc u_cell_alloc (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_slot_hot         (slot_hot),
      .i_wr_word          (i_wr_word),
      .i_wr_valid         (i_wr_valid),
      .o_wr_ready         (o_wr_ready),
      .o_wr_start         (o_wr_start),
      .o_wr_admit         (o_wr_admit),
      .o_wr_handle        (o_wr_handle),
      .o_adm_drop         (o_adm_drop),
      .o_buf_we           (buf_we),
      .o_buf_addr         (buf_waddr),
      .o_buf_data         (buf_wdata),
      .o_live_open        (live_open),
      .o_live_head        (live_head),
      .o_live_words       (live_words),
      .i_link_rd          (link_rd),
      .i_link_addr        (link_addr),
      .o_link_data        (link_data),
      .i_info_rd          (info_rd),
      .i_info_addr        (info_addr),
      .o_info_len         (info_len),
      .o_info_bad         (info_bad),
      .i_ref_inc          (i_enq_commit && !commit_drop),
      .i_ref_inc_handle   (open_entry.req.desc.handle),
      .i_release_valid    (i_release_valid),
      .i_release_handle   (i_release_handle),
      .i_ref_dec          (ref_dec),
      .i_ref_dec_handle   (ref_dec_handle),
      .o_frame_free       (o_frame_free),
      .o_frame_free_handle(o_frame_free_handle),
      .o_splice           (splice),
      .o_splice_handle    (splice_handle),
      .o_splice_len       (splice_len)
  );

  for (genvar p = 0; p < NUM_EGRESS; p++) begin : g_egress
    bnt_egress_queue #(
        .PORT(p)
    ) u_egress_queue (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_slot_hot       (slot_hot),
        .i_speed_a        (i_cfg.speed_a),
        .i_speed_b        (i_cfg.speed_b),
        .i_app_valid      (app_valid[p]),
        .i_app_queue      (apply_queue),
        .i_app_desc       (apply_entry.req.desc),
        .o_app_block      (app_block[p]),
        .i_flush          (i_egress_flush[p]),
        .i_live_open      (live_open),
        .i_live_head      (live_head),
        .i_live_words     (live_words),
        .o_buf_rd         (buf_rd[p]),
        .o_buf_addr       (buf_raddr[p]),
        .i_buf_data       (buf_rdata),
        .o_link_rd        (link_rd[p]),
        .o_link_addr      (link_addr[p]),
        .i_link_data      (link_data),
        .o_info_rd        (info_rd[p]),
        .o_info_addr      (info_addr[p]),
        .i_info_len       (info_len),
        .i_info_bad       (info_bad),
        .o_ref_dec        (ref_dec[p]),
        .o_ref_dec_handle (ref_dec_handle[p]),
        .o_deq            (deq[p]),
        .o_deq_queue      (deq_queue[p]),
        .o_cells_ret      (cells_ret[p]),
        .o_cells_ret_count(cells_ret_count[p]),
        .o_cells_ret_ptp  (cells_ret_ptp[p]),
        .o_cells_ret_sup  (cells_ret_sup[p]),
        .o_cells_ret_ctx  (cells_ret_ctx[p]),
        .o_sup_done       (sup_done[p]),
        .o_flush_drop     (flush_drop[p]),
        .o_flush_ctx_valid(flush_ctx_valid[p]),
        .o_flush_ctx      (flush_ctx[p]),
        .o_busy           (busy[p]),
        .o_copy_busy      (o_egress_busy[p]),
        .o_rd_word        (o_rd_word[p]),
        .o_rd_valid       (o_rd_valid[p]),
        .i_rd_ready       (i_rd_ready[p]),
        .o_rd_desc        (o_rd_desc[p])
    );
  end

  // ---------------------------------------------------------------------------
  // RESERVATION
  // ---------------------------------------------------------------------------
  // A PTP copy is decided by its share alone, and so is a supervision copy. A PTP copy
  // with a context entry also needs room under PTP_CTX_COPIES. Any other
  // store-and-forward copy needs room under its port limits and, unless its frame is
  // kept already, under the kept cells. The kept and PTP share lookups by handle see the
  // charge of the previous cycle through the compare with the charge register.
  always_comb begin
    rsv_ptp   = is_ptp(i_rsv_req.desc.cls);
    rsv_ctx   = is_ctx_copy(i_rsv_req.desc.cls, i_rsv_req.desc.ctx_valid, i_rsv_req.desc.cut);
    rsv_sup   = is_sup_copy(i_rsv_req.desc.cls, i_rsv_req.desc.in_port, i_rsv_req.port);
    rsv_keep  = !rsv_ptp && !rsv_sup && !i_rsv_req.desc.cut;
    rsv_queue = queue_of(i_rsv_req.desc.cls, rsv_sup, i_rsv_req.prio, i_rsv_req.transit);
    rsv_cells = i_rsv_req.desc.cut ? '0 : cells_of_len(i_rsv_req.desc.len);
    rsv_frame_cells = frame_cells(i_rsv_req.desc.len);
    rsv_full  = (rsv_wptr_r - rsv_rptr_r) == (RSV_PTR_W + 1)'(RSV_DEPTH);
    rsv_top   = i_rsv_req.prio == PRIO_W'(NUM_PRIO - 1);

    rsv_kept_hit = kept_r[i_rsv_req.desc.handle]
        || (charge_valid_r && charge_keep_r && (charge_handle_r == i_rsv_req.desc.handle));
    if (rsv_top) begin
      rsv_keep_room = !keep_room[FREE_W] && (FREE_W'(rsv_frame_cells) <= keep_room[FREE_W-1:0]);
    end else begin
      rsv_keep_room = !keep_low_room[FREE_W]
          && (FREE_W'(rsv_frame_cells) <= keep_low_room[FREE_W-1:0]);
    end
    rsv_keep_room = rsv_keep_room || rsv_kept_hit;

    rsv_room  = 1'b0;
    rsv_low_room = 1'b0;
    rsv_ptp_room = 1'b0;
    rsv_ptp_hit = 1'b0;
    rsv_sup_room = 1'b0;
    for (int p = 0; p < NUM_EGRESS; p++) begin
      if (i_rsv_req.port == port_e'(p)) begin
        rsv_room = !i_egress_flush[p] && queue_room[p][rsv_queue]
            && !cell_room[p][QLIM_W] && (QLIM_W'(rsv_cells) <= cell_room[p][QLIM_W-1:0]);
        rsv_low_room = !low_room[p][QLIM_W] && (QLIM_W'(rsv_cells) <= low_room[p][QLIM_W-1:0]);
        rsv_ptp_hit = i_rsv_req.desc.cut || ptp_held_r[i_rsv_req.desc.handle][p]
            || (charge_valid_r && charge_ptp_new_r && (charge_port_r == port_e'(p))
                && (charge_handle_r == i_rsv_req.desc.handle));
        rsv_ptp_room = !i_egress_flush[p] && (ptp_frames[p] < QLIM_W'(PTP_QUEUE_FRAMES))
            && (!rsv_ctx || ctx_room[p]) && (rsv_ptp_hit || (!ptp_room[p][QLIM_W]
                && (QLIM_W'(rsv_frame_cells) <= ptp_room[p][QLIM_W-1:0])));
      end
    end
    for (int p = 0; p < NUM_RING; p++) begin
      if (i_rsv_req.port == port_e'(p)) begin
        rsv_sup_room = !i_egress_flush[p] && (sup_held[p] < QLIM_W'(SUP_SHARE_COPIES))
            && (i_rsv_req.desc.len <= LEN_W'(SUP_SHARE_BYTES));
      end
    end

    if (rsv_ptp) begin
      rsv_accept = i_rsv_valid && rsv_ptp_room && !rsv_full;
    end else if (rsv_sup) begin
      rsv_accept = i_rsv_valid && rsv_sup_room && !rsv_full;
    end else begin
      rsv_accept = i_rsv_valid && rsv_room && (rsv_top || i_rsv_req.desc.cut || rsv_low_room)
          && (!rsv_keep || rsv_keep_room) && !rsv_full;
    end

    open_entry  = rsv_mem_r[rsv_cptr_r[RSV_PTR_W-1:0]];
    open_ptp    = is_ptp(open_entry.req.desc.cls);
    open_ctx    = is_ctx_copy(open_entry.req.desc.cls, open_entry.req.desc.ctx_valid,
                              open_entry.req.desc.cut);
    open_sup    = is_sup_copy(open_entry.req.desc.cls, open_entry.req.desc.in_port,
                              open_entry.req.port);
    open_queue  = queue_of(open_entry.req.desc.cls, open_sup, open_entry.req.prio,
                           open_entry.req.transit);
    open_cells  = open_entry.req.desc.cut ? '0 : cells_of_len(open_entry.req.desc.len);
    commit_drop = 1'b0;
    for (int p = 0; p < NUM_EGRESS; p++) begin
      if (open_entry.req.port == port_e'(p)) begin
        commit_drop = i_enq_commit && i_egress_flush[p];
      end
    end
    give_back = i_enq_cancel || commit_drop;

    apply_entry = rsv_mem_r[rsv_rptr_r[RSV_PTR_W-1:0]];
    apply_queue = queue_of(apply_entry.req.desc.cls,
                           is_sup_copy(apply_entry.req.desc.cls, apply_entry.req.desc.in_port,
                                       apply_entry.req.port), apply_entry.req.prio,
                           apply_entry.req.transit);
    apply_pending = rsv_rptr_r != rsv_cptr_r;
    apply_skip = apply_pending && (apply_entry.state == ENTRY_CANCELLED);
    apply_fire = 1'b0;
    app_valid = '0;
    for (int p = 0; p < NUM_EGRESS; p++) begin
      if (apply_pending && (apply_entry.state == ENTRY_COMMITTED)
          && (apply_entry.req.port == port_e'(p)) && !app_block[p]) begin
        apply_fire   = 1'b1;
        app_valid[p] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsv_wptr_r <= '0;
      rsv_cptr_r <= '0;
      rsv_rptr_r <= '0;
      rsv_done_r <= 1'b0;
      rsv_ok_r   <= 1'b0;
    end else begin
      rsv_done_r <= i_rsv_valid;
      rsv_ok_r   <= rsv_accept;
      if (rsv_accept) begin
        rsv_wptr_r <= rsv_wptr_r + 1'b1;
      end
      if (i_enq_commit || i_enq_cancel) begin
        rsv_cptr_r <= rsv_cptr_r + 1'b1;
      end
      if (apply_fire || apply_skip) begin
        rsv_rptr_r <= rsv_rptr_r + 1'b1;
      end
    end
  end

  // Every request is written into the free entry at the write pointer, and only an
  // accepted one moves the pointer past it. This keeps the late accept off the write
  // enables of the whole entry.
  always_ff @(posedge i_clk) begin
    if (i_rsv_valid) begin
      rsv_mem_r[rsv_wptr_r[RSV_PTR_W-1:0]].state <= ENTRY_RESERVED;
      rsv_mem_r[rsv_wptr_r[RSV_PTR_W-1:0]].req   <= i_rsv_req;
    end
    if (i_enq_commit || i_enq_cancel) begin
      rsv_mem_r[rsv_cptr_r[RSV_PTR_W-1:0]].state <= give_back ? ENTRY_CANCELLED : ENTRY_COMMITTED;
    end
  end

  assign o_rsv_done = rsv_done_r;
  assign o_rsv_ok   = rsv_ok_r;

  // ---------------------------------------------------------------------------
  // LIMIT COUNTERS
  // ---------------------------------------------------------------------------
  // Queue frames are held from reservation to dequeue, port cells from
  // reservation to the end of the read. An accepted reservation is registered and
  // charged to the counters a cycle later, which keeps the late request off the
  // counter adders. Every reader takes the counts with that charge added, so the
  // admission sees the same numbers as with an immediate charge.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      charge_valid_r <= 1'b0;
      charge_port_r  <= PORT_A;
      charge_queue_r <= '0;
      charge_cells_r <= '0;
      charge_ptp_r   <= 1'b0;
      charge_ctx_r   <= 1'b0;
      charge_sup_r   <= 1'b0;
      charge_handle_r <= '0;
      charge_frame_cells_r <= '0;
      charge_keep_r  <= 1'b0;
      charge_ptp_new_r <= 1'b0;
    end else begin
      charge_valid_r <= rsv_accept;
      charge_port_r  <= i_rsv_req.port;
      charge_queue_r <= rsv_queue;
      charge_cells_r <= rsv_cells;
      charge_ptp_r   <= rsv_ptp;
      charge_ctx_r   <= rsv_ctx;
      charge_sup_r   <= rsv_sup;
      charge_handle_r <= i_rsv_req.desc.handle;
      charge_frame_cells_r <= rsv_frame_cells;
      charge_keep_r  <= rsv_accept && rsv_keep && !rsv_kept_hit;
      charge_ptp_new_r <= rsv_accept && rsv_ptp && !rsv_ptp_hit;
    end
  end

  // Priorities 0 to 6 stop short of the limit by the reserve. The lowered limit is
  // registered so that the room check has no more adders than the full one. A limit at
  // or below the reserve leaves them no room at all.
  assign low_limit = {1'b0, i_cfg.port_cell_limit} - LIMIT_W'(PRIO7_RESERVE_CELLS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_limit_r <= '0;
    end else begin
      low_limit_r <= low_limit[QLIM_W] ? '0 : low_limit[QLIM_W-1:0];
    end
  end

  // counts and headroom
  always_comb begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      logic charge;
      charge       = charge_valid_r && (charge_port_r == port_e'(p));
      pcells[p]    = pcells_r[p]
          + ((charge && !charge_ptp_r && !charge_sup_r) ? QLIM_W'(charge_cells_r) : '0);
      ptp_cells[p] = ptp_cells_r[p]
          + ((charge && charge_ptp_new_r) ? QLIM_W'(charge_frame_cells_r) : '0);
      pframes[p]   = pframes_r[p] + QLIM_W'(charge);
      ctx_copies[p] = ctx_copies_r[p] + CTX_COPY_W'(charge && charge_ctx_r);
      ctx_room[p]  = ctx_copies[p] < CTX_COPY_W'(PTP_CTX_COPIES);
      for (int q = 0; q < NUM_QUEUES; q++) begin
        qframes[p][q] = qframes_r[p][q] + QLIM_W'(charge && (charge_queue_r == QUEUE_W'(q)));
        queue_room[p][q] = qframes[p][q] < i_cfg.queue_frame_limit;
      end
      ptp_frames[p] = qframes[p][PTP_QUEUE] + qframes[p][PTP_QUEUE+1];
      cell_room[p] = {1'b0, i_cfg.port_cell_limit} - {1'b0, pcells[p]};
      low_room[p]  = {1'b0, low_limit_r} - {1'b0, pcells[p]};
      ptp_room[p]  = LIMIT_W'(PTP_SHARE_CELLS) - {1'b0, ptp_cells[p]};
    end
    for (int p = 0; p < NUM_RING; p++) begin
      sup_held[p] = sup_held_r[p]
          + QLIM_W'(charge_valid_r && charge_sup_r && (charge_port_r == port_e'(p)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qframes_r   <= '0;
      pcells_r    <= '0;
      ptp_cells_r <= '0;
      pframes_r   <= '0;
    end else begin
      for (int p = 0; p < NUM_EGRESS; p++) begin
        logic [QLIM_W-1:0] cells;
        logic [QLIM_W-1:0] share;
        logic [QLIM_W-1:0] frames;
        cells  = pcells[p];
        share  = ptp_cells[p];
        frames = pframes[p];
        for (int q = 0; q < NUM_QUEUES; q++) begin
          logic [QLIM_W-1:0] count;
          count = qframes[p][q];
          if (give_back && (open_entry.req.port == port_e'(p)) && (open_queue == QUEUE_W'(q))) begin
            count = count - 1'b1;
          end
          if (deq[p] && (deq_queue[p] == QUEUE_W'(q))) begin
            count = count - 1'b1;
          end
          qframes_r[p][q] <= count;
        end
        if (give_back && (open_entry.req.port == port_e'(p))) begin
          if (!open_ptp && !open_sup) begin
            cells = cells - QLIM_W'(open_cells);
          end
          frames = frames - 1'b1;
        end
        if (cells_ret[p] && !cells_ret_ptp[p] && !cells_ret_sup[p]) begin
          cells = cells - QLIM_W'(cells_ret_count[p]);
        end
        if (splice_ptp[p]) begin
          share = share - QLIM_W'(splice_cells);
        end
        if (deq[p]) begin
          frames = frames - 1'b1;
        end
        pcells_r[p]    <= cells;
        ptp_cells_r[p] <= share;
        pframes_r[p]   <= frames;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // BUFFER SPLIT
  // ---------------------------------------------------------------------------
  // Kept frames and the cells of the PTP shares are charged once per frame, and per port
  // for the shares, and given back when the free list takes the frame. The kept cells
  // are read with the charge of the previous cycle, as the port counts are.
  always_comb begin
    keep_cells = keep_cells_r
        + ((charge_valid_r && charge_keep_r) ? FREE_W'(charge_frame_cells_r) : '0);
    keep_room = (FREE_W + 1)'(KEEP_CELLS) - {1'b0, keep_cells};
    keep_low_room = (FREE_W + 1)'(KEEP_LOW_CELLS) - {1'b0, keep_cells};

    splice_cells = frame_cells(splice_len);
    splice_kept  = splice && kept_r[splice_handle];
    splice_ptp   = splice ? ptp_held_r[splice_handle] : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      keep_cells_r <= '0;
      kept_r       <= '0;
      ptp_held_r   <= '0;
    end else begin
      keep_cells_r <= keep_cells - (splice_kept ? FREE_W'(splice_cells) : '0);
      if (charge_valid_r && charge_keep_r) begin
        kept_r[charge_handle_r] <= 1'b1;
      end
      if (charge_valid_r && charge_ptp_new_r) begin
        ptp_held_r[charge_handle_r][charge_port_r] <= 1'b1;
      end
      if (splice) begin
        kept_r[splice_handle]     <= 1'b0;
        ptp_held_r[splice_handle] <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SUPERVISION PACING
  // ---------------------------------------------------------------------------
  // Copies of own supervision frames held by each ring port, from the charge of their
  // reservation to the end of their read, a cancel or a flush.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sup_held_r <= '0;
    end else begin
      for (int p = 0; p < NUM_RING; p++) begin
        sup_held_r[p] <= sup_held[p]
            - QLIM_W'(give_back && open_sup && (open_entry.req.port == port_e'(p)))
            - QLIM_W'(sup_done[p]);
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_RING; p++) begin
      o_sup_held[p] = sup_held_r[p] != '0;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      o_egress_idle[p] = (pframes[p] == '0) && !busy[p];
    end
  end

  // ---------------------------------------------------------------------------
  // CONTEXT COPIES
  // ---------------------------------------------------------------------------
  // Store-and-forward PTP copies with a context entry, per port, from the charge of their
  // reservation to the end of their read, a cancel or a flush. Each keeps its frame and
  // so its entry, which bounds what a port that stops sending can hold.
  always_comb begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      ctx_release[p] = RELEASE_W'(give_back && open_ctx && (open_entry.req.port == port_e'(p)))
          + RELEASE_W'(cells_ret[p] && cells_ret_ctx[p]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_copies_r <= '0;
    end else begin
      for (int p = 0; p < NUM_EGRESS; p++) begin
        ctx_copies_r[p] <= ctx_copies[p] - CTX_COPY_W'(ctx_release[p]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // TAIL DROPS
  // ---------------------------------------------------------------------------
  // Drops of one port can meet in a cycle, so they are counted out one strobe at a time.
  always_comb begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      drop_events[p] = DROP_W'(flush_drop[p])
          + DROP_W'(rsv_done_r && !rsv_ok_r && (rsv_drop_port_r == port_e'(p)))
          + DROP_W'(commit_drop && (open_entry.req.port == port_e'(p)));
      o_tail_drop[p] = drop_pend_r[p] != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_pend_r     <= '0;
      rsv_drop_port_r <= PORT_A;
    end else begin
      rsv_drop_port_r <= i_rsv_req.port;
      for (int p = 0; p < NUM_EGRESS; p++) begin
        drop_pend_r[p] <= drop_pend_r[p] + drop_events[p] - DROP_W'(o_tail_drop[p]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // COPIES LOST WITH A CONTEXT
  // ---------------------------------------------------------------------------
  // Entries of PTP copies that will never leave: refused at their reservation, given
  // back, or dropped by a flush. A port owing the report of an own Sync stops waiting
  // on it at once, instead of at the entry's release, which waits for every copy.
  logic                      refused_ctx_valid_r;
  ptp_ctx_t                  refused_ctx_r;
  logic                      given_valid_r;
  port_e                     given_port_r;
  ptp_ctx_t                  given_ctx_r;
  logic     [NUM_EGRESS-1:0] flushed_valid_r;
  ptp_ctx_t [NUM_EGRESS-1:0] flushed_ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refused_ctx_valid_r <= 1'b0;
      given_valid_r       <= 1'b0;
      flushed_valid_r     <= '0;
    end else begin
      refused_ctx_valid_r <= i_rsv_valid && i_rsv_req.desc.ctx_valid;
      given_valid_r       <= give_back && open_entry.req.desc.ctx_valid;
      flushed_valid_r     <= flush_ctx_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    refused_ctx_r <= i_rsv_req.desc.ctx;
    given_port_r  <= open_entry.req.port;
    given_ctx_r   <= open_entry.req.desc.ctx;
    flushed_ctx_r <= flush_ctx;
  end

  always_comb begin
    o_ctx_lost = '0;
    for (int p = 0; p < NUM_EGRESS; p++) begin
      if (rsv_done_r && !rsv_ok_r && refused_ctx_valid_r && (rsv_drop_port_r == port_e'(p))) begin
        o_ctx_lost[p][refused_ctx_r] = 1'b1;
      end
      if (given_valid_r && (given_port_r == port_e'(p))) begin
        o_ctx_lost[p][given_ctx_r] = 1'b1;
      end
      if (flushed_valid_r[p]) begin
        o_ctx_lost[p][flushed_ctx_r[p]] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  logic [RSV_PTR_W:0] open_count;
  assign open_count = rsv_wptr_r - rsv_cptr_r;

  a_rsv_open_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    open_count <= (RSV_PTR_W + 1)'(RSV_MAX_OPEN))
  else $error("more than %0d open reservations", RSV_MAX_OPEN);

  a_commit_has_rsv :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_enq_commit || i_enq_cancel |-> open_count != '0)
  else $error("commit or cancel without an open reservation");

  a_commit_open_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_enq_commit || i_enq_cancel |-> open_entry.state == ENTRY_RESERVED)
  else $error("commit or cancel of an entry that is not open");

  a_commit_xor_cancel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_enq_commit && i_enq_cancel))
  else $error("commit and cancel in one cycle");

  a_rsv_egress_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rsv_valid |-> i_rsv_req.port != PORT_LOCAL)
  else $error("reservation for a port that is not an egress");

  a_rsv_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsv_valid |-> !rsv_full)
  else $error("reservation FIFO full");

  a_rsv_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rsv_valid && !i_rsv_req.desc.cut |-> i_rsv_req.desc.len <= LEN_W'(MAX_FRAME_BYTES))
  else $error("store-and-forward copy longer than the buffer frame");

  a_charge_egress_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    charge_valid_r |-> charge_port_r != PORT_LOCAL)
  else $error("charge for a port that is not an egress");

  a_low_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $stable(i_cfg.port_cell_limit) |-> low_limit_r <= i_cfg.port_cell_limit)
  else $error("cell limit of priorities 0 to 6 above PORT_CELL_LIMIT");

  a_rsv_done_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsv_valid |=> o_rsv_done)
  else $error("reservation answer late");

  // BUFFER SPLIT
  // The cells of ended frames that are neither kept nor held by a share are the frames in
  // flight. While they stay within their allowance, every writer finds its reservation.
  int flight_cells;

  always_comb begin
    flight_cells = int'(u_cell_alloc.closed_cells) - int'(keep_cells_r);
    for (int p = 0; p < NUM_EGRESS; p++) begin
      flight_cells -= int'(ptp_cells_r[p]);
    end
    for (int p = 0; p < NUM_RING; p++) begin
      flight_cells -= int'(sup_held_r[p]);
    end
  end

  a_no_adm_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_adm_drop != '0 |-> flight_cells > FLIGHT_CELLS)
  else $error("frame dropped at admission with %0d cells in flight", flight_cells);

  a_keep_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) keep_cells_r <= FREE_W'(KEEP_CELLS))
  else $error("kept cells %0d past their bound", keep_cells_r);

  a_keep_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    splice_kept |-> keep_cells >= FREE_W'(splice_cells))
  else $error("kept cell count underflow");

  // PTP and supervision copies take nothing but their own share
  a_share_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    charge_valid_r && (charge_ptp_r || charge_sup_r) |-> !charge_keep_r)
  else $error("share copy charged to the kept cells");

  a_ptp_share_decides :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rsv_valid && rsv_ptp && rsv_ptp_room && !rsv_full |-> rsv_accept)
  else $error("PTP copy refused with room in its share");

  a_sup_share_decides :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rsv_valid && rsv_sup && rsv_sup_room && !rsv_full |-> rsv_accept)
  else $error("supervision copy refused with room in its share");

  a_charge_live_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    charge_valid_r && (charge_keep_r || charge_ptp_new_r) |-> !(splice
    && (splice_handle == charge_handle_r)))
  else $error("frame %0d charged while it is freed", charge_handle_r);

  // A frame is charged from the length of its copies and given back from its stored
  // length, so the two must agree.
  logic [NUM_CELLS-1:0][NCELL_W-1:0] charged_cells_r;

  always_ff @(posedge i_clk) begin
    if (charge_valid_r && (charge_keep_r || charge_ptp_new_r)) begin
      charged_cells_r[charge_handle_r] <= charge_frame_cells_r;
    end
  end

  a_charge_matches_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    splice && (kept_r[splice_handle] || (ptp_held_r[splice_handle] != '0))
    |-> charged_cells_r[splice_handle] == splice_cells)
  else
    $error(
        "frame %0d charged %0d cells, frees %0d",
        splice_handle,
        charged_cells_r[splice_handle],
        splice_cells
    );

  for (genvar p = 0; p < NUM_EGRESS; p++) begin : g_count_check
    a_port_cells_floor :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cells_ret[p] && !cells_ret_ptp[p] && !cells_ret_sup[p]
      |-> pcells[p] >= QLIM_W'(cells_ret_count[p]))
    else $error("port %0d cell count underflow", p);

    a_reserve_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsv_accept && (i_rsv_req.port == port_e'(p)) && !rsv_top && !rsv_ptp && !rsv_sup
      && !i_rsv_req.desc.cut
      |-> ({1'b0, pcells[p]} + LIMIT_W'(rsv_cells)) <= {1'b0, low_limit_r})
    else $error("port %0d took a copy of priority 0 to 6 into the reserve", p);

    a_ptp_share_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ptp_cells_r[p] <= QLIM_W'(PTP_SHARE_CELLS)
      && (qframes_r[p][PTP_QUEUE] + qframes_r[p][PTP_QUEUE+1]) <= QLIM_W'(PTP_QUEUE_FRAMES))
    else $error("port %0d PTP queue past its share", p);

    a_ptp_cells_floor :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      splice_ptp[p] |-> ptp_cells[p] >= QLIM_W'(splice_cells))
    else $error("port %0d PTP cell count underflow", p);

    a_ptp_queue_only :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      app_valid[p] |-> is_ptp(apply_entry.req.desc.cls) == is_ptp_queue(apply_queue))
    else $error("port %0d PTP queue entered by a copy of another class", p);

    a_ctx_copies_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctx_copies_r[p] <= CTX_COPY_W'(PTP_CTX_COPIES))
    else $error("port %0d holds more than %0d PTP copies with a context", p, PTP_CTX_COPIES);

    a_ctx_copies_floor :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctx_release[p] != '0 |-> ctx_copies[p] >= CTX_COPY_W'(ctx_release[p]))
    else $error("port %0d PTP context copy count underflow", p);

    a_port_frames_floor :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) deq[p] |-> pframes[p] != '0)
    else $error("port %0d frame count underflow", p);

    if (p < NUM_RING) begin : g_sup
      a_sup_held_floor :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        sup_done[p] |-> sup_held[p] != '0)
      else $error("port %0d supervision copy count underflow", p);

      a_sup_share_kept :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        sup_held_r[p] <= QLIM_W'(SUP_SHARE_COPIES))
      else $error("port %0d supervision share past its copies", p);
    end

    a_drop_pend :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_pend_r[p] != {DROP_W{1'b1}})
    else $error("port %0d tail drop backlog", p);
  end
`endif

endmodule
