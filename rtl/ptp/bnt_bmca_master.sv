// Own Sync, Follow_Up and Announce messages of the ports in MASTER state.
module bnt_bmca_master
  import bnt_pkg::*;
  import bnt_ptp_pkg::*;
  import bnt_bmca_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic           [CLOCK_ID_W-1:0] i_clock_id,
    input  logic           [           7:0] i_domain,
    input  logic           [INTERVAL_W-1:0] i_sync_interval_us,
    input  logic           [INTERVAL_W-1:0] i_announce_interval_us,
    input  logic                            i_us_tick,
    input  egress_mask_t                    i_master,                // ports in MASTER state
    input  ann_ds_t                         i_ann,
    /* verilator lint_off UNUSEDSIGNAL */  // the time of day is sent, not the residence counter
    input  tstamp_t                         i_now,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            o_announce_tick,         // one Announce interval
    // generator request port
    output logic                            o_gen_valid,
    input  logic                            i_gen_ready,
    output gen_req_t                        o_gen_req,
    input  ptp_ctx_t                        i_gen_ctx,
    /* verilator lint_off UNUSEDSIGNAL */  // only context, step mode and time of day are used
    input  logic           [NUM_EGRESS-1:0] i_report_valid,
    input  egress_report_t [NUM_EGRESS-1:0] i_report,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            i_ctx_free_valid,
    input  ptp_ctx_t                        i_ctx_free,
    input  logic [NUM_EGRESS-1:0][PTP_CTX_ENTRIES-1:0] i_ctx_lost,  // copies let go without a report
    output logic                            o_sync_sent,
    output logic                            o_announce_sent
);

  localparam int LOG_BIAS = 19;  // floor(log2(10^6))

  typedef logic [INTERVAL_W-1:0] interval_t;

  // logMessageInterval of an interval in microseconds: floor(log2(us)) - 19, exact for
  // intervals of 2^n seconds
  function automatic logic [7:0] log_interval_of(interval_t us);
    logic [7:0] msb;
    msb = '0;
    for (int b = 0; b < INTERVAL_W; b++) begin
      if (us[b]) begin
        msb = 8'(b);
      end
    end
    return msb - 8'(LOG_BIAS);
  endfunction

  // Sync request with the given fields and no egress port yet
  function automatic gen_req_t sync_request(sync_fields_t fields);
    gen_req_t req;
    req              = '0;
    req.kind         = GEN_SYNC;
    req.domain       = fields.domain;
    req.seq_id       = fields.seq_id;
    req.src_port_id  = own_port_id(fields.clock_id);
    req.log_interval = fields.log_interval;
    req.ctx_want     = 1'b1;
    req.ctx_data.op  = PATCH_ORIGIN;
    return req;
  endfunction

  // ---------------------------------------------------------------------------
  // INTERVAL TIMERS
  // ---------------------------------------------------------------------------
  // Each timer counts down the microseconds left of its interval. A changed interval
  // restarts its timer, so the reset interval of one second does not hold back a
  // clock configured just after reset. An interval of 0 stops the messages of its kind.
  interval_t       sync_left_r;
  interval_t       announce_left_r;
  interval_t       sync_interval_r;
  interval_t       announce_interval_r;
  logic            sync_changed_r;
  logic            announce_changed_r;
  interval_t       sync_reload;
  interval_t       announce_reload;
  logic            sync_tick;
  logic            announce_tick;
  logic      [7:0] sync_log_r;
  logic      [7:0] announce_log_r;

  // The countdowns work from registered copies of the interval registers, so a new
  // interval is loaded one cycle after the copy has taken it.
  assign sync_reload = (sync_interval_r == '0) ? '0 : sync_interval_r - interval_t'(1);
  assign announce_reload = (announce_interval_r == '0) ? '0
      : announce_interval_r - interval_t'(1);
  assign sync_tick = i_us_tick && sync_interval_r != '0 && sync_left_r == '0;
  assign announce_tick = i_us_tick && announce_interval_r != '0 && announce_left_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sync_left_r         <= '0;
      announce_left_r     <= '0;
      sync_interval_r     <= '0;
      announce_interval_r <= '0;
      sync_changed_r      <= 1'b0;
      announce_changed_r  <= 1'b0;
    end else begin
      sync_interval_r     <= i_sync_interval_us;
      announce_interval_r <= i_announce_interval_us;
      sync_changed_r      <= i_sync_interval_us != sync_interval_r;
      announce_changed_r  <= i_announce_interval_us != announce_interval_r;

      if (sync_changed_r) begin
        sync_left_r <= sync_reload;
      end else if (i_us_tick) begin
        sync_left_r <= (sync_left_r == '0) ? sync_reload : sync_left_r - interval_t'(1);
      end

      if (announce_changed_r) begin
        announce_left_r <= announce_reload;
      end else if (i_us_tick) begin
        announce_left_r <= (announce_left_r == '0) ? announce_reload
            : announce_left_r - interval_t'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    sync_log_r     <= log_interval_of(i_sync_interval_us);
    announce_log_r <= log_interval_of(i_announce_interval_us);
  end

  assign o_announce_tick = announce_tick;

  // ---------------------------------------------------------------------------
  // DUE MESSAGES
  // ---------------------------------------------------------------------------
  // A Sync or Announce that falls due waits for the request register. A Sync leaves out
  // the MASTER ports that still owe a report or a Follow_Up of an earlier Sync, and it
  // waits only while every MASTER port owes.
  logic         master_any;
  logic         sync_due_r;
  logic         announce_due_r;
  egress_mask_t wait_r;  // ports whose report of their own Sync is owed
  egress_mask_t fu_pending_r;  // ports owed a Follow_Up
  egress_mask_t owe;
  egress_mask_t sync_egress;
  logic         req_valid_r;
  logic         load_fu;
  logic         load_sync;
  logic         load_announce;
  egress_mask_t fu_pick;
  logic         accept;

  assign master_any = i_master != '0;
  assign owe = wait_r | fu_pending_r;
  assign sync_egress = i_master & ~owe;
  assign fu_pick = fu_pending_r & ~(fu_pending_r - egress_mask_t'(1));
  assign load_fu = !req_valid_r && fu_pending_r != '0;
  assign load_sync = !req_valid_r && fu_pending_r == '0 && sync_due_r && sync_egress != '0;
  assign load_announce = !req_valid_r && fu_pending_r == '0 && !load_sync && announce_due_r
      && master_any;
  assign accept = req_valid_r && i_gen_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sync_due_r     <= 1'b0;
      announce_due_r <= 1'b0;
    end else begin
      if (!master_any || load_sync) begin
        sync_due_r <= 1'b0;
      end else if (sync_tick) begin
        sync_due_r <= 1'b1;
      end
      if (!master_any || load_announce) begin
        announce_due_r <= 1'b0;
      end else if (announce_tick) begin
        announce_due_r <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OWN SYNC AND ITS REPORTS
  // ---------------------------------------------------------------------------
  // Every egress port of an own Sync owes a report on its context. A two-step report
  // makes that port owed a Follow_Up with the egress time of day. A port whose copy is
  // let go without a report stops owing at once, because the context's release waits for
  // every copy of the frame, also one held on the interlink. The release still ends any
  // wait left. Each port keeps the context and fields of the Sync it got, because later
  // Syncs may have gone to the other ports only.
  logic         [     SEQ_W-1:0] sync_seq_r;
  logic         [     SEQ_W-1:0] announce_seq_r;
  sync_fields_t                  sync_fields;  // of the Sync loaded now
  sync_fields_t [NUM_EGRESS-1:0] sent_r;  // of the Sync each port got
  ptp_ctx_t     [NUM_EGRESS-1:0] ctx_r;
  tod_t         [NUM_EGRESS-1:0] fu_tod_r;
  egress_mask_t                  report_hit;
  egress_mask_t                  lost;
  egress_mask_t                  freed;
  logic                          sync_accept;
  gen_req_t                      req_r;
  gen_req_t                      sync_req;
  gen_req_t                      fu_req;
  gen_req_t                      announce_req;
  sync_fields_t                  fu_sent;
  tod_t                          fu_tod;

  assign sync_accept = accept && req_r.kind == GEN_SYNC;

  always_comb begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      report_hit[p] = i_report_valid[p] && wait_r[p] && i_report[p].ctx == ctx_r[p];
      lost[p]       = wait_r[p] && i_ctx_lost[p][ctx_r[p]];
      freed[p]      = i_ctx_free_valid && wait_r[p] && i_ctx_free == ctx_r[p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r         <= '0;
      fu_pending_r   <= '0;
      sync_seq_r     <= '0;
      announce_seq_r <= '0;
    end else begin
      if (sync_accept) begin
        sync_seq_r <= sync_seq_r + SEQ_W'(1);
      end
      if (accept && req_r.kind == GEN_ANNOUNCE) begin
        announce_seq_r <= announce_seq_r + SEQ_W'(1);
      end
      for (int p = 0; p < NUM_EGRESS; p++) begin
        if (sync_accept && req_r.egress[p]) begin
          wait_r[p] <= 1'b1;
        end else if (freed[p] || report_hit[p] || lost[p]) begin
          wait_r[p] <= 1'b0;
        end
        if (report_hit[p] && i_report[p].two_step) begin
          fu_pending_r[p] <= 1'b1;
        end else if (load_fu && fu_pick[p]) begin
          fu_pending_r[p] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      if (load_sync && sync_egress[p]) begin
        sent_r[p] <= sync_fields;
      end
      if (sync_accept && req_r.egress[p]) begin
        ctx_r[p] <= i_gen_ctx;
      end
      if (report_hit[p]) begin
        fu_tod_r[p] <= i_report[p].ts.tod;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REQUESTS
  // ---------------------------------------------------------------------------
  always_comb begin
    sync_fields.seq_id       = sync_seq_r;
    sync_fields.domain       = i_domain;
    sync_fields.log_interval = sync_log_r;
    sync_fields.clock_id     = i_clock_id;
  end

  always_comb begin
    sync_req        = sync_request(sync_fields);
    sync_req.egress = sync_egress;
  end

  always_comb begin
    fu_tod  = '0;
    fu_sent = '0;
    for (int p = 0; p < NUM_EGRESS; p++) begin
      fu_tod  = fu_tod | (fu_pick[p] ? fu_tod_r[p] : '0);
      fu_sent = fu_sent | (fu_pick[p] ? sent_r[p] : '0);
    end
    fu_req          = sync_request(fu_sent);
    fu_req.kind     = GEN_FOLLOW_UP;
    fu_req.egress   = fu_pick;
    fu_req.cf       = CF_W'(fu_tod.subns);
    fu_req.ts       = '{sec: fu_tod.sec, ns: 32'(fu_tod.ns)};
    fu_req.ctx_want = 1'b0;
    fu_req.ctx_data = '0;
  end

  always_comb begin
    announce_req              = '0;
    announce_req.kind         = GEN_ANNOUNCE;
    announce_req.egress       = i_master;
    announce_req.domain       = i_domain;
    announce_req.seq_id       = announce_seq_r;
    announce_req.src_port_id  = own_port_id(i_clock_id);
    announce_req.log_interval = announce_log_r;
    announce_req.flags        = 16'(i_ann.time_flags);
    announce_req.ts           = '{sec: i_now.tod.sec, ns: 32'(i_now.tod.ns)};
    announce_req.body         = announce_body(i_ann.ann);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else if (load_fu || load_sync || load_announce) begin
      req_valid_r <= 1'b1;
    end else if (accept) begin
      req_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_fu) begin
      req_r <= fu_req;
    end else if (load_sync) begin
      req_r <= sync_req;
    end else if (load_announce) begin
      req_r <= announce_req;
    end
  end

  logic sync_sent_ev_r;
  logic announce_sent_ev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sync_sent_ev_r     <= 1'b0;
      announce_sent_ev_r <= 1'b0;
    end else begin
      sync_sent_ev_r     <= sync_accept;
      announce_sent_ev_r <= accept && req_r.kind == GEN_ANNOUNCE;
    end
  end

  assign o_gen_valid     = req_valid_r;
  assign o_gen_req       = req_r;
  assign o_sync_sent     = sync_sent_ev_r;
  assign o_announce_sent = announce_sent_ev_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_gen_valid && !i_gen_ready |=> o_gen_valid && $stable(
      o_gen_req
  ))
  else $error("BMCA request changed or left before it was taken");

  // Shadows of the last own Sync taken for each port
  gen_req_t [NUM_EGRESS-1:0] got_r;
  ptp_ctx_t [NUM_EGRESS-1:0] got_ctx_r;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      if (sync_accept && req_r.egress[p]) begin
        got_r[p]     <= req_r;
        got_ctx_r[p] <= i_gen_ctx;
      end
    end
  end

  a_one_sync :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_gen_valid && o_gen_req.kind == GEN_SYNC |-> (o_gen_req.egress & owe) == '0)
  else $error("own Sync requested for a port that still owes");

  a_sync_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sync_due_r && !req_valid_r && fu_pending_r == '0 && (i_master & ~owe) != '0 |-> load_sync)
  else $error("due own Sync held back while a MASTER port owes nothing");

  a_owe_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wait_r & fu_pending_r) == '0)
  else $error("port owes a report and a Follow_Up at once");

  for (genvar p = 0; p < NUM_EGRESS; p++) begin : g_port_check
    a_wait_egress :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
        wait_r[p]
    ) |-> $past(
        sync_accept && req_r.egress[p]
    ))
    else $error("port %0d owes a report of a Sync that did not go to it", p);

    a_lost_not_reported :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(lost[p] && report_hit[p]))
    else $error("port %0d lost and reported its copy of an own Sync at once", p);

    a_owed_context :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r[p] |-> ctx_r[p] == got_ctx_r[p])
    else $error("port %0d waits on a context other than that of its Sync", p);

    a_fu_fields :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_gen_valid && o_gen_req.kind == GEN_FOLLOW_UP && o_gen_req.egress[p]
      |-> o_gen_req.seq_id == got_r[p].seq_id && o_gen_req.domain == got_r[p].domain
          && o_gen_req.log_interval == got_r[p].log_interval
          && o_gen_req.src_port_id == got_r[p].src_port_id)
    else $error("own Follow_Up to port %0d with fields of another Sync", p);
  end

  a_egress_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gen_valid |-> o_gen_req.egress != '0)
  else $error("BMCA request with no egress port");

  a_fu_one_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_gen_valid && o_gen_req.kind == GEN_FOLLOW_UP |-> $onehot(
      o_gen_req.egress
  ))
  else $error("own Follow_Up to more than one port");

  a_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_gen_valid |-> o_gen_req.kind inside {GEN_SYNC, GEN_FOLLOW_UP, GEN_ANNOUNCE})
  else $error("BMCA request of a foreign kind");

  a_one_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {load_fu, load_sync, load_announce}
  ))
  else $error("two BMCA requests loaded at once");
`endif

endmodule
