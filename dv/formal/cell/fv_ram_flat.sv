// Formal stand-in for the single-port RAM wrapper with its words in one flat register.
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

  // Same timing as the flop array of the wrapper, but a packed array, so that a
  // harness can read every word.
  logic [DEPTH-1:0][WIDTH-1:0] mem_r;
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem_r[i_addr] <= i_wdata;
      end else begin
        rdata_r <= mem_r[i_addr];
      end
    end
  end

  assign o_rdata = rdata_r;

endmodule
