// Cover points of supervision, the node table and the proxy table, bound into the node.
module bnt_sup_cover
  import bnt_pkg::*;
  import bnt_ptp_pkg::*;
  import bnt_cfg_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    input mode_e                               i_mode,         // active mode
    input logic                                i_sup_gen_fire,
    input gen_req_t                            i_sup_gen_req,
    input logic                                i_sup_sent,
    input logic                                i_sup_rx,
    input nt_learn_t    [     NUM_RING-1:0]    i_learn,
    input logic         [     NUM_RING-1:0]    i_learn_valid,
    input node_ev_t                            i_node_ev,
    input logic                                i_node_tick,
    input logic         [ NODE_COUNT_W-1:0]    i_node_count,
    input logic         [PROXY_COUNT_W-1:0]    i_proxy_count,
    input nt_cmd_t                             i_nt_cmd
);

  // ---------------------------------------------------------------------------
  // SUPERVISION ROUNDS
  // ---------------------------------------------------------------------------
  covergroup cg_sup_round with function sample (mode_e mode, egress_mask_t egress);
    cp_mode: coverpoint mode {
      bins danh = {MODE_DANH};
      bins danp = {MODE_DANP};
      bins hsr_san = {MODE_HSR_SAN};
      bins hsr_prp = {MODE_HSR_PRP};
    }
    cp_egress: coverpoint egress {
      bins a_and_b = {3'b011};
      bins a_only = {3'b001};
      bins b_only = {3'b010};
    }
    x_mode_egress: cross cp_mode, cp_egress;
  endgroup

  cg_sup_round sup_round = new();

  always @(posedge i_clk) begin
    if (i_rst_n && i_sup_gen_fire) sup_round.sample(i_mode, i_sup_gen_req.egress);
  end

  c_sup_sent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_sup_sent);
  c_sup_rx :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_sup_rx);

  // ---------------------------------------------------------------------------
  // NODE TABLE
  // ---------------------------------------------------------------------------
  covergroup cg_node_learn with function sample (port_e port, node_type_e node_type, logic sup);
    cp_port: coverpoint port {
      bins a = {PORT_A};
      bins b = {PORT_B};
    }
    cp_type: coverpoint node_type {
      bins danh = {NODE_DANH};
      bins danp = {NODE_DANP};
      bins vdan = {NODE_VDAN};
      bins redbox = {NODE_REDBOX};
    }
    cp_sup: coverpoint sup {
      bins data = {0};
      bins supervision = {1};
    }
    x_port_sup: cross cp_port, cp_sup;
  endgroup

  cg_node_learn node_learn = new();

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int r = 0; r < NUM_RING; r++) begin
        if (i_learn_valid[r]) node_learn.sample(port_e'(r), i_learn[r].node_type, i_learn[r].sup);
      end
    end
  end

  c_node_added :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_node_ev.added);
  c_node_aged_out :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_node_ev.removed);
  c_path_lost_a :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_node_ev.path_lost[0]);
  c_path_lost_b :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_node_ev.path_lost[1]);
  c_node_set_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_node_ev.full);
  c_node_table_emptied :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_node_count) != '0 && i_node_count == '0);
  c_node_tick :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_node_tick);
  c_read_index :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_nt_cmd.read_index);
  c_read_mac :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_nt_cmd.read_mac);

  // ---------------------------------------------------------------------------
  // PROXY TABLE
  // ---------------------------------------------------------------------------
  // A full proxy table replaces its entries round-robin, which is its only eviction.
  c_proxy_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_proxy_count == PROXY_COUNT_W'(PROXY_ENTRIES));

endmodule

bind bnt_node bnt_sup_cover u_sup_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_mode        (fwd_status.mode_active),
    .i_sup_gen_fire(gen_valid[GEN_REQ_SUP] && gen_ready[GEN_REQ_SUP]),
    .i_sup_gen_req (gen_req[GEN_REQ_SUP]),
    .i_sup_sent    (sup_sent),
    .i_sup_rx      (sup_rx),
    .i_learn       (nt_learn),
    .i_learn_valid (nt_learn_valid),
    .i_node_ev     (node_ev),
    .i_node_tick   (node_tick),
    .i_node_count  (node_count),
    .i_proxy_count (proxy_count),
    .i_nt_cmd      (cfg.nt_cmd)
);
