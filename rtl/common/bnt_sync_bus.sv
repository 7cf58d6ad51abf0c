// Four-phase request and acknowledge crossing for a multi-bit value.
module bnt_sync_bus #(
    parameter int WIDTH = 8,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_src_clk,
    input  logic             i_src_rst_n,
    input  logic             i_src_valid,
    output logic             o_src_ready,
    input  logic [WIDTH-1:0] i_src_data,
    input  logic             i_dst_clk,
    input  logic             i_dst_rst_n,
    output logic             o_dst_valid,
    output logic [WIDTH-1:0] o_dst_data
);

  // The value is captured on the rising request only, and the request returns low
  // before the next one, so a reset of either side can drop a value but never deliver
  // a stale or repeated one. The source takes the acknowledge as high out of its reset
  // and waits to see it low, so a request never meets an old acknowledge.

  logic             src_req_r;
  logic [WIDTH-1:0] src_data_r;
  logic             src_ack_meta_r;
  logic             src_ack_r;
  logic             src_fire;

  logic             dst_ack_r;
  logic             dst_req_meta_r;
  logic             dst_req_r;
  logic             dst_valid_r;
  logic [WIDTH-1:0] dst_data_r;
  logic             dst_capture;

  // ---------------------------------------------------------------------------
  // SOURCE SIDE
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_src_clk) begin : src_sync_flops
    if (!i_src_rst_n) begin
      src_ack_meta_r <= 1'b1;
      src_ack_r      <= 1'b1;
    end else begin
      src_ack_meta_r <= dst_ack_r;
      src_ack_r      <= src_ack_meta_r;
    end
  end

  assign o_src_ready = ~src_req_r & ~src_ack_r;
  assign src_fire    = i_src_valid & o_src_ready;

  always_ff @(posedge i_src_clk) begin
    if (!i_src_rst_n) begin
      src_req_r <= 1'b0;
    end else if (src_fire) begin
      src_req_r <= 1'b1;
    end else if (src_ack_r) begin
      src_req_r <= 1'b0;
    end
  end

  // The held value is not reset. A request cut by a source reset may still be captured,
  // and it must then see the value that was accepted.
  always_ff @(posedge i_src_clk) begin
    if (src_fire) begin
      src_data_r <= i_src_data;
    end
  end

  // ---------------------------------------------------------------------------
  // DESTINATION SIDE
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_dst_clk) begin : dst_sync_flops
    if (!i_dst_rst_n) begin
      dst_req_meta_r <= 1'b0;
      dst_req_r      <= 1'b0;
    end else begin
      dst_req_meta_r <= src_req_r;
      dst_req_r      <= dst_req_meta_r;
    end
  end

  assign dst_capture = dst_req_r & ~dst_ack_r;

  always_ff @(posedge i_dst_clk) begin
    if (!i_dst_rst_n) begin
      dst_ack_r   <= 1'b0;
      dst_valid_r <= 1'b0;
      dst_data_r  <= RESET_VALUE;
    end else begin
      dst_ack_r   <= dst_req_r;
      dst_valid_r <= dst_capture;
      if (dst_capture) begin
        dst_data_r <= src_data_r;
      end
    end
  end

  assign o_dst_valid = dst_valid_r;
  assign o_dst_data  = dst_data_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_src_data_held :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n) src_req_r |=> $stable(
      src_data_r
  ));
  a_src_req_until_ack :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n)
    src_req_r && !src_ack_r |=> src_req_r);
  a_dst_valid_single :
  assert property (@(posedge i_dst_clk) disable iff (!i_dst_rst_n) o_dst_valid |=> !o_dst_valid);
`endif

endmodule
