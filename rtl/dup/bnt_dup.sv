// Duplicate-discard table: four skewed ways, pipelined test-and-set, aging scrub.
module bnt_dup
  import bnt_pkg::*;
  import bnt_dup_pkg::*;
#(
    parameter int SET_W = DUP_SET_W  // smaller only for formal runs
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  dup_req_t                 i_req,
    input  logic                     i_req_valid,
    output logic                     o_req_ready,
    output dup_rsp_t                 o_rsp,
    output logic                     o_rsp_valid,
    input  logic     [DUP_AGE_W-1:0] i_forget_ticks,
    input  logic     [         23:0] i_tick_cycles,
    input  logic                     i_flush,
    output logic                     o_flush_busy,
    output lre_class_t [NUM_EGRESS-1:0] o_lre  // one entry counted per port and class
);

  localparam int WAYS = DUP_WAYS;
  localparam int WAY_W = $clog2(WAYS);
  localparam logic [DUP_AGE_W-1:0] AGE_HALF = DUP_AGE_W'(2 ** (DUP_AGE_W - 1));
  localparam logic [SET_W-1:0] LAST_SET = '1;

  typedef logic [WAYS-1:0] way_vec_t;
  typedef logic [WAYS-1:0][SET_W-1:0] way_set_t;

  // One operation in flight: a request or a scrub visit
  typedef struct packed {
    logic                 valid;
    logic                 scrub;
    dup_req_t             req;
    logic [DUP_AGE_W-1:0] now;
    way_set_t             set;
  } stage_t;

  // ---------------------------------------------------------------------------
  // AGE CLOCK
  // ---------------------------------------------------------------------------
  logic [         23:0] tick_count_r;
  logic                 tick;
  logic [DUP_AGE_W-1:0] now_r;
  logic [DUP_AGE_W-1:0] limit_r;  // forget time, capped at half the stamp period

  assign tick = (i_tick_cycles != '0) && (tick_count_r >= i_tick_cycles - 24'd1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_count_r <= '0;
      now_r        <= '0;
      limit_r      <= '0;
    end else begin
      tick_count_r <= tick ? '0 : tick_count_r + 24'd1;
      if (tick) begin
        now_r <= now_r + 1'b1;
      end
      limit_r <= (i_forget_ticks > AGE_HALF) ? AGE_HALF : i_forget_ticks;
    end
  end

  // ---------------------------------------------------------------------------
  // TABLE STATE AND FLUSH
  // ---------------------------------------------------------------------------
  table_state_e             state_r;
  logic         [SET_W-1:0] clear_set_r;
  logic                     clear_write_r;  // second cycle of a set: write, and count what was read
  logic                     clear_write;
  logic                     count_flush_r;  // the flush counts its entries
  logic                     pipe_empty;
  logic                     clearing;
  logic                     lre_idle;

  // A counting flush reads a set and writes it in the next cycle. The flush
  // after a core reset only writes, one set a cycle.
  assign clearing = (state_r == TABLE_CLEAR);
  assign clear_write = clear_write_r || !count_flush_r;

  // The flush after a core reset counts nothing, because the RAMs hold
  // whatever they held before it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= TABLE_DRAIN;
      clear_set_r   <= '0;
      clear_write_r <= 1'b0;
      count_flush_r <= 1'b0;
    end else begin
      case (state_r)
        TABLE_RUN: begin
          if (i_flush) begin
            state_r       <= TABLE_DRAIN;
            count_flush_r <= 1'b1;
          end
        end
        TABLE_DRAIN: begin
          clear_set_r   <= '0;
          clear_write_r <= 1'b0;
          if (pipe_empty) begin
            state_r <= TABLE_CLEAR;
          end
        end
        TABLE_CLEAR: begin
          clear_write_r <= count_flush_r && !clear_write_r;
          if (clear_write) begin
            clear_set_r <= clear_set_r + 1'b1;
            if (clear_set_r == LAST_SET) begin
              state_r <= TABLE_COUNT;
            end
          end
        end
        TABLE_COUNT: begin
          if (lre_idle) begin
            state_r       <= TABLE_RUN;
            count_flush_r <= 1'b0;
          end
        end
        default: state_r <= TABLE_DRAIN;
      endcase
    end
  end

  assign o_flush_busy = (state_r != TABLE_RUN);  // also while the flush's counts go out

  // ---------------------------------------------------------------------------
  // SLOTS AND SCRUB PACING
  // ---------------------------------------------------------------------------
  // A request or scrub visit enters in an accept cycle, reads the ways in the
  // next cycle, and writes them four cycles after entry, again in an accept
  // cycle, so reads and writes of the single-port RAMs never meet.
  logic                    accept_slot_r;
  logic [SCRUB_DEBT_W-1:0] debt_r;
  logic [SCRUB_DEBT_W-1:0] debt_nxt;
  logic [       SET_W-1:0] scrub_set_r;
  logic                    fire;
  logic                    scrub_go;

  // Saturate rather than wrap. The debt stays far below the limit whenever
  // DUP_TICK is 16 cycles or more.
  always_comb begin
    debt_nxt = debt_r - SCRUB_DEBT_W'(scrub_go);
    if (tick) begin
      debt_nxt = (debt_nxt > SCRUB_DEBT_W'(SCRUB_DEBT_MAX - SCRUB_PER_TICK))
          ? SCRUB_DEBT_W'(SCRUB_DEBT_MAX) : debt_nxt + SCRUB_DEBT_W'(SCRUB_PER_TICK);
    end
  end

  assign o_req_ready = accept_slot_r && (state_r == TABLE_RUN)
      && (debt_r < SCRUB_DEBT_W'(SCRUB_STEAL));
  assign fire = o_req_ready && i_req_valid;
  assign scrub_go = accept_slot_r && (state_r == TABLE_RUN) && !fire && (debt_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_slot_r <= 1'b1;
      debt_r        <= '0;
      scrub_set_r   <= '0;
    end else begin
      accept_slot_r <= !accept_slot_r;
      if (state_r != TABLE_RUN) begin
        debt_r <= '0;
      end else begin
        debt_r <= debt_nxt;
      end
      if (scrub_go) begin
        scrub_set_r <= scrub_set_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // WAYS
  // ---------------------------------------------------------------------------
  stage_t                s1_r;
  stage_t                s2_r;
  way_set_t              req_set;
  way_vec_t              s4_we_r;
  way_set_t              s4_set_r;
  dup_entry_t            s4_data_r;
  dup_entry_t [WAYS-1:0] rdata;

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    logic                   ram_en;
    logic                   ram_we;
    logic       [SET_W-1:0] ram_addr;
    dup_entry_t             ram_wdata;

    assign ram_we    = s4_we_r[w] || (clearing && clear_write);
    assign ram_en    = s1_r.valid || ram_we || clearing;
    assign ram_addr  = clearing ? clear_set_r : (s4_we_r[w] ? s4_set_r[w] : s1_r.set[w]);
    assign ram_wdata = clearing ? '0 : s4_data_r;

    bnt_hash_way #(
        .WAY  (w),
        .SET_W(SET_W)
    ) u_way (
        .i_clk  (i_clk),
        .i_mac  (i_req.mac),
        .i_seq  (i_req.seq),
        .o_set  (req_set[w]),
        .i_en   (ram_en),
        .i_we   (ram_we),
        .i_addr (ram_addr),
        .i_wdata(ram_wdata),
        .o_rdata(rdata[w])
    );
  end

  // ---------------------------------------------------------------------------
  // STAGE 1, RAM READ
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_r <= '0;
    end else begin
      s1_r.valid <= fire || scrub_go;
      s1_r.scrub <= !fire;
      s1_r.req   <= i_req;
      s1_r.now   <= now_r;
      for (int w = 0; w < WAYS; w++) begin
        s1_r.set[w] <= fire ? req_set[w] : scrub_set_r;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 2, BYPASS AND COMPARE
  // ---------------------------------------------------------------------------
  // The write in this cycle belongs to the operation two slots ahead, which
  // the RAM read of this one did not see.
  dup_entry_t [WAYS-1:0]                entry;
  way_vec_t                             live;
  way_vec_t                             match;
  logic       [WAYS-1:0][DUP_AGE_W-1:0] age;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_r <= '0;
    end else begin
      s2_r <= s1_r;
    end
  end

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      entry[w] = (s4_we_r[w] && (s4_set_r[w] == s2_r.set[w])) ? s4_data_r : rdata[w];
      age[w]   = s2_r.now - entry[w].stamp;
      live[w]  = entry[w].valid && (age[w] < limit_r);
      match[w] = (entry[w].mac == s2_r.req.mac) && (entry[w].seq == s2_r.req.seq);
    end
  end

  stage_t                              s3_r;
  way_vec_t                            s3_live_r;
  way_vec_t                            s3_match_r;
  way_vec_t                            s3_stale_r;  // valid but no longer live
  way_vec_t                            s3_valid_r;
  copy_counts_t [WAYS-1:0]             s3_copies_r;
  logic      [WAYS-1:0][DUP_AGE_W-1:0] s3_age_r;
  dup_bits_t [WAYS-1:0]                s3_bits_r;
  logic      [WAYS-1:0][DUP_AGE_W-1:0] s3_stamp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_r       <= '0;
      s3_live_r  <= '0;
      s3_match_r <= '0;
      s3_stale_r <= '0;
      s3_age_r   <= '0;
      s3_bits_r  <= '0;
      s3_stamp_r <= '0;
      s3_valid_r <= '0;
      s3_copies_r <= '0;
    end else begin
      s3_r <= s2_r;
      for (int w = 0; w < WAYS; w++) begin
        s3_live_r[w]  <= live[w];
        s3_match_r[w] <= match[w];
        s3_stale_r[w] <= entry[w].valid && !live[w];
        s3_age_r[w]   <= age[w];
        s3_bits_r[w]  <= entry[w].bits;
        s3_stamp_r[w] <= entry[w].stamp;
        s3_valid_r[w] <= entry[w].valid;
        s3_copies_r[w] <= entry[w].copies;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 3, DECIDE
  // ---------------------------------------------------------------------------
  way_vec_t              hit_vec;
  logic                  hit;
  logic      [WAY_W-1:0] hit_way;
  logic                  any_free;
  logic      [WAY_W-1:0] free_way;
  logic      [WAY_W-1:0] oldest_way;
  logic      [WAY_W-1:0] victim;
  dup_bits_t             old_bits;
  dup_bits_t             new_bits;
  logic                  allocate;
  logic                  counted;

  function automatic copy_counts_t add_copy(copy_counts_t counts, logic add, port_e port);
    add_copy = counts;
    for (int p = 0; p < NUM_EGRESS; p++) begin
      if (add && (port == port_e'(p)) && (counts[p] != '1)) begin
        add_copy[p] = counts[p] + 1'b1;
      end
    end
  endfunction

  assign hit_vec = s3_live_r & s3_match_r;
  assign hit = |hit_vec;

  always_comb begin
    hit_way = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (hit_vec[w]) begin
        hit_way = WAY_W'(w);
      end
    end
  end

  // First free way, else the oldest, the lower way winning a tie
  always_comb begin
    any_free = 1'b0;
    free_way = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (!s3_live_r[w]) begin
        any_free = 1'b1;
        free_way = WAY_W'(w);
      end
    end
  end

  always_comb begin
    oldest_way = '0;
    for (int w = 1; w < WAYS; w++) begin
      if (s3_age_r[w] > s3_age_r[oldest_way]) begin
        oldest_way = WAY_W'(w);
      end
    end
  end

  assign victim = any_free ? free_way : oldest_way;
  assign old_bits = hit ? s3_bits_r[hit_way] : '0;
  assign new_bits = (s3_r.req.op == DUP_OP_SET) ? (old_bits | s3_r.req.mask)
                                                : (old_bits & ~s3_r.req.mask);
  assign counted = s3_r.req.count && (s3_r.req.op == DUP_OP_SET);
  assign allocate = !hit && (s3_r.req.op == DUP_OP_SET) && ((s3_r.req.mask != '0) || counted);

  // ---------------------------------------------------------------------------
  // STAGE 4, RAM WRITE AND RESPONSE
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_we_r     <= '0;
      s4_set_r    <= '0;
      s4_data_r   <= '0;
      o_rsp_valid <= 1'b0;
      o_rsp       <= '0;
    end else begin
      s4_set_r       <= s3_r.set;
      o_rsp_valid    <= s3_r.valid && !s3_r.scrub;
      o_rsp.tag      <= s3_r.req.tag;
      o_rsp.hit      <= hit;
      o_rsp.old_bits <= old_bits;
      s4_we_r        <= '0;
      s4_data_r      <= '0;
      if (s3_r.valid && s3_r.scrub) begin
        s4_we_r <= s3_stale_r;
      end else if (s3_r.valid && hit) begin
        s4_we_r[hit_way] <= 1'b1;
        s4_data_r.valid  <= 1'b1;
        s4_data_r.mac    <= s3_r.req.mac;
        s4_data_r.seq    <= s3_r.req.seq;
        s4_data_r.bits   <= new_bits;
        s4_data_r.stamp  <= s3_stamp_r[hit_way];
        s4_data_r.copies <= add_copy(s3_copies_r[hit_way], counted, s3_r.req.in_port);
      end else if (s3_r.valid && allocate) begin
        s4_we_r[victim] <= 1'b1;
        s4_data_r.valid <= 1'b1;
        s4_data_r.mac   <= s3_r.req.mac;
        s4_data_r.seq   <= s3_r.req.seq;
        s4_data_r.bits  <= s3_r.req.mask;
        s4_data_r.stamp <= s3_r.now;
        s4_data_r.copies <= add_copy('0, counted, s3_r.req.in_port);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ENTRIES LEAVING
  // ---------------------------------------------------------------------------
  // An entry leaves when the scrubber invalidates it, when an allocation takes
  // its way (aged or evicted), or when a counting flush clears its set. The
  // bypass makes a visit and a request on one set see each other, so each
  // entry leaves once.
  way_vec_t                drop_r;
  copy_counts_t [WAYS-1:0] drop_copies_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r        <= '0;
      drop_copies_r <= '0;
    end else begin
      drop_r <= '0;
      for (int w = 0; w < WAYS; w++) begin
        drop_copies_r[w] <= clearing ? rdata[w].copies : s3_copies_r[w];
      end
      if (clearing && clear_write_r && count_flush_r) begin
        for (int w = 0; w < WAYS; w++) begin
          drop_r[w] <= rdata[w].valid;
        end
      end else if (s3_r.valid && s3_r.scrub) begin
        drop_r <= s3_stale_r;
      end else if (s3_r.valid && allocate) begin
        drop_r[victim] <= s3_valid_r[victim];
      end
    end
  end

  // LRE COUNTS
  // Up to four entries leave in a cycle, and each counter takes one a cycle,
  // so every counter keeps what it is owed.
  localparam int NUM_CLASSES = $bits(lre_class_t);

  logic [NUM_EGRESS-1:0][NUM_CLASSES-1:0][LRE_ACC_W-1:0] acc_r;
  logic [NUM_EGRESS-1:0][NUM_CLASSES-1:0][$clog2(WAYS+1)-1:0] acc_add;
  logic [NUM_EGRESS-1:0][NUM_CLASSES-1:0] acc_emit;
  lre_class_t [WAYS-1:0] drop_class;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      logic [COPY_W+1:0] total;
      total = '0;
      for (int p = 0; p < NUM_EGRESS; p++) begin
        total = total + (COPY_W + 2)'(drop_copies_r[w][p]);
      end
      drop_class[w].unique_entry = drop_r[w] && (total == (COPY_W + 2)'(1));
      drop_class[w].duplicate    = drop_r[w] && (total == (COPY_W + 2)'(2));
      drop_class[w].multi        = drop_r[w] && (total >= (COPY_W + 2)'(3));
    end
    for (int p = 0; p < NUM_EGRESS; p++) begin
      for (int k = 0; k < NUM_CLASSES; k++) begin
        acc_add[p][k] = '0;
        for (int w = 0; w < WAYS; w++) begin
          acc_add[p][k] = acc_add[p][k]
              + $clog2(WAYS + 1)'(drop_class[w][k] && (drop_copies_r[w][p] != '0));
        end
        acc_emit[p][k] = (acc_r[p][k] != '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r <= '0;
    end else begin
      for (int p = 0; p < NUM_EGRESS; p++) begin
        for (int k = 0; k < NUM_CLASSES; k++) begin
          acc_r[p][k] <= acc_r[p][k] + LRE_ACC_W'(acc_add[p][k]) - LRE_ACC_W'(acc_emit[p][k]);
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_EGRESS; p++) begin : g_lre_out
    assign o_lre[p] = lre_class_t'(acc_emit[p]);
  end

  assign lre_idle = (drop_r == '0) && (acc_r == '0);

  assign pipe_empty = !s1_r.valid && !s2_r.valid && !s3_r.valid && (s4_we_r == '0);

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Slots
  a_ready_every_other :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_ready |=> !o_req_ready);
  a_count_is_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (fire && i_req.count) |-> ((i_req.op == DUP_OP_SET) && (i_req.in_port != PORT_LOCAL)));
  for (genvar p = 0; p < NUM_EGRESS; p++) begin : g_lre_assert
    for (genvar k = 0; k < NUM_CLASSES; k++) begin : g_class
      a_lre_acc_room :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          acc_r[p][k] <= {LRE_ACC_W{1'b1}} - LRE_ACC_W'(WAYS));
    end
  end
  a_no_accept_while_flushing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush_busy |-> !o_req_ready);
  a_read_write_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_r.valid |-> (s4_we_r == '0));
  a_clear_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clearing |-> pipe_empty);

  // Response exactly four cycles after acceptance, so in request order
  a_response_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fire |-> ##4 (o_rsp_valid && (o_rsp.tag == $past(
      i_req.tag, 4
  ))));
  a_response_has_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid |-> $past(fire, 4));

  // Table contents
  a_one_live_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (s3_r.valid && !s3_r.scrub) |-> $onehot0(
      hit_vec
  ));
  a_miss_bits_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rsp_valid && !o_rsp.hit) |-> (o_rsp.old_bits == '0));
  a_scrub_keeps_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_tick_cycles >= 24'd16) |-> (debt_r < SCRUB_DEBT_W'(SCRUB_DEBT_MAX)));

  // Bypass: a test-and-set followed in the next slot by a request on the
  // same key, with no tick between, finds every bit of the first mask set.
  logic      [    MAC_W-1:0] last_mac_r;
  logic      [    SEQ_W-1:0] last_seq_r;
  logic      [DUP_AGE_W-1:0] last_now_r;
  logic                      last_set_r;
  dup_bits_t                 last_mask_r;
  logic      [          1:0] fire_delay_r;
  dup_bits_t [          3:0] mask_delay_r;
  logic                      follow_same_key;

  always_ff @(posedge i_clk) begin
    fire_delay_r <= {fire_delay_r[0], fire};
    mask_delay_r <= {mask_delay_r[2:0], last_mask_r};
    if (fire) begin
      last_mac_r  <= i_req.mac;
      last_seq_r  <= i_req.seq;
      last_now_r  <= now_r;
      last_set_r  <= (i_req.op == DUP_OP_SET) && (i_req.mask != '0);
      last_mask_r <= i_req.mask;
    end
  end

  assign follow_same_key = fire && fire_delay_r[1] && last_set_r && (i_req.mac == last_mac_r)
      && (i_req.seq == last_seq_r) && (now_r == last_now_r) && (limit_r != '0);

  a_bypass_same_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      follow_same_key |-> ##4 (o_rsp.hit && ((o_rsp.old_bits & mask_delay_r[3]) == mask_delay_r[3])));

  // Control state known out of reset
  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {state_r, accept_slot_r, s1_r.valid, s2_r.valid, s3_r.valid, s4_we_r, o_rsp_valid}
  ));
`endif

endmodule
