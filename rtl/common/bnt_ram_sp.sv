// Single-port RAM, flops up to 4,096 bits and tiled ASAP7 fakeram macros above.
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

  localparam int FLOP_MAX_BITS = 4096;
  localparam bit USE_FLOPS = DEPTH * WIDTH <= FLOP_MAX_BITS;

  // ---------------------------------------------------------------------------
  // MACRO CHOICE
  // ---------------------------------------------------------------------------
  // Candidates, by index: fakeram7_2048x39, fakeram_256x64, fakeram_256x128,
  // fakeram7_256x32, fakeram_512x8. The tiling with the least area, counting a 2 um
  // placement halo on every side of each macro, wins, and the first one wins a tie.
  localparam int NUM_MACROS = 5;
  localparam int MACRO_DEPTH[NUM_MACROS] = '{2048, 256, 256, 256, 512};
  localparam int MACRO_WIDTH[NUM_MACROS] = '{39, 64, 128, 32, 8};
  localparam int MACRO_X_NM[NUM_MACROS] = '{20330, 16720, 16720, 8360, 4180};
  localparam int MACRO_Y_NM[NUM_MACROS] = '{166600, 42000, 84000, 42000, 42000};
  localparam int HALO_NM = 4000;

  function automatic longint tiling_cost(int macro_depth, int macro_width, int x_nm, int y_nm);
    int rows;
    int cols;
    longint tiles;
    longint tile_x;
    longint tile_y;
    rows   = (DEPTH + macro_depth - 1) / macro_depth;
    cols   = (WIDTH + macro_width - 1) / macro_width;
    tiles  = 64'(rows * cols);
    tile_x = 64'(x_nm + HALO_NM);
    tile_y = 64'(y_nm + HALO_NM);
    return tiles * tile_x * tile_y;
  endfunction

  function automatic int best_macro();
    int best;
    longint best_cost;
    longint cost;
    best = 0;
    best_cost = tiling_cost(MACRO_DEPTH[0], MACRO_WIDTH[0], MACRO_X_NM[0], MACRO_Y_NM[0]);
    for (int i = 1; i < NUM_MACROS; i++) begin
      cost = tiling_cost(MACRO_DEPTH[i], MACRO_WIDTH[i], MACRO_X_NM[i], MACRO_Y_NM[i]);
      if (cost < best_cost) begin
        best = i;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  localparam int MACRO = best_macro();
  localparam int TILE_DEPTH = MACRO_DEPTH[MACRO];
  localparam int TILE_WIDTH = MACRO_WIDTH[MACRO];
  localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam int PAD_WIDTH = COLS * TILE_WIDTH;

  if (USE_FLOPS) begin : g_flops

    // -------------------------------------------------------------------------
    // FLOP ARRAY
    // -------------------------------------------------------------------------
    logic [WIDTH-1:0] mem_r[DEPTH];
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

  end else begin : g_macros

    // -------------------------------------------------------------------------
    // MACRO TILES
    // -------------------------------------------------------------------------
    logic [ROW_W-1:0] row;
    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [PAD_WIDTH-1:0] wdata_pad;
    logic [PAD_WIDTH-1:0] tile_rdata[ROWS];
    /* verilator lint_off UNUSEDSIGNAL */  // padding bits of the last column
    logic [PAD_WIDTH-1:0] row_rdata;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [ROW_W-1:0] row_r;
    logic read_r;
    logic [WIDTH-1:0] hold_r;

    if (ROWS > 1) begin : g_row
      assign row = ROW_W'(i_addr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign row = '0;
    end

    assign tile_addr = TILE_ADDR_W'(i_addr);
    assign wdata_pad = PAD_WIDTH'(i_wdata);

    for (genvar r = 0; r < ROWS; r++) begin : g_tile_row
      logic tile_ce;
      assign tile_ce = i_en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_tile_col
        logic [TILE_WIDTH-1:0] tile_wd;
        logic [TILE_WIDTH-1:0] tile_rd;
        assign tile_wd = wdata_pad[c*TILE_WIDTH+:TILE_WIDTH];
        assign tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rd;

        if (MACRO == 0) begin : g_2048x39
          fakeram7_2048x39 u_ram (
              .clk    (i_clk),
              .ce_in  (tile_ce),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (tile_wd),
              .rd_out (tile_rd)
          );
        end else if (MACRO == 1) begin : g_256x64
          fakeram_256x64 u_ram (
              .clk    (i_clk),
              .ce_in  (tile_ce),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (tile_wd),
              .rd_out (tile_rd)
          );
        end else if (MACRO == 2) begin : g_256x128
          fakeram_256x128 u_ram (
              .clk    (i_clk),
              .ce_in  (tile_ce),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (tile_wd),
              .rd_out (tile_rd)
          );
        end else if (MACRO == 3) begin : g_256x32
          fakeram7_256x32 u_ram (
              .clk    (i_clk),
              .ce_in  (tile_ce),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (tile_wd),
              .rd_out (tile_rd)
          );
        end else begin : g_512x8
          fakeram_512x8 u_ram (
              .clk    (i_clk),
              .ce_in  (tile_ce),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (tile_wd),
              .rd_out (tile_rd)
          );
        end
      end
    end

    // Read select and hold. The macro output is not relied on after a write or an idle
    // cycle, so the last read word is kept in flops and shown until the next read.
    always_ff @(posedge i_clk) begin
      read_r <= i_en & ~i_we;
      if (i_en && !i_we) begin
        row_r <= row;
      end
    end

    assign row_rdata = tile_rdata[row_r];

    always_ff @(posedge i_clk) begin
      hold_r <= o_rdata;
    end

    assign o_rdata = read_r ? row_rdata[WIDTH-1:0] : hold_r;

  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> int'(i_addr) < DEPTH);
  a_controls_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}));
`endif

endmodule
