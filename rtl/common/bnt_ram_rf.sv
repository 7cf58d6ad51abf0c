// Register file with one read and one write port, ASAP7 fakeregfile tiles of 32 words or flops.
module bnt_ram_rf #(
    parameter int DEPTH = 32,
    parameter int WIDTH = 46
) (
    input  logic                     i_clk,
    input  logic                     i_re,
    input  logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [        WIDTH-1:0] o_rdata,  // one cycle after i_re, old word on a write
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_waddr,
    input  logic [        WIDTH-1:0] i_wdata
);

  localparam int TILE_DEPTH = 32;
  localparam int TILE_WIDTH = 46;
  localparam bit USE_MACRO = DEPTH == TILE_DEPTH;
  localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int PAD_WIDTH = COLS * TILE_WIDTH;

  if (USE_MACRO) begin : g_macros

    // -------------------------------------------------------------------------
    // MACRO TILES
    // -------------------------------------------------------------------------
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

  end else begin : g_flops

    // -------------------------------------------------------------------------
    // FLOP ARRAY
    // -------------------------------------------------------------------------
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;

  end

endmodule
