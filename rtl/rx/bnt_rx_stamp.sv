// SFD timestamp queue of one port, paired with each frame's first word and compensated.
module bnt_rx_stamp
  import bnt_pkg::*;
#(
    parameter port_e PORT = PORT_A,
    parameter int    TS_DEPTH = 4
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_sfd,
    input  tstamp_t                    i_now,
    input  logic                       i_sof_fire,  // first word of a frame taken
    input  logic    [      FNUM_W-1:0] i_fnum,      // frame number of that word
    input  logic    [            31:0] i_comp,
    input  logic    [            31:0] i_tod_comp,
    input  logic    [NS_W+SUBNS_W-1:0] i_tod_wrap,
    output tstamp_t                    o_ts,
    output logic                       o_ts_ok,     // paired with the oldest entry
    output logic                       o_ts_ready,  // o_ts is that of the open frame
    output logic                       o_mismatch
);

  localparam int TS_PTR_W = $clog2(TS_DEPTH) + 1;
  localparam int TOD_COMP_W = NS_W + SUBNS_W;

  typedef struct packed {
    logic [FNUM_W-1:0]     label;
    tstamp_t               now;
    logic [31:0]           tod_comp;  // compensation of the time of day, slew included
    logic [TOD_COMP_W-1:0] tod_wrap;  // one second less it
  } ts_entry_t;

  // ---------------------------------------------------------------------------
  // SFD TIMESTAMP QUEUE AND PAIRING
  // ---------------------------------------------------------------------------
  ts_entry_t [TS_DEPTH-1:0] ts_mem_r;
  logic      [TS_PTR_W-1:0] ts_wr_r;
  logic      [TS_PTR_W-1:0] ts_rd_r;
  logic      [TS_PTR_W-1:0] ts_level;
  logic      [  FNUM_W-1:0] sfd_count_r;
  logic                     ts_push;
  logic                     ts_evict;  // a full queue gives up its oldest entry
  logic      [TS_PTR_W-1:0] ts_pop_count;
  logic                     pair_found;
  logic                     pair_head;
  logic      [TS_PTR_W-1:0] pair_index;

  assign ts_level = ts_wr_r - ts_rd_r;

  // On a ring port the SFD of the next frame can reach the queue before the first word of
  // a frame, for example after a runt with one preamble byte and the shortest gap. The
  // pairing then takes the oldest entry and keeps the newer one. A new SFD that finds the
  // queue full replaces the oldest. Dropping the new SFD would let the 4-bit count run
  // more than 8 past those entries, which then read as newer than every later frame.
  // The interlink can hold several frames between first beat and first word.
  if (PORT == PORT_C) begin : g_keep_oldest
    assign ts_push  = i_sfd && ts_level < TS_PTR_W'(TS_DEPTH);
    assign ts_evict = 1'b0;
  end else begin : g_evict_oldest
    assign ts_push = i_sfd;
    assign ts_evict = i_sfd && ts_level == TS_PTR_W'(TS_DEPTH)
        && !(i_sof_fire && ts_pop_count != '0);
  end

  // Drop entries older than the frame, take the matching one, keep newer ones
  always_comb begin
    logic              blocked;
    logic [FNUM_W-1:0] distance;
    logic [FNUM_W-1:0] entry_label;
    pair_found   = 1'b0;
    pair_index   = '0;
    ts_pop_count = '0;
    blocked      = 1'b0;
    for (int index = 0; index < TS_DEPTH; index++) begin
      entry_label = ts_mem_r[ts_rd_r[TS_PTR_W-2:0]+(TS_PTR_W-1)'(index)].label;
      distance = i_fnum - entry_label;
      if (TS_PTR_W'(index) < ts_level && !pair_found && !blocked) begin
        if (distance == '0) begin
          pair_found   = 1'b1;
          pair_index   = TS_PTR_W'(index);
          ts_pop_count = TS_PTR_W'(index + 1);
        end else if (!distance[FNUM_W-1] || distance == {1'b1, {(FNUM_W - 1) {1'b0}}}) begin
          ts_pop_count = TS_PTR_W'(index + 1);
        end else begin
          blocked = 1'b1;
        end
      end
    end
    pair_head = pair_found && pair_index == '0;
  end

  always_ff @(posedge i_clk) begin
    if (ts_push) begin
      ts_mem_r[ts_wr_r[TS_PTR_W-2:0]] <= '{
          label: sfd_count_r,
          now: i_now,
          tod_comp: i_tod_comp,
          tod_wrap: i_tod_wrap
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sfd_count_r <= '0;
      ts_wr_r     <= '0;
      ts_rd_r     <= '0;
    end else begin
      sfd_count_r <= sfd_count_r + FNUM_W'(i_sfd);
      ts_wr_r     <= ts_wr_r + TS_PTR_W'(ts_push);
      ts_rd_r     <= ts_rd_r + (i_sof_fire ? ts_pop_count : '0) + TS_PTR_W'(ts_evict);
    end
  end

  // ---------------------------------------------------------------------------
  // TIMESTAMP COMPENSATION PIPELINE
  // ---------------------------------------------------------------------------
  localparam int NS_LOW_W = 32 - SUBNS_W;  // ns bits in the low half

  tstamp_t                     raw_r;
  logic    [             31:0] raw_tod_comp_r;
  logic    [ NS_W+SUBNS_W-1:0] raw_tod_wrap_r;
  logic                        raw_valid_r;
  logic                        raw_ok_r;
  logic    [             31:0] rtime_low_r;
  logic                        rtime_borrow_r;
  logic    [     RTIME_W-33:0] rtime_high_r;
  logic    [     RTIME_W-33:0] rtime_high_dec_r;
  logic    [             31:0] tod_low_r;  // low ns and subns less the compensation
  logic                        tod_borrow_r;
  logic    [NS_W+SUBNS_W-33:0] tod_high_r;
  logic    [NS_W+SUBNS_W-33:0] tod_high_dec_r;
  logic                        tod_high_zero_r;
  logic    [             31:0] wrap_low_r;  // the same plus one second
  logic                        wrap_carry_r;
  logic    [NS_W+SUBNS_W-33:0] wrap_high_r;
  logic    [NS_W+SUBNS_W-33:0] wrap_high_inc_r;
  logic    [        SEC_W-1:0] sec_dec_r;
  logic                        tod_negative;
  logic    [         NS_W-1:0] tod_ns;
  logic    [         NS_W-1:0] wrap_ns;
  logic    [        SEC_W-1:0] sec_r;
  logic    [      EPOCH_W-1:0] epoch_r;
  logic                        mid_valid_r;
  logic                        mid_ok_r;
  tstamp_t                     ts_r;
  logic                        ts_ok_r;
  logic                        ts_ready_r;
  logic                        mismatch_r;

  // Stage 0: the paired capture
  always_ff @(posedge i_clk) begin
    if (i_sof_fire) begin
      raw_r          <= ts_mem_r[ts_rd_r[TS_PTR_W-2:0]+pair_index[TS_PTR_W-2:0]].now;
      raw_tod_comp_r <= ts_mem_r[ts_rd_r[TS_PTR_W-2:0]+pair_index[TS_PTR_W-2:0]].tod_comp;
      raw_tod_wrap_r <= ts_mem_r[ts_rd_r[TS_PTR_W-2:0]+pair_index[TS_PTR_W-2:0]].tod_wrap;
    end
  end

  // Stage 1: low halves, with both outcomes of each borrow prepared so that stage 2 is
  // only a choice
  always_ff @(posedge i_clk) begin
    if (raw_valid_r) begin
      {rtime_borrow_r, rtime_low_r} <= {1'b0, raw_r.rtime[31:0]} - {1'b0, i_comp};
      rtime_high_r <= raw_r.rtime[RTIME_W-1:32];
      rtime_high_dec_r <= raw_r.rtime[RTIME_W-1:32] - 1'b1;
      {tod_borrow_r, tod_low_r} <= {1'b0, raw_r.tod.ns[NS_LOW_W-1:0], raw_r.tod.subns}
          - {1'b0, raw_tod_comp_r};
      tod_high_r <= raw_r.tod.ns[NS_W-1:NS_LOW_W];
      tod_high_dec_r <= raw_r.tod.ns[NS_W-1:NS_LOW_W] - 1'b1;
      tod_high_zero_r <= raw_r.tod.ns[NS_W-1:NS_LOW_W] == '0;
      {wrap_carry_r, wrap_low_r} <= {1'b0, raw_r.tod.ns[NS_LOW_W-1:0], raw_r.tod.subns}
          + {1'b0, raw_tod_wrap_r[31:0]};
      wrap_high_r <= raw_r.tod.ns[NS_W-1:NS_LOW_W] + raw_tod_wrap_r[NS_W+SUBNS_W-1:32];
      wrap_high_inc_r <= raw_r.tod.ns[NS_W-1:NS_LOW_W] + raw_tod_wrap_r[NS_W+SUBNS_W-1:32] + 1'b1;
      sec_r <= raw_r.tod.sec;
      sec_dec_r <= raw_r.tod.sec - 1'b1;
      epoch_r <= raw_r.epoch;
    end
  end

  // Stage 2: high half and the nanosecond wrap
  assign tod_negative = tod_borrow_r && tod_high_zero_r;
  assign tod_ns       = {tod_borrow_r ? tod_high_dec_r : tod_high_r, tod_low_r[31:SUBNS_W]};
  assign wrap_ns      = {wrap_carry_r ? wrap_high_inc_r : wrap_high_r, wrap_low_r[31:SUBNS_W]};

  always_ff @(posedge i_clk) begin
    if (mid_valid_r) begin
      ts_r.rtime <= {rtime_borrow_r ? rtime_high_dec_r : rtime_high_r, rtime_low_r};
      if (tod_negative) begin
        ts_r.tod.ns    <= wrap_ns;
        ts_r.tod.subns <= wrap_low_r[SUBNS_W-1:0];
        ts_r.tod.sec   <= sec_dec_r;
      end else begin
        ts_r.tod.ns    <= tod_ns;
        ts_r.tod.subns <= tod_low_r[SUBNS_W-1:0];
        ts_r.tod.sec   <= sec_r;
      end
      ts_r.epoch <= epoch_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      raw_valid_r <= 1'b0;
      raw_ok_r    <= 1'b0;
      mid_valid_r <= 1'b0;
      mid_ok_r    <= 1'b0;
      ts_ok_r     <= 1'b0;
      ts_ready_r  <= 1'b0;
      mismatch_r  <= 1'b0;
    end else begin
      raw_valid_r <= i_sof_fire;
      raw_ok_r    <= i_sof_fire ? pair_head : raw_ok_r;
      mid_valid_r <= raw_valid_r;
      mid_ok_r    <= raw_valid_r ? raw_ok_r : mid_ok_r;
      ts_ok_r     <= mid_valid_r ? mid_ok_r : ts_ok_r;
      ts_ready_r  <= mid_valid_r || (ts_ready_r && !i_sof_fire);
      mismatch_r  <= i_sof_fire && !pair_head;
    end
  end

  assign o_ts       = ts_r;
  assign o_ts_ok    = ts_ok_r;
  assign o_ts_ready = ts_ready_r;
  assign o_mismatch = mismatch_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_ts_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ts_level <= TS_PTR_W'(TS_DEPTH));
  // A ring frame pairs with the oldest entry, so no stale entry is left in front of it
  if (PORT != PORT_C) begin : g_ring_pairing
    a_pair_is_oldest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sof_fire |-> pair_head);
  end
`endif

endmodule
