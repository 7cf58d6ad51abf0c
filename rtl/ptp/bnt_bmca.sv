// Best master clock algorithm, port states and the own messages of a master.
module bnt_bmca
  import bnt_pkg::*;
  import bnt_ptp_pkg::*;
  import bnt_cfg_pkg::*;
  import bnt_bmca_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // shared record, only the PTP and BMCA fields are used
    input  cfg_t                            i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tstamp_t                         i_now,
    input  logic           [  NUM_RING-1:0] i_link_up,
    input  hdr_rec_t       [NUM_EGRESS-1:0] i_hdr,
    input  logic           [NUM_EGRESS-1:0] i_hdr_valid,
    input  ptp_fields_t    [NUM_EGRESS-1:0] i_ptp,
    input  logic           [NUM_EGRESS-1:0] i_ptp_valid,
    input  ptp_body_t      [NUM_EGRESS-1:0] i_ptp_body,
    input  logic           [NUM_EGRESS-1:0] i_ptp_body_valid,
    input  eof_rec_t       [NUM_EGRESS-1:0] i_eof,
    input  logic           [NUM_EGRESS-1:0] i_eof_valid,
    output bmca_sel_t                       o_sel,
    output logic                            o_gen_valid,
    input  logic                            i_gen_ready,
    output gen_req_t                        o_gen_req,
    input  ptp_ctx_t                        i_gen_ctx,
    input  logic           [NUM_EGRESS-1:0] i_report_valid,
    input  egress_report_t [NUM_EGRESS-1:0] i_report,
    input  logic                            i_ctx_free_valid,
    input  ptp_ctx_t                        i_ctx_free,
    input  logic [NUM_EGRESS-1:0][PTP_CTX_ENTRIES-1:0] i_ctx_lost,  // copies let go without a report
    output bmca_ev_t                        o_ev
);

  localparam int US_COUNT_W = $clog2(US_CYCLES);
  localparam int AGE_COUNT_W = $clog2(AGE_CYCLES);

  // ---------------------------------------------------------------------------
  // CONFIGURATION
  // ---------------------------------------------------------------------------
  // A new clockIdentity or domain makes every foreign master stale, so the tables are
  // flushed. A port outside the BMCA or with its link down keeps no foreign master.
  logic    [CLOCK_ID_W-1:0] clock_id_r;
  logic    [           7:0] domain_r;
  logic                     ident_change_r;
  logic    [NUM_EGRESS-1:0] en_r;
  gm_vec_t                  own_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clock_id_r     <= '0;
      domain_r       <= '0;
      ident_change_r <= 1'b1;
      en_r           <= '0;
    end else begin
      clock_id_r     <= i_cfg.clock_id;
      domain_r       <= i_cfg.ptp_domain;
      ident_change_r <= i_cfg.clock_id != clock_id_r || i_cfg.ptp_domain != domain_r;
      en_r           <= i_cfg.ptp_port_en & i_cfg.port_en & {1'b1, i_link_up};
    end
  end

  always_ff @(posedge i_clk) begin
    own_r.priority1      <= i_cfg.priority1;
    own_r.clock_class    <= i_cfg.clock_class;
    own_r.clock_accuracy <= i_cfg.clock_accuracy;
    own_r.variance       <= i_cfg.clock_variance;
    own_r.priority2      <= i_cfg.priority2;
    own_r.gm_id          <= clock_id_r;
  end

  // ---------------------------------------------------------------------------
  // TICKS
  // ---------------------------------------------------------------------------
  logic [ US_COUNT_W-1:0] us_count_r;
  logic [AGE_COUNT_W-1:0] age_count_r;
  logic                   us_tick;
  logic                   us_tick_r;  // the interval countdowns take a registered tick
  logic                   age_tick;

  assign us_tick  = us_count_r == US_COUNT_W'(US_CYCLES - 1);
  assign age_tick = age_count_r == AGE_COUNT_W'(AGE_CYCLES - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      us_count_r  <= '0;
      us_tick_r   <= 1'b0;
      age_count_r <= '0;
    end else begin
      us_count_r  <= us_tick ? '0 : us_count_r + US_COUNT_W'(1);
      us_tick_r   <= us_tick;
      age_count_r <= age_tick ? '0 : age_count_r + AGE_COUNT_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // FOREIGN MASTERS
  // ---------------------------------------------------------------------------
  fm_rec_t     [NUM_EGRESS-1:0]             erbest;
  logic        [NUM_EGRESS-1:0]             fm_timeout;
  /* verilator lint_off UNUSEDSIGNAL */  // only the interlink's senders are read
  logic        [NUM_EGRESS-1:0][NUM_FM-1:0] fm_valid;
  fm_senders_t [NUM_EGRESS-1:0]             fm_sender;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     redbox_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      redbox_r <= 1'b0;
    end else begin
      redbox_r <= i_cfg.mode == MODE_HSR_SAN || i_cfg.mode == MODE_HSR_PRP;
    end
  end

  for (genvar r = 0; r < NUM_EGRESS; r++) begin : g_port
    bnt_bmca_port #(
        .PORT(port_e'(r))
    ) u_port (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_en              (en_r[r]),
        .i_flush           (!en_r[r] || ident_change_r),
        .i_clock_id        (clock_id_r),
        .i_domain          (domain_r),
        .i_timeout         (i_cfg.announce_timeout),
        .i_age_tick        (age_tick),
        .i_redbox          (redbox_r && r != int'(PORT_C)),
        .i_interlink_valid (fm_valid[PORT_C]),
        .i_interlink_sender(fm_sender[PORT_C]),
        .i_hdr             (i_hdr[r]),
        .i_hdr_valid       (i_hdr_valid[r]),
        .i_ptp             (i_ptp[r]),
        .i_ptp_valid       (i_ptp_valid[r]),
        .i_ptp_body        (i_ptp_body[r]),
        .i_ptp_body_valid  (i_ptp_body_valid[r]),
        .i_eof             (i_eof[r]),
        .i_eof_valid       (i_eof_valid[r]),
        .o_erbest          (erbest[r]),
        .o_valid           (fm_valid[r]),
        .o_sender          (fm_sender[r]),
        .o_timeout         (fm_timeout[r])
    );
  end

  // ---------------------------------------------------------------------------
  // STATE DECISION
  // ---------------------------------------------------------------------------
  bmca_sel_t sel;
  ann_ds_t   ann;
  logic      gm_change;
  logic      state_change;
  logic      announce_tick;

  bnt_bmca_decide u_decide (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_erbest       (erbest),
      .i_en           (en_r),
      .i_own          (own_r),
      .i_slave_only   (i_cfg.slave_only),
      .i_utc_offset   (i_cfg.utc_offset),
      .i_time_source  (i_cfg.time_source),
      .i_timeout      (i_cfg.announce_timeout),
      .i_announce_tick(announce_tick),
      .o_sel          (sel),
      .o_ann          (ann),
      .o_gm_change    (gm_change),
      .o_state_change (state_change)
  );

  assign o_sel = sel;

  // ---------------------------------------------------------------------------
  // MASTER MESSAGES
  // ---------------------------------------------------------------------------
  egress_mask_t master;
  logic         sync_sent;
  logic         announce_sent;

  always_comb begin
    for (int r = 0; r < NUM_EGRESS; r++) begin
      master[r] = sel.state[r] == PS_MASTER;
    end
  end

  bnt_bmca_master u_master (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_clock_id            (clock_id_r),
      .i_domain              (domain_r),
      .i_sync_interval_us    (i_cfg.sync_interval_us),
      .i_announce_interval_us(i_cfg.announce_interval_us),
      .i_us_tick             (us_tick_r),
      .i_master              (master),
      .i_ann                 (ann),
      .i_now                 (i_now),
      .o_announce_tick       (announce_tick),
      .o_gen_valid           (o_gen_valid),
      .i_gen_ready           (i_gen_ready),
      .o_gen_req             (o_gen_req),
      .i_gen_ctx             (i_gen_ctx),
      .i_report_valid        (i_report_valid),
      .i_report              (i_report),
      .i_ctx_free_valid      (i_ctx_free_valid),
      .i_ctx_free            (i_ctx_free),
      .i_ctx_lost            (i_ctx_lost),
      .o_sync_sent           (sync_sent),
      .o_announce_sent       (announce_sent)
  );

  // ---------------------------------------------------------------------------
  // EVENTS
  // ---------------------------------------------------------------------------
  always_comb begin
    o_ev                  = '0;
    o_ev.gm_change        = gm_change;
    o_ev.state_change     = state_change;
    o_ev.announce_timeout = fm_timeout != '0;
    o_ev.sync_sent        = sync_sent;
    o_ev.announce_sent    = announce_sent;
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_master_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> (master & ~$past(
      en_r
  )) == '0)
  else $error("port in MASTER state outside the BMCA");

  a_sync_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_gen_valid && o_gen_req.kind == GEN_SYNC |-> o_gen_req.ctx_want
                                                && o_gen_req.ctx_data.op == PATCH_ORIGIN)
  else $error("own Sync without a patched context");

  a_follow_up_no_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_gen_valid && o_gen_req.kind == GEN_FOLLOW_UP |-> !o_gen_req.ctx_want)
  else $error("own Follow_Up with a context");
`endif

endmodule
