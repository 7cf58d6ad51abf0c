// Simulation check bound into every FIFO: each accepted word leaves once, in order.
module bnt_fifo_order_check #(
    parameter int WIDTH   = 8,
    parameter int DEPTH   = 4,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_clear,
    input logic               i_push,
    input logic [  WIDTH-1:0] i_data,
    input logic               i_pop,
    input logic [  WIDTH-1:0] i_head,
    input logic               i_empty,
    input logic               i_full,
    input logic [COUNT_W-1:0] i_count
);

  localparam int PTR_W = $clog2(DEPTH);

  // ---------------------------------------------------------------------------
  // REFERENCE QUEUE
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] word_r[DEPTH];
  logic [PTR_W-1:0] first_r;
  logic [COUNT_W-1:0] count_r;
  logic accept;
  logic leave;
  logic [PTR_W-1:0] last;

  assign leave  = i_pop && (count_r != '0);
  assign accept = i_push && ((count_r != COUNT_W'(DEPTH)) || i_pop);
  assign last   = PTR_W'((int'(first_r) + int'(count_r)) % DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      first_r <= '0;
      count_r <= '0;
    end else begin
      if (leave) begin
        first_r <= PTR_W'((int'(first_r) + 1) % DEPTH);
      end
      count_r <= count_r + COUNT_W'(accept) - COUNT_W'(leave);
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      word_r[last] <= i_data;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_count == count_r);
  a_flags_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_empty == (count_r == '0)) && (i_full == (count_r == COUNT_W'(DEPTH))));
  a_head_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      (count_r != '0) |-> (i_head === word_r[first_r]));

endmodule

bind bnt_fifo bnt_fifo_order_check #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_order_check (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(i_clear),
    .i_push (i_push),
    .i_data (i_data),
    .i_pop  (i_pop),
    .i_head (o_data),
    .i_empty(o_empty),
    .i_full (o_full),
    .i_count(o_count)
);
