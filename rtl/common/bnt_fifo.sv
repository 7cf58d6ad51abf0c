// Same-clock FIFO in flops.
module bnt_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,  // at least 2
    parameter bit HEAD_REG = 1'b0,  // head from a flop, for a consumer with a long path
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_clear,  // drops every entry, takes priority over push
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_full,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_data,  // head, valid while o_empty is low
    output logic               o_empty,
    output logic [COUNT_W-1:0] o_count
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic push;
  logic pop;

  assign push = i_push && (count_r != COUNT_W'(DEPTH) || i_pop);
  assign pop  = i_pop && (count_r != '0);

  // ---------------------------------------------------------------------------
  // POINTERS
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= (wr_ptr_r == LAST) ? '0 : wr_ptr_r + PTR_W'(1);
      end
      if (pop) begin
        rd_ptr_r <= (rd_ptr_r == LAST) ? '0 : rd_ptr_r + PTR_W'(1);
      end
      count_r <= count_r + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // ---------------------------------------------------------------------------
  // STORAGE
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  // ---------------------------------------------------------------------------
  // HEAD
  // ---------------------------------------------------------------------------
  // The head flop is loaded with the entry that the read pointer will point to, or with
  // the input word when no entry is left after the pop, so it equals mem_r[rd_ptr_r]
  // whenever the FIFO holds a word. The choice leaves out the push, which comes late from
  // the producer and would otherwise select every bit.
  if (HEAD_REG) begin : g_head_reg
    logic [PTR_W-1:0] rd_ptr_nxt;
    logic             drained;  // nothing left after the pop
    logic [WIDTH-1:0] head_r;

    assign rd_ptr_nxt = !pop ? rd_ptr_r : (rd_ptr_r == LAST) ? '0 : rd_ptr_r + PTR_W'(1);
    assign drained    = (count_r == COUNT_W'(pop));

    always_ff @(posedge i_clk) begin
      if (drained) begin
        head_r <= i_data;
      end else begin
        head_r <= mem_r[rd_ptr_nxt];
      end
    end

    assign o_data = head_r;
  end else begin : g_head_mem
    assign o_data = mem_r[rd_ptr_r];
  end

  assign o_empty = (count_r == '0);
  assign o_full  = (count_r == COUNT_W'(DEPTH));
  assign o_count = count_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $fatal(1, "bnt_fifo: DEPTH must be at least 2");
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_push && o_full |-> i_pop);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_pop |-> !o_empty);

  // Compared with === because entries may carry unused fields that were never loaded
  a_head_is_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    !o_empty |-> (o_data === mem_r[rd_ptr_r]));

  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));
`endif

endmodule
