// Buffer writers, free cell list, cell links, frame records and reference counts.
module bnt_cell_alloc
  import bnt_pkg::*;
  import bnt_bqm_pkg::*;
#(
    parameter int CELLS = NUM_CELLS  // smaller only for proofs, a multiple of 32 or below it
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  slot_mask_t                                   i_slot_hot,
    // writers
    input  rx_word_t   [NUM_INGRESS-1:0]                 i_wr_word,
    input  logic       [NUM_INGRESS-1:0]                 i_wr_valid,
    output logic       [NUM_INGRESS-1:0]                 o_wr_ready,
    output logic       [NUM_INGRESS-1:0]                 o_wr_start,
    output logic       [NUM_INGRESS-1:0]                 o_wr_admit,
    output handle_t    [NUM_INGRESS-1:0]                 o_wr_handle,
    output logic       [NUM_INGRESS-1:0]                 o_adm_drop,
    // buffer writes
    output logic       [NUM_INGRESS-1:0]                 o_buf_we,
    output logic       [NUM_INGRESS-1:0][BUF_ADDR_W-1:0] o_buf_addr,
    output logic       [NUM_INGRESS-1:0][    WORD_W-1:0] o_buf_data,
    // live writer position
    output logic       [NUM_INGRESS-1:0]                 o_live_open,
    output handle_t    [NUM_INGRESS-1:0]                 o_live_head,
    output logic       [NUM_INGRESS-1:0][  WCOUNT_W-1:0] o_live_words,
    // reader lookups, data in the cycle after the request
    input  logic       [ NUM_EGRESS-1:0]                 i_link_rd,
    input  handle_t    [ NUM_EGRESS-1:0]                 i_link_addr,
    output handle_t                                      o_link_data,
    input  logic       [ NUM_EGRESS-1:0]                 i_info_rd,
    input  handle_t    [ NUM_EGRESS-1:0]                 i_info_addr,
    output logic       [      LEN_W-1:0]                 o_info_len,
    output logic                                         o_info_bad,
    // reference counts
    input  logic                                         i_ref_inc,
    input  handle_t                                      i_ref_inc_handle,
    input  logic                                         i_release_valid,
    input  handle_t                                      i_release_handle,
    input  logic       [ NUM_EGRESS-1:0]                 i_ref_dec,
    input  handle_t    [ NUM_EGRESS-1:0]                 i_ref_dec_handle,
    // frame whose last reference went, as the free process takes it
    output logic                                         o_frame_free,
    output handle_t                                      o_frame_free_handle,
    // frame whose cells go back on the free list
    output logic                                         o_splice,
    output handle_t                                      o_splice_handle,
    output logic       [      LEN_W-1:0]                 o_splice_len
);

  localparam int GROUP = (CELLS < 32) ? CELLS : 32;
  localparam int GROUPS = CELLS / GROUP;
  localparam int GROUP_IDX_W = $clog2(GROUP);
  localparam int ADDR_W = $clog2(CELLS);

  // ---------------------------------------------------------------------------
  // DECLARATIONS
  // ---------------------------------------------------------------------------
  // writers
  logic [NUM_INGRESS-1:0] open_r;
  logic [NUM_INGRESS-1:0] drop_r;
  logic [NUM_INGRESS-1:0] ovf_r;  // words past the last cell were discarded
  handle_t [NUM_INGRESS-1:0] head_r;
  handle_t [NUM_INGRESS-1:0] cell_r;
  logic [NUM_INGRESS-1:0][WCOUNT_W-1:0] words_r;
  logic [NUM_INGRESS-1:0][NCELL_W-1:0] used_r;
  logic [NUM_INGRESS-1:0] spare_valid_r;
  handle_t [NUM_INGRESS-1:0] spare_r;

  logic [NUM_INGRESS-1:0][NCELL_W-1:0] need;
  logic [NUM_INGRESS-1:0] fire;
  logic [NUM_INGRESS-1:0] stub;  // bad frame of one word, never stored
  logic [NUM_INGRESS-1:0] admit_room;
  logic [NUM_INGRESS-1:0] boundary;
  logic [NUM_INGRESS-1:0] full;
  handle_t [NUM_INGRESS-1:0] cell_now;
  logic [NUM_INGRESS-1:0][NCELL_W-1:0] used_now;
  logic [NUM_INGRESS-1:0] link_we;
  logic [NUM_INGRESS-1:0] info_we;
  frame_info_t [NUM_INGRESS-1:0] info_wdata;
  logic [NUM_INGRESS-1:0] take;  // a cell joins the frame
  logic [FREE_W-1:0] take_count;

  // admission slack
  slack_t slack_r;
  slack_t slack_nxt;
  slack_t slack_admit;
  slack_t slack_pop;
  slack_t slack_splice;
  slack_t [NUM_INGRESS-1:0] slack_close;
  logic slack_event;
  logic [NUM_INGRESS-1:0] admit_open;  // admitted frame stays open
  logic [NUM_INGRESS-1:0] frame_close;  // open frame ends
  logic pop_idle;

  // free list
  logic [FREE_W-1:0] free_count_r;
  logic [FREE_W-1:0] list_count_r;
  logic [FREE_W-1:0] fresh_r;  // cells never used since reset start here
  handle_t free_head_r;
  handle_t free_tail_r;
  logic [FREE_W-1:0] alloc_count_r;
  logic pop_list_r;
  logic turn_splice_r;
  logic [NUM_INGRESS-1:0] want_open;
  logic [NUM_INGRESS-1:0] want_idle;
  logic pop_req;
  logic [NUM_INGRESS-1:0] pop_grant;
  logic do_pop;
  logic do_splice;
  handle_t pop_cell;
  logic [NUM_INGRESS-1:0] spare_valid_set;
  logic [FREE_W-1:0] spare_total;

  // free process
  free_state_e free_state_r;
  handle_t free_handle_r;
  handle_t splice_tail_r;
  logic [NCELL_W-1:0] splice_cells_r;
  logic [LEN_W-1:0] splice_len_r;
  logic [GROUPS-1:0] group_any_r;
  logic [GROUPS-1:0][GROUP_IDX_W-1:0] group_idx_r;
  logic pick_valid_r;
  handle_t pick_handle_r;
  logic pick;

  // reference counts
  logic [CELLS-1:0] alloc_r;
  logic [CELLS-1:0][REF_W-1:0] refcnt_r;
  logic [CELLS-1:0][REF_W-1:0] refcnt_nxt;
  logic [CELLS-1:0] pending;
  logic ref_set;
  handle_t ref_set_handle;

  // RAM ports
  logic link_en;
  logic link_we_mux;
  handle_t link_addr;
  handle_t link_wdata;
  logic info_en;
  logic info_we_mux;
  handle_t info_addr;
  frame_info_t info_wdata_mux;
  frame_info_t info_rdata;

  // ---------------------------------------------------------------------------
  // ADMISSION
  // ---------------------------------------------------------------------------
  // A reservation covers the cells a writer may still pop, its spare excluded.
  always_comb begin
    for (int w = 0; w < NUM_INGRESS; w++) begin
      need[w] = open_r[w] ? NCELL_W'(FRAME_RSV_CELLS) - used_r[w] - NCELL_W'(spare_valid_r[w]) : '0;
    end
  end

  // The slack is kept as a register of its own and updated from this cycle's events,
  // and the admission flags are compared a cycle ahead. The writer ready then depends
  // on flags alone and not on an adder tree over the open frames.
  //
  // A cycle has at most one event: a writer opens or closes a frame in its own slot,
  // or the free list pops or splices in the link slot. Each outcome is computed from
  // registers, flags included, and the late event only selects one of them.
  always_comb begin
    slack_admit  = slack_of(slack_r.count - FREE_W'(FRAME_RSV_CELLS - 1));
    slack_pop    = slack_of(slack_r.count - 1'b1);
    slack_splice = slack_of(slack_r.count + FREE_W'(splice_cells_r));
    for (int w = 0; w < NUM_INGRESS; w++) begin
      slack_close[w] = slack_of(slack_r.count + FREE_W'(need[w]));
    end

    slack_event = (|admit_open) || (|frame_close) || pop_idle || do_splice;
    slack_nxt   = slack_event ? '0 : slack_r;
    slack_nxt |= (|admit_open) ? slack_admit : '0;
    slack_nxt |= pop_idle ? slack_pop : '0;
    slack_nxt |= do_splice ? slack_splice : '0;
    for (int w = 0; w < NUM_INGRESS; w++) begin
      slack_nxt |= frame_close[w] ? slack_close[w] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slack_r <= slack_of(FREE_W'(CELLS));
    end else begin
      slack_r <= slack_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // WRITERS
  // ---------------------------------------------------------------------------
  always_comb begin
    ref_set        = 1'b0;
    ref_set_handle = '0;
    for (int w = 0; w < NUM_INGRESS; w++) begin
      admit_room[w] = spare_valid_r[w] ? slack_r.spare : slack_r.frame;
      boundary[w] = open_r[w] && (words_r[w][CELL_IDX_W-1:0] == '0) && (words_r[w] != '0)
          && (words_r[w] != WCOUNT_W'(FRAME_WORDS));
      full[w] = open_r[w] && (words_r[w] == WCOUNT_W'(FRAME_WORDS));

      // A bad frame that ends in its first word is never forwarded, so it takes no cell.
      // Runts at the shortest ring gap would otherwise need a pop and a splice each, more
      // than the link slot can give to both ring ports.
      stub[w] = i_wr_word[w].sof && i_wr_word[w].eof && (|i_wr_word[w].status);

      // ready only in its own slot, held while a needed cell is still being popped
      if (i_wr_word[w].sof) begin
        o_wr_ready[w] = i_slot_hot[w] && !(admit_room[w] && !spare_valid_r[w] && !stub[w]);
      end else begin
        o_wr_ready[w] = i_slot_hot[w] && !(boundary[w] && !spare_valid_r[w]);
      end
      fire[w] = i_wr_valid[w] && o_wr_ready[w];

      o_wr_start[w] = fire[w] && i_wr_word[w].sof;
      o_wr_admit[w] = o_wr_start[w] && admit_room[w] && !stub[w];
      o_wr_handle[w] = spare_r[w];
      o_adm_drop[w] = o_wr_start[w] && !admit_room[w] && !stub[w];
      admit_open[w] = o_wr_admit[w] && !i_wr_word[w].eof;
      frame_close[w] = fire[w] && !i_wr_word[w].sof && open_r[w] && i_wr_word[w].eof;

      if (i_wr_word[w].sof) begin
        cell_now[w] = spare_r[w];
        used_now[w] = NCELL_W'(1);
      end else if (boundary[w]) begin
        cell_now[w] = spare_r[w];
        used_now[w] = used_r[w] + 1'b1;
      end else begin
        cell_now[w] = cell_r[w];
        used_now[w] = used_r[w];
      end

      take[w] = fire[w] && (o_wr_admit[w] || (!i_wr_word[w].sof && boundary[w]));
      o_buf_we[w] = fire[w] && (o_wr_admit[w] || (!i_wr_word[w].sof && open_r[w] && !full[w]));
      o_buf_addr[w] = {cell_now[w], i_wr_word[w].sof ? CELL_IDX_W'(0) : words_r[w][CELL_IDX_W-1:0]};
      o_buf_data[w] = i_wr_word[w].data;
      link_we[w] = fire[w] && !i_wr_word[w].sof && boundary[w];

      info_we[w] = fire[w] && i_wr_word[w].eof && (o_wr_admit[w] || (!i_wr_word[w].sof && open_r[w]));
      info_wdata[w].tail = cell_now[w];
      info_wdata[w].ncells = used_now[w];
      info_wdata[w].bad = (|i_wr_word[w].status) || ovf_r[w] || full[w];
      if (i_wr_word[w].sof) begin
        info_wdata[w].len = LEN_W'(i_wr_word[w].nbytes);
      end else if (full[w]) begin
        info_wdata[w].len = LEN_W'(FRAME_WORDS * WORD_BYTES);
      end else begin
        info_wdata[w].len = (LEN_W'(words_r[w]) << $clog2(WORD_BYTES)) +
            LEN_W'(i_wr_word[w].nbytes);
      end

      if (o_wr_admit[w]) begin
        ref_set        = 1'b1;
        ref_set_handle = spare_r[w];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r        <= '0;
      drop_r        <= '0;
      ovf_r         <= '0;
      head_r        <= '0;
      cell_r        <= '0;
      words_r       <= '0;
      used_r        <= '0;
      spare_valid_r <= '0;
      spare_r       <= '0;
    end else begin
      for (int w = 0; w < NUM_INGRESS; w++) begin
        if (fire[w]) begin
          if (i_wr_word[w].sof) begin
            if (o_wr_admit[w]) begin
              open_r[w]  <= !i_wr_word[w].eof;
              ovf_r[w]   <= 1'b0;
              head_r[w]  <= spare_r[w];
              cell_r[w]  <= spare_r[w];
              words_r[w] <= WCOUNT_W'(1);
              used_r[w]  <= NCELL_W'(1);
            end else begin
              drop_r[w] <= !i_wr_word[w].eof;
            end
          end else if (open_r[w]) begin
            if (full[w]) begin
              ovf_r[w] <= 1'b1;
            end else begin
              words_r[w] <= words_r[w] + 1'b1;
              cell_r[w]  <= cell_now[w];
              used_r[w]  <= used_now[w];
            end
            if (i_wr_word[w].eof) begin
              open_r[w] <= 1'b0;
            end
          end else if (drop_r[w] && i_wr_word[w].eof) begin
            drop_r[w] <= 1'b0;
          end
        end

        if (spare_valid_set[w]) begin
          spare_valid_r[w] <= 1'b1;
          spare_r[w]       <= pop_cell;
        end else if (take[w]) begin
          spare_valid_r[w] <= 1'b0;
        end
      end
    end
  end

  assign o_live_open  = open_r;
  assign o_live_head  = head_r;
  assign o_live_words = words_r;

  // ---------------------------------------------------------------------------
  // FREE LIST
  // ---------------------------------------------------------------------------
  // Writers inside a frame are served first. An idle writer may only take a spare
  // from cells that no open frame has reserved.
  always_comb begin
    spare_total = '0;
    for (int w = 0; w < NUM_INGRESS; w++) begin
      want_open[w] = open_r[w] && !spare_valid_r[w] && (need[w] != '0);
      want_idle[w] = !open_r[w] && !spare_valid_r[w];
      spare_total += FREE_W'(spare_valid_r[w]);
    end

    pop_grant = '0;
    if (|want_open) begin
      pop_grant = want_open & ~(want_open - 1'b1);
    end else if (slack_r.any) begin
      pop_grant = want_idle & ~(want_idle - 1'b1);
    end
    pop_req = (|pop_grant) && (free_count_r != '0);

    do_splice = i_slot_hot[SLOT_LINK] && (free_state_r == FREE_SPLICE)
        && (!pop_req || turn_splice_r);
    do_pop = i_slot_hot[SLOT_LINK] && pop_req && !do_splice;
    pop_idle = do_pop && !(|want_open);

    take_count = '0;
    for (int w = 0; w < NUM_INGRESS; w++) begin
      take_count += FREE_W'(take[w]);
    end

    pop_cell = (list_count_r != '0) ? free_head_r : fresh_r[CELL_W-1:0];
    spare_valid_set = do_pop ? pop_grant : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_count_r  <= FREE_W'(CELLS);
      list_count_r  <= '0;
      fresh_r       <= '0;
      free_head_r   <= '0;
      free_tail_r   <= '0;
      alloc_count_r <= '0;
      pop_list_r    <= 1'b0;
      turn_splice_r <= 1'b0;
    end else begin
      pop_list_r <= do_pop && (list_count_r != '0);
      if (pop_list_r) begin
        free_head_r <= o_link_data;
      end

      if (do_pop) begin
        turn_splice_r <= 1'b1;
        free_count_r  <= free_count_r - 1'b1;
        if (list_count_r != '0) begin
          list_count_r <= list_count_r - 1'b1;
        end else begin
          fresh_r <= fresh_r + 1'b1;
        end
      end else if (do_splice) begin
        turn_splice_r <= 1'b0;
        free_count_r  <= free_count_r + FREE_W'(splice_cells_r);
        list_count_r  <= list_count_r + FREE_W'(splice_cells_r);
        free_tail_r   <= splice_tail_r;
        if (list_count_r == '0) begin
          free_head_r <= free_handle_r;
        end
      end

      alloc_count_r <= alloc_count_r + take_count - (do_splice ? FREE_W'(splice_cells_r) : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // FREE PROCESS
  // ---------------------------------------------------------------------------
  // Frames at reference count zero are found by a two-stage priority pick and
  // spliced whole onto the tail of the free list.
  always_comb begin
    for (int c = 0; c < CELLS; c++) begin
      pending[c] = alloc_r[c] && (refcnt_r[c] == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_any_r   <= '0;
      group_idx_r   <= '0;
      pick_valid_r  <= 1'b0;
      pick_handle_r <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        group_any_r[g] <= |pending[g*GROUP+:GROUP];
        group_idx_r[g] <= '0;
        for (int b = GROUP - 1; b >= 0; b--) begin
          if (pending[g*GROUP+b]) begin
            group_idx_r[g] <= GROUP_IDX_W'(b);
          end
        end
      end
      pick_valid_r  <= |group_any_r;
      pick_handle_r <= '0;
      for (int g = GROUPS - 1; g >= 0; g--) begin
        if (group_any_r[g]) begin
          pick_handle_r <= handle_t'(g * GROUP) | handle_t'(group_idx_r[g]);
        end
      end
    end
  end

  assign pick = (free_state_r == FREE_IDLE) && i_slot_hot[SLOT_RD_C] && pick_valid_r;
  assign o_frame_free = pick;
  assign o_frame_free_handle = pick_handle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_state_r   <= FREE_IDLE;
      free_handle_r  <= '0;
      splice_tail_r  <= '0;
      splice_cells_r <= '0;
      splice_len_r   <= '0;
    end else begin
      case (free_state_r)
        FREE_IDLE: begin
          if (pick) begin
            free_handle_r <= pick_handle_r;
            free_state_r  <= FREE_INFO;
          end
        end
        FREE_INFO: begin
          if (i_slot_hot[SLOT_LINK]) begin
            free_state_r <= FREE_CAPTURE;
          end
        end
        FREE_CAPTURE: begin
          splice_tail_r  <= info_rdata.tail;
          splice_cells_r <= info_rdata.ncells;
          splice_len_r   <= info_rdata.len;
          free_state_r   <= FREE_SPLICE;
        end
        FREE_SPLICE: begin
          if (do_splice) begin
            free_state_r <= FREE_IDLE;
          end
        end
        default: free_state_r <= FREE_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // REFERENCE COUNTS
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int c = 0; c < CELLS; c++) begin
      logic [REF_W:0] sum;
      logic [REF_W:0] sub;
      sum = {1'b0, refcnt_r[c]};
      sub = '0;
      if (i_ref_inc && (i_ref_inc_handle == handle_t'(c))) begin
        sum = sum + 1'b1;
      end
      if (i_release_valid && (i_release_handle == handle_t'(c))) begin
        sub = sub + 1'b1;
      end
      for (int p = 0; p < NUM_EGRESS; p++) begin
        if (i_ref_dec[p] && (i_ref_dec_handle[p] == handle_t'(c))) begin
          sub = sub + 1'b1;
        end
      end
      if (ref_set && (ref_set_handle == handle_t'(c))) begin
        refcnt_nxt[c] = REF_W'(1);
      end else begin
        refcnt_nxt[c] = REF_W'(sum - sub);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refcnt_r <= '0;
      alloc_r  <= '0;
    end else begin
      refcnt_r <= refcnt_nxt;
      if (ref_set) begin
        alloc_r[ref_set_handle] <= 1'b1;
      end
      if (pick) begin
        alloc_r[pick_handle_r] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LINK AND RECORD RAMS
  // ---------------------------------------------------------------------------
  // Both RAMs follow the buffer slots: writers write in their own slot, readers
  // look up in theirs, and the free list owns the last slot. The strobes are one-hot,
  // so the clients are merged with AND-OR.
  always_comb begin
    link_en        = 1'b0;
    link_we_mux    = 1'b0;
    link_addr      = '0;
    link_wdata     = '0;
    info_en        = 1'b0;
    info_we_mux    = 1'b0;
    info_addr      = '0;
    info_wdata_mux = '0;

    // writers
    for (int w = 0; w < NUM_INGRESS; w++) begin
      link_en |= i_slot_hot[w] && link_we[w];
      link_we_mux |= i_slot_hot[w];
      link_addr |= i_slot_hot[w] ? cell_r[w] : '0;
      link_wdata |= i_slot_hot[w] ? spare_r[w] : '0;
      info_en |= i_slot_hot[w] && info_we[w];
      info_we_mux |= i_slot_hot[w];
      info_addr |= i_slot_hot[w] ? (i_wr_word[w].sof ? spare_r[w] : head_r[w]) : '0;
      info_wdata_mux |= i_slot_hot[w] ? info_wdata[w] : '0;
    end

    // readers
    for (int p = 0; p < NUM_EGRESS; p++) begin
      link_en |= i_slot_hot[READ_SLOT_BASE+p] && i_link_rd[p];
      link_addr |= i_slot_hot[READ_SLOT_BASE+p] ? i_link_addr[p] : '0;
      info_en |= i_slot_hot[READ_SLOT_BASE+p] && i_info_rd[p];
      info_addr |= i_slot_hot[READ_SLOT_BASE+p] ? i_info_addr[p] : '0;
    end

    // free list
    if (i_slot_hot[SLOT_LINK]) begin
      link_en     = (do_pop || do_splice) && (list_count_r != '0);
      link_we_mux = do_splice;
      link_addr   = do_splice ? free_tail_r : free_head_r;
      link_wdata  = free_handle_r;
      info_en     = (free_state_r == FREE_INFO);
      info_addr   = free_handle_r;
    end
  end

  bnt_ram_sp #(
      .DEPTH(CELLS),
      .WIDTH(CELL_W)
  ) u_link_ram (
      .i_clk  (i_clk),
      .i_en   (link_en),
      .i_we   (link_we_mux),
      .i_addr (link_addr[ADDR_W-1:0]),
      .i_wdata(link_wdata),
      .o_rdata(o_link_data)
  );

  bnt_ram_sp #(
      .DEPTH(CELLS),
      .WIDTH($bits(frame_info_t))
  ) u_info_ram (
      .i_clk  (i_clk),
      .i_en   (info_en),
      .i_we   (info_we_mux),
      .i_addr (info_addr[ADDR_W-1:0]),
      .i_wdata(info_wdata_mux),
      .o_rdata(info_rdata)
  );

  assign o_info_len = info_rdata.len;
  assign o_info_bad = info_rdata.bad;

  assign o_splice        = do_splice;
  assign o_splice_handle = free_handle_r;
  assign o_splice_len    = splice_len_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_cell_accounting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (FREE_W + 1)'(free_count_r) + (FREE_W + 1)'(spare_total) + (FREE_W + 1)'(alloc_count_r)
      == (FREE_W + 1)'(CELLS))
  else
    $error("cell leak: free %0d spare %0d allocated %0d", free_count_r, spare_total, alloc_count_r);

  a_free_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (FREE_W + 1)'(list_count_r) + (FREE_W + 1)'(CELLS) - (FREE_W + 1)'(fresh_r)
      == (FREE_W + 1)'(free_count_r))
  else $error("free list count mismatch");

  logic [NCELL_W+1:0] need_sum;

  always_comb begin
    need_sum = '0;
    for (int w = 0; w < NUM_INGRESS; w++) begin
      need_sum += (NCELL_W + 2)'(need[w]);
    end
  end

  a_reservation_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (FREE_W + 1)'(free_count_r) >= (FREE_W + 1)'(need_sum))
  else $error("free cells below the open reservations");

  a_slack_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (FREE_W + 1)'(slack_r.count) + (FREE_W + 1)'(need_sum) == (FREE_W + 1)'(free_count_r))
  else
    $error("admission slack %0d off: free %0d reserved %0d", slack_r.count, free_count_r, need_sum);

  // cells of the frames that have ended and are not yet free
  logic [FREE_W:0] closed_cells;

  always_comb begin
    closed_cells = (FREE_W + 1)'(alloc_count_r);
    for (int w = 0; w < NUM_INGRESS; w++) begin
      closed_cells -= (FREE_W + 1)'(open_r[w] ? used_r[w] : '0);
    end
  end

  a_slack_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slack_r == slack_of(slack_r.count))
  else $error("admission flags do not match the slack");

  a_one_slack_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {admit_open, frame_close, pop_idle, do_splice}
  ))
  else $error("two admission slack events in one cycle");

  a_one_writer_fires :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      fire
  ) && !(|fire && (do_pop || do_splice)))
  else $error("two writers, or a writer and the free list, in one cycle");

  logic ref_underflow;
  logic ref_overflow;

  always_comb begin
    ref_underflow = 1'b0;
    ref_overflow  = 1'b0;
    for (int c = 0; c < CELLS; c++) begin
      int unsigned adds;
      int unsigned subs;
      adds = int'(refcnt_r[c]) + int'(i_ref_inc && (i_ref_inc_handle == handle_t'(c)));
      subs = int'(i_release_valid && (i_release_handle == handle_t'(c)));
      for (int p = 0; p < NUM_EGRESS; p++) begin
        subs += int'(i_ref_dec[p] && (i_ref_dec_handle[p] == handle_t'(c)));
      end
      ref_underflow |= subs > adds;
      ref_overflow |= (subs <= adds) && (adds - subs > NUM_EGRESS + 1);
    end
  end

  a_ref_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ref_underflow)
  else $error("reference count underflow");

  a_ref_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ref_overflow)
  else $error("reference count overflow");

  a_inc_live_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ref_inc |-> alloc_r[i_ref_inc_handle] && (refcnt_r[i_ref_inc_handle] != '0))
  else $error("reference added to a frame that is not held");

  a_release_live_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release_valid |-> alloc_r[i_release_handle])
  else $error("release of a handle that is not allocated");

  a_set_free_cell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ref_set |-> !alloc_r[ref_set_handle] && (refcnt_r[ref_set_handle] == '0))
  else $error("admitted head cell is still allocated");

  a_one_slot_dec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_ref_dec))
  else $error("two slot decrements in one cycle");

  for (genvar w = 0; w < NUM_INGRESS; w++) begin : g_writer_check
    a_sof_outside_frame :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fire[w] && i_wr_word[w].sof |-> !open_r[w] && !drop_r[w])
    else $error("sof word inside an open frame on writer %0d", w);

    a_word_inside_frame :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fire[w] && !i_wr_word[w].sof |-> open_r[w] || drop_r[w])
    else $error("word outside a frame on writer %0d", w);

    a_max_cells :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r[w] <= NCELL_W'(FRAME_RSV_CELLS))
    else $error("writer %0d past the maximum frame", w);

    a_no_overflow_words :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fire[w] && open_r[w] && !i_wr_word[w].sof |-> !full[w])
    else $error("writer %0d frame longer than 16 cells", w);

    a_stub_not_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slot_hot[w] && i_wr_valid[w] && stub[w]
      |-> o_wr_ready[w] && !o_wr_admit[w] && !o_adm_drop[w])
    else $error("writer %0d held or stored a one-word bad frame", w);

    a_wr_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid[w] && !o_wr_ready[w] |=> i_wr_valid[w] && $stable(
        i_wr_word[w]
    ))
    else $error("writer %0d word changed before it fired", w);

    a_spare_arrives :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      want_open[w] |-> ##[0:127] (spare_valid_r[w] || !open_r[w]))
    else $error("open writer %0d starved of cells", w);
  end

  // ---------------------------------------------------------------------------
  // CELL OWNERSHIP
  // ---------------------------------------------------------------------------
  // A shadow of every cell: in use from its pop until its frame is spliced back, and
  // owned by the frame it joined. The totals are kept as running counts, so only a
  // splice walks the cells.
  logic    [CELLS-1:0]              in_use_r;
  logic    [CELLS-1:0]              owned_r;
  handle_t [CELLS-1:0]              owner_r;
  logic    [CELLS-1:0][NCELL_W-1:0] frame_cells_r;  // cells owned, by head cell
  logic    [ FREE_W:0]              in_use_total_r;
  logic    [ FREE_W:0]              owned_total_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_use_r       <= '0;
      owned_r        <= '0;
      owner_r        <= '0;
      frame_cells_r  <= '0;
      in_use_total_r <= '0;
      owned_total_r  <= '0;
    end else begin
      if (do_pop) begin
        in_use_r[pop_cell] <= 1'b1;
        in_use_total_r     <= in_use_total_r + 1'b1;
      end
      for (int w = 0; w < NUM_INGRESS; w++) begin
        if (take[w]) begin
          owned_r[cell_now[w]] <= 1'b1;
          owned_total_r        <= owned_total_r + 1'b1;
          if (i_wr_word[w].sof) begin
            owner_r[cell_now[w]]      <= spare_r[w];
            frame_cells_r[spare_r[w]] <= NCELL_W'(1);
          end else begin
            owner_r[cell_now[w]]     <= head_r[w];
            frame_cells_r[head_r[w]] <= frame_cells_r[head_r[w]] + 1'b1;
          end
        end
      end
      if (do_splice) begin
        for (int c = 0; c < CELLS; c++) begin
          if (owned_r[c] && (owner_r[c] == free_handle_r)) begin
            in_use_r[c] <= 1'b0;
            owned_r[c]  <= 1'b0;
          end
        end
        frame_cells_r[free_handle_r] <= '0;
        in_use_total_r <= in_use_total_r - (FREE_W + 1)'(splice_cells_r);
        owned_total_r <= owned_total_r - (FREE_W + 1)'(splice_cells_r);
      end
    end
  end

  for (genvar w = 0; w < NUM_INGRESS; w++) begin : g_take_check
    a_take_spare :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take[w] |-> in_use_r[cell_now[w]] && !owned_r[cell_now[w]])
    else $error("writer %0d took cell %0d, which is free or in a frame", w, cell_now[w]);

    a_take_held_frame :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take[w] && !i_wr_word[w].sof |-> alloc_r[head_r[w]])
    else $error("writer %0d added a cell to frame %0d, which is not held", w, head_r[w]);
  end

  // no cell is given to two frames
  a_pop_unused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) do_pop |-> !in_use_r[pop_cell])
  else $error("cell %0d popped while in use", pop_cell);

  // every frame is freed once, after its last reference, and gives back all its cells
  a_free_after_last_ref :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pick |-> alloc_r[pick_handle_r] && (refcnt_r[pick_handle_r] == '0))
  else $error("frame %0d freed while referenced or not held", pick_handle_r);

  a_splice_whole_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    do_splice |-> frame_cells_r[free_handle_r] == splice_cells_r)
  else
    $error(
        "frame %0d spliced %0d cells, owns %0d",
        free_handle_r,
        splice_cells_r,
        frame_cells_r[free_handle_r]
    );

  // Reference counts never wrap: a_ref_underflow and a_ref_overflow above.

  // no cell leaks: every cell in use is a spare or belongs to a frame not yet spliced
  a_no_leak :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (owned_total_r == (FREE_W + 1)'(alloc_count_r))
    && ((in_use_total_r - owned_total_r) == (FREE_W + 1)'(spare_total)))
  else $error("cell leak: %0d in use, %0d owned", in_use_total_r, owned_total_r);
`endif

endmodule
