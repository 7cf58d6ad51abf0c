// Toggle pulse synchronizer with a two-sided reset handshake.
module bnt_sync_pulse (
    input  logic i_src_clk,
    input  logic i_src_rst_n,
    input  logic i_src_pulse,
    output logic o_src_active,
    input  logic i_dst_clk,
    input  logic i_dst_rst_n,
    output logic o_dst_pulse,
    output logic o_dst_active
);

  // Each side raises its up level after reset once it sees that the other side has
  // seen it low, and acknowledges the other side's up level. A side is active when it is
  // up, sees the peer up and sees the peer acknowledge it. A reset of either side takes
  // both sides inactive before either can come back.

  // ---------------------------------------------------------------------------
  // SOURCE SIDE
  // ---------------------------------------------------------------------------
  logic src_up_r;
  logic src_ack_r;
  logic src_active_r;
  logic src_toggle_r;
  logic src_peer_meta_r;  // dst up
  logic src_peer_r;
  logic src_echo_meta_r;  // dst ack
  logic src_echo_r;

  logic dst_up_r;
  logic dst_ack_r;
  logic dst_active_r;
  logic dst_armed_r;
  logic dst_last_r;
  logic dst_peer_meta_r;  // src up
  logic dst_peer_r;
  logic dst_echo_meta_r;  // src ack
  logic dst_echo_r;
  logic dst_toggle_meta_r;
  logic dst_toggle_sync_r;
  logic dst_toggle_r;

  always_ff @(posedge i_src_clk) begin : src_sync_flops
    if (!i_src_rst_n) begin
      src_peer_meta_r <= 1'b0;
      src_peer_r      <= 1'b0;
      src_echo_meta_r <= 1'b1;
      src_echo_r      <= 1'b1;
    end else begin
      src_peer_meta_r <= dst_up_r;
      src_peer_r      <= src_peer_meta_r;
      src_echo_meta_r <= dst_ack_r;
      src_echo_r      <= src_echo_meta_r;
    end
  end

  // The toggle level is cleared only by the source reset and held while inactive, so the
  // only toggle edges the destination can see are real pulses and that reset.
  always_ff @(posedge i_src_clk) begin
    if (!i_src_rst_n) begin
      src_up_r     <= 1'b0;
      src_ack_r    <= 1'b0;
      src_active_r <= 1'b0;
      src_toggle_r <= 1'b0;
    end else begin
      src_up_r     <= src_up_r | ~src_echo_r;
      src_ack_r    <= src_peer_r;
      src_active_r <= src_up_r & src_peer_r & src_echo_r;
      src_toggle_r <= src_toggle_r ^ (i_src_pulse & o_src_active);
    end
  end

  assign o_src_active = src_active_r & src_peer_r;

  // ---------------------------------------------------------------------------
  // DESTINATION SIDE
  // ---------------------------------------------------------------------------
  // The toggle passes one flop more than the peer level, so a toggle change caused by a
  // source reset always arrives after the peer level has dropped. o_dst_pulse is high in
  // the cycle that starts at the third destination edge after the source edge that took
  // the pulse (the fourth when the first edge misses the toggle), which is 2.5
  // destination periods after it on average. Source pulses must be at least three
  // destination periods apart.
  always_ff @(posedge i_dst_clk) begin : dst_sync_flops
    if (!i_dst_rst_n) begin
      dst_peer_meta_r   <= 1'b0;
      dst_peer_r        <= 1'b0;
      dst_echo_meta_r   <= 1'b1;
      dst_echo_r        <= 1'b1;
      dst_toggle_meta_r <= 1'b0;
      dst_toggle_sync_r <= 1'b0;
    end else begin
      dst_peer_meta_r   <= src_up_r;
      dst_peer_r        <= dst_peer_meta_r;
      dst_echo_meta_r   <= src_ack_r;
      dst_echo_r        <= dst_echo_meta_r;
      dst_toggle_meta_r <= src_toggle_r;
      dst_toggle_sync_r <= dst_toggle_meta_r;
    end
  end

  // Pulses are accepted once this side is up and sees the source up, one cycle before
  // the source can turn active, so no pulse sent while the source is active is lost.
  always_ff @(posedge i_dst_clk) begin
    if (!i_dst_rst_n) begin
      dst_up_r     <= 1'b0;
      dst_ack_r    <= 1'b0;
      dst_active_r <= 1'b0;
      dst_armed_r  <= 1'b0;
      dst_toggle_r <= 1'b0;
      dst_last_r   <= 1'b0;
    end else begin
      dst_up_r     <= dst_up_r | ~dst_echo_r;
      dst_ack_r    <= dst_peer_r;
      dst_active_r <= dst_up_r & dst_peer_r & dst_echo_r;
      dst_armed_r  <= dst_up_r & dst_peer_r;
      dst_toggle_r <= dst_toggle_sync_r;
      dst_last_r   <= dst_toggle_r;
    end
  end

  assign o_dst_active = dst_active_r & dst_peer_r;
  assign o_dst_pulse  = (dst_toggle_r ^ dst_last_r) & dst_armed_r & dst_peer_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // A reset of one edge is released at the edge that samples it, where disable iff no
  // longer holds, so the checks across an edge start only with the reset seen high.
  a_src_up_holds :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n)
    i_src_rst_n && src_up_r |=> src_up_r);
  a_dst_up_holds :
  assert property (@(posedge i_dst_clk) disable iff (!i_dst_rst_n)
    i_dst_rst_n && dst_up_r |=> dst_up_r);
  a_src_active_up :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n) o_src_active |-> src_up_r);
  a_dst_active_up :
  assert property (@(posedge i_dst_clk) disable iff (!i_dst_rst_n) o_dst_active |-> dst_up_r);
  a_dst_pulse_armed :
  assert property (@(posedge i_dst_clk) disable iff (!i_dst_rst_n) o_dst_pulse |-> dst_up_r);
`endif

endmodule
