// Simulation check bound into the duplicate table: one key never wins one bit twice in its window.
module bnt_dup_once_check
  import bnt_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input dup_req_t                  i_req,
    input logic                      i_fire,
    input logic      [DUP_TAG_W-1:0] i_rsp_tag,
    input dup_bits_t                 i_rsp_old_bits,
    input logic                      i_rsp_valid,
    input logic                      i_tick,
    input logic      [DUP_AGE_W-1:0] i_limit,
    input logic                      i_flush_busy,
    input logic                      i_evict          // a live entry is replaced now
);

  localparam int TAGS = 2 ** DUP_TAG_W;

  // ---------------------------------------------------------------------------
  // FOLLOWED KEY
  // ---------------------------------------------------------------------------
  // One key is followed from a request until anything that can end its entry
  // without a clear: an age tick, a change of the forget time, a flush or any
  // eviction. The next request then picks the key to follow.
  logic                      follow_r;
  logic      [    MAC_W-1:0] mac_r;
  logic      [    SEQ_W-1:0] seq_r;
  logic      [DUP_AGE_W-1:0] limit_r;
  logic      [     TAGS-1:0] tracked_r;
  dup_bits_t [     TAGS-1:0] sets_r;
  dup_bits_t [     TAGS-1:0] clears_r;
  dup_bits_t                 won_r;
  dup_bits_t                 win;
  dup_bits_t                 cleared;
  logic                      stop;
  logic                      same_key;
  logic                      start;

  assign stop = i_tick || i_flush_busy || i_evict || (i_limit != limit_r) || (i_limit == '0);
  assign same_key = (i_req.mac == mac_r) && (i_req.seq == seq_r);
  assign start = !follow_r && !stop && i_fire;

  always_comb begin
    win     = '0;
    cleared = '0;
    if (i_rsp_valid && tracked_r[i_rsp_tag]) begin
      win     = sets_r[i_rsp_tag] & ~i_rsp_old_bits;
      cleared = clears_r[i_rsp_tag];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || stop) begin
      follow_r  <= 1'b0;
      tracked_r <= '0;
      won_r     <= '0;
    end else begin
      if (start) begin
        follow_r <= 1'b1;
      end
      if (i_fire) begin
        tracked_r[i_req.tag] <= start || (follow_r && same_key);
        sets_r[i_req.tag]    <= (i_req.op == DUP_OP_SET) ? i_req.mask : '0;
        clears_r[i_req.tag]  <= (i_req.op == DUP_OP_CLEAR) ? i_req.mask : '0;
      end
      won_r <= (won_r | win) & ~cleared;
    end
  end

  always_ff @(posedge i_clk) begin
    limit_r <= i_limit;
    if (start) begin
      mac_r <= i_req.mac;
      seq_r <= i_req.seq;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_win_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || stop) (win & won_r) == '0);

endmodule

bind bnt_dup bnt_dup_once_check u_once_check (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_req         (i_req),
    .i_fire        (fire),
    .i_rsp_tag     (o_rsp.tag),
    .i_rsp_old_bits(o_rsp.old_bits),
    .i_rsp_valid   (o_rsp_valid),
    .i_tick        (tick),
    .i_limit       (limit_r),
    .i_flush_busy  (o_flush_busy),
    .i_evict       (s3_r.valid && !s3_r.scrub && allocate && !any_free)
);
