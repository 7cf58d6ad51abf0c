// Data parts of the PTP context table: two register files and their write ports.
module bnt_tc_store
  import bnt_pkg::*;
  import bnt_tc_pkg::*;
(
    input  logic                                  i_clk,
    input  logic     [  NUM_WR-1:0]               i_base_req,
    input  ptp_ctx_t [  NUM_WR-1:0]               i_base_ctx,
    input  logic     [  NUM_WR-1:0][  BASE_W-1:0] i_base_data,
    output logic     [  NUM_WR-1:0]               o_base_grant,
    input  logic     [  NUM_WR-1:0]               i_origin_req,
    input  ptp_ctx_t [  NUM_WR-1:0]               i_origin_ctx,
    input  logic     [  NUM_WR-1:0][ORIGIN_W-1:0] i_origin_data,
    output logic     [  NUM_WR-1:0]               o_origin_grant,
    input  logic                                  i_rd_en,
    input  ptp_ctx_t                              i_rd_ctx,
    output logic     [  BASE_W-1:0]               o_base,          // a cycle after i_rd_en
    output logic     [ORIGIN_W-1:0]               o_origin
);

  // ---------------------------------------------------------------------------
  // WRITE PORTS
  // ---------------------------------------------------------------------------
  localparam int WR_C = int'(PORT_C);

  // Fixed priority: the fold, the generator, C, then the ring ports in order. The fold
  // and the generator write both parts, so both land in the same cycle. C goes ahead of
  // the ring ports because its records can come four cycles apart, while a fold or a
  // generator take comes at most once in four cycles. A write of C then lands within
  // two cycles, before the next record of C can replace it.
  function automatic logic [NUM_WR-1:0] grant(input logic [NUM_WR-1:0] req);
    grant = '0;
    if (req[WR_FOLD]) begin
      grant[WR_FOLD] = 1'b1;
    end else if (req[WR_GEN]) begin
      grant[WR_GEN] = 1'b1;
    end else if (req[WR_C]) begin
      grant[WR_C] = 1'b1;
    end else begin
      for (int p = NUM_RING - 1; p >= 0; p--) begin
        if (req[p]) begin
          grant = NUM_WR'(1) << p;
        end
      end
    end
  endfunction

  logic                    base_we;
  ptp_ctx_t                base_waddr;
  logic     [  BASE_W-1:0] base_wdata;
  logic                    origin_we;
  ptp_ctx_t                origin_waddr;
  logic     [ORIGIN_W-1:0] origin_wdata;

  assign o_base_grant   = grant(i_base_req);
  assign o_origin_grant = grant(i_origin_req);

  always_comb begin
    base_we      = |o_base_grant;
    base_waddr   = '0;
    base_wdata   = '0;
    origin_we    = |o_origin_grant;
    origin_waddr = '0;
    origin_wdata = '0;
    for (int s = 0; s < NUM_WR; s++) begin
      if (o_base_grant[s]) begin
        base_waddr = i_base_ctx[s];
        base_wdata = i_base_data[s];
      end
      if (o_origin_grant[s]) begin
        origin_waddr = i_origin_ctx[s];
        origin_wdata = i_origin_data[s];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REGISTER FILES
  // ---------------------------------------------------------------------------
  bnt_ram_rf #(
      .WIDTH(BASE_W)
  ) u_base_ram (
      .i_clk  (i_clk),
      .i_re   (i_rd_en),
      .i_raddr(i_rd_ctx),
      .o_rdata(o_base),
      .i_we   (base_we),
      .i_waddr(base_waddr),
      .i_wdata(base_wdata)
  );

  bnt_ram_rf #(
      .WIDTH(ORIGIN_W)
  ) u_origin_ram (
      .i_clk  (i_clk),
      .i_re   (i_rd_en),
      .i_raddr(i_rd_ctx),
      .o_rdata(o_origin),
      .i_we   (origin_we),
      .i_waddr(origin_waddr),
      .i_wdata(origin_wdata)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    a_table_fits_tiles :
    assert (PTP_CTX_ENTRIES == 32)
    else $error("the register files hold 32 entries");
  end

  a_base_grant_one :
  assert property (@(posedge i_clk) $onehot0(o_base_grant));
  a_origin_grant_one :
  assert property (@(posedge i_clk) $onehot0(o_origin_grant));
`endif

endmodule
