// Asynchronous FIFO with Gray pointers, flop storage and a two-sided reset handshake.
module bnt_cdc_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH_LOG2 = 3
) (
    input  logic                i_wr_clk,
    input  logic                i_wr_rst_n,
    input  logic                i_wr_valid,
    output logic                o_wr_ready,
    input  logic [   WIDTH-1:0] i_wr_data,
    output logic                o_wr_active,
    input  logic                i_rd_clk,
    input  logic                i_rd_rst_n,
    output logic                o_rd_valid,
    input  logic                i_rd_ready,
    output logic [   WIDTH-1:0] o_rd_data,
    output logic                o_rd_active,
    output logic [DEPTH_LOG2:0] o_rd_level
);

  localparam int DEPTH = 2 ** DEPTH_LOG2;
  localparam int PTR_W = DEPTH_LOG2 + 1;

  typedef logic [PTR_W-1:0] ptr_t;

  function automatic ptr_t bin_to_gray(ptr_t value);
    return value ^ (value >> 1);
  endfunction

  function automatic ptr_t gray_to_bin(ptr_t value);
    ptr_t result;
    result[PTR_W-1] = value[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      result[i] = result[i+1] ^ value[i];
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // RESET HANDSHAKE
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // only the handshake is used, the pulse input is tied low
  logic unused_pulse;
  /* verilator lint_on UNUSEDSIGNAL */

  bnt_sync_pulse u_handshake (
      .i_src_clk   (i_wr_clk),
      .i_src_rst_n (i_wr_rst_n),
      .i_src_pulse (1'b0),
      .o_src_active(o_wr_active),
      .i_dst_clk   (i_rd_clk),
      .i_dst_rst_n (i_rd_rst_n),
      .o_dst_pulse (unused_pulse),
      .o_dst_active(o_rd_active)
  );

  // ---------------------------------------------------------------------------
  // STORAGE
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] mem_r[DEPTH];

  // ---------------------------------------------------------------------------
  // WRITE SIDE
  // ---------------------------------------------------------------------------
  ptr_t wr_bin_r;
  ptr_t wr_bin_nxt;
  ptr_t wr_gray_r;
  ptr_t rd_gray_meta_r;  // in the write domain
  ptr_t rd_gray_sync_r;
  ptr_t rd_bin_seen;
  logic wr_full;
  logic wr_fire;

  ptr_t rd_bin_r;
  ptr_t rd_bin_nxt;
  ptr_t rd_gray_r;
  ptr_t wr_gray_meta_r;  // in the read domain
  ptr_t wr_gray_sync_r;
  ptr_t wr_gray_seen_r;
  ptr_t rd_level;
  logic rd_fire;

  always_ff @(posedge i_wr_clk) begin : wr_sync_flops
    if (!i_wr_rst_n) begin
      rd_gray_meta_r <= '0;
      rd_gray_sync_r <= '0;
    end else begin
      rd_gray_meta_r <= rd_gray_r;
      rd_gray_sync_r <= rd_gray_meta_r;
    end
  end

  assign rd_bin_seen = gray_to_bin(rd_gray_sync_r);
  assign wr_full     = (wr_bin_r - rd_bin_seen) >= ptr_t'(DEPTH);
  assign o_wr_ready  = o_wr_active & ~wr_full;
  assign wr_fire     = i_wr_valid & o_wr_ready;

  always_comb begin
    wr_bin_nxt = wr_bin_r + ptr_t'(wr_fire);
    if (!o_wr_active) begin
      wr_bin_nxt = '0;
    end
  end

  always_ff @(posedge i_wr_clk) begin
    if (!i_wr_rst_n) begin
      wr_bin_r  <= '0;
      wr_gray_r <= '0;
    end else begin
      wr_bin_r  <= wr_bin_nxt;
      wr_gray_r <= bin_to_gray(wr_bin_nxt);
    end
  end

  always_ff @(posedge i_wr_clk) begin
    if (wr_fire) begin
      mem_r[wr_bin_r[DEPTH_LOG2-1:0]] <= i_wr_data;
    end
  end

  // ---------------------------------------------------------------------------
  // READ SIDE
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_rd_clk) begin : rd_sync_flops
    if (!i_rd_rst_n) begin
      wr_gray_meta_r <= '0;
      wr_gray_sync_r <= '0;
    end else begin
      wr_gray_meta_r <= wr_gray_r;
      wr_gray_sync_r <= wr_gray_meta_r;
    end
  end

  // The write pointer takes one flop more than the handshake's peer level. A write reset
  // moves the pointer by more than one bit, and this way the jump only arrives after
  // o_rd_active has dropped. A written word is valid to the reader from the third read
  // edge after the write edge (the fourth when the first edge misses the pointer).
  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) begin
      wr_gray_seen_r <= '0;
    end else begin
      wr_gray_seen_r <= wr_gray_sync_r;
    end
  end

  assign rd_level   = gray_to_bin(wr_gray_seen_r) - rd_bin_r;
  assign o_rd_level = o_rd_active ? rd_level : '0;
  assign o_rd_valid = o_rd_active & (rd_level != '0);
  assign rd_fire    = o_rd_valid & i_rd_ready;
  assign o_rd_data  = mem_r[rd_bin_r[DEPTH_LOG2-1:0]];

  always_comb begin
    rd_bin_nxt = rd_bin_r + ptr_t'(rd_fire);
    if (!o_rd_active) begin
      rd_bin_nxt = '0;
    end
  end

  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) begin
      rd_bin_r  <= '0;
      rd_gray_r <= '0;
    end else begin
      rd_bin_r  <= rd_bin_nxt;
      rd_gray_r <= bin_to_gray(rd_bin_nxt);
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_wr_no_overflow :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n)
    wr_fire |-> (wr_bin_r - rd_bin_seen) < ptr_t'(DEPTH));
  a_rd_level_bound :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n)
    o_rd_active |-> rd_level <= ptr_t'(DEPTH));
  a_rd_valid_stable :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n)
    o_rd_valid && !i_rd_ready && o_rd_active |=> o_rd_valid || !o_rd_active);
  a_rd_data_stable :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n)
    o_rd_valid && !i_rd_ready && o_rd_active ##1 o_rd_active |-> $stable(
      o_rd_data
  ));
  a_wr_gray_one_step :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n) o_wr_active && $past(
      o_wr_active
  ) |-> $countones(
      wr_gray_r ^ $past(wr_gray_r)
  ) <= 1);
  a_rd_gray_one_step :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) o_rd_active && $past(
      o_rd_active
  ) |-> $countones(
      rd_gray_r ^ $past(rd_gray_r)
  ) <= 1);
`endif

endmodule
