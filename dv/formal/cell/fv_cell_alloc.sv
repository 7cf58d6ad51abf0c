// Formal harness: the cell allocator gives each cell to one frame at a time and frees every cell once.
module fv_cell_alloc
  import bnt_pkg::*;
  import bnt_bqm_pkg::*;
#(
    parameter int CELLS = 16
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input rx_word_t [NUM_INGRESS-1:0] i_wr_word,
    input logic     [NUM_INGRESS-1:0] i_wr_valid,
    input logic     [ NUM_EGRESS-1:0] i_link_rd,
    input handle_t  [ NUM_EGRESS-1:0] i_link_addr,
    input logic     [ NUM_EGRESS-1:0] i_info_rd,
    input handle_t  [ NUM_EGRESS-1:0] i_info_addr,
    input logic                        i_ref_inc,
    input handle_t                     i_ref_inc_handle,
    input logic                        i_release_valid,
    input handle_t                     i_release_handle,
    input logic     [ NUM_EGRESS-1:0] i_ref_dec,
    input handle_t  [ NUM_EGRESS-1:0] i_ref_dec_handle
);

  localparam int MAX_REFS = NUM_EGRESS + 1;
  localparam int GROUP = (CELLS < 32) ? CELLS : 32;
  localparam int GROUPS = CELLS / GROUP;

  logic       [SLOT_W-1:0] slot_r;
  slot_mask_t              slot_hot;

  logic       [NUM_INGRESS-1:0]                 wr_ready;
  logic       [NUM_INGRESS-1:0]                 wr_start;
  logic       [NUM_INGRESS-1:0]                 wr_admit;
  handle_t    [NUM_INGRESS-1:0]                 wr_handle;
  logic       [NUM_INGRESS-1:0]                 adm_drop;
  logic       [NUM_INGRESS-1:0]                 buf_we;
  logic       [NUM_INGRESS-1:0][BUF_ADDR_W-1:0] buf_addr;
  logic       [NUM_INGRESS-1:0][    WORD_W-1:0] buf_data;
  logic       [NUM_INGRESS-1:0]                 live_open;
  handle_t    [NUM_INGRESS-1:0]                 live_head;
  logic       [NUM_INGRESS-1:0][  WCOUNT_W-1:0] live_words;
  handle_t                                      link_data;
  logic       [      LEN_W-1:0]                 info_len;
  logic                                         info_bad;
  logic                                         frame_free;
  handle_t                                      frame_free_handle;

  bnt_cell_alloc #(
      .CELLS(CELLS)
  ) u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_slot_hot         (slot_hot),
      .i_wr_word          (i_wr_word),
      .i_wr_valid         (i_wr_valid),
      .o_wr_ready         (wr_ready),
      .o_wr_start         (wr_start),
      .o_wr_admit         (wr_admit),
      .o_wr_handle        (wr_handle),
      .o_adm_drop         (adm_drop),
      .o_buf_we           (buf_we),
      .o_buf_addr         (buf_addr),
      .o_buf_data         (buf_data),
      .o_live_open        (live_open),
      .o_live_head        (live_head),
      .o_live_words       (live_words),
      .i_link_rd          (i_link_rd),
      .i_link_addr        (i_link_addr),
      .o_link_data        (link_data),
      .i_info_rd          (i_info_rd),
      .i_info_addr        (i_info_addr),
      .o_info_len         (info_len),
      .o_info_bad         (info_bad),
      .i_ref_inc          (i_ref_inc),
      .i_ref_inc_handle   (i_ref_inc_handle),
      .i_release_valid    (i_release_valid),
      .i_release_handle   (i_release_handle),
      .i_ref_dec          (i_ref_dec),
      .i_ref_dec_handle   (i_ref_dec_handle),
      .o_frame_free       (frame_free),
      .o_frame_free_handle(frame_free_handle)
  );

  // ---------------------------------------------------------------------------
  // SLOTS
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
    end else begin
      slot_r <= slot_r + 1'b1;
    end
  end

  assign slot_hot = slot_mask_t'(1) << slot_r;

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  // Reset in the first cycle only. The writers keep to the unit's word order
  // and frame size. The writer's own reference is released once, after its frame
  // has ended, and every other decrement matches an earlier increment.
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  logic [CELLS-1:0] writer_ref_r;  // the writer's reference, from admission to release
  logic [CELLS-1:0] open_head;
  logic ref_overflow;
  logic dec_unmatched;

  always_comb begin
    open_head = '0;
    for (int w = 0; w < NUM_INGRESS; w++) begin
      if (u_dut.open_r[w] && int'(u_dut.head_r[w]) < CELLS) open_head[u_dut.head_r[w]] = 1'b1;
    end

    ref_overflow  = 1'b0;
    dec_unmatched = 1'b0;
    for (int c = 0; c < CELLS; c++) begin
      logic [3:0] copies;
      logic [3:0] decs;
      logic [3:0] adds;
      copies = 4'(u_dut.refcnt_r[c]) - 4'(writer_ref_r[c])
          + 4'(i_ref_inc && (i_ref_inc_handle == handle_t'(c)));
      decs = '0;
      for (int p = 0; p < NUM_EGRESS; p++) begin
        decs += 4'(i_ref_dec[p] && (i_ref_dec_handle[p] == handle_t'(c)));
      end
      adds = 4'(u_dut.refcnt_r[c]) + 4'(i_ref_inc && (i_ref_inc_handle == handle_t'(c)));
      dec_unmatched |= decs > copies;
      ref_overflow |= adds > 4'(MAX_REFS);
    end
  end

  always_comb begin
    assume (i_rst_n == !init_r);
    if (i_rst_n) begin
      for (int w = 0; w < NUM_INGRESS; w++) begin
        if (i_wr_valid[w] && i_wr_word[w].sof) assume (!u_dut.open_r[w] && !u_dut.drop_r[w]);
        if (i_wr_valid[w] && !i_wr_word[w].sof) assume (u_dut.open_r[w] || u_dut.drop_r[w]);
        if (i_wr_valid[w] && !i_wr_word[w].sof && u_dut.open_r[w]) assume (!u_dut.full[w]);
      end
      assume ((i_ref_dec & (i_ref_dec - 1'b1)) == '0);
      if (i_ref_inc) begin
        assume (int'(i_ref_inc_handle) < CELLS);
        assume (u_dut.alloc_r[i_ref_inc_handle] && u_dut.refcnt_r[i_ref_inc_handle] != '0);
      end
      if (i_release_valid) begin
        assume (int'(i_release_handle) < CELLS);
        assume (writer_ref_r[i_release_handle] && !open_head[i_release_handle]);
      end
      for (int p = 0; p < NUM_EGRESS; p++) begin
        if (i_ref_dec[p]) assume (int'(i_ref_dec_handle[p]) < CELLS);
        if (i_link_rd[p]) assume (int'(i_link_addr[p]) < CELLS);
        if (i_info_rd[p]) assume (int'(i_info_addr[p]) < CELLS);
      end
      assume (!dec_unmatched && !ref_overflow);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writer_ref_r <= '0;
    end else begin
      if (u_dut.ref_set) writer_ref_r[u_dut.ref_set_handle] <= 1'b1;
      if (i_release_valid) writer_ref_r[i_release_handle] <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // CELL OWNERSHIP
  // ---------------------------------------------------------------------------
  // Shadow of every cell, as in the unit's own checker: in use from its pop until
  // its frame is spliced back, and owned by the frame it joined.
  logic    [CELLS-1:0]              in_use_r;
  logic    [CELLS-1:0]              owned_r;
  handle_t [CELLS-1:0]              owner_r;
  logic    [CELLS-1:0][NCELL_W-1:0] frame_cells_r;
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
      if (u_dut.do_pop) begin
        in_use_r[u_dut.pop_cell] <= 1'b1;
        in_use_total_r           <= in_use_total_r + 1'b1;
      end
      for (int w = 0; w < NUM_INGRESS; w++) begin
        if (u_dut.take[w]) begin
          owned_r[u_dut.cell_now[w]] <= 1'b1;
          owned_total_r              <= owned_total_r + 1'b1;
          if (i_wr_word[w].sof) begin
            owner_r[u_dut.cell_now[w]]      <= u_dut.spare_r[w];
            frame_cells_r[u_dut.spare_r[w]] <= NCELL_W'(1);
          end else begin
            owner_r[u_dut.cell_now[w]]     <= u_dut.head_r[w];
            frame_cells_r[u_dut.head_r[w]] <= frame_cells_r[u_dut.head_r[w]] + 1'b1;
          end
        end
      end
      if (u_dut.do_splice) begin
        for (int c = 0; c < CELLS; c++) begin
          if (owned_r[c] && (owner_r[c] == u_dut.free_handle_r)) begin
            in_use_r[c] <= 1'b0;
            owned_r[c]  <= 1'b0;
          end
        end
        frame_cells_r[u_dut.free_handle_r] <= '0;
        in_use_total_r <= in_use_total_r - (FREE_W + 1)'(u_dut.splice_cells_r);
        owned_total_r <= owned_total_r - (FREE_W + 1)'(u_dut.splice_cells_r);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  always_comb begin
    if (i_rst_n && !init_r) begin
      // no cell is given to two frames
      if (u_dut.do_pop) assert (!in_use_r[u_dut.pop_cell]);
      for (int w = 0; w < NUM_INGRESS; w++) begin
        if (u_dut.take[w]) assert (in_use_r[u_dut.cell_now[w]] && !owned_r[u_dut.cell_now[w]]);
      end

      // every frame freed once, after its last reference, with all its cells
      if (u_dut.pick) begin
        assert (u_dut.alloc_r[u_dut.pick_handle_r] && u_dut.refcnt_r[u_dut.pick_handle_r] == '0);
      end
      if (u_dut.do_splice) assert (frame_cells_r[u_dut.free_handle_r] == u_dut.splice_cells_r);

      // reference counts stay in range
      for (int c = 0; c < CELLS; c++) begin
        assert (u_dut.refcnt_r[c] <= REF_W'(MAX_REFS));
      end

      // no cell leaks
      assert (owned_total_r == (FREE_W + 1)'(u_dut.alloc_count_r));
      assert ((in_use_total_r - owned_total_r) == (FREE_W + 1)'(u_dut.spare_total));
    end
  end

  // ---------------------------------------------------------------------------
  // LEMMAS
  // ---------------------------------------------------------------------------
  // Ghost order of the cells: the place of each free cell in the free list, and
  // the place of each owned cell in its frame.
  localparam int POS_W = $clog2(CELLS) + 1;

  logic [CELLS-1:0][  POS_W-1:0] list_pos_r;
  logic [CELLS-1:0][NCELL_W-1:0] frame_pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_pos_r  <= '0;
      frame_pos_r <= '0;
    end else begin
      if (u_dut.do_pop && u_dut.list_count_r != '0) begin
        for (int c = 0; c < CELLS; c++) list_pos_r[c] <= list_pos_r[c] - 1'b1;
      end
      if (u_dut.do_splice) begin
        for (int c = 0; c < CELLS; c++) begin
          if (owned_r[c] && (owner_r[c] == u_dut.free_handle_r)) begin
            list_pos_r[c] <= POS_W'(u_dut.list_count_r) + POS_W'(frame_pos_r[c]);
          end
        end
      end
      for (int w = 0; w < NUM_INGRESS; w++) begin
        if (u_dut.take[w]) begin
          frame_pos_r[u_dut.cell_now[w]] <= i_wr_word[w].sof ? '0 : frame_cells_r[u_dut.head_r[w]];
        end
      end
    end
  end

  typedef logic [CELLS-1:0][CELL_W-1:0] link_mem_t;
  typedef frame_info_t [CELLS-1:0] info_mem_t;

  link_mem_t        link_mem;
  info_mem_t        info_mem;
  frame_info_t      info_read;
  logic [CELLS-1:0] in_list;
  logic [CELLS-1:0] is_head;
  handle_t          list_head;
  logic [POS_W-1:0] list_count;
  logic [FREE_W:0]  in_use_count;
  logic [FREE_W:0]  owned_count;
  logic [FREE_W:0]  list_members;

  assign link_mem   = link_mem_t'(u_dut.u_link_ram.mem_r);
  assign info_mem   = info_mem_t'(u_dut.u_info_ram.mem_r);
  assign info_read  = frame_info_t'(u_dut.u_info_ram.rdata_r);
  assign list_head  = u_dut.pop_list_r ? u_dut.u_link_ram.rdata_r : u_dut.free_head_r;
  assign list_count = POS_W'(u_dut.list_count_r);

  always_comb begin
    in_use_count = '0;
    owned_count  = '0;
    list_members = '0;
    for (int c = 0; c < CELLS; c++) begin
      in_list[c] = (FREE_W'(c) < u_dut.fresh_r) && !in_use_r[c];
      is_head[c] = owned_r[c] && (owner_r[c] == handle_t'(c));
      in_use_count += (FREE_W + 1)'(in_use_r[c]);
      owned_count += (FREE_W + 1)'(owned_r[c]);
      list_members += (FREE_W + 1)'(in_list[c]);
    end
  end

  // The bounded task leaves the lemmas out, because they slow every step.
`ifndef FV_NO_LEMMAS
  always_comb begin
    if (i_rst_n && !init_r) begin
      // counts
      assert (u_dut.fresh_r <= FREE_W'(CELLS));
      assert ((FREE_W + 1)'(u_dut.free_count_r) + (FREE_W + 1)'(u_dut.spare_total)
              + (FREE_W + 1)'(u_dut.alloc_count_r) == (FREE_W + 1)'(CELLS));
      assert ((FREE_W + 1)'(u_dut.list_count_r) + (FREE_W + 1)'(CELLS)
              - (FREE_W + 1)'(u_dut.fresh_r) == (FREE_W + 1)'(u_dut.free_count_r));
      assert (in_use_count == in_use_total_r);
      assert (owned_count == owned_total_r);
      assert (list_members == (FREE_W + 1)'(u_dut.list_count_r));

      // free list
      if (u_dut.pop_list_r) assert (slot_r == '0);
      if (u_dut.list_count_r != '0) begin
        assert (int'(list_head) < CELLS && in_list[list_head] && list_pos_r[list_head] == '0);
        assert (int'(u_dut.free_tail_r) < CELLS && in_list[u_dut.free_tail_r]
                && list_pos_r[u_dut.free_tail_r] + 1'b1 == list_count);
      end
      for (int c = 0; c < CELLS; c++) begin
        if (in_list[c]) begin
          assert (list_pos_r[c] < list_count);
          if (list_pos_r[c] + 1'b1 < list_count) begin
            assert (int'(link_mem[c]) < CELLS && in_list[link_mem[c]]
                    && list_pos_r[link_mem[c]] == list_pos_r[c] + 1'b1);
          end
        end
        for (int d = c + 1; d < CELLS; d++) begin
          if (in_list[c] && in_list[d]) assert (list_pos_r[c] != list_pos_r[d]);
        end
      end

      // cells in use
      for (int c = 0; c < CELLS; c++) begin
        if (in_use_r[c]) assert (FREE_W'(c) < u_dut.fresh_r);
        if (owned_r[c]) assert (in_use_r[c]);
        if (in_use_r[c] && !owned_r[c]) begin
          logic spare_of_writer;
          spare_of_writer = 1'b0;
          for (int w = 0; w < NUM_INGRESS; w++) begin
            spare_of_writer |= u_dut.spare_valid_r[w] && (u_dut.spare_r[w] == handle_t'(c));
          end
          assert (spare_of_writer);
        end
      end
      for (int w = 0; w < NUM_INGRESS; w++) begin
        if (u_dut.spare_valid_r[w]) begin
          assert (int'(u_dut.spare_r[w]) < CELLS && in_use_r[u_dut.spare_r[w]]
                  && !owned_r[u_dut.spare_r[w]]);
        end
        for (int v = w + 1; v < NUM_INGRESS; v++) begin
          if (u_dut.spare_valid_r[w] && u_dut.spare_valid_r[v]) begin
            assert (u_dut.spare_r[w] != u_dut.spare_r[v]);
          end
          if (u_dut.open_r[w] && u_dut.open_r[v]) assert (u_dut.head_r[w] != u_dut.head_r[v]);
        end
      end

      // frames
      for (int c = 0; c < CELLS; c++) begin
        logic [NCELL_W:0] members;
        members = '0;
        for (int d = 0; d < CELLS; d++) begin
          members += (NCELL_W + 1)'(owned_r[d] && (owner_r[d] == handle_t'(c)));
        end
        assert (members == (NCELL_W + 1)'(frame_cells_r[c]));
        assert (is_head[c] == (frame_cells_r[c] != '0));
        assert (frame_cells_r[c] <= NCELL_W'(FRAME_RSV_CELLS));
        if (owned_r[c]) begin
          assert (int'(owner_r[c]) < CELLS && is_head[owner_r[c]]);
          assert (frame_pos_r[c] < frame_cells_r[owner_r[c]]);
          assert ((frame_pos_r[c] == '0) == (owner_r[c] == handle_t'(c)));
          if (frame_pos_r[c] + 1'b1 < frame_cells_r[owner_r[c]]) begin
            assert (int'(link_mem[c]) < CELLS && owned_r[link_mem[c]]
                    && owner_r[link_mem[c]] == owner_r[c]
                    && frame_pos_r[link_mem[c]] == frame_pos_r[c] + 1'b1);
          end
        end
        for (int d = c + 1; d < CELLS; d++) begin
          if (owned_r[c] && owned_r[d] && owner_r[c] == owner_r[d]) begin
            assert (frame_pos_r[c] != frame_pos_r[d]);
          end
        end

        // a frame is held, or is being freed
        if (u_dut.alloc_r[c]) assert (is_head[c]);
        if (is_head[c]) begin
          assert (u_dut.alloc_r[c] || (u_dut.free_state_r != FREE_IDLE
                                       && u_dut.free_handle_r == handle_t'(c)));
          if (!open_head[c]) begin
            assert (int'(info_mem[c].tail) < CELLS && owned_r[info_mem[c].tail]
                    && owner_r[info_mem[c].tail] == handle_t'(c)
                    && frame_pos_r[info_mem[c].tail] + 1'b1 == frame_cells_r[c]);
            assert (info_mem[c].ncells == frame_cells_r[c]);
          end
        end
        if (u_dut.alloc_r[c]) begin
          assert (u_dut.refcnt_r[c] >= REF_W'(writer_ref_r[c]));
        end else begin
          assert (u_dut.refcnt_r[c] == '0 && !writer_ref_r[c]);
        end
        if (open_head[c]) assert (writer_ref_r[c]);
      end

      // writers
      for (int w = 0; w < NUM_INGRESS; w++) begin
        if (u_dut.open_r[w]) begin
          assert (int'(u_dut.head_r[w]) < CELLS && is_head[u_dut.head_r[w]]
                  && u_dut.alloc_r[u_dut.head_r[w]]);
          assert (int'(u_dut.cell_r[w]) < CELLS && owned_r[u_dut.cell_r[w]]
                  && owner_r[u_dut.cell_r[w]] == u_dut.head_r[w]
                  && frame_pos_r[u_dut.cell_r[w]] + 1'b1 == frame_cells_r[u_dut.head_r[w]]);
          assert (u_dut.used_r[w] == frame_cells_r[u_dut.head_r[w]]);
          assert (u_dut.words_r[w] != '0 && u_dut.words_r[w] <= WCOUNT_W'(FRAME_WORDS));
          assert (u_dut.used_r[w] == NCELL_W'((u_dut.words_r[w] - 1'b1) >> CELL_IDX_W) + 1'b1);
        end
      end

      // free process
      if (u_dut.free_state_r != FREE_IDLE) begin
        assert (int'(u_dut.free_handle_r) < CELLS && is_head[u_dut.free_handle_r]);
        assert (!u_dut.alloc_r[u_dut.free_handle_r] && !open_head[u_dut.free_handle_r]);
      end
      if (u_dut.free_state_r == FREE_CAPTURE) begin
        assert (info_read.tail == info_mem[u_dut.free_handle_r].tail);
        assert (info_read.ncells == info_mem[u_dut.free_handle_r].ncells);
      end
      if (u_dut.free_state_r == FREE_SPLICE) begin
        assert (u_dut.splice_tail_r == info_mem[u_dut.free_handle_r].tail);
        assert (u_dut.splice_cells_r == info_mem[u_dut.free_handle_r].ncells);
      end
      if (u_dut.free_state_r != FREE_IDLE && u_dut.free_state_r != FREE_INFO) begin
        for (int g = 0; g < GROUPS; g++) begin
          if (u_dut.group_any_r[g]) assert (u_dut.pending[g*GROUP+int'(u_dut.group_idx_r[g])]);
        end
      end
      if (u_dut.free_state_r == FREE_IDLE || u_dut.free_state_r == FREE_SPLICE) begin
        if (u_dut.pick_valid_r) begin
          assert (int'(u_dut.pick_handle_r) < CELLS && u_dut.pending[u_dut.pick_handle_r]);
        end
      end
      if (u_dut.free_state_r == FREE_IDLE) begin
        for (int g = 0; g < GROUPS; g++) begin
          if (u_dut.group_any_r[g]) assert (u_dut.pending[g*GROUP+int'(u_dut.group_idx_r[g])]);
        end
      end
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // COVER
  // ---------------------------------------------------------------------------
  // a cell of a spliced frame taken again while another frame is open
  always_comb begin
    if (i_rst_n && !init_r) begin
      cover (u_dut.do_pop && u_dut.list_count_r != '0 && (|u_dut.open_r));
    end
  end

endmodule
