// Tag and trailer edits with byte realignment for one egress port.
module bnt_tx_edit
  import bnt_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  tx_word_t  i_word,
    input  logic      i_word_valid,
    output logic      o_word_ready,
    input  tx_desc_t  i_desc,
    output mac_word_t o_word,
    output logic      o_word_valid,
    input  logic      i_word_ready,
    output tx_desc_t  o_desc,        // frame of o_word, loaded with its first word
    output logic      o_busy         // a frame is inside
);

  localparam int WORD_INDEX_W = LEN_W - 2;  // output word index
  localparam int LANE_W = 3;
  localparam int PARAM_STAGES = 3;
  localparam int OVERLAY_W = 2 * WORD_W;  // overlay of two output words
  localparam int OVERLAY_BYTES = 2 * WORD_BYTES;
  localparam logic [LEN_W-1:0] EDIT_BYTES = LEN_W'(HSR_TAG_BYTES);  // HSR tag and RCT alike
  localparam logic [LEN_W-1:0] MIN_LEN = LEN_W'(MIN_FRAME_BYTES);
  localparam logic [LEN_W-1:0] MIN_TAGGED_LEN = MIN_LEN + EDIT_BYTES;
  localparam logic [LEN_W-1:0] ETH_HDR_BYTES = LEN_W'(14);
  localparam logic [LEN_W-1:0] VLAN_BYTES = LEN_W'(VLAN_TAG_BYTES);
  localparam logic [OVERLAY_BYTES-1:0] TAG_MASK_PLAIN = 16'h03F0;  // bytes 12..17
  localparam logic [OVERLAY_BYTES-1:0] TAG_MASK_VLAN = 16'h3F00;  // bytes 16..21
  localparam logic [OVERLAY_BYTES-1:0] RCT_MASK = 16'h003F;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_BODY,  // taking the words of a frame
    ST_TAIL   // input ended, rest of the output still to go
  } state_e;

  typedef logic [WORD_INDEX_W-1:0] word_index_t;

  function automatic logic [WORD_BYTES-1:0] lanes_below(logic [LANE_W-1:0] count);
    return WORD_BYTES'((9'd1 << count) - 9'd1);
  endfunction

  function automatic logic [WORD_W-1:0] expand(logic [WORD_BYTES-1:0] lanes);
    logic [WORD_W-1:0] mask;
    for (int lane = 0; lane < WORD_BYTES; lane++) begin
      mask[8*lane+:8] = {8{lanes[lane]}};
    end
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // INPUT DECODE
  // ---------------------------------------------------------------------------
  logic in_insert;
  logic in_remove;
  logic in_rct_append;
  logic in_rct_remove;
  logic in_keep;
  logic [LEN_W-1:0] in_delta;
  logic [WORD_W-1:0] in_data;

  assign in_insert     = i_desc.edit.tag_op == TAG_INSERT;
  assign in_remove     = i_desc.edit.tag_op == TAG_REMOVE;
  assign in_rct_append = i_desc.edit.rct_op == RCT_APPEND;
  assign in_rct_remove = i_desc.edit.rct_op == RCT_REMOVE;
  assign in_keep       = !(in_insert || in_remove || in_rct_append || in_rct_remove);

  always_comb begin
    in_delta = '0;
    if (in_insert) begin
      in_delta = EDIT_BYTES;
    end
    if (in_remove) begin
      in_delta = -EDIT_BYTES;
    end
    if (in_rct_remove) begin
      in_delta = in_delta - EDIT_BYTES;
    end
  end

  // Bytes past nbytes are zeroed, so a short input never leaks stale lanes.
  assign in_data = i_word.eof ? (i_word.data & expand(
      lanes_below(i_word.nbytes[LANE_W-1:0]) | {WORD_BYTES{i_word.nbytes[NBYTES_W-1]}}
  )) : i_word.data;

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  state_e                          state_r;
  state_e                          state_nxt;
  logic                            keep_r;
  logic                            keep_nxt;
  logic                            pending_r;  // the window holds the words of output word k
  logic                            pending_nxt;
  word_index_t                     word_r;  // output word index k
  word_index_t                     word_nxt;
  logic                            bad_r;
  logic                            bad_nxt;
  logic        [       WORD_W-1:0] prev_r;
  logic        [       WORD_W-1:0] prev_nxt;
  logic        [       WORD_W-1:0] cur_r;
  logic        [       WORD_W-1:0] cur_nxt;

  mac_word_t                       out_r;
  mac_word_t                       out_nxt;
  logic                            out_valid_r;
  logic                            out_valid_nxt;
  tx_desc_t                        out_desc_r;
  tx_desc_t                        out_desc_nxt;

  // ---------------------------------------------------------------------------
  // FRAME PARAMETERS
  // ---------------------------------------------------------------------------
  // Three stages: edited length, padded length and LSDU, then the overlays.
  logic        [ PARAM_STAGES-1:0] param_valid_r;
  tx_desc_t                        desc_r;
  logic                            insert_r;
  logic                            remove_r;
  logic                            rct_append_r;
  logic                            pad_r;
  logic        [        LEN_W-1:0] min_len_r;  // padded length of a short frame
  logic        [        LEN_W-1:0] data_len_r;  // data bytes after the edits, before padding

  logic        [        LEN_W-1:0] padded_len;
  logic        [        LEN_W-1:0] last_byte;
  logic        [        LEN_W-1:0] lsdu;
  logic        [        LEN_W-1:0] lsdu_offset;
  logic        [        LEN_W-1:0] padded_len_r;  // padded length, where an RCT starts
  word_index_t                     last_r;  // index of the eof output word
  logic        [     NBYTES_W-1:0] last_nbytes_r;
  logic        [        LEN_W-1:0] lsdu_r;
  logic        [   WORD_BYTES-1:0] data_tail_lanes_r;

  logic        [             47:0] tag_bytes;
  logic        [             47:0] rct_bytes;
  logic        [    OVERLAY_W-1:0] tag_overlay_r;
  logic        [OVERLAY_BYTES-1:0] tag_mask_r;
  logic        [    OVERLAY_W-1:0] rct_overlay_r;
  logic        [OVERLAY_BYTES-1:0] rct_mask_r;
  word_index_t                     rct_word_r;
  word_index_t                     rct_next_word_r;
  logic                            params_ok;

  logic                            sof_take;
  logic                            edit_take;

  assign params_ok = param_valid_r[PARAM_STAGES-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      param_valid_r <= '0;
    end else begin
      param_valid_r <= {param_valid_r[PARAM_STAGES-2:0], param_valid_r[0]};
      if (edit_take) begin
        param_valid_r <= PARAM_STAGES'(1);
      end
    end
  end

  // stage 1
  // An HSR-PRP injection pads after the RCT removal and before the tag insertion, so its
  // padded length includes the tag.
  always_ff @(posedge i_clk) begin
    if (edit_take) begin
      desc_r       <= i_desc;
      insert_r     <= in_insert;
      remove_r     <= in_remove;
      rct_append_r <= in_rct_append;
      pad_r        <= in_remove || in_rct_append || in_rct_remove;
      min_len_r    <= in_insert ? MIN_TAGGED_LEN : MIN_LEN;
      data_len_r   <= i_desc.len + in_delta;
    end
  end

  // stage 2
  always_comb begin
    padded_len = data_len_r;
    if (pad_r && (data_len_r < min_len_r)) begin
      padded_len = min_len_r;
    end
    last_byte = padded_len + (rct_append_r ? EDIT_BYTES - LEN_W'(1) : -LEN_W'(1));
    lsdu_offset = (rct_append_r ? EDIT_BYTES : '0) - ETH_HDR_BYTES -
        (desc_r.edit.vlan ? VLAN_BYTES : '0);
    lsdu = padded_len + lsdu_offset;
  end

  always_ff @(posedge i_clk) begin
    padded_len_r      <= padded_len;
    last_r            <= word_index_t'(last_byte[LEN_W-1:LANE_W]);
    last_nbytes_r     <= NBYTES_W'(last_byte[LANE_W-1:0]) + NBYTES_W'(1);
    lsdu_r            <= lsdu;
    data_tail_lanes_r <= lanes_below(data_len_r[LANE_W-1:0]);
  end

  // stage 3
  assign tag_bytes = {
    desc_r.edit.seq[7:0],
    desc_r.edit.seq[15:8],
    lsdu_r[7:0],
    desc_r.edit.tag_path,
    lsdu_r[11:8],
    ETYPE_HSR[7:0],
    ETYPE_HSR[15:8]
  };
  assign rct_bytes = {
    ETYPE_PRP_SUP[7:0],
    ETYPE_PRP_SUP[15:8],
    lsdu_r[7:0],
    desc_r.edit.rct_lan,
    lsdu_r[11:8],
    desc_r.edit.seq[7:0],
    desc_r.edit.seq[15:8]
  };

  // The overlays cover output words 1 and 2 for the tag, and the two words an RCT
  // can straddle.
  always_ff @(posedge i_clk) begin
    if (desc_r.edit.vlan) begin
      tag_overlay_r <= OVERLAY_W'(tag_bytes) << 64;
      tag_mask_r <= insert_r ? TAG_MASK_VLAN : '0;
    end else begin
      tag_overlay_r <= OVERLAY_W'(tag_bytes) << 32;
      tag_mask_r <= insert_r ? TAG_MASK_PLAIN : '0;
    end
    rct_overlay_r <= OVERLAY_W'(rct_bytes) << (8 * padded_len_r[LANE_W-1:0]);
    rct_mask_r <= rct_append_r ? (RCT_MASK << padded_len_r[LANE_W-1:0]) : '0;
    rct_word_r <= word_index_t'(padded_len_r[LEN_W-1:LANE_W]);
    rct_next_word_r <= word_index_t'(padded_len_r[LEN_W-1:LANE_W]) + word_index_t'(1);
  end

  // ---------------------------------------------------------------------------
  // OUTPUT WORD ASSEMBLY
  // ---------------------------------------------------------------------------
  logic                         word_is0;
  logic                         word_is1;
  logic                         word_is2;
  logic                         word_last;
  logic        [WORD_BYTES-1:0] head_lanes;
  logic        [WORD_BYTES-1:0] tag_lanes;
  logic        [WORD_BYTES-1:0] data_lanes;
  logic        [WORD_BYTES-1:0] rct_lanes;
  logic        [WORD_BYTES-1:0] direct_lanes;
  logic        [WORD_BYTES-1:0] shift_lanes;
  logic        [    WORD_W-1:0] tag_word;
  logic        [    WORD_W-1:0] rct_word;
  logic        [    WORD_W-1:0] direct_word;
  logic        [    WORD_W-1:0] shift_word;
  logic        [    WORD_W-1:0] edit_data;
  word_index_t                  data_end_word;

  assign word_is0 = word_r == word_index_t'(0);
  assign word_is1 = word_r == word_index_t'(1);
  assign word_is2 = word_r == word_index_t'(2);
  assign word_last = word_r == last_r;
  assign data_end_word = word_index_t'(data_len_r[LEN_W-1:LANE_W]);

  always_comb begin
    // bytes ahead of the tag position
    head_lanes = '0;
    if (word_is0 || (word_is1 && desc_r.edit.vlan)) begin
      head_lanes = '1;
    end else if (word_is1) begin
      head_lanes = 8'h0F;
    end

    tag_lanes = '0;
    tag_word  = tag_overlay_r[WORD_W-1:0];
    if (word_is1) begin
      tag_lanes = tag_mask_r[WORD_BYTES-1:0];
    end else if (word_is2) begin
      tag_lanes = tag_mask_r[OVERLAY_BYTES-1:WORD_BYTES];
      tag_word  = tag_overlay_r[OVERLAY_W-1:WORD_W];
    end

    data_lanes = '0;
    if (word_r < data_end_word) begin
      data_lanes = '1;
    end else if (word_r == data_end_word) begin
      data_lanes = data_tail_lanes_r;
    end

    rct_lanes = '0;
    rct_word  = rct_overlay_r[WORD_W-1:0];
    if (word_r == rct_word_r) begin
      rct_lanes = rct_mask_r[WORD_BYTES-1:0];
    end else if (word_r == rct_next_word_r) begin
      rct_lanes = rct_mask_r[OVERLAY_BYTES-1:WORD_BYTES];
      rct_word  = rct_overlay_r[OVERLAY_W-1:WORD_W];
    end

    // Output byte p is input byte p before the tag position, p - 6 behind an
    // inserted tag and p + 6 where a tag was removed.
    if (insert_r) begin
      direct_lanes = head_lanes & data_lanes;
      shift_lanes  = ~head_lanes & ~tag_lanes & data_lanes;
      direct_word  = cur_r;
      shift_word   = WORD_W'({cur_r, prev_r} >> 16);
    end else if (remove_r) begin
      direct_lanes = head_lanes & data_lanes;
      shift_lanes  = ~head_lanes & data_lanes;
      direct_word  = prev_r;
      shift_word   = WORD_W'({cur_r, prev_r} >> 48);
    end else begin
      direct_lanes = data_lanes;
      shift_lanes  = '0;
      direct_word  = cur_r;
      shift_word   = cur_r;
    end

    edit_data = (direct_word & expand(direct_lanes)) | (shift_word & expand(shift_lanes)) |
        (tag_word & expand(tag_lanes)) | (rct_word & expand(rct_lanes));
  end

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  logic run_r;  // out of reset, so no word is taken in reset
  logic out_free;
  logic in_fire;
  logic emit;
  logic frozen;

  assign out_free = !out_valid_r || i_word_ready;
  assign in_fire = i_word_valid && o_word_ready;
  assign sof_take = in_fire && (state_r == ST_IDLE) && i_word.sof;
  assign edit_take = sof_take && !in_keep;

  // The eof output word waits for the input eof, which carries the bad flag. Words
  // past the last one it needs are taken without shifting the window.
  assign frozen = (state_r == ST_BODY) && !keep_r && params_ok && pending_r && word_last;

  always_comb begin
    emit = 1'b0;
    if (!keep_r && params_ok && pending_r && out_free) begin
      emit = (state_r == ST_TAIL) || ((state_r == ST_BODY) && !word_last);
    end
  end

  // Gated by the reset itself so that no word is taken in the first cycle of a
  // reset, before the state flops have cleared.
  always_comb begin
    o_word_ready = 1'b0;
    case (state_r)
      ST_IDLE: o_word_ready = out_free && run_r;
      ST_BODY: o_word_ready = keep_r ? out_free : (!pending_r || frozen || emit);
      default: o_word_ready = 1'b0;
    endcase
    if (!i_rst_n) begin
      o_word_ready = 1'b0;
    end
  end

  always_comb begin
    state_nxt     = state_r;
    keep_nxt      = keep_r;
    pending_nxt   = pending_r;
    word_nxt      = word_r;
    bad_nxt       = bad_r;
    prev_nxt      = prev_r;
    cur_nxt       = cur_r;
    out_nxt       = out_r;
    out_valid_nxt = out_valid_r && !i_word_ready;
    out_desc_nxt  = out_desc_r;

    // emission of output word k
    if (emit) begin
      out_nxt.data   = edit_data;
      out_nxt.sof    = word_is0;
      out_nxt.eof    = word_last;
      out_nxt.nbytes = word_last ? last_nbytes_r : NBYTES_W'(WORD_BYTES);
      out_nxt.bad    = word_last && bad_r;
      out_valid_nxt  = 1'b1;
      word_nxt       = word_r + word_index_t'(1);
      pending_nxt    = 1'b0;
      if (word_is0) begin
        out_desc_nxt = desc_r;
      end
    end

    case (state_r)
      ST_IDLE: begin
        if (in_fire && i_word.sof) begin
          keep_nxt = in_keep;
          bad_nxt  = i_word.eof && i_word.bad;
          if (in_keep) begin
            out_nxt       = i_word;
            out_valid_nxt = 1'b1;
            out_desc_nxt  = i_desc;
            state_nxt     = i_word.eof ? ST_IDLE : ST_BODY;
          end else begin
            prev_nxt    = '0;
            cur_nxt     = in_data;
            word_nxt    = '0;
            pending_nxt = !in_remove;
            state_nxt   = i_word.eof ? ST_TAIL : ST_BODY;
          end
        end
      end

      ST_BODY: begin
        if (in_fire && keep_r) begin
          out_nxt       = i_word;
          out_valid_nxt = 1'b1;
          if (i_word.eof) begin
            state_nxt = ST_IDLE;
          end
        end else if (in_fire) begin
          if (!frozen) begin
            prev_nxt    = cur_r;
            cur_nxt     = in_data;
            pending_nxt = 1'b1;
          end
          if (i_word.eof) begin
            bad_nxt   = i_word.bad;
            state_nxt = ST_TAIL;
          end
        end
      end

      ST_TAIL: begin
        // Zero words are shifted in behind the input, one per emitted word.
        if (params_ok && (!pending_r || emit)) begin
          prev_nxt    = cur_r;
          cur_nxt     = '0;
          pending_nxt = 1'b1;
        end
        if (emit && word_last) begin
          state_nxt = ST_IDLE;
        end
      end

      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r       <= 1'b0;
      state_r     <= ST_IDLE;
      keep_r      <= 1'b1;
      pending_r   <= 1'b0;
      word_r      <= '0;
      bad_r       <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      run_r       <= 1'b1;
      state_r     <= state_nxt;
      keep_r      <= keep_nxt;
      pending_r   <= pending_nxt;
      word_r      <= word_nxt;
      bad_r       <= bad_nxt;
      out_valid_r <= out_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    prev_r     <= prev_nxt;
    cur_r      <= cur_nxt;
    out_r      <= out_nxt;
    out_desc_r <= out_desc_nxt;
  end

  assign o_word       = out_r;
  assign o_word_valid = out_valid_r;
  assign o_desc       = out_desc_r;
  assign o_busy       = (state_r != ST_IDLE) || out_valid_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_word_valid && !i_word_ready |=> o_word_valid && $stable(
      o_word
  ));
  a_desc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_word_valid && !i_word_ready |=> $stable(
      o_desc
  ));
  a_in_sof_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_word_valid && (state_r == ST_IDLE) |-> i_word.sof);
  a_in_no_sof_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_word_valid && (state_r == ST_BODY) |-> !i_word.sof);
  a_cut_is_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_word_valid && i_word.sof |-> !i_desc.cut || in_keep);
  a_edit_min_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    edit_take |-> i_desc.len >= ((in_insert || in_remove) ? (i_desc.edit.vlan ? 16 : 12) : 0) +
                                 (in_remove ? EDIT_BYTES : '0) +
                                 (in_rct_remove ? EDIT_BYTES : '0));
  a_in_nbytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_word_valid |-> i_word.eof ? i_word.nbytes <= NBYTES_W'(WORD_BYTES) :
                                  i_word.nbytes == NBYTES_W'(WORD_BYTES));
  a_edit_nbytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit |-> out_nxt.nbytes != '0);
  a_no_take_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_word_ready);
  a_tail_no_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_TAIL) |-> !o_word_ready);
`endif

endmodule
