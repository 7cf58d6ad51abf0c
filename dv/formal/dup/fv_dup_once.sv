// Formal harness: one key never wins one bit twice without a clear between.
module fv_dup_once
  import bnt_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input dup_req_t                 i_req,
    input logic                     i_req_valid,
    input logic     [DUP_AGE_W-1:0] i_forget_ticks,
    input logic     [    MAC_W-1:0] i_key_mac     [4],  // taken in the first cycle only
    input logic     [    SEQ_W-1:0] i_key_seq     [4],
    input logic     [          1:0] i_bit_index
);

  localparam int SET_W = 2;
  localparam int KEYS = 4;  // at most four keys, so no key is ever evicted

  logic     rsp_valid;
  dup_rsp_t rsp;
  logic     req_ready;
  logic     flush_busy;

  bnt_dup #(
      .SET_W(SET_W)
  ) u_dup (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req         (i_req),
      .i_req_valid   (i_req_valid),
      .o_req_ready   (req_ready),
      .o_rsp         (rsp),
      .o_rsp_valid   (rsp_valid),
      .i_forget_ticks(i_forget_ticks),
      .i_tick_cycles (24'd0),
      .i_flush       (1'b0),
      .o_flush_busy  (flush_busy)
  );

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  // The age clock is stopped and the forget time is not zero, so entries
  // never age. Together with four keys this keeps every entry inside the
  // table window.
  logic [    MAC_W-1:0] key_mac       [KEYS];
  logic [    SEQ_W-1:0] key_seq       [KEYS];
  logic [          1:0] bit_index;
  logic                 init_r = 1'b1;
  logic [DUP_TAG_W-1:0] next_tag_r;
  logic                 key_ok;
  logic                 fire;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (init_r) begin
      key_mac   <= i_key_mac;
      key_seq   <= i_key_seq;
      bit_index <= i_bit_index;
    end
  end

  always_comb begin
    key_ok = 1'b0;
    for (int k = 0; k < KEYS; k++) begin
      if (i_req.mac == key_mac[k] && i_req.seq == key_seq[k]) key_ok = 1'b1;
    end
  end

  assign fire = i_req_valid && req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_tag_r <= '0;
    end else if (fire) begin
      next_tag_r <= next_tag_r + 1'b1;
    end
  end

  always_comb begin
    assume (i_rst_n == !init_r);
    assume (bit_index < 2'd3);
    assume (i_forget_ticks != '0);
    if (i_req_valid) begin
      assume (key_ok);
      assume (i_req.tag == next_tag_r);
    end
  end

  // ---------------------------------------------------------------------------
  // TRACKING
  // ---------------------------------------------------------------------------
  // Requests on key 0 are remembered by tag until their response returns.
  logic [2**DUP_TAG_W-1:0] tracked_r;
  logic [2**DUP_TAG_W-1:0] sets_r;  // test-and-set of the tracked bit
  logic [2**DUP_TAG_W-1:0] clears_r;  // test-and-clear of the tracked bit
  logic                    won_r;  // a set of the tracked bit found it clear
  logic                    win;
  logic                    clear_seen;
  logic                    tracked_bit_old;

  assign tracked_bit_old = rsp.old_bits[bit_index];
  assign win = rsp_valid && tracked_r[rsp.tag] && sets_r[rsp.tag] && !tracked_bit_old;
  assign clear_seen = rsp_valid && tracked_r[rsp.tag] && clears_r[rsp.tag];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracked_r <= '0;
      sets_r    <= '0;
      clears_r  <= '0;
      won_r     <= 1'b0;
    end else begin
      if (fire) begin
        tracked_r[i_req.tag] <= (i_req.mac == key_mac[0]) && (i_req.seq == key_seq[0]);
        sets_r[i_req.tag]    <= (i_req.op == DUP_OP_SET) && i_req.mask[bit_index];
        clears_r[i_req.tag]  <= (i_req.op == DUP_OP_CLEAR) && i_req.mask[bit_index];
      end
      if (win) begin
        won_r <= 1'b1;
      end else if (clear_seen) begin
        won_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  always_comb begin
    if (i_rst_n) begin
      assert (!(win && won_r));
    end
  end

  always_comb begin
    if (i_rst_n) begin
      cover (rsp_valid && tracked_r[rsp.tag] && sets_r[rsp.tag] && won_r);
    end
  end

endmodule
