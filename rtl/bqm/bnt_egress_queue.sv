// Descriptor queues, strict-priority scheduler and buffer reader of one egress port.
module bnt_egress_queue
  import bnt_pkg::*;
  import bnt_bqm_pkg::*;
#(
    parameter int PORT = 0
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  slot_mask_t                                 i_slot_hot,
    input  speed_e                                     i_speed_a,
    input  speed_e                                     i_speed_b,
    // append a committed copy
    input  logic                                       i_app_valid,
    input  logic       [    QUEUE_W-1:0]               i_app_queue,
    input  tx_desc_t                                   i_app_desc,
    output logic                                       o_app_block,
    input  logic                                       i_flush,
    // live writer position
    input  logic       [NUM_INGRESS-1:0]               i_live_open,
    input  handle_t    [NUM_INGRESS-1:0]               i_live_head,
    input  logic       [NUM_INGRESS-1:0][WCOUNT_W-1:0] i_live_words,
    // buffer, links and frame records
    output logic                                       o_buf_rd,
    output logic       [ BUF_ADDR_W-1:0]               o_buf_addr,
    input  logic       [     WORD_W-1:0]               i_buf_data,
    output logic                                       o_link_rd,
    output handle_t                                    o_link_addr,
    input  handle_t                                    i_link_data,
    output logic                                       o_info_rd,
    output handle_t                                    o_info_addr,
    input  logic       [      LEN_W-1:0]               i_info_len,
    input  logic                                       i_info_bad,
    // accounting
    output logic                                       o_ref_dec,
    output handle_t                                    o_ref_dec_handle,
    output logic                                       o_deq,
    output logic       [    QUEUE_W-1:0]               o_deq_queue,
    output logic                                       o_cells_ret,
    output logic       [    NCELL_W-1:0]               o_cells_ret_count,
    output logic                                       o_cells_ret_ptp,
    output logic                                       o_cells_ret_sup,
    output logic                                       o_cells_ret_ctx,
    output logic                                       o_sup_done,
    output logic                                       o_flush_drop,
    output logic                                       o_flush_ctx_valid,  // dropped copy had a context
    output ptp_ctx_t                                   o_flush_ctx,
    output logic                                       o_busy,
    output logic                                       o_copy_busy,  // a copy is being read out
    // transmit side
    output tx_word_t                                   o_rd_word,
    output logic                                       o_rd_valid,
    input  logic                                       i_rd_ready,
    output tx_desc_t                                   o_rd_desc
);

  localparam int MY_SLOT = READ_SLOT_BASE + PORT;
  localparam int NEXT_SLOT = READ_SLOT_BASE + PORT + 1;
  localparam int QCNT_W = CELL_W + 1;
  localparam int TOP_QUEUE = PTP_QUEUE - 2;  // local half of priority 7
  localparam int TRANSIT_RUN = 4;  // transit PTP copies in a row while the local half waits
  localparam int RUN_W = $clog2(TRANSIT_RUN + 1);
  localparam int BYTE_IDX_W = $clog2(WORD_BYTES);

  // ---------------------------------------------------------------------------
  // DECLARATIONS
  // ---------------------------------------------------------------------------
  // queues
  handle_t   [NUM_QUEUES-1:0]             qhead_r;
  handle_t   [NUM_QUEUES-1:0]             qtail_r;
  logic      [NUM_QUEUES-1:0][QCNT_W-1:0] qcnt_r;
  logic      [NUM_QUEUES-1:0]             nonempty;
  logic      [   QUEUE_W-1:0]             sel;
  logic      [   QUEUE_W-1:0]             sel_low;
  logic      [   QUEUE_W-1:0]             sel_ptp;
  logic                                   low_any;
  logic                                   top_any;  // a supervision or priority 7 copy waits
  logic                                   ptp_any;
  logic                                   last_ptp_r;  // last copy started was a PTP copy
  logic      [     RUN_W-1:0]             transit_run_r;
  logic                                   local_turn;
  handle_t                                sel_head;
  logic      [    QCNT_W-1:0]             sel_cnt;
  handle_t                                app_tail;
  logic      [    QCNT_W-1:0]             app_cnt;
  logic                                   app_nonempty;
  logic      [NUM_QUEUES-1:0][QCNT_W-1:0] qcnt_inc;
  logic      [NUM_QUEUES-1:0][QCNT_W-1:0] qcnt_dec;
  logic                                   any_queued;
  logic                                   deq_fire;
  logic                                   deq_wait_r;  // descriptor read in flight
  logic                                   deq_drop_r;
  logic      [   QUEUE_W-1:0]             deq_queue_r;
  tx_desc_t                               desc_rdata;
  handle_t                                next_rdata;
  logic                                   desc_en;
  logic                                   desc_we;
  handle_t                                desc_addr;
  logic                                   next_en;
  logic                                   next_we;
  handle_t                                next_addr;

  // reader
  rd_state_e                              rd_state_r;
  tx_desc_t                               desc_r;
  logic      [  WCOUNT_W-1:0]             widx_r;
  handle_t                                cell_r;
  logic                                   link_ok_r;
  logic                                   info_ok_r;
  logic      [   STALL_W-1:0]             stall_r;
  logic      [  WCOUNT_W-1:0]             seen_words_r;
  logic                                   link_wait_r;
  logic                                   info_wait_r;
  logic                                   issue_r;  // buffer read on its way
  logic                                   issue_ram_r;
  logic                                   push_r;
  logic                                   push_ram_r;
  logic                                   push_sof_r;
  logic                                   push_eof_r;
  logic      [  NBYTES_W-1:0]             push_nbytes_r;
  logic                                   push_bad_r;

  logic                                   live;
  logic      [  WCOUNT_W-1:0]             live_words;
  logic      [  WCOUNT_W-1:0]             nwords_r;
  logic      [  WCOUNT_W-1:0]             last_index_r;
  logic      [  NBYTES_W-1:0]             last_bytes_r;
  logic                                   bad_r;
  logic      [  WCOUNT_W-1:0]             info_words;
  logic      [  NBYTES_W-1:0]             info_last_bytes;
  logic                                   word_ready;
  logic                                   waiting;
  logic      [   STALL_W-1:0]             stall_limit;
  logic                                   out_space;
  logic                                   act_end;
  logic                                   act_info;
  logic                                   act_link;
  logic                                   act_read;
  logic                                   act_last;
  logic                                   finish;
  logic                                   end_bad;
  logic                                   drop_pend_r;  // flush drop owes its reference
  handle_t                                drop_handle_r;

  // output FIFO
  logic      [ OUT_CNT_W-1:0]             out_count;
  logic                                   out_full;
  logic                                   out_empty;
  logic                                   out_push;
  logic                                   out_pop;
  tx_word_t                               out_push_word;

  // ---------------------------------------------------------------------------
  // SCHEDULER
  // ---------------------------------------------------------------------------
  // Queue index is {prio, transit}, so the highest non-empty index wins, and the
  // supervision queue goes ahead of them all. The PTP queue, transit half first, goes
  // ahead of these, but after a PTP copy one copy of the supervision queue or priority 7
  // goes first if one waits. Only these take turns with PTP messages, because turns with
  // long best-effort frames would cut the PTP rate to one message per long frame, and
  // the queued messages would keep the transparent clock's contexts.
  // The local half of the PTP queue gets one copy after TRANSIT_RUN transit copies, so
  // that transit PTP load near the line rate cannot hold interlink event messages, and
  // their contexts, for as long as it lasts.
  always_comb begin
    sel_low = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      nonempty[q] = qcnt_r[q] != '0;
      if (nonempty[q] && (q < PTP_QUEUE)) begin
        sel_low = QUEUE_W'(q);
      end
    end
    if (nonempty[SUP_QUEUE]) begin
      sel_low = QUEUE_W'(SUP_QUEUE);
    end
    low_any = (|nonempty[PTP_QUEUE-1:0]) || nonempty[SUP_QUEUE];
    top_any = (|nonempty[PTP_QUEUE-1:TOP_QUEUE]) || nonempty[SUP_QUEUE];
    ptp_any = |nonempty[PTP_QUEUE+1:PTP_QUEUE];
    local_turn = nonempty[PTP_QUEUE] && (transit_run_r == RUN_W'(TRANSIT_RUN));
    sel_ptp = (nonempty[PTP_QUEUE+1] && !local_turn) ? QUEUE_W'(PTP_QUEUE + 1) : QUEUE_W'(PTP_QUEUE);
    sel = (ptp_any && !(last_ptp_r && top_any)) ? sel_ptp : sel_low;
    any_queued = low_any || ptp_any;
  end

  // A new copy starts only after the previous one has left the output FIFO, so
  // o_rd_desc can stay a plain register.
  assign deq_fire = i_slot_hot[MY_SLOT] && any_queued && (rd_state_r == RD_IDLE) && !deq_wait_r
      && (i_flush || out_empty);

  // Appends keep off the dequeue slot and the slot after it, where head and
  // count of the selected queue are still being updated.
  assign o_app_block = i_slot_hot[MY_SLOT] || i_slot_hot[NEXT_SLOT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qhead_r       <= '0;
      qtail_r       <= '0;
      qcnt_r        <= '0;
      deq_wait_r    <= 1'b0;
      deq_drop_r    <= 1'b0;
      deq_queue_r   <= '0;
      last_ptp_r    <= 1'b0;
      transit_run_r <= '0;
    end else begin
      deq_wait_r <= deq_fire;
      if (deq_fire) begin
        deq_drop_r  <= i_flush;
        deq_queue_r <= sel;
      end
      if (deq_fire && !i_flush) begin
        last_ptp_r <= is_ptp_queue(sel);
      end
      if (!nonempty[PTP_QUEUE] || (deq_fire && (sel == QUEUE_W'(PTP_QUEUE)))) begin
        transit_run_r <= '0;
      end else if (deq_fire && (sel == QUEUE_W'(PTP_QUEUE + 1))) begin
        transit_run_r <= transit_run_r + 1'b1;
      end

      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (deq_fire && (sel == QUEUE_W'(q))) begin
          qcnt_r[q] <= qcnt_dec[q];
        end
        if (deq_wait_r && (deq_queue_r == QUEUE_W'(q))) begin
          qhead_r[q] <= next_rdata;
        end
        if (i_app_valid && (i_app_queue == QUEUE_W'(q))) begin
          qtail_r[q] <= i_app_desc.handle;
          qcnt_r[q]  <= qcnt_inc[q];
          if (!nonempty[q]) begin
            qhead_r[q] <= i_app_desc.handle;
          end
        end
      end
    end
  end

  // Every queue has its own incremented and decremented count ready, so the late
  // scheduler select and append index only pick a result and add no carry chain.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      qcnt_inc[q] = qcnt_r[q] + 1'b1;
      qcnt_dec[q] = qcnt_r[q] - 1'b1;
    end
  end

  // Queue lookups by compare, since 19 queues leave unused codes of the index
  always_comb begin
    sel_head     = '0;
    sel_cnt      = '0;
    app_tail     = '0;
    app_cnt      = '0;
    app_nonempty = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (sel == QUEUE_W'(q)) begin
        sel_head = qhead_r[q];
        sel_cnt  = qcnt_r[q];
      end
      if (i_app_queue == QUEUE_W'(q)) begin
        app_tail     = qtail_r[q];
        app_cnt      = qcnt_r[q];
        app_nonempty = nonempty[q];
      end
    end
  end

  // DESCRIPTOR RAMS
  always_comb begin
    desc_en   = deq_fire || i_app_valid;
    desc_we   = !deq_fire;
    desc_addr = deq_fire ? sel_head : i_app_desc.handle;
    next_en   = deq_fire || (i_app_valid && app_nonempty);
    next_we   = !deq_fire;
    next_addr = deq_fire ? sel_head : app_tail;
  end

  bnt_ram_sp #(
      .DEPTH(NUM_CELLS),
      .WIDTH($bits(tx_desc_t))
  ) u_desc_ram (
      .i_clk  (i_clk),
      .i_en   (desc_en),
      .i_we   (desc_we),
      .i_addr (desc_addr),
      .i_wdata(i_app_desc),
      .o_rdata(desc_rdata)
  );

  bnt_ram_sp #(
      .DEPTH(NUM_CELLS),
      .WIDTH(CELL_W)
  ) u_next_ram (
      .i_clk  (i_clk),
      .i_en   (next_en),
      .i_we   (next_we),
      .i_addr (next_addr),
      .i_wdata(i_app_desc.handle),
      .o_rdata(next_rdata)
  );

  // ---------------------------------------------------------------------------
  // READER
  // ---------------------------------------------------------------------------
  always_comb begin
    live = i_live_open[desc_r.in_port] && (i_live_head[desc_r.in_port] == desc_r.handle);
    live_words = i_live_words[desc_r.in_port];

    // word count and last word of the finished frame, registered with the record
    info_words = (i_info_len == '0) ? WCOUNT_W'(1)
        : WCOUNT_W'((i_info_len + LEN_W'(WORD_BYTES - 1)) >> $clog2(WORD_BYTES));
    if (i_info_len[BYTE_IDX_W-1:0] == '0) begin
      info_last_bytes = (i_info_len == '0) ? NBYTES_W'(0) : NBYTES_W'(WORD_BYTES);
    end else begin
      info_last_bytes = NBYTES_W'(i_info_len[BYTE_IDX_W-1:0]);
    end

    case (desc_r.in_port)
      PORT_A:  stall_limit = stall_cycles(i_speed_a);
      PORT_B:  stall_limit = stall_cycles(i_speed_b);
      default: stall_limit = stall_cycles(SPEED_1000);
    endcase

    // A live frame is readable up to the writer position, a finished one up to its length.
    if (live) begin
      word_ready = desc_r.cut && (widx_r < live_words);
    end else begin
      word_ready = info_ok_r && (widx_r < nwords_r);
    end
    waiting   = (rd_state_r == RD_RUN) && live && desc_r.cut && (widx_r >= live_words);

    out_space = !out_full;

    // one action per slot, in this order
    act_end   = 1'b0;
    act_info  = 1'b0;
    act_link  = 1'b0;
    act_read  = 1'b0;
    end_bad   = 1'b1;
    if ((rd_state_r == RD_RUN) && i_slot_hot[MY_SLOT]) begin
      if (i_flush || (waiting && (stall_r >= stall_limit))) begin
        act_end = out_space;
      end else if (!live && !info_ok_r) begin
        act_info = 1'b1;
      end else if (word_ready && !link_ok_r) begin
        act_link = 1'b1;
      end else if (word_ready) begin
        act_read = out_space;
      end else if (!live && (widx_r >= nwords_r)) begin
        // The writer ended on a word boundary after this copy had sent every word, so
        // the copy closes with an empty eof word.
        act_end = out_space;
        end_bad = bad_r;
      end
    end
    act_last = act_read && !live && (widx_r == last_index_r);
    finish   = act_end || act_last;
  end

  assign o_buf_rd    = act_read;
  assign o_buf_addr  = {cell_r, widx_r[CELL_IDX_W-1:0]};
  assign o_link_rd   = act_link;
  assign o_link_addr = cell_r;
  assign o_info_rd   = act_info;
  assign o_info_addr = desc_r.handle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_state_r    <= RD_IDLE;
      desc_r        <= '0;
      widx_r        <= '0;
      cell_r        <= '0;
      link_ok_r     <= 1'b0;
      info_ok_r     <= 1'b0;
      nwords_r      <= '0;
      last_index_r  <= '0;
      last_bytes_r  <= '0;
      bad_r         <= 1'b0;
      stall_r       <= '0;
      seen_words_r  <= '0;
      link_wait_r   <= 1'b0;
      info_wait_r   <= 1'b0;
      issue_r       <= 1'b0;
      issue_ram_r   <= 1'b0;
      push_r        <= 1'b0;
      push_ram_r    <= 1'b0;
      push_sof_r    <= 1'b0;
      push_eof_r    <= 1'b0;
      push_nbytes_r <= '0;
      push_bad_r    <= 1'b0;
    end else begin
      link_wait_r <= act_link;
      info_wait_r <= act_info;
      issue_r     <= act_read || act_end;
      issue_ram_r <= act_read;
      push_r      <= issue_r;
      push_ram_r  <= issue_ram_r;

      // start of a copy
      if (deq_wait_r && !deq_drop_r) begin
        rd_state_r <= RD_RUN;
        desc_r     <= desc_rdata;
        widx_r     <= '0;
        cell_r     <= desc_rdata.handle;
        link_ok_r  <= 1'b1;
        info_ok_r  <= 1'b0;
        bad_r      <= 1'b0;
      end

      if (link_wait_r) begin
        cell_r    <= i_link_data;
        link_ok_r <= 1'b1;
      end
      if (info_wait_r) begin
        nwords_r     <= info_words;
        last_index_r <= info_words - 1'b1;
        last_bytes_r <= info_last_bytes;
        bad_r        <= i_info_bad;
        info_ok_r    <= 1'b1;
      end

      if (act_read) begin
        widx_r <= widx_r + 1'b1;
        if (widx_r[CELL_IDX_W-1:0] == {CELL_IDX_W{1'b1}}) begin
          link_ok_r <= 1'b0;
        end
        push_sof_r    <= (widx_r == '0);
        push_eof_r    <= act_last;
        push_nbytes_r <= act_last ? last_bytes_r : NBYTES_W'(WORD_BYTES);
        push_bad_r    <= act_last && bad_r;
      end else if (act_end) begin
        push_sof_r    <= (widx_r == '0);
        push_eof_r    <= 1'b1;
        push_nbytes_r <= '0;
        push_bad_r    <= end_bad;
      end

      if (finish) begin
        rd_state_r <= RD_IDLE;
      end

      // writer stall timer
      seen_words_r <= live_words;
      if (!waiting || (live_words != seen_words_r)) begin
        stall_r <= '0;
      end else if (stall_r != {STALL_W{1'b1}}) begin
        stall_r <= stall_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ACCOUNTING
  // ---------------------------------------------------------------------------
  // A flush drop releases its reference at the port's next slot, from registers.
  // Taken at the dequeue, the late queue select ran on into the reference counts.
  // No read can end in that slot, since the drop left the reader idle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_pend_r <= 1'b0;
    end else if (i_slot_hot[MY_SLOT]) begin
      drop_pend_r <= deq_fire && i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    if (deq_fire) begin
      drop_handle_r <= sel_head;
    end
  end

  always_comb begin
    o_ref_dec         = finish || (drop_pend_r && i_slot_hot[MY_SLOT]);
    o_ref_dec_handle  = finish ? desc_r.handle : drop_handle_r;
    o_deq             = deq_fire;
    o_deq_queue       = sel;
    o_flush_drop      = deq_fire && i_flush;
    o_cells_ret       = 1'b0;
    o_cells_ret_count = '0;
    o_cells_ret_ptp   = 1'b0;
    o_cells_ret_sup   = 1'b0;
    o_cells_ret_ctx   = 1'b0;
    if (finish && !desc_r.cut) begin
      o_cells_ret       = 1'b1;
      o_cells_ret_count = cells_of_len(desc_r.len);
      o_cells_ret_ptp   = is_ptp(desc_r.cls);
      o_cells_ret_sup   = is_sup_copy(desc_r.cls, desc_r.in_port, port_e'(PORT));
      o_cells_ret_ctx   = is_ctx_copy(desc_r.cls, desc_r.ctx_valid, desc_r.cut);
    end else if (deq_wait_r && deq_drop_r && !desc_rdata.cut) begin
      o_cells_ret       = 1'b1;
      o_cells_ret_count = cells_of_len(desc_rdata.len);
      o_cells_ret_ptp   = is_ptp(desc_rdata.cls);
      o_cells_ret_sup   = is_sup_copy(desc_rdata.cls, desc_rdata.in_port, port_e'(PORT));
      o_cells_ret_ctx   = is_ctx_copy(desc_rdata.cls, desc_rdata.ctx_valid, desc_rdata.cut);
    end
    o_flush_ctx_valid = deq_wait_r && deq_drop_r && desc_rdata.ctx_valid;
    o_flush_ctx       = desc_rdata.ctx;
    o_sup_done = (finish && is_own_sup(desc_r.cls, desc_r.in_port)) ||
        (deq_wait_r && deq_drop_r && is_own_sup(desc_rdata.cls, desc_rdata.in_port));
    o_busy = (rd_state_r != RD_IDLE) || issue_r || push_r || (out_count != '0) || deq_wait_r ||
        drop_pend_r;
    // Copies dropped at their dequeue send no word, so they keep no flush going.
    o_copy_busy = (rd_state_r != RD_IDLE) || issue_r || push_r || (out_count != '0) ||
        (deq_wait_r && !deq_drop_r);
  end

  // ---------------------------------------------------------------------------
  // OUTPUT FIFO
  // ---------------------------------------------------------------------------
  always_comb begin
    out_push_word.data   = push_ram_r ? i_buf_data : '0;
    out_push_word.sof    = push_sof_r;
    out_push_word.eof    = push_eof_r;
    out_push_word.nbytes = push_nbytes_r;
    out_push_word.bad    = push_bad_r;
    out_push             = push_r;
    out_pop              = o_rd_valid && i_rd_ready;
  end

  bnt_fifo #(
      .WIDTH($bits(tx_word_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (out_push),
      .i_data (out_push_word),
      .o_full (out_full),
      .i_pop  (out_pop),
      .o_data (o_rd_word),
      .o_empty(out_empty),
      .o_count(out_count)
  );

  assign o_rd_valid = !out_empty;
  assign o_rd_desc  = desc_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_no_read_past_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) act_read && live |-> widx_r < live_words)
  else $error("port %0d read past the live writer", PORT);

  a_saf_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) act_read && !desc_r.cut |-> !live)
  else $error("port %0d read a store-and-forward copy before its end", PORT);

  // the word fields are set at the read and pushed two cycles later
  a_push_fields_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_r |-> !act_read && !act_end)
  else $error("port %0d read issued before the previous word was pushed", PORT);

  a_out_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> !out_full || out_pop)
  else $error("port %0d output FIFO overflow", PORT);

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_valid && !i_rd_ready |=> o_rd_valid && $stable(
      o_rd_word
  ))
  else $error("port %0d output word changed before it fired", PORT);

  a_desc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_valid && !(out_pop && o_rd_word.eof) |=> $stable(
      o_rd_desc
  ))
  else $error("port %0d descriptor changed inside a copy", PORT);

  a_append_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_app_valid |-> !o_app_block)
  else $error("port %0d append in a blocked slot", PORT);

  a_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_app_valid |-> (i_app_queue < QUEUE_W'(NUM_QUEUES)) && (app_cnt < QCNT_W'(NUM_CELLS)))
  else $error("port %0d queue overflow", PORT);

  a_dequeue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) deq_fire |-> sel_cnt != '0)
  else $error("port %0d dequeue from an empty queue", PORT);

  // every frame has at most one copy queued per port
  logic [NUM_CELLS-1:0] queued_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_r <= '0;
    end else begin
      if (deq_fire) begin
        queued_r[sel_head] <= 1'b0;
      end
      if (i_app_valid) begin
        queued_r[i_app_desc.handle] <= 1'b1;
      end
    end
  end

  a_one_copy_per_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_app_valid |-> !queued_r[i_app_desc.handle])
  else $error("port %0d second copy of handle %0d", PORT, i_app_desc.handle);

  // a copy ends by its read or by a flush drop, never both in one cycle
  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(finish && deq_wait_r && deq_drop_r))
  else $error("port %0d read end and flush drop in one cycle", PORT);

  a_drop_release_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    drop_pend_r && i_slot_hot[MY_SLOT] |-> !finish)
  else $error("port %0d read end and flush release in one slot", PORT);

  a_finish_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ref_dec |-> i_slot_hot[MY_SLOT])
  else $error("port %0d reference dropped outside its slot", PORT);

  // PTP copies go ahead of priorities 0 to 6, and take turns with priority 7 only
  a_ptp_ahead_of_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    deq_fire && (sel < QUEUE_W'(TOP_QUEUE)) |-> !ptp_any)
  else $error("port %0d copy of priority 0 to 6 sent while a PTP copy waits", PORT);

  a_ptp_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    deq_fire && !is_ptp_queue(sel) && ptp_any |-> last_ptp_r && (sel >= QUEUE_W'(TOP_QUEUE)))
  else $error("port %0d priority 7 copy sent out of turn while a PTP copy waits", PORT);

  // A waiting supervision copy goes next, unless a PTP copy takes its turn
  a_sup_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    deq_fire && nonempty[SUP_QUEUE]
    |-> (sel == QUEUE_W'(SUP_QUEUE)) || (is_ptp_queue(sel) && !last_ptp_r))
  else $error("port %0d supervision copy passed over", PORT);

  a_sup_ring_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_app_valid |-> (PORT < NUM_RING) || (i_app_queue != QUEUE_W'(SUP_QUEUE)))
  else $error("port %0d has no supervision queue", PORT);

  a_local_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    deq_fire && (sel == QUEUE_W'(PTP_QUEUE + 1)) && nonempty[PTP_QUEUE]
    |-> transit_run_r < RUN_W'(TRANSIT_RUN))
  else $error("port %0d local PTP copy passed over more than %0d times", PORT, TRANSIT_RUN);
`endif

endmodule
