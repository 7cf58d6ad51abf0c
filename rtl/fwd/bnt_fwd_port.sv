// Frame tracking, header decision and end-of-frame copy set of one ingress port.
module bnt_fwd_port
  import bnt_pkg::*;
  import bnt_ptp_pkg::*;
  import bnt_cfg_pkg::*;
  import bnt_fwd_pkg::*;
#(
    parameter port_e PORT = PORT_A
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // shared configuration record
    input  cfg_t                       i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [  NUM_RING-1:0] i_link_up,
    input  mode_e                      i_mode,            // active mode
    input  logic      [  NET_ID_W-1:0] i_net_id,
    input  logic                       i_lan_b,
    input  logic                       i_busy,            // transition running
    input  logic                       i_wr_start,
    input  logic                       i_wr_admit,
    input  handle_t                    i_wr_handle,
    /* verilator lint_off UNUSEDSIGNAL */  // timestamp and PTP fields are for the clock units
    input  hdr_rec_t                   i_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       i_hdr_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // port field is checked by the assertions only
    input  eof_rec_t                   i_eof,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       i_eof_valid,
    input  logic      [NUM_EGRESS-1:0] i_egress_idle,
    input  logic                       i_key_owed,        // key owes a verdict on the other port
    output logic      [     MAC_W-1:0] o_lookup_sa,
    output logic      [     MAC_W-1:0] o_lookup_da,
    output logic      [     SEQ_W-1:0] o_lookup_seq,
    input  logic                       i_sa_proxy,
    input  logic                       i_da_proxy,
    input  logic                       i_ctx_avail,       // entry for an event message
    input  ptp_ctx_t                   i_ctx_next,
    output logic                       o_ctx_bind_valid,
    output ctx_bind_t                  o_ctx_bind,
    output logic                       o_learn_valid,
    output logic      [     MAC_W-1:0] o_learn_mac,
    output logic                       o_cut_valid,
    output event_t                     o_cut_event,
    input  logic                       i_cut_ready,
    output logic                       o_eof_valid,
    output event_t                     o_eof_event,
    output logic                       o_eof_park,        // to the clock
    output ptp_ctx_t                   o_eof_ctx,
    input  logic                       i_eof_ready,
    output logic                       o_counted,         // decided outside a transition
    output logic                       o_own_drop,
    output logic                       o_wrong_lan,
    output logic                       o_mode_drop,
    output logic                       o_untagged,
    output logic                       o_nt_note_valid,
    output nt_note_t                   o_nt_note,
    output logic                       o_skip_valid,      // local frame with a context
    output egress_mask_t               o_skip_egress,     // asked-for ports that get no copy
    output ptp_ctx_t                   o_skip_ctx
);

  localparam bit RING = (PORT == PORT_A) || (PORT == PORT_B);
  localparam bit LOCAL = (PORT == PORT_LOCAL);
  localparam port_e OTHER = (PORT == PORT_A) ? PORT_B : PORT_A;
  localparam int OTHER_INDEX = (PORT == PORT_A) ? 1 : 0;
  localparam dup_bit_e OTHER_BIT = (PORT == PORT_A) ? BIT_FWD_B : BIT_FWD_A;
  localparam logic [LAN_ID_W-1:0] PORT_LAN = (PORT == PORT_B) ? LAN_ID_B : LAN_ID_A;
  localparam logic [MAC_W-1:0] LINK_LOCAL_DA = 48'h01_80_C2_00_00_00;
  localparam int LINK_LOCAL_LOW_W = 4;  // -00 to -0F
  localparam int GROUP_BIT = MAC_W - 8;
  localparam logic [PRIO_W-1:0] PRIO_TOP = '1;

  // ---------------------------------------------------------------------------
  // FRAME CONTEXTS
  // ---------------------------------------------------------------------------
  frame_ctx_t [CTX_DEPTH-1:0] ctx_r;
  logic       [      CTX_W:0] start_ptr_r;
  logic       [      CTX_W:0] hdr_ptr_r;
  logic       [      CTX_W:0] eof_ptr_r;
  frame_ctx_t                 hdr_ctx;
  frame_ctx_t                 eof_ctx;
  logic                       hdr_fire;
  logic                       eof_fire;

  assign eof_ctx = ctx_r[eof_ptr_r[CTX_W-1:0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_ptr_r <= '0;
      hdr_ptr_r   <= '0;
      eof_ptr_r   <= '0;
    end else begin
      if (i_wr_start) begin
        start_ptr_r <= start_ptr_r + 1'b1;
      end
      if (hdr_fire) begin
        hdr_ptr_r <= hdr_ptr_r + 1'b1;
      end
      if (eof_fire) begin
        eof_ptr_r <= eof_ptr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_r <= '0;
    end else begin
      if (i_wr_start) begin
        ctx_r[start_ptr_r[CTX_W-1:0]].admit  <= i_wr_admit;
        ctx_r[start_ptr_r[CTX_W-1:0]].handle <= i_wr_handle;
      end
      if (hdr_fire) begin
        ctx_r[hdr_ptr_r[CTX_W-1:0]] <= hdr_ctx;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // HEADER DECISION
  // ---------------------------------------------------------------------------
  hdr_fields_t hdr_r;
  logic        hdr_valid_r;
  logic        addressed;
  logic        da_own;
  logic        hsr_mode;
  logic        proxy_mode;
  logic        own_frame;
  logic        sole_destination;
  logic        da_link_local;
  logic        runt;
  logic        top_class;
  logic        fwd_ok;
  logic        cut;
  logic        admit;
  logic        ctx_take;
  logic        ptp_drop;
  logic        follow_up;
  logic        park;

  // The clock takes its entry for an event message in the cycle of the header
  // record. The generator has taken one for a local frame already.
  assign ctx_take = LOCAL ? i_hdr.ctx_valid
      : ((i_hdr.cls == CLASS_PTP_EVENT) && i_hdr.ts_valid && i_ctx_avail);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_valid_r <= 1'b0;
    end else begin
      hdr_valid_r <= i_hdr_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_hdr_valid) begin
      hdr_r.da         <= i_hdr.da;
      hdr_r.sa         <= i_hdr.sa;
      hdr_r.vlan       <= i_hdr.vlan;
      hdr_r.pcp        <= i_hdr.pcp;
      hdr_r.hsr        <= i_hdr.hsr;
      hdr_r.hsr_net_id <= NET_ID_W'(i_hdr.hsr_path >> 1);
      hdr_r.hsr_seq    <= i_hdr.hsr_seq;
      hdr_r.cls        <= i_hdr.cls;
      hdr_r.two_step   <= i_hdr.two_step;
      hdr_r.ptp_msg    <= i_hdr.ptp_msg;
      hdr_r.ctx_valid  <= ctx_take;
      hdr_r.ctx        <= LOCAL ? i_hdr.ctx : i_ctx_next;
      hdr_r.egress     <= i_hdr.egress;
      hdr_r.in_sec     <= IN_SEC_W'(i_hdr.ts.tod.sec);
      hdr_r.in_ns      <= i_hdr.ts.tod.ns;
    end
  end

  bnt_addr_filter u_filter (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_da       (hdr_r.da),
      .i_own_mac  (i_cfg.own_mac),
      .i_promisc  (i_cfg.promisc),
      .i_all_multi(i_cfg.all_multi),
      .i_mcast    (i_cfg.mcast),
      .i_proxy_en (proxy_mode),
      .i_da_proxy (i_da_proxy),
      .o_accept   (addressed),
      .o_own      (da_own)
  );

  assign o_lookup_sa = hdr_r.sa;
  assign o_lookup_da = hdr_r.da;
  assign o_lookup_seq = hdr_r.hsr_seq;
  assign hdr_fire = hdr_valid_r;
  assign o_counted = hdr_fire && !i_busy;
  assign admit = ctx_r[hdr_ptr_r[CTX_W-1:0]].admit;

  assign hsr_mode = (i_mode != MODE_DANP);
  assign proxy_mode = (i_mode == MODE_HSR_SAN) || (i_mode == MODE_HSR_PRP);
  assign runt = (hdr_r.cls == CLASS_RUNT);
  assign da_link_local = (hdr_r.da >> LINK_LOCAL_LOW_W) == (LINK_LOCAL_DA >> LINK_LOCAL_LOW_W);
  assign sole_destination = da_own
      || ((i_mode == MODE_HSR_SAN) && !hdr_r.da[GROUP_BIT] && i_da_proxy);
  // PTP MESSAGES
  // An event message without an entry cannot be corrected, so it is dropped whole.
  assign ptp_drop = !LOCAL && (hdr_r.cls == CLASS_PTP_EVENT) && !hdr_r.ctx_valid;
  assign follow_up = !LOCAL && (hdr_r.cls == CLASS_PTP_GENERAL) && (hdr_r.ptp_msg == PTP_FOLLOW_UP);
  assign park = !LOCAL && hdr_r.ctx_valid && (hdr_r.ptp_msg == PTP_SYNC) && hdr_r.two_step;

  assign top_class = (hdr_r.cls == CLASS_PTP_EVENT)
      || (hdr_r.cls == CLASS_PTP_GENERAL)
      || (hdr_r.cls == CLASS_PDELAY)
      || (hdr_r.cls == CLASS_SUPERVISION);

  // Untagged frames in HSR modes are not checked for an own source.
  always_comb begin
    own_frame = 1'b0;
    if (RING) begin
      if (i_mode == MODE_DANP) begin
        own_frame = (hdr_r.sa == i_cfg.own_mac);
      end else if (hdr_r.hsr) begin
        own_frame = (hdr_r.sa == i_cfg.own_mac) || ((i_mode == MODE_HSR_SAN) && i_sa_proxy);
      end
    end
  end

  // Link-local and Pdelay frames never leave their link, so the interlink injects
  // none of them either. Local frames go where the generator asks.
  always_comb begin
    if (LOCAL) begin
      fwd_ok = 1'b1;
    end else if (RING) begin
      fwd_ok = hsr_mode && hdr_r.hsr && !own_frame && !sole_destination && !da_link_local
          && (hdr_r.cls != CLASS_PDELAY) && !runt && !follow_up && !ptp_drop;
    end else begin
      fwd_ok = !da_link_local && (hdr_r.cls != CLASS_PDELAY) && !runt && !follow_up;
    end
  end

  // A cut-through decision while the previous one still waits for the arbiter
  // goes store-and-forward instead, so no decision is lost. A held Sync waits
  // for its Follow_Up, so it is never cut through. The patched word of an event
  // message waits for its entry, which is ready only once the PTP header is in,
  // and at 10 Mb/s the copy would reach that word first and underrun. A key
  // whose earlier cut-through copy still owes its verdict goes store-and-forward,
  // so that the hold rule can make it wait for that verdict.
  assign cut = RING && fwd_ok && !park && !i_busy && admit && !i_key_owed
      && i_cfg.port_en[OTHER_INDEX] && i_link_up[OTHER_INDEX] && i_egress_idle[OTHER_INDEX]
      && (i_cfg.speed_a == i_cfg.speed_b) && !(hdr_r.ctx_valid && (i_cfg.speed_a == SPEED_10))
      && !o_cut_valid;

  always_comb begin
    hdr_ctx = ctx_r[hdr_ptr_r[CTX_W-1:0]];
    hdr_ctx.counted = !i_busy;
    hdr_ctx.drop = i_busy || own_frame || ptp_drop;
    hdr_ctx.nt_ok = RING && !own_frame && !da_link_local && (hdr_r.cls != CLASS_PDELAY);
    hdr_ctx.mode = i_mode;
    hdr_ctx.net_id = i_net_id;
    hdr_ctx.lan_b = i_lan_b;
    hdr_ctx.sa = hdr_r.sa;
    hdr_ctx.hsr_seq = hdr_r.hsr_seq;
    hdr_ctx.hsr = hdr_r.hsr;
    hdr_ctx.vlan = hdr_r.vlan;
    hdr_ctx.prio = (top_class || LOCAL) ? PRIO_TOP : (hdr_r.vlan ? hdr_r.pcp : i_cfg.default_pcp);
    hdr_ctx.cls = hdr_r.cls;
    hdr_ctx.in_sec = hdr_r.in_sec;
    hdr_ctx.in_ns = hdr_r.in_ns;
    hdr_ctx.fwd_ok = fwd_ok;
    hdr_ctx.cut = cut;
    hdr_ctx.deliver_ok = addressed && (hdr_r.cls != CLASS_PDELAY) && !runt && !follow_up
        && !(RING && (i_mode == MODE_HSR_PRP) && hdr_r.hsr && (hdr_r.hsr_net_id == i_net_id));
    hdr_ctx.ctx_valid = hdr_r.ctx_valid;
    hdr_ctx.ctx = hdr_r.ctx;
    hdr_ctx.park = park;
    hdr_ctx.egress = hdr_r.egress;
  end

  // CONTEXT BIND
  // Every frame that owns an entry reports its handle once, also a frame that is
  // dropped here, so that the entry is freed with the frame.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ctx_bind_valid <= 1'b0;
    end else begin
      o_ctx_bind_valid <= hdr_fire && hdr_r.ctx_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hdr_fire) begin
      o_ctx_bind.ctx    <= hdr_r.ctx;
      o_ctx_bind.handle <= hdr_ctx.handle;
      o_ctx_bind.admit  <= admit;
    end
  end

  // HEADER STROBES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_own_drop  <= 1'b0;
      o_mode_drop <= 1'b0;
    end else begin
      o_own_drop  <= hdr_fire && !i_busy && own_frame;
      o_mode_drop <= hdr_fire && i_busy && admit;
    end
  end

  // CUT-THROUGH COPY
  event_t cut_event;

  always_comb begin
    cut_event                            = '0;
    cut_event.copy[0].valid              = 1'b1;
    cut_event.copy[0].gated              = 1'b1;
    cut_event.copy[0].dup_bit            = OTHER_BIT;
    cut_event.copy[0].req.port           = OTHER;
    cut_event.copy[0].req.prio           = hdr_ctx.prio;
    cut_event.copy[0].req.transit        = 1'b1;
    cut_event.copy[0].req.desc.handle    = hdr_ctx.handle;
    cut_event.copy[0].req.desc.in_port   = PORT;
    cut_event.copy[0].req.desc.cls       = hdr_r.cls;
    cut_event.copy[0].req.desc.cut       = 1'b1;
    cut_event.copy[0].req.desc.edit.vlan = hdr_r.vlan;
    cut_event.copy[0].req.desc.in_sec    = hdr_ctx.in_sec;
    cut_event.copy[0].req.desc.in_ns     = hdr_ctx.in_ns;
    cut_event.copy[0].req.desc.ctx_valid = hdr_ctx.ctx_valid;
    cut_event.copy[0].req.desc.ctx       = hdr_ctx.ctx;
    cut_event.sa                         = hdr_r.sa;
    cut_event.seq                        = hdr_r.hsr_seq;
    cut_event.in_port                    = PORT;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cut_valid <= 1'b0;
    end else if (hdr_fire && cut) begin
      o_cut_valid <= 1'b1;
    end else if (i_cut_ready) begin
      o_cut_valid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hdr_fire && !o_cut_valid) begin
      o_cut_event <= cut_event;
    end
  end

  // ---------------------------------------------------------------------------
  // END OF FRAME
  // ---------------------------------------------------------------------------
  eof_fields_t           end_push_entry;
  eof_fields_t           eof_r;
  logic                  end_full;
  logic                  end_empty;
  logic        [CTX_W:0] end_count;
  logic                  eof_hsr_mode;
  logic                  good;
  logic                  live;
  logic                  rct_match;
  logic                  own_number;
  logic                  link_a;
  logic                  link_b;
  logic                  link_other;
  logic                  eof_take;
  logic                  nt_take;
  logic                  local_ab;
  logic                  local_c;
  logic                  local_first;
  logic                  local_split_r;  // first part of a local frame sent
  event_t                eof_event;
  edit_t                 edit_base;

  // END RECORDS
  // End records wait here for their frame's turn, in frame order like the contexts.
  always_comb begin
    end_push_entry.len         = i_eof.len;
    end_push_entry.status      = i_eof.status;
    end_push_entry.hsr_lsdu_ok = i_eof.hsr_lsdu_ok;
    end_push_entry.rct         = i_eof.rct;
    end_push_entry.rct_seq     = i_eof.rct_seq;
    end_push_entry.rct_lan     = i_eof.rct_lan;
  end

  bnt_fifo #(
      .WIDTH($bits(eof_fields_t)),
      .DEPTH(CTX_DEPTH)
  ) u_end_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (i_eof_valid),
      .i_data (end_push_entry),
      .o_full (end_full),
      .i_pop  (eof_fire),
      .o_data (eof_r),
      .o_empty(end_empty),
      .o_count(end_count)
  );

  // A local frame for A or B and also for C leaves in two work items, the ring
  // copies first and then the interlink copy with the frame end, because a work
  // item holds two copies.
  assign eof_take = !end_empty && (eof_ptr_r != hdr_ptr_r) && !o_eof_valid && !o_cut_valid;
  assign eof_fire = eof_take && !local_first;

  assign eof_hsr_mode = (eof_ctx.mode != MODE_DANP);
  assign good = (eof_r.status == '0) && !(eof_hsr_mode && eof_ctx.hsr && !eof_r.hsr_lsdu_ok);
  assign live = eof_ctx.admit && !eof_ctx.drop && good;
  assign rct_match = eof_r.rct && (eof_r.rct_lan == PORT_LAN);
  assign link_a = i_cfg.port_en[0] && i_link_up[0];
  assign link_b = i_cfg.port_en[1] && i_link_up[1];
  assign link_other = (OTHER_INDEX == 0) ? link_a : link_b;
  assign own_number = LOCAL || !((eof_ctx.mode == MODE_HSR_PRP) && eof_r.rct);
  assign local_ab = live && ((eof_ctx.egress[0] && link_a) || (eof_ctx.egress[1] && link_b));
  assign local_c = live && eof_ctx.egress[2] && i_cfg.port_en[2];
  assign local_first = LOCAL && !local_split_r && local_ab && local_c;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      local_split_r <= 1'b0;
    end else if (eof_fire) begin
      local_split_r <= 1'b0;
    end else if (eof_take) begin
      local_split_r <= 1'b1;
    end
  end

  always_comb begin
    edit_base      = '0;
    edit_base.vlan = eof_ctx.vlan;
  end

  // The own sequence number of an injection is filled in by the event arbiter.
  always_comb begin
    eof_event               = '0;
    eof_event.frame_end     = 1'b1;
    eof_event.counted       = eof_ctx.counted;
    eof_event.release_valid = eof_ctx.admit;
    eof_event.handle        = eof_ctx.handle;
    eof_event.sa            = eof_ctx.sa;
    eof_event.seq           = eof_ctx.hsr_seq;
    eof_event.in_port       = PORT;
    eof_event.lre_first     = !LOCAL && !eof_ctx.cut;
    eof_event.lre_after_cut = !LOCAL && eof_ctx.cut;
    eof_event.lre_good      = live;

    for (int c = 0; c < NUM_COPIES; c++) begin
      eof_event.copy[c].req.prio           = eof_ctx.prio;
      eof_event.copy[c].req.desc.handle    = eof_ctx.handle;
      eof_event.copy[c].req.desc.in_port   = PORT;
      eof_event.copy[c].req.desc.cls       = eof_ctx.cls;
      eof_event.copy[c].req.desc.len       = eof_r.len;
      eof_event.copy[c].req.desc.edit      = edit_base;
      eof_event.copy[c].req.desc.in_sec    = eof_ctx.in_sec;
      eof_event.copy[c].req.desc.in_ns     = eof_ctx.in_ns;
      eof_event.copy[c].req.desc.ctx_valid = eof_ctx.ctx_valid;
      eof_event.copy[c].req.desc.ctx       = eof_ctx.ctx;
    end

    if (RING) begin
      // copy 0 forwards store-and-forward, copy 1 delivers to the interlink
      eof_event.copy[0].req.port    = OTHER;
      eof_event.copy[0].req.transit = 1'b1;
      eof_event.copy[0].dup_bit     = OTHER_BIT;
      eof_event.copy[1].req.port    = PORT_C;
      eof_event.copy[1].dup_bit     = BIT_DELIV;
      if (eof_hsr_mode) begin
        eof_event.copy[0].valid = live && eof_ctx.fwd_ok && !eof_ctx.cut && link_other;
        eof_event.copy[0].gated = 1'b1;
        eof_event.copy[1].valid = live && eof_ctx.deliver_ok && i_cfg.port_en[2];
        eof_event.copy[1].gated = eof_ctx.hsr;
        if (eof_ctx.hsr) begin
          eof_event.copy[1].req.desc.edit.tag_op = TAG_REMOVE;
          if (eof_ctx.mode == MODE_HSR_PRP) begin
            eof_event.copy[1].req.desc.edit.rct_op  = RCT_APPEND;
            eof_event.copy[1].req.desc.edit.seq     = eof_ctx.hsr_seq;
            eof_event.copy[1].req.desc.edit.rct_lan = eof_ctx.lan_b ? LAN_ID_B : LAN_ID_A;
          end
        end
      end else begin
        eof_event.copy[1].valid = live && eof_ctx.deliver_ok && i_cfg.port_en[2];
        eof_event.copy[1].gated = rct_match;
        eof_event.seq           = eof_r.rct_seq;
        if (rct_match) begin
          eof_event.copy[1].req.desc.edit.rct_op = RCT_REMOVE;
        end
      end
    end else if (LOCAL && (local_split_r || !local_ab)) begin
      // copy 0 goes to the interlink unchanged
      eof_event.copy[0].req.port = PORT_C;
      eof_event.copy[0].dup_bit  = BIT_DELIV;
      eof_event.copy[0].valid    = local_c;
    end else begin
      // copy 0 goes to ring port A, copy 1 to ring port B
      eof_event.copy[0].req.port = PORT_A;
      eof_event.copy[0].dup_bit  = BIT_FWD_A;
      eof_event.copy[1].req.port = PORT_B;
      eof_event.copy[1].dup_bit  = BIT_FWD_B;
      if (LOCAL) begin
        eof_event.frame_end     = !local_c;
        eof_event.release_valid = eof_ctx.admit && !local_c;
        eof_event.copy[0].valid = live && eof_ctx.egress[0] && link_a;
        eof_event.copy[1].valid = live && eof_ctx.egress[1] && link_b;
      end else begin
        eof_event.copy[0].valid = live && eof_ctx.fwd_ok && link_a;
        eof_event.copy[1].valid = live && eof_ctx.fwd_ok && link_b;
      end
      if (!(LOCAL && (eof_ctx.cls == CLASS_PDELAY))) begin
        for (int c = 0; c < NUM_COPIES; c++) begin
          eof_event.copy[c].gated = !own_number;
          if (eof_ctx.mode == MODE_DANP) begin
            eof_event.copy[c].req.desc.edit.rct_op  = RCT_APPEND;
            eof_event.copy[c].req.desc.edit.rct_lan = (c == 0) ? LAN_ID_A : LAN_ID_B;
          end else begin
            eof_event.copy[c].req.desc.edit.tag_op = TAG_INSERT;
            if (!own_number) begin
              eof_event.copy[c].req.desc.edit.seq      = eof_r.rct_seq;
              eof_event.copy[c].req.desc.edit.tag_path = {eof_ctx.net_id, eof_ctx.lan_b};
              eof_event.copy[c].req.desc.edit.rct_op   = RCT_REMOVE;
            end
          end
        end
        eof_event.seq         = own_number ? '0 : eof_r.rct_seq;
        eof_event.fixed_valid = own_number && (eof_event.copy[0].valid || eof_event.copy[1].valid);
        eof_event.fixed_mask  = '1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_eof_valid <= 1'b0;
    end else if (eof_take) begin
      o_eof_valid <= 1'b1;
    end else if (i_eof_ready) begin
      o_eof_valid <= 1'b0;
    end
  end

  // A held Sync goes to the clock whether good or bad. One that was not admitted
  // has given its entry back already.
  always_ff @(posedge i_clk) begin
    if (eof_take) begin
      o_eof_event <= eof_event;
      o_eof_park  <= eof_ctx.park && eof_ctx.admit;
      o_eof_ctx   <= eof_ctx.ctx;
    end
  end

  // COPIES NOT MADE
  // An admitted local frame with a context names the ports its egress mask asked for
  // but its events leave out, because the frame is not live or the port went down.
  // Their owed reports would otherwise wait for the entry's release. A split frame
  // decides A and B at its first take and C at its second. A frame that was not
  // admitted has given its entry back at its header already, so it names none.
  logic         skip_valid_r;
  egress_mask_t skip_egress_r;
  ptp_ctx_t     skip_ctx_r;
  egress_mask_t made;
  egress_mask_t decided;
  egress_mask_t skip;

  assign made = live ? {i_cfg.port_en[2], link_b, link_a} : '0;
  assign decided = local_first ? 3'b011 : (local_split_r ? 3'b100 : 3'b111);
  assign skip = eof_ctx.egress & decided & ~made;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skip_valid_r <= 1'b0;
    end else begin
      skip_valid_r <= LOCAL && eof_take && eof_ctx.admit && eof_ctx.ctx_valid && (skip != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    skip_egress_r <= skip;
    skip_ctx_r    <= eof_ctx.ctx;
  end

  assign o_skip_valid  = skip_valid_r;
  assign o_skip_egress = skip_egress_r;
  assign o_skip_ctx    = skip_ctx_r;

  // NODE TABLE NOTE
  // Frames dropped after the decision (mode transition, duplicate, admission) are
  // still taken, so only the frame's own status and tag decide.
  assign nt_take = eof_ctx.nt_ok && good && (eof_hsr_mode ? eof_ctx.hsr : rct_match);

  // END STROBES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wrong_lan     <= 1'b0;
      o_learn_valid   <= 1'b0;
      o_untagged      <= 1'b0;
      o_nt_note_valid <= 1'b0;
    end else begin
      o_wrong_lan <= eof_fire && RING && (eof_ctx.mode == MODE_DANP) && eof_ctx.counted
          && eof_r.rct && !rct_match && (eof_r.status == '0);
      o_learn_valid <= eof_fire && (PORT == PORT_C) && live && eof_ctx.fwd_ok
          && ((eof_ctx.mode == MODE_HSR_SAN) || (eof_ctx.mode == MODE_HSR_PRP));
      o_untagged <= eof_fire && RING && eof_hsr_mode && eof_ctx.counted && !eof_ctx.hsr && good;
      o_nt_note_valid <= eof_fire && RING && nt_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (eof_fire) begin
      o_learn_mac   <= eof_ctx.sa;
      o_nt_note.sa  <= eof_ctx.sa;
      o_nt_note.prp <= !eof_hsr_mode;
      o_nt_note.sup <= (eof_ctx.cls == CLASS_SUPERVISION);
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [MAC_W-1:0] own_mac_seen_r[CTX_DEPTH];  // own MAC at each frame's header

  always_ff @(posedge i_clk) begin
    if (hdr_fire) begin
      own_mac_seen_r[hdr_ptr_r[CTX_W-1:0]] <= i_cfg.own_mac;
    end
  end

  a_ctx_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_start |-> (start_ptr_r - eof_ptr_r) != (CTX_W + 1)'(CTX_DEPTH));
  a_hdr_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hdr_fire |-> (hdr_ptr_r != start_ptr_r));
  a_end_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_eof_valid |-> ((start_ptr_r - eof_ptr_r) != end_count) && !end_full);
  a_eof_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_eof_valid |-> (i_eof.port == PORT));
  a_hdr_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hdr_valid |-> (i_hdr.port == PORT));
  a_cut_not_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (hdr_fire && cut) |-> (hdr_r.sa != i_cfg.own_mac));
  a_forward_not_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (eof_fire && RING && eof_event.copy[0].valid)
      |-> (eof_ctx.sa != own_mac_seen_r[eof_ptr_r[CTX_W-1:0]]));
  a_no_copy_unadmitted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (eof_fire && !eof_ctx.admit) |-> !(eof_event.copy[0].valid || eof_event.copy[1].valid));
  a_held_not_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (hdr_fire && cut) |-> !park);
  a_follow_up_consumed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (hdr_fire && follow_up) |-> !hdr_ctx.deliver_ok && !fwd_ok);
  a_event_owns_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (hdr_fire && !LOCAL && (hdr_r.cls == CLASS_PTP_EVENT)) |-> hdr_ctx.drop || hdr_r.ctx_valid);
  a_event_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_eof_valid && !i_eof_ready) |=> o_eof_valid && $stable(
      o_eof_event
  ));

  // NODE TABLE NOTE CHECKS
  // The receive status of every end record is kept in arrival order, apart from
  // the end FIFO, and looked up again for the frame a note names.
  logic [CTX_DEPTH-1:0] end_bad_r;
  logic [    CTX_W-1:0] end_in_r;
  logic [    CTX_W-1:0] end_out_r;
  logic                 note_bad_r;
  logic [    MAC_W-1:0] note_own_mac_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_in_r  <= '0;
      end_out_r <= '0;
    end else begin
      if (i_eof_valid) begin
        end_in_r <= end_in_r + 1'b1;
      end
      if (eof_fire) begin
        end_out_r <= end_out_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_eof_valid) begin
      end_bad_r[end_in_r] <= (i_eof.status != '0);
    end
    if (eof_fire) begin
      note_bad_r     <= end_bad_r[end_out_r];
      note_own_mac_r <= own_mac_seen_r[eof_ptr_r[CTX_W-1:0]];
    end
  end

  a_note_good :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_nt_note_valid |-> !note_bad_r);
  a_note_not_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_nt_note_valid |-> (o_nt_note.sa != note_own_mac_r));

  // The node table keeps the fields of one ended frame per ring port, so a
  // frame's note must be out by the time the next frame of its port ends.
  if (RING) begin : g_note_order
    a_note_before_next_end :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_eof_valid |-> end_empty);
  end
`endif

endmodule
