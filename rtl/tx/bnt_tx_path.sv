// Transmit path of one egress port: frame edits, PTP patch, sideband, counters and egress time.
module bnt_tx_path
  import bnt_pkg::*;
  import bnt_ptp_pkg::*;
#(
    parameter port_e PORT = PORT_A
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  tx_word_t                   i_word,
    input  logic                       i_word_valid,
    output logic                       o_word_ready,
    input  tx_desc_t                   i_desc,          // with the sof word
    output mac_word_t                  o_word,
    output logic                       o_word_cut,      // the frame of o_word is cut-through
    output logic                       o_word_valid,
    input  logic                       i_word_ready,
    output m_tuser_t                   o_tuser,         // for egress C, stable for the whole frame
    input  logic                       i_start,         // MAC start event (core pulse)
    input  logic                       i_start_skip,    // MAC dropped a frame before its start
    input  logic                       i_mac_open,      // a frame started now reaches the sender
    input  logic                       i_mac_active,    // MAC crossing up
    input  logic                       i_mac_cut_done,  // MAC verdict on a cut-through copy
    input  logic                       i_mac_cut_bad,
    input  speed_e                     i_speed,
    input  logic           [     31:0] i_tx_latency,
    input  tstamp_t                    i_now,
    input  logic                       i_two_step,      // egress step mode of this port
    output ptp_ctx_t                   o_patch_ctx,
    input  ptp_patch_t                 i_patch,
    output logic                       o_report_valid,
    output egress_report_t             o_report,
    output logic                       o_report_owed,   // a report is owed for o_patch_ctx
    output logic [PTP_CTX_ENTRIES-1:0] o_ctx_hold,      // entries a copy here can still report
    output logic [PTP_CTX_ENTRIES-1:0] o_ctx_lost,      // entry of a copy let go without a report
    output logic                       o_cut_end,       // a cut-through copy left the path
    output logic                       o_cut_end_bad,
    output logic                       o_cut_end_open,  // its MAC verdict is still to come
    output logic           [MAC_W-1:0] o_cut_end_sa,
    output logic           [SEQ_W-1:0] o_cut_end_seq,
    output logic                       o_cut_tail,      // MAC verdict of the oldest open copy
    output logic                       o_cut_tail_bad,
    output logic                       o_tx_frame,      // strobe per copy sent (TX_FRAMES)
    output logic                       o_tx_bad,        // strobe per copy sent bad (TX_BAD)
    output logic                       o_busy           // a word of a copy is in the path
);

  localparam bit RING = (PORT != PORT_C);
  localparam int DELAY_W = 32;
  localparam int SKIP_STAGES = 4;  // start event to egress time
  localparam int TOD_W = NS_W + SUBNS_W;
  localparam int NS_LOW_W = DELAY_W - SUBNS_W;  // ns bits in the low half
  localparam int TOD_HIGH_W = TOD_W + 1 - DELAY_W;
  localparam logic [TOD_W-1:0] TOD_WRAP = TOD_W'(NS_PER_SEC) << SUBNS_W;

  // Start event to SFD out, in 2^-16 ns. The start event toggles at the edge that
  // raises tx_en, and the SFD leaves 7 transmit cycles later at 1 Gb/s and 15 nibble
  // cycles later at 100 and 10 Mb/s (its upper nibble).
  localparam logic [DELAY_W-1:0] SFD_CF_1000 = (7 * 8) << 16;
  localparam logic [DELAY_W-1:0] SFD_CF_100 = (15 * 40) << 16;
  localparam logic [DELAY_W-1:0] SFD_CF_10 = (15 * 400) << 16;
  // Mean delay of the start event into i_start. The toggle passes three destination
  // flops before the edge detect, so the pulse comes 2 cycles after the first sampling
  // edge, which lies half a cycle after the event on average.
  localparam int START_SYNC_CYCLES = 2;
  localparam logic [DELAY_W-1:0] START_SYNC_CF =
      ((2 * START_SYNC_CYCLES + 1) * CORE_PERIOD_CF + 1) >> 1;
  localparam logic [DELAY_W-1:0] DELAY_CF_1000 = RING ? SFD_CF_1000 - START_SYNC_CF : '0;
  localparam logic [DELAY_W-1:0] DELAY_CF_100 = RING ? SFD_CF_100 - START_SYNC_CF : '0;
  localparam logic [DELAY_W-1:0] DELAY_CF_10 = RING ? SFD_CF_10 - START_SYNC_CF : '0;

  // ---------------------------------------------------------------------------
  // FRAME EDITS
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // handle, length and edit command end at the edit stage
  tx_desc_t  out_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  mac_word_t edit_word;
  logic      edit_valid;
  logic      edit_ready;
  logic      out_fire;

  bnt_tx_edit u_edit (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_word      (i_word),
      .i_word_valid(i_word_valid),
      .o_word_ready(o_word_ready),
      .i_desc      (i_desc),
      .o_word      (edit_word),
      .o_word_valid(edit_valid),
      .i_word_ready(edit_ready),
      .o_desc      (out_desc),
      .o_busy      (o_busy)
  );

  // ---------------------------------------------------------------------------
  // PTP PATCH
  // ---------------------------------------------------------------------------
  logic     event_valid;
  logic     event_start;
  tstamp_t  event_ts;
  logic     lost_valid;
  ptp_ctx_t lost_ctx;

  bnt_tx_patch #(
      .PORT(PORT)
  ) u_patch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_word        (edit_word),
      .i_word_valid  (edit_valid),
      .o_word_ready  (edit_ready),
      .i_desc        (out_desc),
      .o_word        (o_word),
      .o_word_valid  (o_word_valid),
      .i_word_ready  (i_word_ready),
      .i_two_step    (i_two_step),
      .i_patch       (i_patch),
      .i_event_valid (event_valid),
      .i_event_start (event_start),
      .i_event_ts    (event_ts),
      .i_mac_open    (i_mac_open),
      .i_mac_active  (i_mac_active),
      .o_report_valid(o_report_valid),
      .o_report      (o_report),
      .o_report_owed (o_report_owed),
      .o_lost_valid  (lost_valid),
      .o_lost_ctx    (lost_ctx)
  );

  // The transparent clock answers a few cycles later for the frame at the edit output.
  // The edit stage's descriptor has no reset, so entry 0 is shown until the first copy
  // reaches the edit output, because an unknown context would hold the answers unknown.
  logic desc_known_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_known_r <= 1'b0;
    end else if (edit_valid && edit_word.sof) begin
      desc_known_r <= 1'b1;
    end
  end

  assign o_patch_ctx = (desc_known_r || (edit_valid && edit_word.sof)) ? out_desc.ctx : '0;

  assign out_fire = o_word_valid && i_word_ready;

  // ---------------------------------------------------------------------------
  // CONTEXT HOLD
  // ---------------------------------------------------------------------------
  // A copy holds its context from its first word at the input until its report, or
  // until the patch stage lets it go without one. The buffer can free a short frame
  // while its first word still waits in front of the patch stage, so the entry must
  // not be handed out again before then. Copies between the edit input and the patch
  // stage are kept in order, those without a context included.
  localparam int HOLD_DEPTH = 4;
  localparam int HOLD_COUNT_W = $clog2(HOLD_DEPTH + 1);
  localparam int HOLD_SLOT_W = $clog2(HOLD_DEPTH);

  logic     [  HOLD_DEPTH-1:0] hold_flag_r;  // the copy carries a context
  ptp_ctx_t [  HOLD_DEPTH-1:0] hold_ctx_r;
  logic     [HOLD_COUNT_W-1:0] hold_count_r;
  ptp_ctx_t                    owed_ctx_r;
  logic                        in_sof;
  logic                        patch_sof;
  logic     [ HOLD_SLOT_W-1:0] hold_tail;  // free place after the pop of this cycle

  assign in_sof    = i_word_valid && o_word_ready && i_word.sof;
  assign patch_sof = edit_valid && edit_ready && edit_word.sof;
  assign hold_tail = HOLD_SLOT_W'(hold_count_r - HOLD_COUNT_W'(patch_sof));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_count_r <= '0;
    end else begin
      hold_count_r <= hold_count_r + HOLD_COUNT_W'(in_sof) - HOLD_COUNT_W'(patch_sof);
    end
  end

  always_ff @(posedge i_clk) begin
    if (patch_sof) begin
      owed_ctx_r <= hold_ctx_r[0];
      for (int k = 0; k < HOLD_DEPTH - 1; k++) begin
        hold_flag_r[k] <= hold_flag_r[k+1];
        hold_ctx_r[k]  <= hold_ctx_r[k+1];
      end
    end
    if (in_sof) begin
      hold_flag_r[hold_tail] <= i_desc.ctx_valid;
      hold_ctx_r[hold_tail]  <= i_desc.ctx;
    end
  end

  always_comb begin
    o_ctx_lost = '0;
    if (lost_valid) begin
      o_ctx_lost[lost_ctx] = 1'b1;
    end
  end

  always_comb begin
    o_ctx_hold = '0;
    if (i_word_valid && i_word.sof && i_desc.ctx_valid) begin
      o_ctx_hold[i_desc.ctx] = 1'b1;
    end
    for (int k = 0; k < HOLD_DEPTH; k++) begin
      if ((HOLD_COUNT_W'(k) < hold_count_r) && hold_flag_r[k]) begin
        o_ctx_hold[hold_ctx_r[k]] = 1'b1;
      end
    end
    if (o_report_owed) begin
      o_ctx_hold[owed_ctx_r] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // INTERLINK SIDEBAND
  // ---------------------------------------------------------------------------
  if (PORT == PORT_C) begin : g_tuser
    always_comb begin
      o_tuser         = '0;
      o_tuser.in_sec  = out_desc.in_sec;
      o_tuser.in_ns   = out_desc.in_ns;
      o_tuser.cls     = out_desc.cls;
      o_tuser.in_port = out_desc.in_port;
      o_tuser.sof     = 1'b1;
    end
  end else begin : g_no_tuser
    assign o_tuser = '0;
  end

  // ---------------------------------------------------------------------------
  // CUT-THROUGH END AND COUNTERS
  // ---------------------------------------------------------------------------
  // A cut-through copy is never edited, so its key is read from the words as they leave.
  // Its end is reported when its last word leaves, bad if that word is bad or if the MAC
  // has already cut or dropped the copy. Otherwise the report stays open, and the MAC's
  // verdict follows as a tail report once the last FCS byte is out or the copy is lost.
  // Verdicts come in the order of the copies, and a copy's eof always leaves before its
  // good verdict, so a verdict with no open report belongs to the copy still passing.
  localparam int TAIL_W = 2;

  logic [       1:0] out_index_r;  // word index within the frame, saturating at 3
  logic [       1:0] word_index;
  logic [ MAC_W-1:0] sa_r;
  logic [ SEQ_W-1:0] seq_r;
  logic              vlan_r;
  logic              cut_eof;
  logic              verdict_tail;
  logic              verdict_early;
  logic              early_bad_r;  // verdict of the passing copy came before its eof
  logic              end_closed;
  logic [TAIL_W-1:0] tail_open_r;  // reports open, verdict still to come
  logic              cut_end_r;
  logic              cut_end_bad_r;
  logic              cut_end_open_r;
  logic              cut_tail_r;
  logic              cut_tail_bad_r;
  logic              tx_frame_r;
  logic              tx_bad_r;

  assign word_index    = o_word.sof ? 2'd0 : out_index_r;
  assign o_word_cut    = out_desc.cut;
  assign cut_eof       = out_fire && o_word.eof && out_desc.cut;
  assign verdict_tail  = i_mac_cut_done && (tail_open_r != '0);
  assign verdict_early = i_mac_cut_done && (tail_open_r == '0);
  assign end_closed    = early_bad_r || verdict_early;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_index_r   <= '0;
      cut_end_r     <= 1'b0;
      cut_end_bad_r <= 1'b0;
      tx_frame_r    <= 1'b0;
      tx_bad_r      <= 1'b0;
    end else begin
      if (out_fire && (word_index != 2'd3)) begin
        out_index_r <= word_index + 2'd1;
      end
      cut_end_r     <= cut_eof;
      cut_end_bad_r <= o_word.bad || end_closed;
      tx_frame_r    <= out_fire && o_word.eof;
      tx_bad_r      <= out_fire && o_word.eof && o_word.bad;
    end
  end

  // verdicts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      early_bad_r    <= 1'b0;
      tail_open_r    <= '0;
      cut_end_open_r <= 1'b0;
      cut_tail_r     <= 1'b0;
      cut_tail_bad_r <= 1'b0;
    end else begin
      if (cut_eof) begin
        early_bad_r <= 1'b0;
      end else if (verdict_early) begin
        early_bad_r <= 1'b1;
      end
      tail_open_r    <= tail_open_r + TAIL_W'(cut_eof && !end_closed) - TAIL_W'(verdict_tail);
      cut_end_open_r <= !end_closed;
      cut_tail_r     <= verdict_tail;
      cut_tail_bad_r <= i_mac_cut_bad;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_fire) begin
      case (word_index)
        2'd0: sa_r[MAC_W-1:32] <= {o_word.data[55:48], o_word.data[63:56]};
        2'd1: begin
          sa_r[31:0] <= {
            o_word.data[7:0], o_word.data[15:8], o_word.data[23:16], o_word.data[31:24]
          };
          vlan_r <= {o_word.data[39:32], o_word.data[47:40]} == ETYPE_VLAN;
        end
        2'd2: begin
          seq_r <= vlan_r ? {o_word.data[39:32], o_word.data[47:40]} :
                            {o_word.data[7:0], o_word.data[15:8]};
        end
        default: ;
      endcase
    end
  end

  assign o_cut_end      = cut_end_r;
  assign o_cut_end_bad  = cut_end_bad_r;
  assign o_cut_end_open = cut_end_open_r;
  assign o_cut_end_sa   = sa_r;
  assign o_cut_end_seq  = seq_r;
  assign o_cut_tail     = cut_tail_r;
  assign o_cut_tail_bad = cut_tail_bad_r;
  assign o_tx_frame     = tx_frame_r;
  assign o_tx_bad       = tx_bad_r;

  // ---------------------------------------------------------------------------
  // EGRESS TIME
  // ---------------------------------------------------------------------------
  logic    [    DELAY_W-1:0] delay_r;
  logic    [      DELAY_W:0] offset_r;  // start event to SFD out plus PHY latency, never negative
  tstamp_t                   now_r;
  logic                      now_valid_r;
  logic    [           32:0] rtime_low_r;
  logic    [           31:0] rtime_high_r;
  logic    [    DELAY_W-1:0] tod_low_r;
  logic                      tod_carry_r;
  logic    [ TOD_HIGH_W-1:0] tod_high_r;
  logic    [ TOD_HIGH_W-1:0] tod_high_inc_r;
  logic    [      SEC_W-1:0] sec_r;
  logic    [      SEC_W-1:0] sec_next_r;
  logic    [    EPOCH_W-1:0] epoch_r;
  logic                      add_valid_r;
  logic    [    RTIME_W-1:0] sum_rtime_r;
  logic    [        TOD_W:0] tod_sum_r;
  logic    [      SEC_W-1:0] sum_sec_r;
  logic    [      SEC_W-1:0] sum_sec_next_r;
  logic    [    EPOCH_W-1:0] sum_epoch_r;
  logic                      sum_valid_r;
  logic    [      TOD_W-1:0] tod_wrapped;
  tstamp_t                   egress_ts_r;
  logic                      egress_ts_valid_r;
  logic    [SKIP_STAGES-1:0] skip_r;

  always_ff @(posedge i_clk) begin
    case (i_speed)
      SPEED_100: delay_r <= DELAY_CF_100;
      SPEED_10:  delay_r <= DELAY_CF_10;
      default:   delay_r <= DELAY_CF_1000;
    endcase
    offset_r <= {1'b0, i_tx_latency} + {1'b0, delay_r};
  end

  // capture
  // A drop goes through the same four stages, so events keep the order of their frames.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_valid_r       <= 1'b0;
      add_valid_r       <= 1'b0;
      sum_valid_r       <= 1'b0;
      egress_ts_valid_r <= 1'b0;
      skip_r            <= '0;
    end else begin
      now_valid_r       <= i_start;
      add_valid_r       <= now_valid_r;
      sum_valid_r       <= add_valid_r;
      egress_ts_valid_r <= sum_valid_r;
      skip_r            <= {skip_r[SKIP_STAGES-2:0], i_start_skip};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      now_r <= i_now;
    end
  end

  // add
  always_ff @(posedge i_clk) begin
    rtime_low_r <= {1'b0, now_r.rtime[31:0]} + {1'b0, offset_r[31:0]};
    rtime_high_r <= now_r.rtime[RTIME_W-1:32] + 32'(offset_r[DELAY_W]);
    {tod_carry_r, tod_low_r} <= {1'b0, now_r.tod.ns[NS_LOW_W-1:0], now_r.tod.subns}
        + {1'b0, offset_r[DELAY_W-1:0]};
    tod_high_r <= TOD_HIGH_W'(now_r.tod.ns[NS_W-1:NS_LOW_W]) + TOD_HIGH_W'(offset_r[DELAY_W]);
    tod_high_inc_r <= TOD_HIGH_W'(now_r.tod.ns[NS_W-1:NS_LOW_W]) + TOD_HIGH_W'(offset_r[DELAY_W])
        + TOD_HIGH_W'(1);
    sec_r <= now_r.tod.sec;
    sec_next_r <= now_r.tod.sec + SEC_W'(1);
    epoch_r <= now_r.epoch;
  end

  // carry
  always_ff @(posedge i_clk) begin
    sum_rtime_r    <= {rtime_high_r + 32'(rtime_low_r[32]), rtime_low_r[31:0]};
    tod_sum_r      <= {tod_carry_r ? tod_high_inc_r : tod_high_r, tod_low_r};
    sum_sec_r      <= sec_r;
    sum_sec_next_r <= sec_next_r;
    sum_epoch_r    <= epoch_r;
  end

  // wrap
  assign tod_wrapped = tod_sum_r[TOD_W-1:0] - TOD_WRAP;

  always_ff @(posedge i_clk) begin
    egress_ts_r.rtime <= sum_rtime_r;
    egress_ts_r.epoch <= sum_epoch_r;
    if (tod_sum_r >= (TOD_W + 1)'(TOD_WRAP)) begin
      egress_ts_r.tod.sec   <= sum_sec_next_r;
      egress_ts_r.tod.ns    <= tod_wrapped[TOD_W-1:SUBNS_W];
      egress_ts_r.tod.subns <= tod_wrapped[SUBNS_W-1:0];
    end else begin
      egress_ts_r.tod.sec   <= sum_sec_r;
      egress_ts_r.tod.ns    <= tod_sum_r[TOD_W-1:SUBNS_W];
      egress_ts_r.tod.subns <= tod_sum_r[SUBNS_W-1:0];
    end
  end

  assign event_valid = egress_ts_valid_r || skip_r[SKIP_STAGES-1];
  assign event_start = egress_ts_valid_r;
  assign event_ts    = egress_ts_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_hold_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_sof && !patch_sof |-> hold_count_r != HOLD_COUNT_W'(HOLD_DEPTH));
  a_hold_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      patch_sof |-> (hold_count_r != '0) && (hold_flag_r[0] == out_desc.ctx_valid)
      && (!out_desc.ctx_valid || (hold_ctx_r[0] == out_desc.ctx)));
  logic [PTP_CTX_ENTRIES-1:0] hold_past_r;

  always_ff @(posedge i_clk) begin
    hold_past_r <= o_ctx_hold;
  end

  a_report_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_report_valid |-> hold_past_r[o_report.ctx]);
  a_tuser_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_word_valid && !(i_word_ready && o_word.eof) |=> $stable(
      o_tuser
  ));
  a_cut_end_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cut_end |=> !o_cut_end);
  // Every verdict belongs to a cut-through copy that has left for the MAC, and only
  // a copy whose eof has left can be good.
  logic [TAIL_W:0] verdict_owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      verdict_owed_r <= '0;
    end else begin
      verdict_owed_r <= verdict_owed_r + (TAIL_W + 1)'(out_fire && o_word.sof && out_desc.cut)
          - (TAIL_W + 1)'(i_mac_cut_done);
    end
  end

  a_verdict_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mac_cut_done |-> verdict_owed_r != '0);
  a_early_verdict_bad :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) verdict_early |-> i_mac_cut_bad);
  a_one_early_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) verdict_early |-> !early_bad_r);
  a_tail_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cut_eof && !end_closed |-> tail_open_r != '1);
  a_bad_only_on_eof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_word_valid && o_word.bad |-> o_word.eof);
  a_tod_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    egress_ts_valid_r |-> egress_ts_r.tod.ns < NS_W'(NS_PER_SEC));
  a_start_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |=> !i_start);
  a_start_or_skip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_start && i_start_skip));
  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(egress_ts_valid_r && skip_r[SKIP_STAGES-1]));
  if (PORT == PORT_C) begin : g_interlink_events
    a_interlink_always_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mac_open && i_mac_active && !i_start_skip);
  end
`endif

endmodule
