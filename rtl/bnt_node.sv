// Three-port HSR/PRP node: ring ports A and B, interlink C, registers and time base.
module bnt_node
  import bnt_pkg::*;
  import bnt_ptp_pkg::*;
  import bnt_cfg_pkg::*;
#(
    parameter int unsigned REBOOT_CYCLES = 192_000_000  // node reboot interval, 500 ms
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // ring port A
    input  logic                 i_a_rx_clk,
    input  logic                 i_a_rx_rst_n,
    input  logic [          7:0] i_a_rxd,
    input  logic                 i_a_rx_dv,
    input  logic                 i_a_rx_er,
    input  logic                 i_a_tx_clk,
    input  logic                 i_a_tx_rst_n,
    output logic [          7:0] o_a_txd,
    output logic                 o_a_tx_en,
    output logic                 o_a_tx_er,
    input  logic                 i_a_link_up,
    // ring port B
    input  logic                 i_b_rx_clk,
    input  logic                 i_b_rx_rst_n,
    input  logic [          7:0] i_b_rxd,
    input  logic                 i_b_rx_dv,
    input  logic                 i_b_rx_er,
    input  logic                 i_b_tx_clk,
    input  logic                 i_b_tx_rst_n,
    output logic [          7:0] o_b_txd,
    output logic                 o_b_tx_en,
    output logic                 o_b_tx_er,
    input  logic                 i_b_link_up,
    // interlink in
    input  logic [         31:0] i_s_axis_tdata,
    input  logic [          3:0] i_s_axis_tkeep,
    input  logic                 i_s_axis_tvalid,
    output logic                 o_s_axis_tready,
    input  logic                 i_s_axis_tlast,
    input  logic [S_TUSER_W-1:0] i_s_axis_tuser,
    // interlink out
    output logic [         31:0] o_m_axis_tdata,
    output logic [          3:0] o_m_axis_tkeep,
    output logic                 o_m_axis_tvalid,
    input  logic                 i_m_axis_tready,
    output logic                 o_m_axis_tlast,
    output logic [M_TUSER_W-1:0] o_m_axis_tuser,
    // registers
    input  logic [         15:0] i_s_axil_awaddr,
    input  logic                 i_s_axil_awvalid,
    output logic                 o_s_axil_awready,
    input  logic [         31:0] i_s_axil_wdata,
    input  logic [          3:0] i_s_axil_wstrb,
    input  logic                 i_s_axil_wvalid,
    output logic                 o_s_axil_wready,
    output logic [          1:0] o_s_axil_bresp,
    output logic                 o_s_axil_bvalid,
    input  logic                 i_s_axil_bready,
    input  logic [         15:0] i_s_axil_araddr,
    input  logic                 i_s_axil_arvalid,
    output logic                 o_s_axil_arready,
    output logic [         31:0] o_s_axil_rdata,
    output logic [          1:0] o_s_axil_rresp,
    output logic                 o_s_axil_rvalid,
    input  logic                 i_s_axil_rready,
    // time
    output logic [         47:0] o_tod_sec,
    output logic [         31:0] o_tod_ns,
    output logic [         15:0] o_tod_frac,
    output logic                 o_pps,
    output logic                 o_sample_pulse,
    output logic                 o_irq
);

  localparam int RING_A = 0;
  localparam int RING_B = 1;

  // ---------------------------------------------------------------------------
  // CONFIGURATION AND TIME
  // ---------------------------------------------------------------------------
  cfg_t                            cfg;
  status_t                         status;
  status_t                         fwd_status;
  stat_ev_t                        stat_ev;
  logic        [        IRQ_W-1:0] irq_ev;
  tstamp_t                         now;
  tstamp_t                         now_next;
  logic                            next_step;
  logic signed [   SLEW_INC_W-1:0] slew_ahead;
  logic        [ ADDEND_INT_W-1:0] addend_int;
  logic        [ADDEND_FRAC_W-1:0] addend_frac;
  logic        [     NUM_RING-1:0] link_up;
  logic        [     NUM_RING-1:0] link_up_r;

  servo_tb_t                       servo_tb;
  bnt_time_base u_time_base (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (cfg),
      .i_servo      (servo_tb),
      .o_now        (now),
      .o_next       (now_next),
      .o_next_step  (next_step),
      .o_slew_ahead (slew_ahead),
      .o_addend_int (addend_int),
      .o_addend_frac(addend_frac)
  );

  bnt_pulse_gen u_pulse_gen (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (cfg),
      .i_next        (now_next),
      .i_next_step   (next_step),
      .o_pps         (o_pps),
      .o_sample_pulse(o_sample_pulse)
  );

  assign o_tod_sec  = now.tod.sec;
  assign o_tod_ns   = {{(32 - NS_W) {1'b0}}, now.tod.ns};
  assign o_tod_frac = now.tod.subns;

  bnt_sync_bit #(
      .WIDTH(NUM_RING)
  ) u_link_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async({i_b_link_up, i_a_link_up}),
      .o_sync (link_up)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_up_r <= '0;
    end else begin
      link_up_r <= link_up;
    end
  end

  // ---------------------------------------------------------------------------
  // RECEIVE
  // ---------------------------------------------------------------------------
  rx_word_t    [NUM_INGRESS-1:0] wr_word;
  logic        [NUM_INGRESS-1:0] wr_valid;
  logic        [NUM_INGRESS-1:0] wr_ready;
  logic        [ NUM_EGRESS-1:0] sfd;
  /* verilator lint_off UNUSEDSIGNAL */  // crossing state is kept for debug visibility only
  logic        [   NUM_RING-1:0] rx_active;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          reboot_hold;

  hdr_rec_t    [NUM_INGRESS-1:0] hdr;  // A, B, C from the parsers, LOCAL from the generator
  logic        [NUM_INGRESS-1:0] hdr_valid;
  eof_rec_t    [NUM_INGRESS-1:0] eof;
  logic        [NUM_INGRESS-1:0] eof_valid;
  ptp_fields_t [ NUM_EGRESS-1:0] ptp;
  logic        [ NUM_EGRESS-1:0] ptp_valid;
  ptp_body_t   [ NUM_EGRESS-1:0] ptp_body;
  logic        [ NUM_EGRESS-1:0] ptp_body_valid;
  port_ev_t    [ NUM_EGRESS-1:0] rx_ev;

  bnt_rx_mac u_rx_mac_a (
      .i_rx_clk    (i_a_rx_clk),
      .i_rx_rst_n  (i_a_rx_rst_n),
      .i_rxd       (i_a_rxd),
      .i_rx_dv     (i_a_rx_dv),
      .i_rx_er     (i_a_rx_er),
      .i_link_up   (i_a_link_up),
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (cfg.port_en[PORT_A]),
      .i_speed     (cfg.speed_a),
      .o_word      (wr_word[PORT_A]),
      .o_word_valid(wr_valid[PORT_A]),
      .i_word_ready(wr_ready[PORT_A]),
      .o_sfd       (sfd[PORT_A]),
      .o_active    (rx_active[RING_A])
  );

  bnt_rx_mac u_rx_mac_b (
      .i_rx_clk    (i_b_rx_clk),
      .i_rx_rst_n  (i_b_rx_rst_n),
      .i_rxd       (i_b_rxd),
      .i_rx_dv     (i_b_rx_dv),
      .i_rx_er     (i_b_rx_er),
      .i_link_up   (i_b_link_up),
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (cfg.port_en[PORT_B]),
      .i_speed     (cfg.speed_b),
      .o_word      (wr_word[PORT_B]),
      .o_word_valid(wr_valid[PORT_B]),
      .i_word_ready(wr_ready[PORT_B]),
      .o_sfd       (sfd[PORT_B]),
      .o_active    (rx_active[RING_B])
  );

  bnt_axis_rx u_axis_rx (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (cfg.port_en[PORT_C]),
      .i_hold      (reboot_hold),
      .i_tdata     (i_s_axis_tdata),
      .i_tkeep     (i_s_axis_tkeep),
      .i_tvalid    (i_s_axis_tvalid),
      .o_tready    (o_s_axis_tready),
      .i_tlast     (i_s_axis_tlast),
      .i_tuser     (i_s_axis_tuser),
      .o_word      (wr_word[PORT_C]),
      .o_word_valid(wr_valid[PORT_C]),
      .i_word_ready(wr_ready[PORT_C]),
      .o_sfd       (sfd[PORT_C])
  );

  speed_e [NUM_EGRESS-1:0] port_speed;
  logic [NUM_EGRESS-1:0][31:0] rx_latency;
  logic [NUM_EGRESS-1:0][31:0] tx_latency;

  assign port_speed = {SPEED_1000, cfg.speed_b, cfg.speed_a};
  assign rx_latency = {32'd0, cfg.rx_lat_b, cfg.rx_lat_a};
  assign tx_latency = {32'd0, cfg.tx_lat_b, cfg.tx_lat_a};

  for (genvar port = 0; port < NUM_EGRESS; port++) begin : g_parser
    bnt_rx_parser #(
        .PORT(port_e'(port))
    ) u_rx_parser (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_word          (wr_word[port]),
        .i_word_fire     (wr_valid[port] && wr_ready[port]),
        .i_sfd           (sfd[port]),
        .i_now           (now),
        .i_slew_ahead    (slew_ahead),
        .i_speed         (port_speed[port]),
        .i_rx_latency    (rx_latency[port]),
        .o_hdr           (hdr[port]),
        .o_hdr_valid     (hdr_valid[port]),
        .o_eof           (eof[port]),
        .o_eof_valid     (eof_valid[port]),
        .o_ptp           (ptp[port]),
        .o_ptp_valid     (ptp_valid[port]),
        .o_ptp_body      (ptp_body[port]),
        .o_ptp_body_valid(ptp_body_valid[port]),
        .o_ev            (rx_ev[port])
    );
  end

  // ---------------------------------------------------------------------------
  // BUFFER, DUPLICATE TABLE AND FORWARDING
  // ---------------------------------------------------------------------------
  logic                    [  NUM_INGRESS-1:0]                      wr_start;
  logic                    [  NUM_INGRESS-1:0]                      wr_admit;
  handle_t                 [  NUM_INGRESS-1:0]                      wr_handle;
  logic                                                             rsv_valid;
  enq_req_t                                                         rsv_req;
  logic                                                             rsv_done;
  logic                                                             rsv_ok;
  logic                                                             enq_commit;
  logic                                                             enq_cancel;
  logic                                                             release_valid;
  handle_t                                                          release_handle;
  logic                    [   NUM_EGRESS-1:0]                      egress_idle;
  /* verilator lint_off UNUSEDSIGNAL */  // the interlink has no flush
  logic                    [   NUM_EGRESS-1:0]                      egress_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  tx_word_t                [   NUM_EGRESS-1:0]                      rd_word;
  logic                    [   NUM_EGRESS-1:0]                      rd_valid;
  logic                    [   NUM_EGRESS-1:0]                      rd_ready;
  tx_desc_t                [   NUM_EGRESS-1:0]                      rd_desc;
  logic                    [   NUM_EGRESS-1:0]                      egress_flush;
  logic                    [   NUM_EGRESS-1:0]                      tail_drop;
  logic                    [  NUM_INGRESS-1:0]                      adm_drop;
  logic                                                             frame_free;
  handle_t                                                          frame_free_handle;

  dup_req_t                                                         dup_req;
  logic                                                             dup_req_valid;
  logic                                                             dup_req_ready;
  dup_rsp_t                                                         dup_rsp;
  logic                                                             dup_rsp_valid;
  logic                                                             dup_flush;
  logic                                                             dup_flush_busy;

  logic                    [   NUM_EGRESS-1:0]                      cut_end;
  logic                    [   NUM_EGRESS-1:0]                      cut_end_bad;
  logic                    [   NUM_EGRESS-1:0]                      cut_end_open;
  logic                    [   NUM_EGRESS-1:0]                      cut_tail;
  logic                    [   NUM_EGRESS-1:0]                      cut_tail_bad;
  logic                    [   NUM_EGRESS-1:0][          MAC_W-1:0] cut_end_sa;
  logic                    [   NUM_EGRESS-1:0][          SEQ_W-1:0] cut_end_seq;
  global_ev_t                                                       glb_ev;
  logic                    [   NUM_EGRESS-1:0]                      own_drop;
  logic                    [   NUM_EGRESS-1:0]                      wrong_lan;
  logic                    [     NUM_RING-1:0]                      tx_active;
  logic                    [     NUM_RING-1:0]                      tx_flush;

  // supervision and node table
  nt_note_t                [     NUM_RING-1:0]                      nt_note;
  logic                    [     NUM_RING-1:0]                      nt_note_valid;
  logic                    [PROXY_INDEX_W-1:0]                      proxy_index;
  logic                                                             proxy_valid;
  logic                    [        MAC_W-1:0]                      proxy_mac;
  logic                    [PROXY_COUNT_W-1:0]                      proxy_count;
  bnt_dup_pkg::lre_class_t [   NUM_EGRESS-1:0]                      dup_lre;
  logic                    [     NUM_RING-1:0]                      underrun;
  nt_learn_t               [     NUM_RING-1:0]                      nt_learn;
  logic                    [     NUM_RING-1:0]                      nt_learn_valid;
  logic                                                             node_tick;
  logic                                                             nt_busy;
  nt_result_t                                                       nt_result;
  logic                    [ NODE_COUNT_W-1:0]                      node_count;
  node_ev_t                                                         node_ev;
  logic                                                             sup_sent;
  logic                                                             sup_rx;

  // PTP
  logic                    [  NUM_INGRESS-1:0]                      ctx_avail;
  ptp_ctx_t                [  NUM_INGRESS-1:0]                      ctx_next;
  logic                    [  NUM_INGRESS-1:0]                      ctx_bind_valid;
  ctx_bind_t               [  NUM_INGRESS-1:0]                      ctx_bind;
  logic                                                             ctx_free_valid;
  ptp_ctx_t                                                         ctx_free;
  logic                                                             park_valid;
  logic                                                             park_ready;
  ptp_ctx_t                                                         park_ctx;
  bnt_fwd_pkg::event_t                                              park_event;
  logic                                                             unpark_valid;
  logic                                                             unpark_ready;
  bnt_fwd_pkg::event_t                                              unpark_event;
  ptp_ctx_t                [   NUM_EGRESS-1:0]                      patch_ctx;
  ptp_patch_t              [   NUM_EGRESS-1:0]                      patch;
  logic                    [   NUM_EGRESS-1:0]                      report_valid;
  egress_report_t          [   NUM_EGRESS-1:0]                      report;
  logic                    [   NUM_EGRESS-1:0]                      report_owed;
  logic                    [   NUM_EGRESS-1:0][PTP_CTX_ENTRIES-1:0] ctx_hold;
  logic                    [   NUM_EGRESS-1:0][PTP_CTX_ENTRIES-1:0] ctx_lost;
  logic                    [   NUM_EGRESS-1:0][PTP_CTX_ENTRIES-1:0] ctx_skip;
  logic                    [   NUM_EGRESS-1:0][PTP_CTX_ENTRIES-1:0] buf_ctx_lost;
  logic                    [   NUM_EGRESS-1:0][PTP_CTX_ENTRIES-1:0] path_ctx_lost;
  logic                    [  NUM_GEN_REQ-1:0]                      gen_valid;
  logic                    [  NUM_GEN_REQ-1:0]                      gen_ready;
  gen_req_t                [  NUM_GEN_REQ-1:0]                      gen_req;
  ptp_ctx_t                                                         gen_ctx;
  logic                                                             gen_take;
  gen_ctx_t                                                         gen_ctx_data;
  logic                                                             gen_frame;
  logic                                                             gen_sup_open;
  logic                    [     NUM_RING-1:0]                      sup_held;
  logic                    [     NUM_RING-1:0][   LINK_DELAY_W-1:0] link_delay;
  logic                    [     NUM_RING-1:0]                      link_delay_valid;
  tc_ev_t                                                           tc_ev;
  pdelay_ev_t              [     NUM_RING-1:0]                      pdelay_ev;
  logic                                                             sample_valid;
  sync_sample_t                                                     sample;
  bmca_sel_t                                                        bmca_sel;
  bmca_ev_t                                                         bmca_ev;
  servo_ev_t                                                        servo_ev;
  logic                    [   NUM_EGRESS-1:0][               31:0] path_offset;
  logic                                                             servo_lock;
  logic                                                             holdover;

  bnt_bqm u_bqm (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cfg              (cfg),
      .i_wr_word          (wr_word),
      .i_wr_valid         (wr_valid),
      .o_wr_ready         (wr_ready),
      .o_wr_start         (wr_start),
      .o_wr_admit         (wr_admit),
      .o_wr_handle        (wr_handle),
      .i_rsv_valid        (rsv_valid),
      .i_rsv_req          (rsv_req),
      .o_rsv_done         (rsv_done),
      .o_rsv_ok           (rsv_ok),
      .i_enq_commit       (enq_commit),
      .i_enq_cancel       (enq_cancel),
      .i_release_valid    (release_valid),
      .i_release_handle   (release_handle),
      .o_egress_idle      (egress_idle),
      .o_egress_busy      (egress_busy),
      .o_rd_word          (rd_word),
      .o_rd_valid         (rd_valid),
      .i_rd_ready         (rd_ready),
      .o_rd_desc          (rd_desc),
      .i_egress_flush     (egress_flush),
      .o_tail_drop        (tail_drop),
      .o_ctx_lost         (buf_ctx_lost),
      .o_adm_drop         (adm_drop),
      .o_frame_free       (frame_free),
      .o_frame_free_handle(frame_free_handle),
      .o_sup_held         (sup_held)
  );

  // A transmit side in reset flushes its queue; the interlink has no reset of its own.
  assign egress_flush = {1'b0, tx_flush};

  bnt_dup u_dup (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req         (dup_req),
      .i_req_valid   (dup_req_valid),
      .o_req_ready   (dup_req_ready),
      .o_rsp         (dup_rsp),
      .o_rsp_valid   (dup_rsp_valid),
      .i_forget_ticks(cfg.forget_ticks),
      .i_tick_cycles (cfg.tick_cycles),
      .i_flush       (dup_flush),
      .o_flush_busy  (dup_flush_busy),
      .o_lre         (dup_lre)
  );

  bnt_fwd #(
      .REBOOT_CYCLES(REBOOT_CYCLES)
  ) u_fwd (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (cfg),
      .i_link_up       (link_up),
      .i_hdr           (hdr),
      .i_hdr_valid     (hdr_valid),
      .i_eof           (eof),
      .i_eof_valid     (eof_valid),
      .i_wr_start      (wr_start),
      .i_wr_admit      (wr_admit),
      .i_wr_handle     (wr_handle),
      .i_egress_idle   (egress_idle),
      .o_dup_req       (dup_req),
      .o_dup_req_valid (dup_req_valid),
      .i_dup_req_ready (dup_req_ready),
      .i_dup_rsp       (dup_rsp),
      .i_dup_rsp_valid (dup_rsp_valid),
      .o_dup_flush     (dup_flush),
      .i_dup_flush_busy(dup_flush_busy),
      .o_rsv_valid     (rsv_valid),
      .o_rsv_req       (rsv_req),
      .i_rsv_done      (rsv_done),
      .i_rsv_ok        (rsv_ok),
      .o_enq_commit    (enq_commit),
      .o_enq_cancel    (enq_cancel),
      .o_release_valid (release_valid),
      .o_release_handle(release_handle),
      .i_cut_end       (cut_end),
      .i_cut_end_bad   (cut_end_bad),
      .i_cut_end_open  (cut_end_open),
      .i_cut_end_sa    (cut_end_sa),
      .i_cut_end_seq   (cut_end_seq),
      .i_cut_tail      (cut_tail),
      .i_cut_tail_bad  (cut_tail_bad),
      .i_tx_flush      (egress_flush[NUM_RING-1:0]),
      .i_ctx_avail     (ctx_avail),
      .i_ctx_next      (ctx_next),
      .o_ctx_bind_valid(ctx_bind_valid),
      .o_ctx_bind      (ctx_bind),
      .o_park_valid    (park_valid),
      .i_park_ready    (park_ready),
      .o_park_ctx      (park_ctx),
      .o_park_event    (park_event),
      .i_unpark_valid  (unpark_valid),
      .o_unpark_ready  (unpark_ready),
      .i_unpark_event  (unpark_event),
      .o_reboot_hold   (reboot_hold),
      .o_status        (fwd_status),
      .o_glb_ev        (glb_ev),
      .o_own_drop      (own_drop),
      .o_wrong_lan     (wrong_lan),
      .o_nt_note       (nt_note),
      .o_nt_note_valid (nt_note_valid),
      .i_proxy_index   (proxy_index),
      .o_proxy_valid   (proxy_valid),
      .o_proxy_mac     (proxy_mac),
      .o_proxy_count   (proxy_count),
      .o_ctx_skip      (ctx_skip)
  );

  // Copies of own event messages that a port loses without an egress report
  assign ctx_lost = ctx_skip | buf_ctx_lost | path_ctx_lost;

  // ---------------------------------------------------------------------------
  // TRANSPARENT CLOCK, PEER DELAY AND FRAME GENERATOR
  // ---------------------------------------------------------------------------
  bnt_tc u_tc (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cfg              (cfg),
      .i_link_delay       (link_delay),
      .i_hdr              (hdr[NUM_EGRESS-1:0]),
      .i_hdr_valid        (hdr_valid[NUM_EGRESS-1:0]),
      .i_ptp              (ptp),
      .i_ptp_valid        (ptp_valid),
      .i_ptp_body         (ptp_body),
      .i_ptp_body_valid   (ptp_body_valid),
      .i_eof              (eof[NUM_EGRESS-1:0]),
      .i_eof_valid        (eof_valid[NUM_EGRESS-1:0]),
      .o_ctx_avail        (ctx_avail),
      .o_ctx_next         (ctx_next),
      .i_gen_take         (gen_take),
      .i_gen_ctx          (gen_ctx_data),
      .i_ctx_bind_valid   (ctx_bind_valid),
      .i_ctx_bind         (ctx_bind),
      .i_frame_free       (frame_free),
      .i_frame_free_handle(frame_free_handle),
      .o_ctx_free_valid   (ctx_free_valid),
      .o_ctx_free         (ctx_free),
      .i_park_valid       (park_valid),
      .o_park_ready       (park_ready),
      .i_park_ctx         (park_ctx),
      .i_park_event       (park_event),
      .o_unpark_valid     (unpark_valid),
      .i_unpark_ready     (unpark_ready),
      .o_unpark_event     (unpark_event),
      .i_patch_ctx        (patch_ctx),
      .o_patch            (patch),
      .i_report_valid     (report_valid),
      .i_report           (report),
      .i_report_owed      (report_owed),
      .i_ctx_hold         (ctx_hold),
      .o_sample_valid     (sample_valid),
      .o_sample           (sample),
      .o_gen_valid        (gen_valid[GEN_REQ_TC]),
      .i_gen_ready        (gen_ready[GEN_REQ_TC]),
      .o_gen_req          (gen_req[GEN_REQ_TC]),
      .o_ev               (tc_ev)
  );

  for (genvar ring = 0; ring < NUM_RING; ring++) begin : g_pdelay
    bnt_pdelay #(
        .PORT(port_e'(ring))
    ) u_pdelay (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_cfg             (cfg),
        .i_hdr             (hdr[ring]),
        .i_hdr_valid       (hdr_valid[ring]),
        .i_ptp             (ptp[ring]),
        .i_ptp_valid       (ptp_valid[ring]),
        .i_ptp_body        (ptp_body[ring]),
        .i_ptp_body_valid  (ptp_body_valid[ring]),
        .i_eof             (eof[ring]),
        .i_eof_valid       (eof_valid[ring]),
        .o_gen_valid       (gen_valid[GEN_REQ_PDELAY_A+ring]),
        .i_gen_ready       (gen_ready[GEN_REQ_PDELAY_A+ring]),
        .o_gen_req         (gen_req[GEN_REQ_PDELAY_A+ring]),
        .i_gen_ctx         (gen_ctx),
        .i_report_valid    (report_valid),
        .i_report          (report),
        .i_ctx_free_valid  (ctx_free_valid),
        .i_ctx_free        (ctx_free),
        .o_link_delay      (link_delay[ring]),
        .o_link_delay_valid(link_delay_valid[ring]),
        .o_ev              (pdelay_ev[ring])
    );
  end

  bnt_bmca u_bmca (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (cfg),
      .i_now           (now),
      .i_link_up       (link_up),
      .i_hdr           (hdr[NUM_EGRESS-1:0]),
      .i_hdr_valid     (hdr_valid[NUM_EGRESS-1:0]),
      .i_ptp           (ptp),
      .i_ptp_valid     (ptp_valid),
      .i_ptp_body      (ptp_body),
      .i_ptp_body_valid(ptp_body_valid),
      .i_eof           (eof[NUM_EGRESS-1:0]),
      .i_eof_valid     (eof_valid[NUM_EGRESS-1:0]),
      .o_sel           (bmca_sel),
      .o_gen_valid     (gen_valid[GEN_REQ_BMCA]),
      .i_gen_ready     (gen_ready[GEN_REQ_BMCA]),
      .o_gen_req       (gen_req[GEN_REQ_BMCA]),
      .i_gen_ctx       (gen_ctx),
      .i_report_valid  (report_valid),
      .i_report        (report),
      .i_ctx_free_valid(ctx_free_valid),
      .i_ctx_free      (ctx_free),
      .i_ctx_lost      (ctx_lost),
      .o_ev            (bmca_ev)
  );

  bnt_servo u_servo (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (cfg),
      .i_now         (now),
      .i_sample_valid(sample_valid),
      .i_sample      (sample),
      .i_sel         (bmca_sel),
      .o_tb          (servo_tb),
      .o_path_offset (path_offset),
      .o_lock        (servo_lock),
      .o_holdover    (holdover),
      .o_ev          (servo_ev)
  );

  // ---------------------------------------------------------------------------
  // SUPERVISION AND NODE TABLE
  // ---------------------------------------------------------------------------
  bnt_sup u_sup (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sup_en     (cfg.sup_en),
      .i_life_check (cfg.life_check),
      .i_mode       (fwd_status.mode_active),
      .i_own_mac    (cfg.own_mac),
      .i_tick       (node_tick),
      .o_gen_valid  (gen_valid[GEN_REQ_SUP]),
      .i_gen_ready  (gen_ready[GEN_REQ_SUP]),
      .o_gen_req    (gen_req[GEN_REQ_SUP]),
      .i_gen_open   (gen_sup_open),
      .i_egress_held(sup_held),
      .i_speed      ({cfg.speed_b, cfg.speed_a}),
      .o_proxy_index(proxy_index),
      .i_proxy_valid(proxy_valid),
      .i_proxy_mac  (proxy_mac),
      .i_word       (wr_word[NUM_RING-1:0]),
      .i_word_fire  (wr_valid[NUM_RING-1:0] & wr_ready[NUM_RING-1:0]),
      .i_hdr        (hdr[NUM_RING-1:0]),
      .i_hdr_valid  (hdr_valid[NUM_RING-1:0]),
      .i_note       (nt_note),
      .i_note_valid (nt_note_valid),
      .o_learn      (nt_learn),
      .o_learn_valid(nt_learn_valid),
      .o_sup_sent   (sup_sent),
      .o_sup_rx     (sup_rx)
  );

  bnt_node_table u_node_table (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tick_cycles(cfg.node_tick_cycles),
      .i_node_forget(cfg.node_forget),
      .i_path_forget(cfg.path_forget),
      .i_learn      (nt_learn),
      .i_learn_valid(nt_learn_valid),
      .i_cmd        (cfg.nt_cmd),
      .o_busy       (nt_busy),
      .o_result     (nt_result),
      .o_node_count (node_count),
      .o_tick       (node_tick),
      .o_ev         (node_ev)
  );

  bnt_frame_gen u_frame_gen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (cfg),
      .i_req_valid (gen_valid),
      .o_req_ready (gen_ready),
      .i_req       (gen_req),
      .o_req_ctx   (gen_ctx),
      .i_ctx_avail (ctx_avail[PORT_LOCAL]),
      .i_ctx_next  (ctx_next[PORT_LOCAL]),
      .o_ctx_take  (gen_take),
      .o_ctx_data  (gen_ctx_data),
      .o_word      (wr_word[PORT_LOCAL]),
      .o_word_valid(wr_valid[PORT_LOCAL]),
      .i_word_ready(wr_ready[PORT_LOCAL]),
      .o_hdr       (hdr[PORT_LOCAL]),
      .o_hdr_valid (hdr_valid[PORT_LOCAL]),
      .o_eof       (eof[PORT_LOCAL]),
      .o_eof_valid (eof_valid[PORT_LOCAL]),
      .o_frame     (gen_frame),
      .o_sup_open  (gen_sup_open)
  );

  // ---------------------------------------------------------------------------
  // TRANSMIT
  // ---------------------------------------------------------------------------
  mac_word_t [NUM_EGRESS-1:0] mac_word;
  /* verilator lint_off UNUSEDSIGNAL */  // the interlink takes no cut-through copy
  logic      [NUM_EGRESS-1:0] mac_word_cut;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [NUM_EGRESS-1:0] mac_cut_done;
  logic      [NUM_EGRESS-1:0] mac_cut_bad;
  logic      [NUM_EGRESS-1:0] mac_valid;
  logic      [NUM_EGRESS-1:0] mac_ready;
  logic      [NUM_EGRESS-1:0] tx_start;
  /* verilator lint_off UNUSEDSIGNAL */  // only the interlink carries tuser
  m_tuser_t  [NUM_EGRESS-1:0] tuser;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [NUM_EGRESS-1:0] tx_skip;
  logic      [NUM_EGRESS-1:0] mac_open;
  logic      [NUM_EGRESS-1:0] mac_active;
  logic      [NUM_EGRESS-1:0] tx_frame;
  logic      [NUM_EGRESS-1:0] tx_bad;
  logic      [  NUM_RING-1:0] mac_bad;  // TX_BAD of the ring ports
  logic      [  NUM_RING-1:0] mac_frame;  // TX_FRAMES of the ring ports
  logic      [  NUM_RING-1:0] mac_tail_drop;  // copies lost in the transmit crossing
  /* verilator lint_off UNUSEDSIGNAL */  // the interlink has no flush
  logic      [NUM_EGRESS-1:0] path_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [  NUM_RING-1:0] port_busy;  // a copy taken by the reader is not yet at the MAC

  assign port_busy = egress_busy[NUM_RING-1:0] | path_busy[NUM_RING-1:0];

  for (genvar port = 0; port < NUM_EGRESS; port++) begin : g_tx_path
    bnt_tx_path #(
        .PORT(port_e'(port))
    ) u_tx_path (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_word        (rd_word[port]),
        .i_word_valid  (rd_valid[port]),
        .o_word_ready  (rd_ready[port]),
        .i_desc        (rd_desc[port]),
        .o_word        (mac_word[port]),
        .o_word_cut    (mac_word_cut[port]),
        .o_word_valid  (mac_valid[port]),
        .i_word_ready  (mac_ready[port]),
        .o_tuser       (tuser[port]),
        .i_start       (tx_start[port]),
        .i_start_skip  (tx_skip[port]),
        .i_mac_open    (mac_open[port]),
        .i_mac_active  (mac_active[port]),
        .i_mac_cut_done(mac_cut_done[port]),
        .i_mac_cut_bad (mac_cut_bad[port]),
        .i_speed       (port_speed[port]),
        .i_tx_latency  (tx_latency[port]),
        .i_now         (now),
        .i_two_step    (cfg.two_step[port]),
        .o_patch_ctx   (patch_ctx[port]),
        .i_patch       (patch[port]),
        .o_report_valid(report_valid[port]),
        .o_report      (report[port]),
        .o_report_owed (report_owed[port]),
        .o_ctx_hold    (ctx_hold[port]),
        .o_ctx_lost    (path_ctx_lost[port]),
        .o_cut_end     (cut_end[port]),
        .o_cut_end_bad (cut_end_bad[port]),
        .o_cut_end_open(cut_end_open[port]),
        .o_cut_end_sa  (cut_end_sa[port]),
        .o_cut_end_seq (cut_end_seq[port]),
        .o_cut_tail    (cut_tail[port]),
        .o_cut_tail_bad(cut_tail_bad[port]),
        .o_tx_frame    (tx_frame[port]),
        .o_tx_bad      (tx_bad[port]),
        .o_busy        (path_busy[port])
    );
  end

  bnt_tx_mac u_tx_mac_a (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_word      (mac_word[PORT_A]),
      .i_word_cut  (mac_word_cut[PORT_A]),
      .i_word_valid(mac_valid[PORT_A]),
      .o_word_ready(mac_ready[PORT_A]),
      .i_enable    (cfg.port_en[PORT_A]),
      .i_speed     (cfg.speed_a),
      .o_start     (tx_start[PORT_A]),
      .o_skip      (tx_skip[PORT_A]),
      .o_open      (mac_open[PORT_A]),
      .o_underrun  (underrun[RING_A]),
      .o_bad       (mac_bad[RING_A]),
      .o_frame     (mac_frame[RING_A]),
      .o_tail_drop (mac_tail_drop[RING_A]),
      .i_drop_busy (tail_drop[PORT_A]),
      .o_cut_done  (mac_cut_done[PORT_A]),
      .o_cut_bad   (mac_cut_bad[PORT_A]),
      .o_active    (tx_active[RING_A]),
      .i_path_busy (port_busy[RING_A]),
      .o_flush     (tx_flush[RING_A]),
      .i_tx_clk    (i_a_tx_clk),
      .i_tx_rst_n  (i_a_tx_rst_n),
      .o_txd       (o_a_txd),
      .o_tx_en     (o_a_tx_en),
      .o_tx_er     (o_a_tx_er)
  );

  bnt_tx_mac u_tx_mac_b (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_word      (mac_word[PORT_B]),
      .i_word_cut  (mac_word_cut[PORT_B]),
      .i_word_valid(mac_valid[PORT_B]),
      .o_word_ready(mac_ready[PORT_B]),
      .i_enable    (cfg.port_en[PORT_B]),
      .i_speed     (cfg.speed_b),
      .o_start     (tx_start[PORT_B]),
      .o_skip      (tx_skip[PORT_B]),
      .o_open      (mac_open[PORT_B]),
      .o_underrun  (underrun[RING_B]),
      .o_bad       (mac_bad[RING_B]),
      .o_frame     (mac_frame[RING_B]),
      .o_tail_drop (mac_tail_drop[RING_B]),
      .i_drop_busy (tail_drop[PORT_B]),
      .o_cut_done  (mac_cut_done[PORT_B]),
      .o_cut_bad   (mac_cut_bad[PORT_B]),
      .o_active    (tx_active[RING_B]),
      .i_path_busy (port_busy[RING_B]),
      .o_flush     (tx_flush[RING_B]),
      .i_tx_clk    (i_b_tx_clk),
      .i_tx_rst_n  (i_b_tx_rst_n),
      .o_txd       (o_b_txd),
      .o_tx_en     (o_b_tx_en),
      .o_tx_er     (o_b_tx_er)
  );

  // The interlink sender takes every word and starts every frame it takes.
  assign tx_skip[PORT_C]      = 1'b0;
  assign mac_open[PORT_C]     = 1'b1;
  assign mac_cut_done[PORT_C] = 1'b0;
  assign mac_cut_bad[PORT_C]  = 1'b0;
  assign mac_active           = {1'b1, tx_active};

  bnt_axis_tx u_axis_tx (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_word      (mac_word[PORT_C]),
      .i_word_valid(mac_valid[PORT_C]),
      .o_word_ready(mac_ready[PORT_C]),
      .i_tuser     (tuser[PORT_C]),
      .o_tdata     (o_m_axis_tdata),
      .o_tkeep     (o_m_axis_tkeep),
      .o_tvalid    (o_m_axis_tvalid),
      .i_tready    (i_m_axis_tready),
      .o_tlast     (o_m_axis_tlast),
      .o_tuser     (o_m_axis_tuser),
      .o_start     (tx_start[PORT_C])
  );

  // ---------------------------------------------------------------------------
  // COUNTERS, STATUS AND INTERRUPTS
  // ---------------------------------------------------------------------------
  // A frame counts in at most one of the six ordered receive errors.
  logic [NUM_EGRESS-1:0] rx_error;

  always_comb begin
    for (int port = 0; port < NUM_EGRESS; port++) begin
      rx_error[port] = rx_ev[port].rx_fcs_err || rx_ev[port].rx_err || rx_ev[port].rx_align_err
                       || rx_ev[port].rx_runt || rx_ev[port].rx_oversize || rx_ev[port].rx_trunc;
    end
  end

  always_comb begin
    stat_ev = '0;
    for (int port = 0; port < NUM_EGRESS; port++) begin
      stat_ev.port[port]              = rx_ev[port];
      stat_ev.port[port].rx_adm_drop  = adm_drop[port];
      stat_ev.port[port].rx_own_drop  = own_drop[port];
      stat_ev.port[port].rx_wrong_lan = wrong_lan[port];
      stat_ev.port[port].tx_frames    = tx_frame[port];
      stat_ev.port[port].tx_bad       = tx_bad[port];
      stat_ev.port[port].tx_tail_drop = tail_drop[port];
    end
    stat_ev.port[PORT_A].tx_underrun  = underrun[RING_A];
    stat_ev.port[PORT_B].tx_underrun  = underrun[RING_B];
    stat_ev.port[PORT_A].tx_bad       = mac_bad[RING_A];
    stat_ev.port[PORT_B].tx_bad       = mac_bad[RING_B];
    stat_ev.port[PORT_A].tx_frames    = mac_frame[RING_A];
    stat_ev.port[PORT_B].tx_frames    = mac_frame[RING_B];
    stat_ev.port[PORT_A].tx_tail_drop = tail_drop[PORT_A] || mac_tail_drop[RING_A];
    stat_ev.port[PORT_B].tx_tail_drop = tail_drop[PORT_B] || mac_tail_drop[RING_B];
    stat_ev.glb                       = glb_ev;
    stat_ev.tc                        = tc_ev;
    stat_ev.tc.gen_frame              = gen_frame;
    stat_ev.pdelay                    = pdelay_ev;
    stat_ev.bmca                      = bmca_ev;
    stat_ev.servo                     = servo_ev;
    for (int port = 0; port < NUM_EGRESS; port++) begin
      stat_ev.lre[port].unique_copy = dup_lre[port].unique_entry;
      stat_ev.lre[port].duplicate   = dup_lre[port].duplicate;
      stat_ev.lre[port].multi       = dup_lre[port].multi;
      stat_ev.lre[port].errors      = rx_error[port];
    end
    stat_ev.node.sup_sent     = sup_sent;
    stat_ev.node.sup_rx       = sup_rx;
    stat_ev.node.node_added   = node_ev.added;
    stat_ev.node.node_removed = node_ev.removed;
    stat_ev.node.table_full   = node_ev.full;
    stat_ev.node.path_lost    = node_ev.path_lost;
  end

  always_comb begin
    status                  = fwd_status;
    status.link_up          = link_up;
    status.link_delay       = link_delay;
    status.link_delay_valid = link_delay_valid;
    status.addend_int       = addend_int;
    status.addend_frac      = addend_frac;
    status.bmca             = bmca_sel;
    status.path_offset      = path_offset;
    status.servo_lock       = servo_lock;
    status.holdover         = holdover;
    status.nt_busy          = nt_busy;
    status.nt_result        = nt_result;
    status.node_count       = node_count;
    status.proxy_count      = proxy_count;
  end

  always_comb begin
    irq_ev = '0;
    irq_ev[IRQ_MODE_DONE] = fwd_status.mode_done;
    irq_ev[IRQ_LINK_A] = link_up[RING_A] ^ link_up_r[RING_A];
    irq_ev[IRQ_LINK_B] = link_up[RING_B] ^ link_up_r[RING_B];
    irq_ev[IRQ_ADM_DROP] = |adm_drop;
    irq_ev[IRQ_UNDERRUN] = |underrun;
    irq_ev[IRQ_TS_MISMATCH] = rx_ev[PORT_A].rx_ts_mismatch || rx_ev[PORT_B].rx_ts_mismatch
                              || rx_ev[PORT_C].rx_ts_mismatch;
    irq_ev[IRQ_FU_TIMEOUT] = tc_ev.fu_timeout;
    irq_ev[IRQ_PDELAY_LOST] = pdelay_ev[RING_A].lost || pdelay_ev[RING_B].lost;
    irq_ev[IRQ_PTP_DROP] = tc_ev.ctx_full || tc_ev.held_full;
    irq_ev[IRQ_GM_CHANGE] = bmca_ev.gm_change;
    irq_ev[IRQ_STATE_CHANGE] = bmca_ev.state_change;
    irq_ev[IRQ_ANNOUNCE_TIMEOUT] = bmca_ev.announce_timeout;
    irq_ev[IRQ_HOLDOVER] = servo_ev.holdover;
    irq_ev[IRQ_RX_ERROR] = |rx_error;
    irq_ev[IRQ_NODE_ADDED] = node_ev.added;
    irq_ev[IRQ_NODE_REMOVED] = node_ev.removed;
    irq_ev[IRQ_PATH_LOST] = |node_ev.path_lost;
    irq_ev[IRQ_NODE_TABLE_FULL] = node_ev.full;
    irq_ev[IRQ_TAIL_DROP] = |tail_drop || |mac_tail_drop;
    irq_ev[IRQ_TX_BAD] = tx_bad[PORT_C] || (|mac_bad);
    irq_ev[IRQ_MODE_DROP] = glb_ev.mode_drop;
    irq_ev[IRQ_SERVO_STEP] = servo_ev.step;
    for (int port = 0; port < NUM_EGRESS; port++) begin
      irq_ev[IRQ_WRONG_LAN] |= wrong_lan[port];
      irq_ev[IRQ_LSDU_ERR] |= rx_ev[port].rx_lsdu_err;
    end
  end

  bnt_regs u_regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_s_axil_awaddr (i_s_axil_awaddr),
      .i_s_axil_awvalid(i_s_axil_awvalid),
      .o_s_axil_awready(o_s_axil_awready),
      .i_s_axil_wdata  (i_s_axil_wdata),
      .i_s_axil_wstrb  (i_s_axil_wstrb),
      .i_s_axil_wvalid (i_s_axil_wvalid),
      .o_s_axil_wready (o_s_axil_wready),
      .o_s_axil_bresp  (o_s_axil_bresp),
      .o_s_axil_bvalid (o_s_axil_bvalid),
      .i_s_axil_bready (i_s_axil_bready),
      .i_s_axil_araddr (i_s_axil_araddr),
      .i_s_axil_arvalid(i_s_axil_arvalid),
      .o_s_axil_arready(o_s_axil_arready),
      .o_s_axil_rdata  (o_s_axil_rdata),
      .o_s_axil_rresp  (o_s_axil_rresp),
      .o_s_axil_rvalid (o_s_axil_rvalid),
      .i_s_axil_rready (i_s_axil_rready),
      .o_cfg           (cfg),
      .i_status        (status),
      .i_ev            (stat_ev),
      .i_now           (now),
      .i_irq_ev        (irq_ev),
      .o_irq           (o_irq)
  );

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_m_axis_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axis_tvalid && !i_m_axis_tready |=> o_m_axis_tvalid
      && $stable(
      {o_m_axis_tdata, o_m_axis_tkeep, o_m_axis_tlast, o_m_axis_tuser}
  ));

  // The parsers register their speed decode, so a ring port changes speed only while
  // it is disabled, or in the write that disables or enables it
  speed_e [NUM_RING-1:0] speed_last;
  logic   [NUM_RING-1:0] enabled_last;

  always_ff @(posedge i_clk) begin
    speed_last   <= port_speed[NUM_RING-1:0];
    enabled_last <= cfg.port_en[NUM_RING-1:0];
  end

  for (genvar port = 0; port < NUM_RING; port++) begin : g_speed_checks
    a_speed_while_disabled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      port_speed[port] != speed_last[port] |-> !cfg.port_en[port] || !enabled_last[port]);
  end

`endif

endmodule
