// Forwarding engine: per-mode rules, copy commit, mode transitions and reboot hold.
module bnt_fwd
  import bnt_pkg::*;
  import bnt_ptp_pkg::*;
  import bnt_cfg_pkg::*;
  import bnt_fwd_pkg::*;
#(
    parameter int unsigned REBOOT_CYCLES = 192_000_000
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  cfg_t                                      i_cfg,
    input  logic       [     NUM_RING-1:0]            i_link_up,
    input  hdr_rec_t   [  NUM_INGRESS-1:0]            i_hdr,
    input  logic       [  NUM_INGRESS-1:0]            i_hdr_valid,
    input  eof_rec_t   [  NUM_INGRESS-1:0]            i_eof,
    input  logic       [  NUM_INGRESS-1:0]            i_eof_valid,
    input  logic       [  NUM_INGRESS-1:0]            i_wr_start,
    input  logic       [  NUM_INGRESS-1:0]            i_wr_admit,
    input  handle_t    [  NUM_INGRESS-1:0]            i_wr_handle,
    input  logic       [   NUM_EGRESS-1:0]            i_egress_idle,
    output dup_req_t                                  o_dup_req,
    output logic                                      o_dup_req_valid,
    input  logic                                      i_dup_req_ready,
    input  dup_rsp_t                                  i_dup_rsp,
    input  logic                                      i_dup_rsp_valid,
    output logic                                      o_dup_flush,
    input  logic                                      i_dup_flush_busy,
    output logic                                      o_rsv_valid,
    output enq_req_t                                  o_rsv_req,
    input  logic                                      i_rsv_done,
    input  logic                                      i_rsv_ok,
    output logic                                      o_enq_commit,
    output logic                                      o_enq_cancel,
    output logic                                      o_release_valid,
    output handle_t                                   o_release_handle,
    input  logic       [   NUM_EGRESS-1:0]            i_cut_end,
    input  logic       [   NUM_EGRESS-1:0]            i_cut_end_bad,
    input  logic       [   NUM_EGRESS-1:0]            i_cut_end_open,
    input  logic       [   NUM_EGRESS-1:0][MAC_W-1:0] i_cut_end_sa,
    input  logic       [   NUM_EGRESS-1:0][SEQ_W-1:0] i_cut_end_seq,
    input  logic       [   NUM_EGRESS-1:0]            i_cut_tail,
    input  logic       [   NUM_EGRESS-1:0]            i_cut_tail_bad,
    input  logic       [     NUM_RING-1:0]            i_tx_flush,
    /* verilator lint_off UNUSEDSIGNAL */  // the generator takes its own entries
    input  logic       [  NUM_INGRESS-1:0]            i_ctx_avail,
    input  ptp_ctx_t   [  NUM_INGRESS-1:0]            i_ctx_next,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [  NUM_INGRESS-1:0]            o_ctx_bind_valid,
    output ctx_bind_t  [  NUM_INGRESS-1:0]            o_ctx_bind,
    output logic                                      o_park_valid,
    input  logic                                      i_park_ready,
    output ptp_ctx_t                                  o_park_ctx,
    output event_t                                    o_park_event,
    input  logic                                      i_unpark_valid,
    output logic                                      o_unpark_ready,
    input  event_t                                    i_unpark_event,
    output logic                                      o_reboot_hold,
    output status_t                                   o_status,
    output global_ev_t                                o_glb_ev,
    output logic       [   NUM_EGRESS-1:0]            o_own_drop,
    output logic       [   NUM_EGRESS-1:0]            o_wrong_lan,
    output nt_note_t   [     NUM_RING-1:0]            o_nt_note,
    output logic       [     NUM_RING-1:0]            o_nt_note_valid,
    input  logic       [PROXY_INDEX_W-1:0]            i_proxy_index,
    output logic                                      o_proxy_valid,
    output logic       [        MAC_W-1:0]            o_proxy_mac,
    output logic       [PROXY_COUNT_W-1:0]            o_proxy_count,
    output logic       [   NUM_EGRESS-1:0][PTP_CTX_ENTRIES-1:0] o_ctx_skip  // own copies not made
);

  localparam int NUM_IN = NUM_INGRESS;  // A, B, C and the local generator
  localparam int NUM_END = NUM_IN + 1;  // end events of the ports and released Syncs
  localparam int REBOOT_W = (REBOOT_CYCLES > 1) ? $clog2(REBOOT_CYCLES + 1) : 1;
  // frames between header decision and release: contexts, end slots, issue,
  // result queue, the hold slots and the parked Syncs
  localparam int FLIGHT_MAX = NUM_IN * (CTX_DEPTH + 1) + RES_DEPTH + 2 + NUM_RING + PARK_MAX;
  localparam int FLIGHT_W = $clog2(FLIGHT_MAX + 1);
  localparam int SETTLE_CYCLES = 2;  // request to busy delay of the duplicate table
  localparam int SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  // ---------------------------------------------------------------------------
  // REBOOT HOLD
  // ---------------------------------------------------------------------------
  logic [REBOOT_W-1:0] reboot_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reboot_count_r <= REBOOT_W'(REBOOT_CYCLES);
    end else if (reboot_count_r != '0) begin
      reboot_count_r <= reboot_count_r - 1'b1;
    end
  end

  assign o_reboot_hold = (reboot_count_r != '0);

  // ---------------------------------------------------------------------------
  // MODE TRANSITION
  // ---------------------------------------------------------------------------
  mode_state_e                mode_state_r;
  mode_e                      mode_r;
  logic        [NET_ID_W-1:0] net_id_r;
  logic                       lan_b_r;
  mode_e                      next_mode_r;
  logic        [NET_ID_W-1:0] next_net_id_r;
  logic                       next_lan_b_r;
  logic                       busy_r;
  logic                       done_r;
  logic        [SETTLE_W-1:0] settle_r;
  logic        [FLIGHT_W-1:0] in_flight_r;
  logic        [  NUM_IN-1:0] counted;
  logic                       frame_done;
  logic                       dup_idle;
  logic                       proxy_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= '0;
    end else begin
      in_flight_r <= in_flight_r + FLIGHT_W'($countones(counted)) - FLIGHT_W'(frame_done);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_mode_r   <= MODE_DANH;
      next_net_id_r <= '0;
      next_lan_b_r  <= 1'b0;
    end else if (i_cfg.mode_write) begin
      next_mode_r   <= i_cfg.mode;
      next_net_id_r <= i_cfg.net_id;
      next_lan_b_r  <= i_cfg.lan_b;
    end
  end

  // A write while busy only updates the values the running transition will apply.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_state_r <= MODE_ST_IDLE;
      mode_r       <= MODE_DANH;
      net_id_r     <= '0;
      lan_b_r      <= 1'b0;
      busy_r       <= 1'b0;
      done_r       <= 1'b0;
      settle_r     <= '0;
    end else begin
      done_r <= 1'b0;
      case (mode_state_r)
        MODE_ST_IDLE: begin
          if (i_cfg.mode_write) begin
            busy_r       <= 1'b1;
            mode_state_r <= MODE_ST_DRAIN;
          end
        end
        MODE_ST_DRAIN: begin
          if ((in_flight_r == '0) && (counted == '0) && dup_idle) begin
            mode_state_r <= MODE_ST_FLUSH;
          end
        end
        MODE_ST_FLUSH: begin
          settle_r     <= SETTLE_W'(SETTLE_CYCLES);
          mode_state_r <= MODE_ST_WAIT;
        end
        MODE_ST_WAIT: begin
          if (settle_r != '0) begin
            settle_r <= settle_r - 1'b1;
          end else if (!i_dup_flush_busy) begin
            mode_r       <= i_cfg.mode_write ? i_cfg.mode : next_mode_r;
            net_id_r     <= i_cfg.mode_write ? i_cfg.net_id : next_net_id_r;
            lan_b_r      <= i_cfg.mode_write ? i_cfg.lan_b : next_lan_b_r;
            busy_r       <= 1'b0;
            done_r       <= 1'b1;
            mode_state_r <= MODE_ST_IDLE;
          end
        end
        default: mode_state_r <= MODE_ST_IDLE;
      endcase
    end
  end

  assign o_dup_flush = (mode_state_r == MODE_ST_FLUSH);
  assign proxy_flush = (mode_state_r == MODE_ST_FLUSH);

  always_comb begin
    o_status             = '0;
    o_status.mode_busy   = busy_r;
    o_status.mode_done   = done_r;
    o_status.mode_active = mode_r;
    o_status.reboot_hold = o_reboot_hold;
  end

  // ---------------------------------------------------------------------------
  // INGRESS PORTS
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // only ring ports look up and cut through, only C learns,
  // and the generator counts no own or wrong-LAN frames
  logic     [    NUM_IN-1:0]            own_drop;
  logic     [    NUM_IN-1:0]            wrong_lan;
  logic     [    NUM_IN-1:0][MAC_W-1:0] lookup_sa;
  logic     [    NUM_IN-1:0][MAC_W-1:0] lookup_da;
  logic     [    NUM_IN-1:0][SEQ_W-1:0] lookup_seq;
  logic     [    NUM_IN-1:0]            learn_valid;
  logic     [    NUM_IN-1:0][MAC_W-1:0] learn_mac;
  logic     [    NUM_IN-1:0]            cut_valid;
  event_t   [    NUM_IN-1:0]            cut_event;
  logic     [    NUM_IN-1:0]            eof_park;
  ptp_ctx_t [    NUM_IN-1:0]            eof_ctx;
  nt_note_t [    NUM_IN-1:0]            nt_note;
  logic     [    NUM_IN-1:0]            nt_note_valid;
  logic     [    NUM_IN-1:0]            skip_valid;
  egress_mask_t [NUM_IN-1:0]            skip_egress;
  ptp_ctx_t [    NUM_IN-1:0]            skip_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [    NUM_IN-1:0]            sa_proxy;
  logic     [    NUM_IN-1:0]            da_proxy;
  logic     [    NUM_IN-1:0]            cut_ready;
  logic     [    NUM_IN-1:0]            eof_valid;
  event_t   [    NUM_IN-1:0]            eof_event;
  logic     [    NUM_IN-1:0]            eof_ready;
  logic     [    NUM_IN-1:0]            mode_drop;
  logic     [    NUM_IN-1:0]            untagged;

  // CUT-THROUGH IDLE
  // A ring egress is idle for cut-through only once the end of its previous
  // cut-through copy has been taken, so the key slot of the hold rule is never
  // overwritten. Egress A takes its cut-through copies from ingress B and the
  // other way round. A port whose transmit crossing is inactive is not idle
  // either. Its reservation would refuse the copy, and the frame end then makes
  // no store-and-forward copy once the crossing is back.
  logic     [  NUM_RING-1:0]            cut_slot_busy;
  logic     [  NUM_RING-1:0]            cut_pending;
  logic     [NUM_EGRESS-1:0]            cut_idle;
  logic     [  NUM_RING-1:0][KEY_W-1:0] decide_key;  // header key that decides for each egress
  logic     [  NUM_RING-1:0]            key_owed;
  logic     [    NUM_IN-1:0]            key_owed_in;

  assign cut_pending = {cut_valid[PORT_A], cut_valid[PORT_B]};
  assign cut_idle = i_egress_idle & ~{1'b0, cut_slot_busy | cut_pending | i_tx_flush};
  assign decide_key = {{lookup_sa[PORT_A], lookup_seq[PORT_A]},
                       {lookup_sa[PORT_B], lookup_seq[PORT_B]}};
  assign key_owed_in = NUM_IN'({key_owed[0], key_owed[1]});  // B decides for A, A for B

  for (genvar p = 0; p < NUM_IN; p++) begin : g_port
    bnt_fwd_port #(
        .PORT(port_e'(p))
    ) u_port (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_cfg           (i_cfg),
        .i_link_up       (i_link_up),
        .i_mode          (mode_r),
        .i_net_id        (net_id_r),
        .i_lan_b         (lan_b_r),
        .i_busy          (busy_r),
        .i_wr_start      (i_wr_start[p]),
        .i_wr_admit      (i_wr_admit[p]),
        .i_wr_handle     (i_wr_handle[p]),
        .i_hdr           (i_hdr[p]),
        .i_hdr_valid     (i_hdr_valid[p]),
        .i_eof           (i_eof[p]),
        .i_eof_valid     (i_eof_valid[p]),
        .i_egress_idle   (cut_idle),
        .i_key_owed      (key_owed_in[p]),
        .o_lookup_sa     (lookup_sa[p]),
        .o_lookup_da     (lookup_da[p]),
        .o_lookup_seq    (lookup_seq[p]),
        .i_sa_proxy      (sa_proxy[p]),
        .i_da_proxy      (da_proxy[p]),
        .i_ctx_avail     (i_ctx_avail[p]),
        .i_ctx_next      (i_ctx_next[p]),
        .o_ctx_bind_valid(o_ctx_bind_valid[p]),
        .o_ctx_bind      (o_ctx_bind[p]),
        .o_learn_valid   (learn_valid[p]),
        .o_learn_mac     (learn_mac[p]),
        .o_cut_valid     (cut_valid[p]),
        .o_cut_event     (cut_event[p]),
        .i_cut_ready     (cut_ready[p]),
        .o_eof_valid     (eof_valid[p]),
        .o_eof_event     (eof_event[p]),
        .o_eof_park      (eof_park[p]),
        .o_eof_ctx       (eof_ctx[p]),
        .i_eof_ready     (eof_ready[p]),
        .o_counted       (counted[p]),
        .o_own_drop      (own_drop[p]),
        .o_wrong_lan     (wrong_lan[p]),
        .o_mode_drop     (mode_drop[p]),
        .o_untagged      (untagged[p]),
        .o_nt_note_valid (nt_note_valid[p]),
        .o_nt_note       (nt_note[p]),
        .o_skip_valid    (skip_valid[p]),
        .o_skip_egress   (skip_egress[p]),
        .o_skip_ctx      (skip_ctx[p])
    );
  end

  // Only local frames carry an egress mask to keep to.
  always_comb begin
    o_ctx_skip = '0;
    for (int p = 0; p < NUM_EGRESS; p++) begin
      if (skip_valid[PORT_LOCAL] && skip_egress[PORT_LOCAL][p]) begin
        o_ctx_skip[p][skip_ctx[PORT_LOCAL]] = 1'b1;
      end
    end
  end

  assign o_own_drop      = own_drop[NUM_EGRESS-1:0];
  assign o_wrong_lan     = wrong_lan[NUM_EGRESS-1:0];
  assign o_nt_note       = nt_note[NUM_RING-1:0];
  assign o_nt_note_valid = nt_note_valid[NUM_RING-1:0];

  // PROXY NODE TABLE
  logic [2*NUM_RING-1:0][MAC_W-1:0] proxy_key;
  logic [2*NUM_RING-1:0]            proxy_hit;

  assign proxy_key = {lookup_da[PORT_B], lookup_sa[PORT_B], lookup_da[PORT_A], lookup_sa[PORT_A]};
  assign sa_proxy  = NUM_IN'({proxy_hit[2], proxy_hit[0]});
  assign da_proxy  = NUM_IN'({proxy_hit[3], proxy_hit[1]});

  bnt_proxy_table #(
      .ENTRIES(PROXY_ENTRIES),
      .LOOKUPS(2 * NUM_RING)
  ) u_proxy (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_lookup_mac (proxy_key),
      .o_lookup_hit (proxy_hit),
      .i_learn_valid(learn_valid[PORT_C]),
      .i_learn_mac  (learn_mac[PORT_C]),
      .i_flush      (proxy_flush),
      .i_read_index (i_proxy_index),
      .o_read_valid (o_proxy_valid),
      .o_read_mac   (o_proxy_mac),
      .o_count      (o_proxy_count)
  );

  // ---------------------------------------------------------------------------
  // PARK
  // ---------------------------------------------------------------------------
  // A held Sync's work item waits in one register until the clock takes it.
  // Ports are served in fixed order, because each parks at most once per frame.
  logic     [NUM_IN-1:0] park_request;
  logic     [NUM_IN-1:0] park_grant;
  logic                  park_load;
  event_t                park_event_sel;
  ptp_ctx_t              park_ctx_sel;

  assign park_request = eof_valid & eof_park;
  assign park_load    = !o_park_valid || i_park_ready;
  assign park_grant   = park_load ? (park_request & (~park_request + 1'b1)) : '0;

  always_comb begin
    park_event_sel = '0;
    park_ctx_sel   = '0;
    for (int p = 0; p < NUM_IN; p++) begin
      if (park_grant[p]) begin
        park_event_sel = eof_event[p];
        park_ctx_sel   = eof_ctx[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_park_valid <= 1'b0;
    end else if (park_load) begin
      o_park_valid <= (park_request != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (park_load && (park_request != '0)) begin
      o_park_event <= park_event_sel;
      o_park_ctx   <= park_ctx_sel;
    end
  end

  // ---------------------------------------------------------------------------
  // EVENT ARBITER
  // ---------------------------------------------------------------------------
  // Cut-through copies go first to keep their latency short. End events of the
  // ports and released Syncs take turns.
  logic   [NUM_END-1:0] end_valid;
  logic   [NUM_END-1:0] end_grant;
  logic   [NUM_END-1:0] end_last_r;  // last granted end source, one-hot
  logic   [NUM_END-1:0] end_above;
  logic   [NUM_END-1:0] end_masked;
  logic   [NUM_END-1:0] end_request;
  logic                 cut_any;
  event_t               end_event;
  event_t               event_pick;
  event_t               event_sel;
  logic                 event_valid;
  logic                 event_ready;
  logic   [  SEQ_W-1:0] own_seq_r;

  assign end_valid   = {i_unpark_valid, eof_valid & ~eof_park};
  assign end_above   = ~((end_last_r << 1) - 1'b1);
  assign end_masked  = end_valid & end_above;
  assign end_request = (end_masked != '0) ? end_masked : end_valid;
  assign end_grant   = end_request & (~end_request + 1'b1);

  always_comb begin
    end_event = i_unpark_event;
    for (int p = 0; p < NUM_IN; p++) begin
      if (end_grant[p]) begin
        end_event = eof_event[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_last_r <= NUM_END'(1) << (NUM_END - 1);
    end else if (!cut_any && (end_valid != '0) && event_ready) begin
      end_last_r <= end_grant;
    end
  end

  assign cut_any = cut_valid[PORT_A] || cut_valid[PORT_B];
  assign event_valid = cut_any || (end_valid != '0);
  assign event_pick = cut_valid[PORT_A] ? cut_event[PORT_A]
      : cut_valid[PORT_B] ? cut_event[PORT_B] : end_event;
  assign cut_ready = NUM_IN'({!cut_valid[PORT_A] && event_ready, event_ready});
  assign eof_ready = (cut_any ? '0 : (end_grant[NUM_IN-1:0] & {NUM_IN{event_ready}})) | park_grant;
  assign o_unpark_ready = !cut_any && end_grant[NUM_IN] && event_ready;

  // OWN SEQUENCE NUMBER
  // Injections take their number here, where end events pass one at a time, so
  // the interlink, the generator and released Syncs never share one. A held Sync
  // takes its number when it is released.
  always_comb begin
    event_sel = event_pick;
    if (event_pick.fixed_valid) begin
      event_sel.seq = own_seq_r;
      for (int c = 0; c < NUM_COPIES; c++) begin
        event_sel.copy[c].req.desc.edit.seq = own_seq_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_seq_r <= '0;
    end else if (event_valid && event_ready && event_pick.fixed_valid) begin
      own_seq_r <= own_seq_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // COMMIT PIPELINE
  // ---------------------------------------------------------------------------
  logic fwd_discard;
  logic deliv_discard;

  bnt_fwd_commit u_commit (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_event         (event_sel),
      .i_event_valid   (event_valid),
      .o_event_ready   (event_ready),
      .o_rsv_valid     (o_rsv_valid),
      .o_rsv_req       (o_rsv_req),
      .i_rsv_done      (i_rsv_done),
      .i_rsv_ok        (i_rsv_ok),
      .o_enq_commit    (o_enq_commit),
      .o_enq_cancel    (o_enq_cancel),
      .o_release_valid (o_release_valid),
      .o_release_handle(o_release_handle),
      .o_dup_req       (o_dup_req),
      .o_dup_req_valid (o_dup_req_valid),
      .i_dup_req_ready (i_dup_req_ready),
      .i_dup_rsp       (i_dup_rsp),
      .i_dup_rsp_valid (i_dup_rsp_valid),
      .i_dup_flush     (o_dup_flush),
      .i_cut_end       (i_cut_end),
      .i_cut_end_bad   (i_cut_end_bad),
      .i_cut_end_open  (i_cut_end_open),
      .i_cut_end_sa    (i_cut_end_sa),
      .i_cut_end_seq   (i_cut_end_seq),
      .i_cut_tail      (i_cut_tail),
      .i_cut_tail_bad  (i_cut_tail_bad),
      .i_egress_idle   (i_egress_idle),
      .i_tx_flush      (i_tx_flush),
      .i_speed         ({i_cfg.speed_b, i_cfg.speed_a}),
      .o_fwd_discard   (fwd_discard),
      .o_deliv_discard (deliv_discard),
      .o_frame_done    (frame_done),
      .o_dup_idle      (dup_idle),
      .o_cut_slot_busy (cut_slot_busy),
      .i_decide_key    (decide_key),
      .o_key_owed      (key_owed)
  );

  // ---------------------------------------------------------------------------
  // GLOBAL COUNTER STROBES
  // ---------------------------------------------------------------------------
  // Up to three ports can raise one counter in a cycle, so pending strobes
  // leave one per cycle.
  logic [NUM_IN-1:0] mode_drop_pend_r;
  logic [NUM_IN-1:0] untagged_pend_r;
  logic [NUM_IN-1:0] mode_drop_pick;
  logic [NUM_IN-1:0] untagged_pick;

  assign mode_drop_pick = mode_drop_pend_r & (~mode_drop_pend_r + 1'b1);
  assign untagged_pick  = untagged_pend_r & (~untagged_pend_r + 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_drop_pend_r <= '0;
      untagged_pend_r  <= '0;
      o_glb_ev         <= '0;
    end else begin
      mode_drop_pend_r           <= (mode_drop_pend_r & ~mode_drop_pick) | mode_drop;
      untagged_pend_r            <= (untagged_pend_r & ~untagged_pick) | untagged;
      o_glb_ev.mode_drop         <= (mode_drop_pick != '0);
      o_glb_ev.untagged_rx       <= (untagged_pick != '0);
      o_glb_ev.dup_fwd_discard   <= fwd_discard;
      o_glb_ev.dup_deliv_discard <= deliv_discard;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [CELL_W:0] admitted_r [NUM_CELLS];  // writer references not yet released
  logic [CELL_W:0] rsv_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int h = 0; h < NUM_CELLS; h++) begin
        admitted_r[h] <= '0;
      end
    end else begin
      for (int p = 0; p < NUM_IN; p++) begin
        if (i_wr_start[p] && i_wr_admit[p]) begin
          admitted_r[i_wr_handle[p]] <= admitted_r[i_wr_handle[p]] + 1'b1;
        end
      end
      if (o_release_valid) begin
        admitted_r[o_release_handle] <= admitted_r[o_release_handle] - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsv_open_r <= '0;
    end else begin
      rsv_open_r <= rsv_open_r + (CELL_W + 1)'(i_rsv_done && i_rsv_ok)
          - (CELL_W + 1)'(o_enq_commit || o_enq_cancel);
    end
  end

  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_release_valid |-> (admitted_r[o_release_handle] != '0));
  a_commit_needs_ok_rsv :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_enq_commit || o_enq_cancel) |-> (rsv_open_r != '0));
  a_rsv_at_most_four :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsv_open_r <= (CELL_W + 1)'(MAX_RSV));
  a_transit_from_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rsv_valid && o_rsv_req.transit) |-> (o_rsv_req.desc.in_port != PORT_C));
  a_mode_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_r |=> !done_r);
  a_flush_only_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dup_flush |-> (in_flight_r == '0));
  a_in_flight_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_flight_r <= FLIGHT_W'(FLIGHT_MAX));
  a_end_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(end_grant));
  a_park_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_park_valid && !i_park_ready) |=> o_park_valid && $stable(
      o_park_event
  ) && $stable(
      o_park_ctx
  ));
  a_no_local_park :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !park_request[PORT_LOCAL]);
  a_seq_not_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (event_valid && event_pick.fixed_valid) |-> !cut_any);
  a_end_last_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(end_last_r));

  // A port's cut-through event is taken only in a cycle in which the commit takes it,
  // so the port never lets go of an event that nobody handles
  a_cut_ready_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cut_ready[PORT_A] |-> event_ready);
  a_cut_ready_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cut_ready[PORT_B] |-> event_ready && !cut_valid[PORT_A]);

  // SUPERVISION PACING BOUND
  // The generator lets go of a supervision frame 129 cycles after its end record reaches
  // this unit, and the buffer shows a copy two cycles after its request, so every copy of
  // a generated supervision frame must be requested within SUP_SETTLE_CYCLES of the record.
  localparam int SUP_SETTLE_CYCLES = 128;  // the frame generator's settle time

  longint  pace_cycle;
  handle_t pace_local_handle;
  longint  pace_end_cycle    [NUM_CELLS];
  logic    pace_late;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pace_cycle <= 0;
    end else begin
      pace_cycle <= pace_cycle + 1;
      if (i_wr_admit[PORT_LOCAL]) begin
        pace_local_handle <= i_wr_handle[PORT_LOCAL];
      end
      if (i_eof_valid[PORT_LOCAL]) begin
        pace_end_cycle[pace_local_handle] <= pace_cycle;
      end
    end
  end

  assign pace_late = o_rsv_valid && (o_rsv_req.desc.cls == CLASS_SUPERVISION)
      && (o_rsv_req.desc.in_port == PORT_LOCAL) && (o_rsv_req.port != PORT_C)
      && (pace_cycle - pace_end_cycle[o_rsv_req.desc.handle] >= longint'(SUP_SETTLE_CYCLES));

  a_sup_settle_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pace_late)
  else $error("supervision copy of frame %0d requested %0d cycles after its end record",
              o_rsv_req.desc.handle, pace_cycle - pace_end_cycle[o_rsv_req.desc.handle]);
`endif

endmodule
