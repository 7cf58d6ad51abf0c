// Held two-step Syncs: reservation, park, Follow_Up match, timeout and release.
module bnt_tc_held
  import bnt_pkg::*;
  import bnt_ptp_pkg::*;
  import bnt_cfg_pkg::*;
  import bnt_tc_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // egress step modes and the Follow_Up timeout only
    input  cfg_t                                 i_cfg,
    // parser records of A, B, C
    input  hdr_rec_t            [NUM_EGRESS-1:0] i_hdr,
    input  logic                [NUM_EGRESS-1:0] i_hdr_valid,
    input  ptp_fields_t         [NUM_EGRESS-1:0] i_ptp,
    input  logic                [NUM_EGRESS-1:0] i_ptp_valid,
    input  ptp_body_t           [NUM_EGRESS-1:0] i_ptp_body,
    input  logic                [NUM_EGRESS-1:0] i_ptp_body_valid,
    input  eof_rec_t            [NUM_EGRESS-1:0] i_eof,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                [NUM_EGRESS-1:0] i_eof_valid,
    // reservations and frees from the context table
    input  logic                [NUM_EGRESS-1:0] i_rsv_valid,
    input  rsv_req_t            [NUM_EGRESS-1:0] i_rsv,
    input  logic                                 i_ctx_free_valid,
    input  ptp_ctx_t                             i_ctx_free,
    // work items of held Syncs
    input  logic                                 i_park_valid,
    output logic                                 o_park_ready,
    input  ptp_ctx_t                             i_park_ctx,
    input  bnt_fwd_pkg::event_t                  i_park_event,
    output logic                                 o_unpark_valid,
    input  logic                                 i_unpark_ready,
    output bnt_fwd_pkg::event_t                  o_unpark_event,
    // matched Follow_Ups and reports owed
    output logic                [NUM_EGRESS-1:0] o_fold_valid,
    output fold_req_t           [NUM_EGRESS-1:0] o_fold,
    output logic                                 o_owed_valid,
    output ptp_ctx_t                             o_owed_ctx,
    output egress_mask_t                         o_owed_mask,
    // counter events
    output logic                [NUM_EGRESS-1:0] o_sync_held,
    output logic                [NUM_EGRESS-1:0] o_held_full,
    output logic                [NUM_EGRESS-1:0] o_fu_matched,
    output logic                [NUM_EGRESS-1:0] o_fu_unmatched,
    output logic                [  NUM_HELD-1:0] o_fu_timeout
);

  typedef bnt_fwd_pkg::event_t event_t;
  typedef logic [CF_W-1:0] cf_t;
  typedef logic [TIMER_W-1:0] timer_t;

  localparam timer_t TIMER_MAX = '1;
  localparam int RF_ADDR_W = 5;  // address width of the register file wrapper
  localparam int RF_WORDS = 2 ** RF_ADDR_W;

  // A released work item whose Sync is not sent sets no duplicate bit either.
  function automatic event_t expire_event(input event_t ev);
    expire_event               = ev;
    expire_event.copy[0].valid = 1'b0;
    expire_event.copy[1].valid = 1'b0;
    expire_event.fixed_valid   = 1'b0;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // the copies' valid bits and egress ports only
  function automatic egress_mask_t two_step_ports(input event_t ev, input egress_mask_t two_step);
    two_step_ports = '0;
    for (int c = 0; c < 2; c++) begin
      for (int q = 0; q < NUM_EGRESS; q++) begin
        if (ev.copy[c].valid && (ev.copy[c].req.port == port_e'(q)) && two_step[q]) begin
          two_step_ports[q] = 1'b1;
        end
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // DECLARATIONS
  // ---------------------------------------------------------------------------
  // Follow_Up of each ingress port
  logic         [NUM_EGRESS-1:0]               fu_is;
  logic         [NUM_EGRESS-1:0]               fu_open_r;
  logic         [NUM_EGRESS-1:0]               fu_have_r;
  sync_key_t    [NUM_EGRESS-1:0]               fu_key_r;
  cf_t          [NUM_EGRESS-1:0]               fu_cf_r;
  ptp_ts_t      [NUM_EGRESS-1:0]               fu_body_r;
  logic         [NUM_EGRESS-1:0]               fu_late_ptp;  // fields come with the end record
  logic         [NUM_EGRESS-1:0]               fu_end;
  logic         [NUM_EGRESS-1:0]               m_valid_r;
  sync_key_t    [NUM_EGRESS-1:0]               m_key_r;
  cf_t          [NUM_EGRESS-1:0]               m_cf_r;
  ptp_ts_t      [NUM_EGRESS-1:0]               m_origin_r;

  // slots
  slot_state_e  [  NUM_HELD-1:0]               state_r;
  port_e        [  NUM_HELD-1:0]               port_r;
  sync_key_t    [  NUM_HELD-1:0]               key_r;
  ptp_ctx_t     [  NUM_HELD-1:0]               ctx_r;
  tstamp_t      [  NUM_HELD-1:0]               ts_r;  // the Sync's ingress timestamp
  timer_t       [  NUM_HELD-1:0]               timer_r;
  logic         [  NUM_HELD-1:0]               clear_r;  // release with every copy cleared
  logic         [  NUM_HELD-1:0]               matchable;
  slot_state_e  [  NUM_HELD-1:0]               state_nxt;
  logic         [  NUM_HELD-1:0]               clear_nxt;
  logic         [  NUM_HELD-1:0]               reserved;
  logic         [  NUM_HELD-1:0]               unparked;

  // match, reservation and timeout
  logic         [NUM_EGRESS-1:0][NUM_HELD-1:0] hit;
  logic         [  NUM_HELD-1:0]               matched;
  logic         [NUM_EGRESS-1:0][NUM_HELD-1:0] dup;
  logic         [  NUM_HELD-1:0]               superseded;
  logic         [NUM_EGRESS-1:0]               grant_ok;
  logic         [NUM_EGRESS-1:0][  HELD_W-1:0] grant_slot;
  logic         [  NUM_HELD-1:0]               expired;
  logic         [  NUM_HELD-1:0]               timeout;
  logic         [      US_W-1:0]               us_count_r;
  logic                                        tick_r;
  logic         [NUM_EGRESS-1:0]               fold_valid_r;
  fold_req_t    [NUM_EGRESS-1:0]               fold_r;

  // park
  logic                                        park_valid_r;
  ptp_ctx_t                                    park_ctx_r;
  event_t                                      park_event_r;
  logic         [  NUM_HELD-1:0]               park_hit;
  logic                                        park_found;
  logic                                        park_copies;
  logic                                        park_done;
  logic                                        ret_valid_r;
  event_t                                      ret_event_r;

  // work items in the register file
  logic                                        event_we;
  logic         [    HELD_W-1:0]               event_waddr;
  logic                                        event_re;
  logic         [    HELD_W-1:0]               event_raddr;
  event_t                                      event_rdata;  // a cycle after event_re

  // release
  logic                                        out_load;
  logic                                        rel_any;
  logic         [    HELD_W-1:0]               rel_sel;
  logic                                        ret_go;
  logic                                        fetch;
  logic                                        fetch_go;
  logic                                        fetch_valid_r;
  logic         [    HELD_W-1:0]               fetch_slot_r;
  event_t                                      fetch_event;
  egress_mask_t                                fetch_mask;
  logic                                        unpark_valid_r;
  event_t                                      unpark_event_r;
  logic                                        owed_valid_r;
  ptp_ctx_t                                    owed_ctx_r;
  egress_mask_t                                owed_mask_r;

  always_comb begin
    for (int s = 0; s < NUM_HELD; s++) begin
      matchable[s] = (state_r[s] == SLOT_WAIT) || (state_r[s] == SLOT_PARKED);
      unparked[s]  = (state_r[s] == SLOT_WAIT) || (state_r[s] == SLOT_MATCHED)
          || (state_r[s] == SLOT_EXPIRED);
    end
  end

  // ---------------------------------------------------------------------------
  // FOLLOW_UP RECORDS
  // ---------------------------------------------------------------------------
  // The PTP record of a Follow_Up may come in the cycle of its end record; one that
  // comes with a header record belongs to the new frame.
  always_comb begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      fu_is[p] = (i_hdr[p].cls == CLASS_PTP_GENERAL) && (i_hdr[p].ptp_msg == PTP_FOLLOW_UP);
      fu_late_ptp[p] = i_ptp_valid[p] && !i_hdr_valid[p];
      fu_end[p] = i_eof_valid[p] && fu_open_r[p] && (fu_have_r[p] || fu_late_ptp[p])
          && (i_eof[p].status == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fu_open_r <= '0;
      fu_have_r <= '0;
      m_valid_r <= '0;
    end else begin
      for (int p = 0; p < NUM_EGRESS; p++) begin
        if (i_hdr_valid[p]) begin
          fu_open_r[p] <= fu_is[p];
          fu_have_r[p] <= fu_is[p] && i_ptp_valid[p];
        end else if (i_eof_valid[p]) begin
          fu_open_r[p] <= 1'b0;
          fu_have_r[p] <= 1'b0;
        end else if (i_ptp_valid[p] && fu_open_r[p]) begin
          fu_have_r[p] <= 1'b1;
        end
        m_valid_r[p] <= fu_end[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      if (i_ptp_valid[p]) begin
        fu_key_r[p] <= '{
            domain: i_ptp[p].domain,
            src_port_id: i_ptp[p].src_port_id,
            seq_id: i_ptp[p].seq_id
        };
        fu_cf_r[p] <= i_ptp[p].cf;
      end
      if (i_ptp_body_valid[p]) begin
        fu_body_r[p] <= i_ptp_body[p].ts;
      end
      if (fu_end[p]) begin
        if (fu_late_ptp[p]) begin
          m_key_r[p] <= '{
              domain: i_ptp[p].domain,
              src_port_id: i_ptp[p].src_port_id,
              seq_id: i_ptp[p].seq_id
          };
          m_cf_r[p] <= i_ptp[p].cf;
        end else begin
          m_key_r[p] <= fu_key_r[p];
          m_cf_r[p]  <= fu_cf_r[p];
        end
        m_origin_r[p] <= i_ptp_body_valid[p] ? i_ptp_body[p].ts : fu_body_r[p];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MATCH AND RESERVATION
  // ---------------------------------------------------------------------------
  // A Follow_Up is compared with the matchable slots of its own ingress port only.
  always_comb begin
    matched = '0;
    for (int p = 0; p < NUM_EGRESS; p++) begin
      for (int s = 0; s < NUM_HELD; s++) begin
        hit[p][s] = m_valid_r[p] && matchable[s] && (port_r[s] == port_e'(p))
            && (key_r[s] == m_key_r[p]);
      end
      matched = matched | hit[p];
    end
  end

  // A second Sync with the key of a waiting one supersedes it, so that a Follow_Up
  // never finds two slots.
  always_comb begin
    superseded = '0;
    for (int p = 0; p < NUM_EGRESS; p++) begin
      for (int s = 0; s < NUM_HELD; s++) begin
        dup[p][s] = i_rsv_valid[p] && matchable[s] && !matched[s] && (port_r[s] == port_e'(p))
            && (key_r[s] == i_rsv[p].key);
      end
      superseded = superseded | dup[p];
    end
  end

  // Free slots go to A, then B, then C.
  always_comb begin
    logic [NUM_HELD-1:0] taken;
    taken = '0;
    for (int p = 0; p < NUM_EGRESS; p++) begin
      grant_ok[p]   = 1'b0;
      grant_slot[p] = '0;
      for (int s = NUM_HELD - 1; s >= 0; s--) begin
        if ((state_r[s] == SLOT_FREE) && !taken[s]) begin
          grant_ok[p]   = 1'b1;
          grant_slot[p] = HELD_W'(s);
        end
      end
      grant_ok[p] = grant_ok[p] && i_rsv_valid[p];
      if (grant_ok[p]) begin
        taken[grant_slot[p]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fold_valid_r <= '0;
    end else begin
      for (int p = 0; p < NUM_EGRESS; p++) begin
        fold_valid_r[p] <= |hit[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      if (|hit[p]) begin
        fold_r[p].ctx <= '0;
        fold_r[p].key <= '0;
        fold_r[p].ts  <= '0;
        for (int s = 0; s < NUM_HELD; s++) begin
          if (hit[p][s]) begin
            fold_r[p].ctx <= ctx_r[s];
            fold_r[p].key <= key_r[s];
            fold_r[p].ts  <= ts_r[s];
          end
        end
        fold_r[p].cf     <= m_cf_r[p];
        fold_r[p].origin <= m_origin_r[p];
      end
    end
  end

  assign o_fold_valid = fold_valid_r;
  assign o_fold       = fold_r;

  // ---------------------------------------------------------------------------
  // TIMEOUT
  // ---------------------------------------------------------------------------
  // Every slot counts microsecond ticks from its reservation, so each deadline is
  // met within one microsecond.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      us_count_r <= '0;
      tick_r     <= 1'b0;
    end else begin
      tick_r     <= (us_count_r == US_W'(US_CYCLES - 1));
      us_count_r <= (us_count_r == US_W'(US_CYCLES - 1)) ? '0 : us_count_r + 1'b1;
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_HELD; s++) begin
      expired[s] = matchable[s] && !matched[s] && (timer_r[s] >= i_cfg.fu_timeout_us);
      timeout[s] = expired[s] || superseded[s];
    end
  end

  // ---------------------------------------------------------------------------
  // PARK
  // ---------------------------------------------------------------------------
  // A work item with no slot goes back at once through the return register.
  always_comb begin
    for (int s = 0; s < NUM_HELD; s++) begin
      park_hit[s] = park_valid_r && unparked[s] && (ctx_r[s] == park_ctx_r);
    end
    park_found  = |park_hit;
    park_copies = park_event_r.copy[0].valid || park_event_r.copy[1].valid;
    park_done   = park_valid_r && (park_found || !ret_valid_r);
  end

  assign o_park_ready = !park_valid_r || park_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      park_valid_r <= 1'b0;
    end else if (o_park_ready) begin
      park_valid_r <= i_park_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_park_ready && i_park_valid) begin
      park_ctx_r   <= i_park_ctx;
      park_event_r <= i_park_event;
    end
  end

  // ---------------------------------------------------------------------------
  // RELEASE
  // ---------------------------------------------------------------------------
  always_comb begin
    rel_any = 1'b0;
    rel_sel = '0;
    for (int s = NUM_HELD - 1; s >= 0; s--) begin
      if (state_r[s] == SLOT_RELEASE) begin
        rel_any = 1'b1;
        rel_sel = HELD_W'(s);
      end
    end
  end

  // A slot picked for release is read in its fetch cycle, and its work item goes
  // from the register file into the output register a cycle later. The slot stays
  // in SLOT_FETCH until then, and is read again in every cycle that the output waits.
  assign out_load    = !unpark_valid_r || i_unpark_ready;
  assign ret_go      = out_load && ret_valid_r;
  assign fetch_go    = out_load && !ret_valid_r && fetch_valid_r;
  assign fetch       = rel_any && (!fetch_valid_r || fetch_go);
  assign fetch_event = clear_r[fetch_slot_r] ? expire_event(event_rdata) : event_rdata;
  assign fetch_mask  = two_step_ports(event_rdata, i_cfg.two_step);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_valid_r    <= 1'b0;
      fetch_valid_r  <= 1'b0;
      unpark_valid_r <= 1'b0;
      owed_valid_r   <= 1'b0;
    end else begin
      ret_valid_r    <= (ret_valid_r && !ret_go) || (park_done && !park_found);
      fetch_valid_r  <= fetch || (fetch_valid_r && !fetch_go);
      unpark_valid_r <= ret_go || fetch_go || !out_load;
      owed_valid_r   <= fetch_go && !clear_r[fetch_slot_r] && (fetch_mask != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (park_done && !park_found) begin
      ret_event_r <= expire_event(park_event_r);
    end
    if (fetch) begin
      fetch_slot_r <= rel_sel;
    end
    if (ret_go) begin
      unpark_event_r <= ret_event_r;
    end else if (fetch_go) begin
      unpark_event_r <= fetch_event;
    end
    if (fetch_go) begin
      owed_ctx_r  <= ctx_r[fetch_slot_r];
      owed_mask_r <= fetch_mask;
    end
  end

  assign o_unpark_valid = unpark_valid_r;
  assign o_unpark_event = unpark_event_r;
  assign o_owed_valid   = owed_valid_r;
  assign o_owed_ctx     = owed_ctx_r;
  assign o_owed_mask    = owed_mask_r;

  // ---------------------------------------------------------------------------
  // SLOTS
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int s = 0; s < NUM_HELD; s++) begin
      state_nxt[s] = state_r[s];
      clear_nxt[s] = clear_r[s];

      // Follow_Up or deadline
      if (matched[s]) begin
        state_nxt[s] = (state_r[s] == SLOT_WAIT) ? SLOT_MATCHED : SLOT_RELEASE;
        clear_nxt[s] = 1'b0;
      end else if (timeout[s]) begin
        state_nxt[s] = (state_r[s] == SLOT_WAIT) ? SLOT_EXPIRED : SLOT_RELEASE;
        clear_nxt[s] = 1'b1;
      end

      // work item
      if (park_hit[s]) begin
        if ((state_nxt[s] == SLOT_WAIT) && park_copies) begin
          state_nxt[s] = SLOT_PARKED;
        end else begin
          clear_nxt[s] = (state_nxt[s] != SLOT_MATCHED) || !park_copies;
          state_nxt[s] = SLOT_RELEASE;
        end
      end

      // the Sync's context went before its work item came
      if (i_ctx_free_valid && unparked[s] && (ctx_r[s] == i_ctx_free) && !park_hit[s]) begin
        state_nxt[s] = SLOT_FREE;
      end

      // release
      if (fetch && (rel_sel == HELD_W'(s))) begin
        state_nxt[s] = SLOT_FETCH;
      end
      if (fetch_go && (fetch_slot_r == HELD_W'(s))) begin
        state_nxt[s] = SLOT_FREE;
      end
      reserved[s] = 1'b0;
      for (int p = 0; p < NUM_EGRESS; p++) begin
        if (grant_ok[p] && (grant_slot[p] == HELD_W'(s))) begin
          reserved[s] = 1'b1;
        end
      end
      if (reserved[s]) begin
        state_nxt[s] = SLOT_WAIT;
        clear_nxt[s] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '{default: SLOT_FREE};
      clear_r <= '0;
      timer_r <= '0;
    end else begin
      state_r <= state_nxt;
      clear_r <= clear_nxt;
      // A free slot holds its timer at zero, which keeps the slot grant chain out of
      // the timer's path. Only a free slot can be reserved.
      for (int s = 0; s < NUM_HELD; s++) begin
        if (state_r[s] == SLOT_FREE) begin
          timer_r[s] <= '0;
        end else if (tick_r && matchable[s] && (timer_r[s] != TIMER_MAX)) begin
          timer_r[s] <= timer_r[s] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_HELD; s++) begin
      for (int p = 0; p < NUM_EGRESS; p++) begin
        if (grant_ok[p] && (grant_slot[p] == HELD_W'(s))) begin
          port_r[s] <= port_e'(p);
          key_r[s]  <= i_rsv[p].key;
          ts_r[s]   <= i_rsv[p].ts;
          ctx_r[s]  <= i_rsv[p].ctx;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // WORK ITEM STORE
  // ---------------------------------------------------------------------------
  // A slot's work item is written once, at its park, and read only for its release,
  // so one write and one read port suffice. The slots use the first words of the file.
  always_comb begin
    event_we    = park_found;
    event_waddr = '0;
    for (int s = 0; s < NUM_HELD; s++) begin
      if (park_hit[s]) begin
        event_waddr = HELD_W'(s);
      end
    end
    event_re    = fetch || (fetch_valid_r && !fetch_go);
    event_raddr = fetch ? rel_sel : fetch_slot_r;
  end

  bnt_ram_rf #(
      .WIDTH($bits(event_t))
  ) u_event_ram (
      .i_clk  (i_clk),
      .i_re   (event_re),
      .i_raddr(RF_ADDR_W'(event_raddr)),
      .o_rdata(event_rdata),
      .i_we   (event_we),
      .i_waddr(RF_ADDR_W'(event_waddr)),
      .i_wdata(park_event_r)
  );

  // ---------------------------------------------------------------------------
  // COUNTER EVENTS
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      o_sync_held[p]    = grant_ok[p];
      o_held_full[p]    = i_rsv_valid[p] && !grant_ok[p];
      o_fu_matched[p]   = m_valid_r[p] && (hit[p] != '0);
      o_fu_unmatched[p] = m_valid_r[p] && (hit[p] == '0);
    end
  end

  assign o_fu_timeout = timeout;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_park_one_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(park_hit));
  a_unpark_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_unpark_valid && !i_unpark_ready) |=> (o_unpark_valid && $stable(
      o_unpark_event
  )));
  a_park_input_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_park_valid && !o_park_ready) |=> (i_park_valid && $stable(
      i_park_ctx
  ) && $stable(
      i_park_event
  )));
  a_release_not_both :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ret_go && fetch_go));

  initial begin
    a_slots_fit_file :
    assert (NUM_HELD <= RF_WORDS)
    else $error("more held slots than register file words");
  end

  // The work item store has one reader, so a read is never asked for while an
  // earlier one waits, and its data is used only in the cycle after its read.
  a_event_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch |-> (!fetch_valid_r || fetch_go));
  a_event_data_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_valid_r |-> ($past(
      event_re
  ) && ($past(
      event_raddr
  ) == fetch_slot_r)));
  a_event_read_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(event_we && event_re && (event_waddr == event_raddr)));
  a_fetch_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fetch_valid_r |-> (state_r[fetch_slot_r] == SLOT_FETCH));

  for (genvar p = 0; p < NUM_EGRESS; p++) begin : g_port_assert
    a_one_hit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(hit[p]));
  end

  for (genvar s = 0; s < NUM_HELD; s++) begin : g_slot_assert
    a_park_reserved :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        park_hit[s] |-> ((state_r[s] == SLOT_WAIT) || (state_r[s] == SLOT_MATCHED)
        || (state_r[s] == SLOT_EXPIRED)));
    a_no_free_of_parked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_ctx_free_valid && (ctx_r[s] == i_ctx_free))
        |-> !((state_r[s] == SLOT_PARKED) || (state_r[s] == SLOT_RELEASE)
        || (state_r[s] == SLOT_FETCH)));
    a_state_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r[s] <= SLOT_FETCH);
    a_fetch_only_one :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (state_r[s] == SLOT_FETCH) |-> (fetch_valid_r && (fetch_slot_r == HELD_W'(s))));
    for (genvar t = s + 1; t < NUM_HELD; t++) begin : g_pair
      a_ctx_unique :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          ((state_r[s] != SLOT_FREE) && (state_r[t] != SLOT_FREE)) |-> (ctx_r[s] != ctx_r[t]));
    end
  end
`endif

endmodule
