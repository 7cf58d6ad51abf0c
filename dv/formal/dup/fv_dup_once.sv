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
  localparam int LATENCY = 4;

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
      .o_flush_busy  (flush_busy),
      .o_lre         ()
  );

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  // The age clock is stopped and the forget time is not zero, so entries
  // never age. Together with four keys this keeps every entry inside the
  // table window.
  logic [MAC_W-1:0] key_mac       [KEYS];
  logic [SEQ_W-1:0] key_seq       [KEYS];
  logic [      1:0] bit_index;
  logic             init_r = 1'b1;
  logic             key_ok;
  logic             fire;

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

  always_comb begin
    assume (i_rst_n == !init_r);
    assume (bit_index < 2'd3);
    assume (i_forget_ticks != '0);
    if (i_req_valid) begin
      assume (key_ok);
    end
  end

  // ---------------------------------------------------------------------------
  // TRACKING
  // ---------------------------------------------------------------------------
  // Requests on key 0 travel in a delay line that matches the response
  // latency, which is asserted below.
  logic [LATENCY-1:0]                fire_d;
  logic [LATENCY-1:0]                tracked_d;
  logic [LATENCY-1:0]                sets_d;  // test-and-set of the tracked bit
  logic [LATENCY-1:0]                clears_d;  // test-and-clear of the tracked bit
  logic [LATENCY-1:0][DUP_TAG_W-1:0] tag_d;
  logic                              won_r;  // a set of the tracked bit found it clear
  logic                              win;
  logic                              clear_seen;

  assign win = rsp_valid && tracked_d[LATENCY-1] && sets_d[LATENCY-1] && !rsp.old_bits[bit_index];
  assign clear_seen = rsp_valid && tracked_d[LATENCY-1] && clears_d[LATENCY-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fire_d    <= '0;
      tracked_d <= '0;
      sets_d    <= '0;
      clears_d  <= '0;
      tag_d     <= '0;
      won_r     <= 1'b0;
    end else begin
      fire_d <= {fire_d[LATENCY-2:0], fire};
      tracked_d <= {
        tracked_d[LATENCY-2:0], fire && (i_req.mac == key_mac[0]) && (i_req.seq == key_seq[0])
      };
      sets_d <= {sets_d[LATENCY-2:0], (i_req.op == DUP_OP_SET) && i_req.mask[bit_index]};
      clears_d <= {clears_d[LATENCY-2:0], (i_req.op == DUP_OP_CLEAR) && i_req.mask[bit_index]};
      tag_d <= {tag_d[LATENCY-2:0], i_req.tag};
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

  // Response latency, which the delay line relies on
  always_comb begin
    if (i_rst_n) begin
      assert (rsp_valid == fire_d[LATENCY-1]);
      assert (!rsp_valid || (rsp.tag == tag_d[LATENCY-1]));
    end
  end

  // A copy that finds the bit set, and a win again after a clear
  logic cleared_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cleared_r <= 1'b0;
    end else if (clear_seen && won_r) begin
      cleared_r <= 1'b1;
    end
  end

  always_comb begin
    if (i_rst_n) begin
      cover (rsp_valid && tracked_d[LATENCY-1] && sets_d[LATENCY-1] && won_r);
      cover (win && cleared_r);
    end
  end

endmodule
