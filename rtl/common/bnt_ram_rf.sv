// Register file of 32 words with one read and one write port, on ASAP7 fakeregfile tiles.
module bnt_ram_rf #(
    parameter int WIDTH = 46
) (
    input  logic             i_clk,
    input  logic             i_re,
    input  logic [      4:0] i_raddr,
    output logic [WIDTH-1:0] o_rdata,  // one cycle after i_re, old word on a write
    input  logic             i_we,
    input  logic [      4:0] i_waddr,
    input  logic [WIDTH-1:0] i_wdata
);

  localparam int TILE_WIDTH = 46;
  localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int PAD_WIDTH = COLS * TILE_WIDTH;

  logic [PAD_WIDTH-1:0] wdata_pad;
  /* verilator lint_off UNUSEDSIGNAL */  // padding bits of the last column
  logic [PAD_WIDTH-1:0] rdata_pad;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wdata_pad = PAD_WIDTH'(i_wdata);

  for (genvar c = 0; c < COLS; c++) begin : g_tile
    fakeregfile_32x46 u_rf (
        .rdata_out(rdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
        .raddr_in (i_raddr),
        .ren_in   (i_re),
        .wdata_in (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
        .waddr_in (i_waddr),
        .wen_in   (i_we),
        .wmask_in ('1),
        .rclk     (i_clk),
        .wclk     (i_clk)
    );
  end

  assign o_rdata = rdata_pad[WIDTH-1:0];

endmodule
