// PTP field patch and egress report of one transmit path, between the edit stage and the MAC.
module bnt_tx_patch
  import bnt_pkg::*;
  import bnt_ptp_pkg::*;
#(
    parameter port_e PORT = PORT_A
) (
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  mac_word_t      i_word,
    input  logic           i_word_valid,
    output logic           o_word_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // only the context and the tag edit are read
    input  tx_desc_t       i_desc,          // frame of i_word
    /* verilator lint_on UNUSEDSIGNAL */
    output mac_word_t      o_word,
    output logic           o_word_valid,
    input  logic           i_word_ready,
    input  logic           i_two_step,
    input  ptp_patch_t     i_patch,         // entry of i_desc.ctx one cycle earlier
    input  logic           i_event_valid,   // one per frame the MAC took: started or dropped
    input  logic           i_event_start,
    input  tstamp_t        i_event_ts,
    input  logic           i_mac_open,      // a frame started now reaches the MAC's sender
    input  logic           i_mac_active,    // else every frame in the MAC is lost
    output logic           o_report_valid,
    output egress_report_t o_report,
    output logic           o_report_owed,   // a report is owed for the copy of i_desc.ctx
    output logic           o_lost_valid,    // a copy with a context was let go without a report
    output ptp_ctx_t       o_lost_ctx
);

  localparam int IDX_W = 4;  // output word index, saturating
  localparam logic [IDX_W-1:0] IDX_MAX = '1;
  localparam logic [IDX_W-1:0] FIRST_HOLD_WORD = IDX_W'(2);  // flagField is never earlier
  localparam int PENDING_W = 4;
  localparam logic [PENDING_W-1:0] PENDING_MAX = '1;
  localparam int OFF_W = 7;  // header offset after the edit, plus 6
  localparam int LANE_W = 3;
  localparam int REL_FIRST = PTP_OFF_FLAGS;  // first byte the patch may rewrite
  localparam int REL_LAST = PTP_OFF_TS + 9;  // last byte of originTimestamp
  localparam int REL_BYTES = REL_LAST - REL_FIRST + 1;
  localparam int IMAGE_WORDS = 6;
  localparam int IMAGE_W = IMAGE_WORDS * WORD_W;
  localparam logic [7:0] TWO_STEP_MASK = 8'(1 << (PTP_TWO_STEP_BIT - 8));
  localparam logic [OFF_W-1:0] EDIT_BYTES = OFF_W'(HSR_TAG_BYTES);

  // ---------------------------------------------------------------------------
  // FRAME STATE
  // ---------------------------------------------------------------------------
  logic                     fire;
  logic                     sof_fire;
  logic     [    IDX_W-1:0] word_index;
  logic     [    IDX_W-1:0] index_r;  // index of the next word after the sof
  logic                     patch_r;  // this copy waits for its patch and egress time
  logic                     owed_r;  // its report is still owed
  logic                     tail_r;  // its eof has left
  ptp_ctx_t                 ctx_r;
  tag_op_e                  tag_op_r;
  logic     [PENDING_W-1:0] pending_r;  // frames in the MAC without a start or drop event
  logic                     hold_patch;
  logic                     hold_sof;
  logic                     in_image;

  assign word_index = i_word.sof ? '0 : index_r;

  // ---------------------------------------------------------------------------
  // PATCH ENTRY
  // ---------------------------------------------------------------------------
  logic                   captured_r;  // entry read with ready
  patch_op_e              op_r;
  logic                   two_step_sync_r;
  logic      [  CF_W-1:0] base_r;
  ptp_ts_t                origin_r;
  logic      [ IDX_W-1:0] hold_word_r;  // word holding flagField
  logic      [LANE_W-1:0] lane_r;  // its lane
  logic      [ OFF_W-1:0] flag_offset;
  logic                   capture;

  always_comb begin
    unique case (tag_op_r)
      TAG_INSERT: flag_offset = OFF_W'(i_patch.hdr_offset) + OFF_W'(REL_FIRST) + EDIT_BYTES;
      TAG_REMOVE: flag_offset = OFF_W'(i_patch.hdr_offset) + OFF_W'(REL_FIRST) - EDIT_BYTES;
      default:    flag_offset = OFF_W'(i_patch.hdr_offset) + OFF_W'(REL_FIRST);
    endcase
  end

  // patch_r rises the cycle after the sof leaves, so i_patch already belongs to this copy
  assign capture = patch_r && !captured_r && i_patch.ready;

  always_ff @(posedge i_clk) begin
    if (capture) begin
      op_r            <= i_patch.op;
      two_step_sync_r <= i_two_step && (i_patch.msg_type == PTP_SYNC);
      base_r          <= i_patch.base;
      origin_r        <= i_patch.origin;
      hold_word_r     <= IDX_W'(flag_offset[OFF_W-1:LANE_W]);
      lane_r          <= flag_offset[LANE_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // EGRESS EVENTS
  // ---------------------------------------------------------------------------
  // Frames reach the MAC in order and each one it took gives exactly one event. A
  // copy that owes a report keeps the next sof back, so its event is always the one
  // that empties the pending count.
  logic    event_mine;
  logic    event_r;  // this copy's event has come
  logic    started_r;
  tstamp_t egress_r;

  assign event_mine = i_event_valid && owed_r && !event_r && (pending_r == PENDING_W'(1));

  always_ff @(posedge i_clk) begin
    if (event_mine) begin
      egress_r <= i_event_ts;
    end
  end

  // ---------------------------------------------------------------------------
  // FIELD VALUES
  // ---------------------------------------------------------------------------
  // Low half of the cf sum, then the high half with its carry, then the byte image.
  logic                  value_go;
  logic                  value_started_r;
  logic                  sum_valid_r;
  logic                  cf_valid_r;
  logic    [       32:0] sum_low_r;
  logic    [       31:0] base_high_r;
  logic    [       31:0] rtime_high_r;
  logic    [SUBNS_W-1:0] subns_r;
  ptp_ts_t               tod_origin_r;
  logic    [   CF_W-1:0] cf_r;
  logic                  cf_en_r;
  logic                  origin_en_r;
  logic                  origin_tod_r;
  logic                  flag_set_r;
  logic                  flag_clear_r;
  logic                  cf_subns_r;
  logic                  cf_en_s2_r;
  logic                  origin_en_s2_r;
  logic                  flag_set_s2_r;
  logic                  flag_clear_s2_r;
  ptp_ts_t               origin_s2_r;

  assign value_go = captured_r && event_r && started_r && patch_r && !value_started_r;

  // stage 1: field choice and the low half of the sum
  always_ff @(posedge i_clk) begin
    if (value_go) begin
      sum_low_r    <= {1'b0, base_r[31:0]} + {1'b0, egress_r.rtime[31:0]};
      base_high_r  <= base_r[CF_W-1:32];
      rtime_high_r <= egress_r.rtime[RTIME_W-1:32];
      subns_r      <= egress_r.tod.subns;
      tod_origin_r <= '{sec: egress_r.tod.sec, ns: 32'(egress_r.tod.ns)};
      origin_tod_r <= op_r == PATCH_ORIGIN;
      cf_subns_r   <= op_r == PATCH_ORIGIN;
      if (two_step_sync_r) begin
        cf_en_r      <= 1'b0;
        origin_en_r  <= op_r == PATCH_ORIGIN;
        flag_set_r   <= 1'b1;
        flag_clear_r <= 1'b0;
      end else begin
        cf_en_r      <= op_r != PATCH_NONE;
        origin_en_r  <= (op_r == PATCH_FOLD) || (op_r == PATCH_ORIGIN);
        flag_set_r   <= 1'b0;
        flag_clear_r <= op_r == PATCH_FOLD;
      end
    end
  end

  // stage 2: high half
  always_ff @(posedge i_clk) begin
    if (sum_valid_r) begin
      cf_r            <= cf_subns_r ? CF_W'(subns_r) :
                         {base_high_r + rtime_high_r + 32'(sum_low_r[32]), sum_low_r[31:0]};
      cf_en_s2_r <= cf_en_r;
      origin_en_s2_r <= origin_en_r;
      flag_set_s2_r <= flag_set_r;
      flag_clear_s2_r <= flag_clear_r;
      origin_s2_r <= origin_tod_r ? tod_origin_r : origin_r;
    end
  end

  // stage 3: replace mask and bytes from flagField on, shifted to the lane of flagField
  logic [REL_BYTES-1:0][7:0] rel_mask;
  logic [REL_BYTES-1:0][7:0] rel_value;
  logic [  IMAGE_W-1:0]      image_mask_r;
  logic [  IMAGE_W-1:0]      image_value_r;
  logic                      image_valid_r;

  always_comb begin
    rel_mask  = '0;
    rel_value = '0;
    if (flag_set_s2_r || flag_clear_s2_r) begin
      rel_mask[0]  = TWO_STEP_MASK;
      rel_value[0] = flag_set_s2_r ? TWO_STEP_MASK : '0;
    end
    if (cf_en_s2_r) begin
      for (int index = 0; index < 8; index++) begin
        rel_mask[PTP_OFF_CF-REL_FIRST+index]  = '1;
        rel_value[PTP_OFF_CF-REL_FIRST+index] = cf_r[8*(7-index)+:8];
      end
    end
    if (origin_en_s2_r) begin
      for (int index = 0; index < 6; index++) begin
        rel_mask[PTP_OFF_TS-REL_FIRST+index]  = '1;
        rel_value[PTP_OFF_TS-REL_FIRST+index] = origin_s2_r.sec[8*(5-index)+:8];
      end
      for (int index = 0; index < 4; index++) begin
        rel_mask[PTP_OFF_TS-REL_FIRST+6+index]  = '1;
        rel_value[PTP_OFF_TS-REL_FIRST+6+index] = origin_s2_r.ns[8*(3-index)+:8];
      end
    end
  end

  // The image is consumed one word at a time from its low end, so a word past the
  // image reads a zero mask and passes unchanged.
  always_ff @(posedge i_clk) begin
    if (cf_valid_r) begin
      image_mask_r  <= IMAGE_W'(rel_mask) << (8 * lane_r);
      image_value_r <= IMAGE_W'(rel_value) << (8 * lane_r);
    end else if (fire && in_image) begin
      image_mask_r  <= image_mask_r >> WORD_W;
      image_value_r <= image_value_r >> WORD_W;
    end
  end

  // ---------------------------------------------------------------------------
  // WORD FLOW
  // ---------------------------------------------------------------------------
  // Words ahead of the flagField word flow once the header position is known; until
  // then everything from word 2 on waits.
  assign hold_patch = patch_r && !i_word.sof && !image_valid_r && (word_index >= FIRST_HOLD_WORD)
                   && !(captured_r && (word_index < hold_word_r));
  assign hold_sof = i_word.sof && (owed_r || (pending_r == PENDING_MAX));
  assign in_image = patch_r && image_valid_r && !i_word.sof && (word_index >= hold_word_r);

  always_comb begin
    o_word = i_word;
    if (in_image) begin
      o_word.data = (i_word.data & ~image_mask_r[WORD_W-1:0]) |
                    (image_value_r[WORD_W-1:0] & image_mask_r[WORD_W-1:0]);
    end
  end

  assign o_word_valid = i_word_valid && !hold_patch && !hold_sof;
  assign o_word_ready = i_word_ready && !hold_patch && !hold_sof;
  assign fire = o_word_valid && i_word_ready;
  assign sof_fire = fire && i_word.sof;

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  // A copy that ends before word 2 never reaches the patch, so it is reported without
  // waiting for its entry.
  logic report_now;
  logic dropped;  // this copy will never start
  logic pending_up;
  logic pending_down;

  assign report_now = owed_r && event_r && started_r && (captured_r || tail_r);
  assign dropped = !i_mac_active || (event_r && !started_r);
  assign pending_up = sof_fire && i_mac_open;
  assign pending_down = i_event_valid && (pending_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r         <= '0;
      patch_r         <= 1'b0;
      owed_r          <= 1'b0;
      ctx_r           <= '0;
      tag_op_r        <= TAG_KEEP;
      tail_r          <= 1'b0;
      pending_r       <= '0;
      captured_r      <= 1'b0;
      event_r         <= 1'b0;
      started_r       <= 1'b0;
      value_started_r <= 1'b0;
      sum_valid_r     <= 1'b0;
      cf_valid_r      <= 1'b0;
      image_valid_r   <= 1'b0;
    end else begin
      if (fire && (word_index != IDX_MAX)) begin
        index_r <= word_index + IDX_W'(1);
      end
      if (fire && i_word.eof) begin
        tail_r <= 1'b1;
      end
      pending_r  <= pending_r + PENDING_W'(pending_up) - PENDING_W'(pending_down);
      captured_r <= captured_r || capture;
      event_r    <= event_r || event_mine;
      if (event_mine) begin
        started_r <= i_event_start;
      end
      value_started_r <= value_started_r || value_go;
      sum_valid_r     <= value_go;
      cf_valid_r      <= sum_valid_r;
      image_valid_r   <= image_valid_r || cf_valid_r;
      if (report_now) begin
        owed_r <= 1'b0;
      end
      if (dropped) begin
        patch_r <= 1'b0;
        owed_r  <= 1'b0;
      end
      // The MAC ends a frame it stops taking in mid-frame bad, so such a copy is let go
      // unpatched and waits only for its event.
      if (!i_mac_open) begin
        patch_r <= 1'b0;
      end
      if (!i_mac_active) begin
        pending_r <= '0;
      end
      if (sof_fire) begin
        patch_r         <= i_desc.ctx_valid && i_mac_open;
        owed_r          <= i_desc.ctx_valid && i_mac_open;
        ctx_r           <= i_desc.ctx;
        tag_op_r        <= i_desc.edit.tag_op;
        tail_r          <= i_word.eof;
        captured_r      <= 1'b0;
        event_r         <= 1'b0;
        value_started_r <= 1'b0;
        sum_valid_r     <= 1'b0;
        cf_valid_r      <= 1'b0;
        image_valid_r   <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REPORT
  // ---------------------------------------------------------------------------
  logic           report_valid_r;
  egress_report_t report_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_valid_r <= 1'b0;
    end else begin
      report_valid_r <= report_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (report_now) begin
      report_r <= '{
          ctx: ctx_r,
          port: PORT,
          two_step: captured_r && two_step_sync_r,
          ts: egress_r
      };
    end
  end

  assign o_report_valid = report_valid_r;
  assign o_report       = report_r;
  assign o_report_owed  = owed_r;

  // ---------------------------------------------------------------------------
  // COPY LET GO
  // ---------------------------------------------------------------------------
  // A copy with a context that will never report: the MAC was closed at its first word,
  // or it was dropped while owed. Copies of an own Sync are told to the BMCA master.
  logic     lost_valid_r;
  ptp_ctx_t lost_ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_valid_r <= 1'b0;
    end else begin
      lost_valid_r <= (owed_r && dropped && !report_now)
          || (sof_fire && i_desc.ctx_valid && !i_mac_open);
    end
  end

  always_ff @(posedge i_clk) begin
    lost_ctx_r <= sof_fire ? i_desc.ctx : ctx_r;
  end

  assign o_lost_valid = lost_valid_r;
  assign o_lost_ctx   = lost_ctx_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic reported_r;  // this copy has had its report
  logic ctx_copy_r;  // this copy carries a context

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reported_r <= 1'b0;
      ctx_copy_r <= 1'b0;
    end else if (sof_fire) begin
      reported_r <= 1'b0;
      ctx_copy_r <= i_desc.ctx_valid;
    end else if (report_now) begin
      reported_r <= 1'b1;
    end
  end

  a_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_word_valid && !i_word_ready |=> i_word_valid);
  a_patch_word_after_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fire && patch_r && !i_word.sof && (word_index >= FIRST_HOLD_WORD)
    && !(captured_r && (word_index < hold_word_r))
    |-> captured_r && event_r && started_r && image_valid_r);
  a_hold_word_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    captured_r |-> hold_word_r >= FIRST_HOLD_WORD);
  a_one_report_per_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) report_now |-> !reported_r);
  a_no_copy_with_report_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sof_fire |-> !owed_r);
  a_report_only_with_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) report_now |-> ctx_copy_r && owed_r);
  a_report_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_report_valid |-> o_report.ctx == ctx_r && o_report.port == PORT);
  a_lost_or_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_lost_valid && o_report_valid));
  a_patch_ctx_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) capture |-> $past(
      i_desc.ctx
  ) == ctx_r && i_desc.ctx == ctx_r);
  a_event_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_event_valid && i_mac_active |-> pending_r != '0);
  a_event_start_ts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_event_valid && i_event_start |-> i_event_ts.tod.ns < NS_W'(NS_PER_SEC));
`endif

endmodule
