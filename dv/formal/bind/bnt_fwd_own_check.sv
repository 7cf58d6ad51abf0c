// Simulation check bound into the forwarding engine: no own frame is reserved for a ring port.
module bnt_fwd_own_check
  import bnt_pkg::*;
  import bnt_fwd_pkg::*;
(
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input logic    [        MAC_W-1:0]            i_own_mac,
    input mode_e                                  i_mode,         // active mode
    input logic    [  NUM_INGRESS-1:0]            i_wr_start,
    input logic    [  NUM_INGRESS-1:0]            i_wr_admit,
    input handle_t [  NUM_INGRESS-1:0]            i_wr_handle,
    input logic    [     NUM_RING-1:0][MAC_W-1:0] i_hdr_sa,
    input logic    [     NUM_RING-1:0]            i_hdr_valid,
    input logic    [PROXY_ENTRIES-1:0]            i_proxy_valid,
    input logic    [PROXY_ENTRIES-1:0][MAC_W-1:0] i_proxy_mac,
    input logic                                   i_rsv_valid,
    input port_e                                  i_rsv_port,
    input handle_t                                i_rsv_handle
);

  localparam int COUNT_W = CTX_W + 1;

  // ---------------------------------------------------------------------------
  // OWN FRAMES BY HANDLE
  // ---------------------------------------------------------------------------
  // A handle names one stored frame until the buffer frees it, so the own bit
  // is written when a frame starts and again at its header decision.
  logic    [NUM_CELLS-1:0]                own_r;
  logic    [ NUM_RING-1:0][  COUNT_W-1:0] start_count_r;
  logic    [ NUM_RING-1:0][  COUNT_W-1:0] hdr_count_r;
  logic    [ NUM_RING-1:0][CTX_DEPTH-1:0] admit_r;
  handle_t [ NUM_RING-1:0][CTX_DEPTH-1:0] handle_r;
  logic    [ NUM_RING-1:0]                decide_r;
  logic    [ NUM_RING-1:0][    MAC_W-1:0] sa_r;
  logic    [ NUM_RING-1:0]                own_source;
  logic    [ NUM_RING-1:0][    CTX_W-1:0] decide_index;

  for (genvar p = 0; p < NUM_RING; p++) begin : g_ring
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        start_count_r[p] <= '0;
        hdr_count_r[p]   <= '0;
        decide_r[p]      <= 1'b0;
      end else begin
        start_count_r[p] <= start_count_r[p] + COUNT_W'(i_wr_start[p]);
        hdr_count_r[p]   <= hdr_count_r[p] + COUNT_W'(i_hdr_valid[p]);
        decide_r[p]      <= i_hdr_valid[p];
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_wr_start[p]) begin
        admit_r[p][start_count_r[p][CTX_W-1:0]]  <= i_wr_admit[p];
        handle_r[p][start_count_r[p][CTX_W-1:0]] <= i_wr_handle[p];
      end
      if (i_hdr_valid[p]) begin
        sa_r[p] <= i_hdr_sa[p];
      end
    end

    always_comb begin
      own_source[p] = (sa_r[p] == i_own_mac);
      if (i_mode == MODE_HSR_SAN) begin
        for (int e = 0; e < PROXY_ENTRIES; e++) begin
          own_source[p] |= i_proxy_valid[e] && (i_proxy_mac[e] == sa_r[p]);
        end
      end
    end

    assign decide_index[p] = CTX_W'(hdr_count_r[p] - 1'b1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_r <= '0;
    end else begin
      for (int p = 0; p < NUM_INGRESS; p++) begin
        if (i_wr_start[p] && i_wr_admit[p]) begin
          own_r[i_wr_handle[p]] <= 1'b0;
        end
      end
      for (int p = 0; p < NUM_RING; p++) begin
        if (decide_r[p] && admit_r[p][decide_index[p]]) begin
          own_r[handle_r[p][decide_index[p]]] <= own_source[p];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_own_not_to_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rsv_valid && ((i_rsv_port == PORT_A) || (i_rsv_port == PORT_B))) |-> !own_r[i_rsv_handle]);

endmodule

bind bnt_fwd bnt_fwd_own_check u_own_check (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_own_mac    (i_cfg.own_mac),
    .i_mode       (mode_r),
    .i_wr_start   (i_wr_start),
    .i_wr_admit   (i_wr_admit),
    .i_wr_handle  (i_wr_handle),
    .i_hdr_sa     ({i_hdr[PORT_B].sa, i_hdr[PORT_A].sa}),
    .i_hdr_valid  (i_hdr_valid[NUM_RING-1:0]),
    .i_proxy_valid(u_proxy.valid_r),
    .i_proxy_mac  (u_proxy.mac_r),
    .i_rsv_valid  (o_rsv_valid),
    .i_rsv_port   (o_rsv_req.port),
    .i_rsv_handle (o_rsv_req.desc.handle)
);
