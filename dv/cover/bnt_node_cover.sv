// Cover points of frame handling, errors, modes, registers and interrupts, bound into the node.
module bnt_node_cover
  import bnt_pkg::*;
  import bnt_ptp_pkg::*;
  import bnt_cfg_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    input cfg_t                                i_cfg,
    input mode_e                               i_mode,         // active mode
    input logic                                i_mode_busy,
    input hdr_rec_t   [NUM_INGRESS-1:0]        i_hdr,
    input logic       [NUM_INGRESS-1:0]        i_hdr_valid,
    input eof_rec_t   [NUM_INGRESS-1:0]        i_eof,
    input logic       [NUM_INGRESS-1:0]        i_eof_valid,
    input logic                                i_rsv_valid,
    input enq_req_t                            i_rsv_req,
    input logic       [ NUM_EGRESS-1:0]        i_egress_idle,
    input logic       [ NUM_EGRESS-1:0]        i_cut_end,
    input logic       [ NUM_EGRESS-1:0]        i_cut_end_bad,
    input logic       [ NUM_EGRESS-1:0]        i_cut_tail,
    input logic       [ NUM_EGRESS-1:0]        i_cut_tail_bad,
    input logic       [   NUM_RING-1:0]        i_underrun,
    input logic       [ NUM_EGRESS-1:0]        i_tail_drop,
    input logic       [NUM_INGRESS-1:0]        i_adm_drop,
    input logic                                i_dup_req_valid,
    input logic                                i_dup_req_ready,
    input dup_req_t                            i_dup_req,
    input logic                                i_dup_rsp_valid,
    input dup_rsp_t                            i_dup_rsp,
    input stat_ev_t                            i_ev,
    input logic       [      IRQ_W-1:0]        i_irq_ev,
    input logic                                i_reboot_hold,
    input logic                                i_a_rx_clk,
    input logic                                i_a_rx_rst_n,
    input logic                                i_a_rx_dv,
    input logic                                i_b_rx_clk,
    input logic                                i_b_rx_rst_n,
    input logic                                i_b_rx_dv,
    input logic                                i_a_tx_clk,
    input logic                                i_a_tx_rst_n,
    input logic                                i_a_tx_en,
    input logic                                i_b_tx_clk,
    input logic                                i_b_tx_rst_n,
    input logic                                i_b_tx_en,
    input logic                                i_s_tvalid,
    input logic                                i_s_tready,
    input logic                                i_s_tlast,
    input logic                                i_m_tvalid,
    input logic                                i_m_tready,
    input logic                                i_m_tlast,
    input logic                                i_awvalid,
    input logic                                i_awready,
    input logic                                i_wvalid,
    input logic                                i_wready,
    input logic                                i_arvalid,
    input logic                                i_arready,
    input logic                                i_irq
);

  // ---------------------------------------------------------------------------
  // FRAMES AT THE HEADER DECISION
  // ---------------------------------------------------------------------------
  covergroup cg_frame_in with function sample (frame_class_e cls, port_e port, mode_e mode);
    cp_class: coverpoint cls {
      bins plain = {CLASS_PLAIN};
      bins supervision = {CLASS_SUPERVISION};
      bins link_local = {CLASS_LINK_LOCAL};
      bins ptp_event = {CLASS_PTP_EVENT};
      bins ptp_general = {CLASS_PTP_GENERAL};
      bins pdelay = {CLASS_PDELAY};
    }
    cp_ingress: coverpoint port {
      bins a = {PORT_A};
      bins b = {PORT_B};
      bins c = {PORT_C};
    }
    cp_mode: coverpoint mode {
      bins danh = {MODE_DANH};
      bins danp = {MODE_DANP};
      bins hsr_san = {MODE_HSR_SAN};
      bins hsr_prp = {MODE_HSR_PRP};
    }
    x_class_ingress_mode: cross cp_class, cp_ingress, cp_mode;
  endgroup

  covergroup cg_ring_speed with function sample (port_e port, speed_e speed);
    cp_port: coverpoint port {
      bins a = {PORT_A};
      bins b = {PORT_B};
    }
    cp_speed: coverpoint speed {
      bins s1000 = {SPEED_1000};
      bins s100 = {SPEED_100};
      bins s10 = {SPEED_10};
    }
    x_port_speed: cross cp_port, cp_speed;
  endgroup

  cg_frame_in frame_in = new();
  cg_ring_speed ring_speed = new();

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int p = 0; p < NUM_EGRESS; p++) begin
        if (i_hdr_valid[p]) begin
          frame_in.sample(i_hdr[p].cls, port_e'(p), i_mode);
        end
      end
      if (i_hdr_valid[PORT_A]) ring_speed.sample(PORT_A, i_cfg.speed_a);
      if (i_hdr_valid[PORT_B]) ring_speed.sample(PORT_B, i_cfg.speed_b);
    end
  end

  // ---------------------------------------------------------------------------
  // FRAMES AT THEIR END
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    TAGS_NONE,
    TAGS_VLAN,
    TAGS_HSR,
    TAGS_VLAN_HSR,
    TAGS_RCT,
    TAGS_VLAN_RCT
  } tags_e;

  covergroup cg_frame_end with function sample (
      logic [LEN_W-1:0] len, logic runt, logic oversize, tags_e tags, int errors
  );
    cp_length: coverpoint len iff (!runt && !oversize) {
      bins min = {60};
      bins padded = {[61 : 63]};
      bins n64 = {64};
      bins mid = {[65 : 1500]};
      bins long = {[1501 : 2037]};
      bins interlink_max = {2038};
      bins ring_max = {2044};
    }
    cp_runt: coverpoint runt {bins runt = {1};}
    cp_oversize: coverpoint oversize {bins oversize = {1};}
    cp_tags: coverpoint tags {
      bins none = {TAGS_NONE};
      bins vlan = {TAGS_VLAN};
      bins hsr = {TAGS_HSR};
      bins vlan_hsr = {TAGS_VLAN_HSR};
      bins rct = {TAGS_RCT};
      bins vlan_rct = {TAGS_VLAN_RCT};
    }
    cp_errors: coverpoint errors {
      bins one = {1};
      bins two_or_more = {[2 : 7]};
    }
  endgroup

  covergroup cg_rx_error with function sample (port_e port, int kind);
    cp_port: coverpoint port {
      bins a = {PORT_A};
      bins b = {PORT_B};
      bins c = {PORT_C};
    }
    cp_kind: coverpoint kind {
      bins trunc = {0};
      bins oversize = {1};
      bins runt = {2};
      bins align_err = {3};
      bins rx_err = {4};
      bins fcs_err = {5};
      bins lsdu_err = {6};
      bins wrong_lan = {7};
      bins own_drop = {8};
      bins adm_drop = {9};
      bins ts_mismatch = {10};
    }
  endgroup

  cg_frame_end frame_end = new();
  cg_rx_error rx_error = new();

  logic [NUM_INGRESS-1:0] vlan_r;
  logic [NUM_INGRESS-1:0] hsr_r;

  always @(posedge i_clk) begin
    for (int p = 0; p < NUM_INGRESS; p++) begin
      if (i_hdr_valid[p]) begin
        vlan_r[p] <= i_hdr[p].vlan;
        hsr_r[p]  <= i_hdr[p].hsr;
      end
    end
  end

  function automatic tags_e tags_of(logic vlan, logic hsr, logic rct);
    if (hsr) return vlan ? TAGS_VLAN_HSR : TAGS_HSR;
    if (rct) return vlan ? TAGS_VLAN_RCT : TAGS_RCT;
    return vlan ? TAGS_VLAN : TAGS_NONE;
  endfunction

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int p = 0; p < NUM_EGRESS; p++) begin
        if (i_eof_valid[p]) begin
          frame_end.sample(i_eof[p].len, i_eof[p].status.runt, i_eof[p].status.oversize,
                           tags_of(vlan_r[p], hsr_r[p], i_eof[p].rct),
                           $countones({i_eof[p].status}));
        end
        if (i_ev.port[p].rx_trunc) rx_error.sample(port_e'(p), 0);
        if (i_ev.port[p].rx_oversize) rx_error.sample(port_e'(p), 1);
        if (i_ev.port[p].rx_runt) rx_error.sample(port_e'(p), 2);
        if (i_ev.port[p].rx_align_err) rx_error.sample(port_e'(p), 3);
        if (i_ev.port[p].rx_err) rx_error.sample(port_e'(p), 4);
        if (i_ev.port[p].rx_fcs_err) rx_error.sample(port_e'(p), 5);
        if (i_ev.port[p].rx_lsdu_err) rx_error.sample(port_e'(p), 6);
        if (i_ev.port[p].rx_wrong_lan) rx_error.sample(port_e'(p), 7);
        if (i_ev.port[p].rx_own_drop) rx_error.sample(port_e'(p), 8);
        if (i_ev.port[p].rx_adm_drop) rx_error.sample(port_e'(p), 9);
        if (i_ev.port[p].rx_ts_mismatch) rx_error.sample(port_e'(p), 10);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // COPIES
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    COPY_CUT,
    COPY_STORE_BUSY,
    COPY_STORE_SPEED,
    COPY_STORE_OTHER,
    COPY_INTERLINK,
    COPY_LOCAL
  } copy_e;

  covergroup cg_copy with function sample (frame_class_e cls, port_e egress, copy_e kind);
    cp_class: coverpoint cls {
      bins plain = {CLASS_PLAIN};
      bins supervision = {CLASS_SUPERVISION};
      bins link_local = {CLASS_LINK_LOCAL};
      bins ptp_event = {CLASS_PTP_EVENT};
      bins ptp_general = {CLASS_PTP_GENERAL};
      bins pdelay = {CLASS_PDELAY};
    }
    cp_egress: coverpoint egress {
      bins a = {PORT_A};
      bins b = {PORT_B};
      bins c = {PORT_C};
    }
    cp_kind: coverpoint kind {
      bins cut = {COPY_CUT};
      bins store_busy = {COPY_STORE_BUSY};
      bins store_speed = {COPY_STORE_SPEED};
      bins interlink = {COPY_INTERLINK};
      bins local_copy = {COPY_LOCAL};
    }
    x_class_egress: cross cp_class, cp_egress;
  endgroup

  covergroup cg_speed_pair with function sample (speed_e speed_a, speed_e speed_b);
    cp_speed_a: coverpoint speed_a {
      bins s1000 = {SPEED_1000};
      bins s100 = {SPEED_100};
    }
    cp_speed_b: coverpoint speed_b {
      bins s1000 = {SPEED_1000};
      bins s100 = {SPEED_100};
    }
    x_speed_pair: cross cp_speed_a, cp_speed_b;
  endgroup

  cg_copy copy = new();
  cg_speed_pair speed_pair = new();

  function automatic speed_e speed_of(port_e port);
    case (port)
      PORT_A:  return i_cfg.speed_a;
      PORT_B:  return i_cfg.speed_b;
      default: return SPEED_1000;
    endcase
  endfunction

  function automatic copy_e copy_of(enq_req_t req);
    if (req.desc.in_port == PORT_LOCAL) return COPY_LOCAL;
    if (req.port == PORT_C) return COPY_INTERLINK;
    if (req.desc.cut) return COPY_CUT;
    if (speed_of(req.desc.in_port) != speed_of(req.port)) return COPY_STORE_SPEED;
    if (!i_egress_idle[req.port]) return COPY_STORE_BUSY;
    return COPY_STORE_OTHER;
  endfunction

  always @(posedge i_clk) begin
    if (i_rst_n && i_rsv_valid) begin
      copy.sample(i_rsv_req.desc.cls, i_rsv_req.port, copy_of(i_rsv_req));
      if (i_rsv_req.transit) speed_pair.sample(i_cfg.speed_a, i_cfg.speed_b);
    end
  end

  // ---------------------------------------------------------------------------
  // EGRESS ENDS AND DROPS
  // ---------------------------------------------------------------------------
  covergroup cg_egress_event with function sample (port_e port, int kind);
    cp_port: coverpoint port {
      bins a = {PORT_A};
      bins b = {PORT_B};
      bins c = {PORT_C};
    }
    cp_kind: coverpoint kind {
      bins cut_good = {0};
      bins cut_bad = {1};
      bins underrun = {2};
      bins tail_drop = {3};
      bins tx_bad = {4};
      bins tail_good = {5};
      bins tail_bad = {6};
    }
  endgroup

  covergroup cg_adm_drop with function sample (port_e port);
    cp_port: coverpoint port {
      bins a = {PORT_A};
      bins b = {PORT_B};
      bins c = {PORT_C};
      bins local_gen = {PORT_LOCAL};
    }
  endgroup

  cg_egress_event egress_event = new();
  cg_adm_drop adm_drop = new();

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int p = 0; p < NUM_EGRESS; p++) begin
        if (i_cut_end[p] && !i_cut_end_bad[p]) egress_event.sample(port_e'(p), 0);
        if (i_cut_end[p] && i_cut_end_bad[p]) egress_event.sample(port_e'(p), 1);
        if (p < NUM_RING && i_underrun[p]) egress_event.sample(port_e'(p), 2);
        if (i_tail_drop[p]) egress_event.sample(port_e'(p), 3);
        if (i_ev.port[p].tx_bad) egress_event.sample(port_e'(p), 4);
        if (i_cut_tail[p] && !i_cut_tail_bad[p]) egress_event.sample(port_e'(p), 5);
        if (i_cut_tail[p] && i_cut_tail_bad[p]) egress_event.sample(port_e'(p), 6);
      end
      for (int p = 0; p < NUM_INGRESS; p++) begin
        if (i_adm_drop[p]) adm_drop.sample(port_e'(p));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DUPLICATE TABLE
  // ---------------------------------------------------------------------------
  covergroup cg_dup with function sample (dup_op_e op, logic hit);
    cp_op: coverpoint op {
      bins set = {DUP_OP_SET};
      bins clear = {DUP_OP_CLEAR};
    }
    cp_hit: coverpoint hit {
      bins miss = {0};
      bins hit = {1};
    }
    x_op_hit: cross cp_op, cp_hit;
  endgroup

  covergroup cg_lre with function sample (port_e port, int kind);
    cp_port: coverpoint port {
      bins a = {PORT_A};
      bins b = {PORT_B};
      bins c = {PORT_C};
    }
    cp_kind: coverpoint kind {
      bins unique_copy = {0};
      bins duplicate = {1};
      bins multi = {2};
    }
    x_port_kind: cross cp_port, cp_kind;
  endgroup

  cg_dup dup = new();
  cg_lre lre = new();

  // Responses return in request order, so the operation waits in a small queue.
  dup_op_e dup_op_q[$];

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      dup_op_q.delete();
    end else begin
      if (i_dup_rsp_valid && dup_op_q.size() > 0) dup.sample(dup_op_q.pop_front(), i_dup_rsp.hit);
      if (i_dup_req_valid && i_dup_req_ready) dup_op_q.push_back(i_dup_req.op);
      for (int p = 0; p < NUM_EGRESS; p++) begin
        if (i_ev.lre[p].unique_copy) lre.sample(port_e'(p), 0);
        if (i_ev.lre[p].duplicate) lre.sample(port_e'(p), 1);
        if (i_ev.lre[p].multi) lre.sample(port_e'(p), 2);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MODE TRANSITIONS
  // ---------------------------------------------------------------------------
  covergroup cg_mode_write with function sample (mode_e from, mode_e to, logic busy);
    cp_from: coverpoint from {
      bins danh = {MODE_DANH};
      bins danp = {MODE_DANP};
      bins hsr_san = {MODE_HSR_SAN};
      bins hsr_prp = {MODE_HSR_PRP};
    }
    cp_to: coverpoint to {
      bins danh = {MODE_DANH};
      bins danp = {MODE_DANP};
      bins hsr_san = {MODE_HSR_SAN};
      bins hsr_prp = {MODE_HSR_PRP};
    }
    cp_busy: coverpoint busy {bins busy = {1};}
    x_from_to: cross cp_from, cp_to;
  endgroup

  cg_mode_write mode_write = new();

  always @(posedge i_clk) begin
    if (i_rst_n && i_cfg.mode_write) mode_write.sample(i_mode, i_cfg.mode, i_mode_busy);
  end

  c_mode_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ev.glb.mode_drop);

  // ---------------------------------------------------------------------------
  // RESETS IN TRAFFIC
  // ---------------------------------------------------------------------------
  c_a_rx_reset_mid_frame :
  cover property (@(posedge i_a_rx_clk) !i_a_rx_rst_n && i_a_rx_dv);
  c_a_rx_reset_idle :
  cover property (@(posedge i_a_rx_clk) $fell(i_a_rx_rst_n) && !i_a_rx_dv);
  c_b_rx_reset_mid_frame :
  cover property (@(posedge i_b_rx_clk) !i_b_rx_rst_n && i_b_rx_dv);
  c_b_rx_reset_idle :
  cover property (@(posedge i_b_rx_clk) $fell(i_b_rx_rst_n) && !i_b_rx_dv);
  c_a_tx_reset_mid_frame :
  cover property (@(posedge i_a_tx_clk) $past(i_a_tx_en) && $fell(i_a_tx_rst_n));
  c_b_tx_reset_mid_frame :
  cover property (@(posedge i_b_tx_clk) $past(i_b_tx_en) && $fell(i_b_tx_rst_n));
  c_core_reset_mid_frame :
  cover property (@(posedge i_clk) $fell(i_rst_n) && (i_a_rx_dv || i_b_rx_dv || i_s_tvalid));
  c_access_after_core_reset :
  cover property (@(posedge i_clk) $rose(i_rst_n) && (i_awvalid || i_arvalid));

  // ---------------------------------------------------------------------------
  // INTERLINK FLOW
  // ---------------------------------------------------------------------------
  logic s_open_r;
  logic m_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s_open_r <= 1'b0;
      m_open_r <= 1'b0;
    end else begin
      if (i_s_tvalid && i_s_tready) s_open_r <= !i_s_tlast;
      if (i_m_tvalid && i_m_tready) m_open_r <= !i_m_tlast;
    end
  end

  c_s_tready_low_mid_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) s_open_r && i_s_tvalid && !i_s_tready);
  c_s_tvalid_gap_mid_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) s_open_r && !i_s_tvalid);
  c_m_tready_low_mid_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) m_open_r && i_m_tvalid && !i_m_tready);
  c_reboot_hold_offered :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_reboot_hold && i_s_tvalid);
  c_c_disabled_offered :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_cfg.port_en[PORT_C] && i_s_tvalid);

  // ---------------------------------------------------------------------------
  // REGISTER ACCESS ORDER
  // ---------------------------------------------------------------------------
  logic aw_taken_r;
  logic w_taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_taken_r <= 1'b0;
      w_taken_r  <= 1'b0;
    end else begin
      aw_taken_r <= (aw_taken_r || (i_awvalid && i_awready)) && !(i_wvalid && i_wready);
      w_taken_r  <= (w_taken_r || (i_wvalid && i_wready)) && !(i_awvalid && i_awready);
    end
  end

  c_aw_with_w :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_awvalid && i_awready && i_wvalid && i_wready);
  c_aw_before_w :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) aw_taken_r && i_wvalid && i_wready);
  c_w_before_aw :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) w_taken_r && i_awvalid && i_awready);
  c_read_with_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_arvalid && i_awvalid && i_wvalid);

  // ---------------------------------------------------------------------------
  // INTERRUPTS
  // ---------------------------------------------------------------------------
  covergroup cg_irq with function sample (int source);
    cp_source: coverpoint source {
      bins mode_done = {IRQ_MODE_DONE};
      bins link_a = {IRQ_LINK_A};
      bins link_b = {IRQ_LINK_B};
      bins adm_drop = {IRQ_ADM_DROP};
      bins underrun = {IRQ_UNDERRUN};
      bins ts_mismatch = {IRQ_TS_MISMATCH};
      bins rx_error = {IRQ_RX_ERROR};
      bins fu_timeout = {IRQ_FU_TIMEOUT};
      bins pdelay_lost = {IRQ_PDELAY_LOST};
      bins ptp_drop = {IRQ_PTP_DROP};
      bins gm_change = {IRQ_GM_CHANGE};
      bins state_change = {IRQ_STATE_CHANGE};
      bins announce_timeout = {IRQ_ANNOUNCE_TIMEOUT};
      bins holdover = {IRQ_HOLDOVER};
      bins node_added = {IRQ_NODE_ADDED};
      bins node_removed = {IRQ_NODE_REMOVED};
      bins path_lost = {IRQ_PATH_LOST};
      bins node_table_full = {IRQ_NODE_TABLE_FULL};
      bins tail_drop = {IRQ_TAIL_DROP};
      bins tx_bad = {IRQ_TX_BAD};
      bins mode_drop = {IRQ_MODE_DROP};
      bins servo_step = {IRQ_SERVO_STEP};
      bins wrong_lan = {IRQ_WRONG_LAN};
      bins lsdu_err = {IRQ_LSDU_ERR};
    }
  endgroup

  cg_irq irq_raised = new();  // source event with the pin rising in the next cycles
  logic [IRQ_W-1:0] irq_ev_r;
  logic             irq_r;

  // A source counts once the pin rises within two cycles of its event, which is
  // when the status register has taken it.
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_ev_r <= '0;
      irq_r    <= 1'b0;
    end else begin
      irq_ev_r <= i_irq_ev;
      irq_r    <= i_irq;
      if (i_irq && !irq_r) begin
        for (int b = 0; b < IRQ_W; b++) begin
          if (irq_ev_r[b] || i_irq_ev[b]) irq_raised.sample(b);
        end
      end
    end
  end

endmodule

bind bnt_node bnt_node_cover u_node_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cfg          (cfg),
    .i_mode         (status.mode_active),
    .i_mode_busy    (status.mode_busy),
    .i_hdr          (hdr),
    .i_hdr_valid    (hdr_valid),
    .i_eof          (eof),
    .i_eof_valid    (eof_valid),
    .i_rsv_valid    (rsv_valid),
    .i_rsv_req      (rsv_req),
    .i_egress_idle  (egress_idle),
    .i_cut_end      (cut_end),
    .i_cut_end_bad  (cut_end_bad),
    .i_cut_tail     (cut_tail),
    .i_cut_tail_bad (cut_tail_bad),
    .i_underrun     (underrun),
    .i_tail_drop    (tail_drop),
    .i_adm_drop     (adm_drop),
    .i_dup_req_valid(dup_req_valid),
    .i_dup_req_ready(dup_req_ready),
    .i_dup_req      (dup_req),
    .i_dup_rsp_valid(dup_rsp_valid),
    .i_dup_rsp      (dup_rsp),
    .i_ev           (stat_ev),
    .i_irq_ev       (irq_ev),
    .i_reboot_hold  (reboot_hold),
    .i_a_rx_clk     (i_a_rx_clk),
    .i_a_rx_rst_n   (i_a_rx_rst_n),
    .i_a_rx_dv      (i_a_rx_dv),
    .i_b_rx_clk     (i_b_rx_clk),
    .i_b_rx_rst_n   (i_b_rx_rst_n),
    .i_b_rx_dv      (i_b_rx_dv),
    .i_a_tx_clk     (i_a_tx_clk),
    .i_a_tx_rst_n   (i_a_tx_rst_n),
    .i_a_tx_en      (o_a_tx_en),
    .i_b_tx_clk     (i_b_tx_clk),
    .i_b_tx_rst_n   (i_b_tx_rst_n),
    .i_b_tx_en      (o_b_tx_en),
    .i_s_tvalid     (i_s_axis_tvalid),
    .i_s_tready     (o_s_axis_tready),
    .i_s_tlast      (i_s_axis_tlast),
    .i_m_tvalid     (o_m_axis_tvalid),
    .i_m_tready     (i_m_axis_tready),
    .i_m_tlast      (o_m_axis_tlast),
    .i_awvalid      (i_s_axil_awvalid),
    .i_awready      (o_s_axil_awready),
    .i_wvalid       (i_s_axil_wvalid),
    .i_wready       (o_s_axil_wready),
    .i_arvalid      (i_s_axil_arvalid),
    .i_arready      (o_s_axil_arready),
    .i_irq          (o_irq)
);
