// Formal stand-in for the single-port RAM wrapper that keeps one watched address.
module bnt_ram_sp #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 64
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  // The watched address is taken from a free value in the first cycle and
  // held. Reads of any other address return free data, so nothing a proof of
  // the watched address relies on can come from another one. Both free values
  // are left undriven, and the proof flow makes undriven nets free inputs.
  logic [$clog2(DEPTH)-1:0] pick;
  logic [WIDTH-1:0] other;
  logic first_r = 1'b1;
  logic [$clog2(DEPTH)-1:0] watch_r;
  logic [$clog2(DEPTH)-1:0] watch;
  logic [WIDTH-1:0] word_r;
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (first_r) watch_r <= pick;
  end

  assign watch = first_r ? pick : watch_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        if (i_addr == watch) word_r <= i_wdata;
      end else begin
        rdata_r <= (i_addr == watch) ? word_r : other;
      end
    end
  end

  assign o_rdata = rdata_r;

endmodule
