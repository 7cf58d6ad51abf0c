// Supervision frames of the node and node table learning from ring ports A and B.
module bnt_sup
  import bnt_pkg::*;
  import bnt_ptp_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_sup_en,
    input  logic      [NODE_FORGET_W-1:0] i_life_check,
    input  mode_e                         i_mode,
    input  logic      [        MAC_W-1:0] i_own_mac,
    input  logic                          i_tick,
    output logic                          o_gen_valid,
    input  logic                          i_gen_ready,
    output gen_req_t                      o_gen_req,
    input  logic                          i_gen_open,
    input  logic      [     NUM_RING-1:0] i_egress_held,
    input  speed_e    [     NUM_RING-1:0] i_speed,
    output logic      [PROXY_INDEX_W-1:0] o_proxy_index,
    input  logic                          i_proxy_valid,
    input  logic      [        MAC_W-1:0] i_proxy_mac,
    input  rx_word_t  [     NUM_RING-1:0] i_word,
    input  logic      [     NUM_RING-1:0] i_word_fire,
    input  hdr_rec_t  [     NUM_RING-1:0] i_hdr,
    input  logic      [     NUM_RING-1:0] i_hdr_valid,
    input  nt_note_t  [     NUM_RING-1:0] i_note,
    input  logic      [     NUM_RING-1:0] i_note_valid,
    output nt_learn_t [     NUM_RING-1:0] o_learn,
    output logic      [     NUM_RING-1:0] o_learn_valid,
    output logic                          o_sup_sent,
    output logic                          o_sup_rx
);

  // ---------------------------------------------------------------------------
  // SENDING
  // ---------------------------------------------------------------------------
  bnt_sup_tx u_tx (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sup_en     (i_sup_en),
      .i_life_check (i_life_check),
      .i_mode       (i_mode),
      .i_own_mac    (i_own_mac),
      .i_tick       (i_tick),
      .o_gen_valid  (o_gen_valid),
      .i_gen_ready  (i_gen_ready),
      .o_gen_req    (o_gen_req),
      .i_gen_open   (i_gen_open),
      .i_egress_held(i_egress_held),
      .i_speed      (i_speed),
      .o_proxy_index(o_proxy_index),
      .i_proxy_valid(i_proxy_valid),
      .i_proxy_mac  (i_proxy_mac),
      .o_sup_sent   (o_sup_sent)
  );

  // ---------------------------------------------------------------------------
  // LEARNING
  // ---------------------------------------------------------------------------
  logic [NUM_RING-1:0] sup_rx;

  for (genvar ring = 0; ring < NUM_RING; ring++) begin : g_rx
    bnt_sup_rx u_rx (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_own_mac    (i_own_mac),
        .i_word       (i_word[ring]),
        .i_word_fire  (i_word_fire[ring]),
        .i_hdr        (i_hdr[ring]),
        .i_hdr_valid  (i_hdr_valid[ring]),
        .i_note       (i_note[ring]),
        .i_note_valid (i_note_valid[ring]),
        .o_learn      (o_learn[ring]),
        .o_learn_valid(o_learn_valid[ring]),
        .o_sup_rx     (sup_rx[ring])
    );
  end

  // ---------------------------------------------------------------------------
  // SUP_RX STROBE
  // ---------------------------------------------------------------------------
  // The counter takes one strobe a cycle. When both ports count together, the second
  // strobe follows one cycle later. Notes of one port are a frame apart, so one owed
  // strobe is enough.
  logic owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= 1'b0;
    end else begin
      owed_r <= (sup_rx[0] && sup_rx[1]) || (owed_r && sup_rx != '0);
    end
  end

  assign o_sup_rx = owed_r || sup_rx != '0;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_owed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(owed_r && sup_rx[0] && sup_rx[1]))
  else $error("SUP_RX strobe lost: two owed in one cycle");
`endif

endmodule
