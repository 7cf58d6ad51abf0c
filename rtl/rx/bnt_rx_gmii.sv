// Receive-clock half of a ring port MAC: preamble, FCS check and word packing.
module bnt_rx_gmii
  import bnt_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic     [7:0] i_rxd,
    input  logic           i_rx_dv,
    input  logic           i_rx_er,
    input  logic           i_enable,      // synchronized
    input  speed_e         i_speed,       // synchronized
    input  logic           i_link_up,     // synchronized
    input  logic           i_active,      // both crossings out of reset
    output logic           o_sfd,         // one-cycle pulse per started frame
    output rx_word_t       o_word,
    output logic           o_word_valid,
    input  logic           i_word_ready
);

  localparam logic [7:0] PREAMBLE_BYTE = 8'h55;
  localparam logic [7:0] SFD_BYTE = 8'hD5;
  localparam logic [3:0] PREAMBLE_NIBBLE = 4'h5;
  localparam logic [3:0] SFD_NIBBLE = 4'hD;
  localparam logic [31:0] CRC_POLY = 32'hEDB88320;  // reflected
  localparam logic [31:0] CRC_RESIDUE = 32'hDEBB20E3;  // register after a good FCS

  localparam int COUNT_W = 12;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [COUNT_W-1:0] MIN_WIRE_BYTES = COUNT_W'(64);
  localparam logic [COUNT_W-1:0] MAX_WIRE_BYTES = COUNT_W'(MAX_FRAME_BYTES);

  // Wire byte counts at which the HSR tag bytes are released, FCS_BYTES after they
  // arrive. The tag EtherType sits at byte 12, or at byte 16 behind a VLAN tag.
  localparam int ETYPE_BYTE = 12;
  localparam int ETH_HDR_BYTES = 14;
  localparam int TAG_AT = ETYPE_BYTE + FCS_BYTES;
  localparam int VLAN_TAG_AT = TAG_AT + VLAN_TAG_BYTES;
  localparam logic [COUNT_W-1:0] TYPE_HIGH_AT = COUNT_W'(TAG_AT);
  localparam logic [COUNT_W-1:0] TYPE_LOW_AT = COUNT_W'(TAG_AT + 1);
  localparam logic [COUNT_W-1:0] LSDU_HIGH_AT = COUNT_W'(TAG_AT + 2);
  localparam logic [COUNT_W-1:0] LSDU_LOW_AT = COUNT_W'(TAG_AT + 3);
  localparam logic [COUNT_W-1:0] VLAN_TYPE_HIGH_AT = COUNT_W'(VLAN_TAG_AT);
  localparam logic [COUNT_W-1:0] VLAN_TYPE_LOW_AT = COUNT_W'(VLAN_TAG_AT + 1);
  localparam logic [COUNT_W-1:0] VLAN_LSDU_HIGH_AT = COUNT_W'(VLAN_TAG_AT + 2);
  localparam logic [COUNT_W-1:0] VLAN_LSDU_LOW_AT = COUNT_W'(VLAN_TAG_AT + 3);
  localparam int LSDU_W = 12;
  // Wire bytes of a frame with LSDU size 0, without and with a VLAN tag
  localparam logic [COUNT_W:0] LSDU_WIRE_BASE = (COUNT_W + 1)'(ETH_HDR_BYTES + FCS_BYTES);
  localparam logic [COUNT_W:0] LSDU_WIRE_BASE_VLAN = (COUNT_W + 1)'(ETH_HDR_BYTES + FCS_BYTES
                                                                    + VLAN_TAG_BYTES);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_PREAMBLE,
    ST_DATA,
    ST_END,       // eof waiting for the output register
    ST_DISCARD    // junk or cut frame, wait for rx_dv low
  } state_e;

  function automatic logic [31:0] crc_byte(logic [31:0] crc, logic [7:0] data);
    logic [31:0] value;
    value = crc;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      value = (value >> 1) ^ (CRC_POLY & {32{value[0] ^ data[bit_index]}});
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // INPUT REGISTERS
  // ---------------------------------------------------------------------------
  logic [7:0] rxd_r;
  logic       dv_r;
  logic       er_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rxd_r <= '0;
      dv_r  <= 1'b0;
      er_r  <= 1'b0;
    end else begin
      rxd_r <= i_rxd;
      dv_r  <= i_rx_dv;
      er_r  <= i_rx_er;
    end
  end

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  state_e                 state_r;
  state_e                 state_nxt;
  logic                   sfd_r;
  logic                   sfd_nxt;
  logic     [ FNUM_W-1:0] fnum_count_r;
  logic     [ FNUM_W-1:0] fnum_count_nxt;
  logic     [ FNUM_W-1:0] frame_fnum_r;
  logic     [ FNUM_W-1:0] frame_fnum_nxt;
  logic                   nibble_high_r;  // low nibble of the byte held
  logic                   nibble_high_nxt;
  logic     [        3:0] nibble_low_r;
  logic     [        3:0] nibble_low_nxt;
  logic     [       31:0] crc_r;
  logic     [       31:0] crc_nxt;
  logic     [COUNT_W-1:0] count_r;  // wire bytes of the frame, FCS included, saturating
  logic     [COUNT_W-1:0] count_nxt;
  logic     [       31:0] hold_r;  // last four bytes, oldest in [7:0]
  logic     [       31:0] hold_nxt;
  logic     [ WORD_W-1:0] acc_r;
  logic     [ WORD_W-1:0] acc_nxt;
  logic     [        2:0] acc_count_r;
  logic     [        2:0] acc_count_nxt;
  logic                   first_r;  // no word of the frame sent yet
  logic                   first_nxt;
  logic                   er_seen_r;
  logic                   er_seen_nxt;
  logic                   overflow_r;
  logic                   overflow_nxt;
  logic                   link_lost_r;
  logic                   link_lost_nxt;
  logic     [        7:0] tag_type_high_r;  // first byte of an EtherType
  logic     [        7:0] tag_type_high_nxt;
  logic                   tag_vlan_r;
  logic                   tag_vlan_nxt;
  logic                   tag_hsr_r;
  logic                   tag_hsr_nxt;
  logic     [        3:0] tag_lsdu_high_r;
  logic     [        3:0] tag_lsdu_high_nxt;
  logic                   tag_done_r;  // LSDU size known
  logic                   tag_done_nxt;
  logic     [  COUNT_W:0] tag_wire_r;  // wire bytes the LSDU size stands for
  logic     [  COUNT_W:0] tag_wire_nxt;
  rx_word_t               eof_word_r;  // held in ST_END
  rx_word_t               eof_word_nxt;
  rx_word_t               word_r;
  rx_word_t               word_nxt;
  logic                   word_valid_r;
  logic                   word_valid_nxt;

  logic                   mii;
  logic     [        3:0] nibble;
  logic                   out_free;
  logic                   byte_valid;
  logic     [        7:0] rx_byte;
  logic                   release_byte;
  rx_word_t               data_word;
  rx_word_t               end_word;
  logic     [ WORD_W-1:0] packed_data;
  logic     [ WORD_W-1:0] end_data;

  assign mii      = (i_speed != SPEED_1000);
  assign nibble   = rxd_r[3:0];
  assign out_free = !word_valid_r || i_word_ready;

  // Byte stream after the SFD
  always_comb begin
    byte_valid = 1'b0;
    rx_byte    = rxd_r;
    if (dv_r) begin
      if (!mii) begin
        byte_valid = 1'b1;
      end else if (nibble_high_r) begin
        byte_valid = 1'b1;
        rx_byte    = {nibble, nibble_low_r};
      end
    end
  end

  // Packing of released bytes; bytes past the oversize limit are dropped
  assign release_byte = byte_valid && (count_r >= COUNT_W'(FCS_BYTES))
                      && (count_r < MAX_WIRE_BYTES);

  always_comb begin
    packed_data = acc_r;
    packed_data[8*acc_count_r+:8] = hold_r[7:0];
  end

  always_comb begin
    data_word        = '0;
    data_word.data   = packed_data;
    data_word.sof    = first_r;
    data_word.nbytes = NBYTES_W'(WORD_BYTES);
    data_word.fnum   = frame_fnum_r;
  end

  // End word: lanes past the byte count are cleared
  always_comb begin
    end_data = '0;
    for (int lane = 0; lane < WORD_BYTES; lane++) begin
      if (3'(lane) < acc_count_r) begin
        end_data[8*lane+:8] = acc_r[8*lane+:8];
      end
    end
  end

  always_comb begin
    end_word                  = '0;
    end_word.data             = end_data;
    end_word.sof              = first_r;
    end_word.eof              = 1'b1;
    end_word.nbytes           = NBYTES_W'(acc_count_r);
    end_word.fnum             = frame_fnum_r;
    end_word.status.fcs_err   = (crc_r != CRC_RESIDUE);
    end_word.status.rx_err    = er_seen_r;
    end_word.status.align_err = mii && nibble_high_r;
    end_word.status.runt      = (count_r < MIN_WIRE_BYTES);
    end_word.status.oversize  = (count_r > MAX_WIRE_BYTES);
    end_word.status.trunc     = overflow_r || link_lost_r || !i_enable;
    end_word.status.lsdu_err  = tag_done_r && (tag_wire_r != {1'b0, count_r});
  end

  // ---------------------------------------------------------------------------
  // HSR TAG LSDU CHECK
  // ---------------------------------------------------------------------------
  // Decoded from the released bytes, so FCS bytes never pass for tag bytes
  logic               tag_byte;
  logic [ETYPE_W-1:0] tag_type;
  logic [ LSDU_W-1:0] tag_lsdu;

  assign tag_byte = (state_r == ST_DATA) && i_enable && release_byte;
  assign tag_type = {tag_type_high_r, hold_r[7:0]};
  assign tag_lsdu = {tag_lsdu_high_r, hold_r[7:0]};

  always_comb begin
    tag_type_high_nxt = tag_type_high_r;
    tag_vlan_nxt      = tag_vlan_r;
    tag_hsr_nxt       = tag_hsr_r;
    tag_lsdu_high_nxt = tag_lsdu_high_r;
    tag_done_nxt      = tag_done_r;
    tag_wire_nxt      = tag_wire_r;

    if (sfd_nxt) begin
      tag_vlan_nxt = 1'b0;
      tag_hsr_nxt  = 1'b0;
      tag_done_nxt = 1'b0;
    end else if (tag_byte) begin
      unique case (count_r)
        TYPE_HIGH_AT, VLAN_TYPE_HIGH_AT: begin
          tag_type_high_nxt = hold_r[7:0];
        end
        LSDU_HIGH_AT, VLAN_LSDU_HIGH_AT: begin
          tag_lsdu_high_nxt = hold_r[3:0];
        end
        TYPE_LOW_AT: begin
          tag_vlan_nxt = (tag_type == ETYPE_VLAN);
          tag_hsr_nxt  = (tag_type == ETYPE_HSR);
        end
        VLAN_TYPE_LOW_AT: begin
          if (tag_vlan_r) begin
            tag_hsr_nxt = (tag_type == ETYPE_HSR);
          end
        end
        LSDU_LOW_AT: begin
          if (tag_hsr_r && !tag_vlan_r) begin
            tag_done_nxt = 1'b1;
            tag_wire_nxt = LSDU_WIRE_BASE + (COUNT_W + 1)'(tag_lsdu);
          end
        end
        VLAN_LSDU_LOW_AT: begin
          if (tag_hsr_r && tag_vlan_r) begin
            tag_done_nxt = 1'b1;
            tag_wire_nxt = LSDU_WIRE_BASE_VLAN + (COUNT_W + 1)'(tag_lsdu);
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_type_high_r <= '0;
      tag_vlan_r      <= 1'b0;
      tag_hsr_r       <= 1'b0;
      tag_lsdu_high_r <= '0;
      tag_done_r      <= 1'b0;
      tag_wire_r      <= '0;
    end else begin
      tag_type_high_r <= tag_type_high_nxt;
      tag_vlan_r      <= tag_vlan_nxt;
      tag_hsr_r       <= tag_hsr_nxt;
      tag_lsdu_high_r <= tag_lsdu_high_nxt;
      tag_done_r      <= tag_done_nxt;
      tag_wire_r      <= tag_wire_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // FRAME STATE MACHINE
  // ---------------------------------------------------------------------------
  always_comb begin
    state_nxt       = state_r;
    sfd_nxt         = 1'b0;
    fnum_count_nxt  = fnum_count_r;
    frame_fnum_nxt  = frame_fnum_r;
    nibble_high_nxt = nibble_high_r;
    nibble_low_nxt  = nibble_low_r;
    crc_nxt         = crc_r;
    count_nxt       = count_r;
    hold_nxt        = hold_r;
    acc_nxt         = acc_r;
    acc_count_nxt   = acc_count_r;
    first_nxt       = first_r;
    er_seen_nxt     = er_seen_r;
    overflow_nxt    = overflow_r;
    link_lost_nxt   = link_lost_r;
    eof_word_nxt    = eof_word_r;
    word_nxt        = word_r;
    word_valid_nxt  = word_valid_r && !i_word_ready;

    unique case (state_r)
      ST_IDLE, ST_PREAMBLE: begin
        // rx_er counts from the first preamble byte on, the SFD byte included
        er_seen_nxt = dv_r && (er_r || (state_r == ST_PREAMBLE && er_seen_r));
        if (!dv_r) begin
          state_nxt = ST_IDLE;
        end else if (!i_active || !i_enable) begin
          state_nxt = ST_DISCARD;
        end else if ((!mii && rxd_r == PREAMBLE_BYTE) || (mii && nibble == PREAMBLE_NIBBLE)) begin
          state_nxt = ST_PREAMBLE;
        end else if ((!mii && rxd_r == SFD_BYTE)
                     || (mii && state_r == ST_PREAMBLE && nibble == SFD_NIBBLE)) begin
          state_nxt       = ST_DATA;
          sfd_nxt         = 1'b1;
          frame_fnum_nxt  = fnum_count_r;
          fnum_count_nxt  = fnum_count_r + 1'b1;
          nibble_high_nxt = 1'b0;
          crc_nxt         = '1;
          count_nxt       = '0;
          acc_count_nxt   = '0;
          first_nxt       = 1'b1;
          overflow_nxt    = 1'b0;
          link_lost_nxt   = !i_link_up;
        end else begin
          state_nxt = ST_DISCARD;
        end
      end

      ST_DATA: begin
        // Link loss marks the frame truncated. i_link_up reaches link_lost_r through the
        // synchronizer and this register, so the end word sees the loss only if the link was
        // low for at least 3 receive clock cycles before rx_dv fell (one of them covers a
        // metastable first stage). A later drop leaves the frame to its FCS check.
        link_lost_nxt = link_lost_r || !i_link_up;
        if (!dv_r || !i_enable) begin
          if (out_free) begin
            word_nxt       = end_word;
            word_valid_nxt = 1'b1;
            state_nxt      = dv_r ? ST_DISCARD : ST_IDLE;
          end else begin
            eof_word_nxt = end_word;
            state_nxt    = ST_END;
          end
        end else begin
          er_seen_nxt = er_seen_r || er_r;
          if (mii) begin
            nibble_high_nxt = !nibble_high_r;
            nibble_low_nxt  = nibble;
          end
          if (byte_valid) begin
            crc_nxt   = crc_byte(crc_r, rx_byte);
            count_nxt = (count_r == COUNT_MAX) ? count_r : count_r + 1'b1;
            hold_nxt  = {rx_byte, hold_r[31:8]};
          end
          if (release_byte) begin
            acc_nxt       = packed_data;
            acc_count_nxt = acc_count_r + 1'b1;
            if (acc_count_r == 3'(WORD_BYTES - 1)) begin
              first_nxt = 1'b0;
              if (out_free && !overflow_r) begin
                word_nxt       = data_word;
                word_valid_nxt = 1'b1;
              end else begin
                overflow_nxt = 1'b1;
              end
            end
          end
        end
      end

      ST_END: begin
        if (out_free) begin
          word_nxt       = eof_word_r;
          word_valid_nxt = 1'b1;
          state_nxt      = ST_DISCARD;
        end
      end

      ST_DISCARD: begin
        if (!dv_r) begin
          state_nxt = ST_IDLE;
        end
      end

      default: state_nxt = ST_DISCARD;
    endcase

    // A crossing that drops abandons the frame; the core side closes it.
    if (!i_active) begin
      if (state_r == ST_DATA || state_r == ST_END) begin
        state_nxt = ST_DISCARD;
      end
      sfd_nxt        = 1'b0;
      fnum_count_nxt = '0;
      word_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= ST_DISCARD;
      sfd_r         <= 1'b0;
      fnum_count_r  <= '0;
      frame_fnum_r  <= '0;
      nibble_high_r <= 1'b0;
      nibble_low_r  <= '0;
      crc_r         <= '1;
      count_r       <= '0;
      hold_r        <= '0;
      acc_r         <= '0;
      acc_count_r   <= '0;
      first_r       <= 1'b1;
      er_seen_r     <= 1'b0;
      overflow_r    <= 1'b0;
      link_lost_r   <= 1'b0;
      eof_word_r    <= '0;
      word_r        <= '0;
      word_valid_r  <= 1'b0;
    end else begin
      state_r       <= state_nxt;
      sfd_r         <= sfd_nxt;
      fnum_count_r  <= fnum_count_nxt;
      frame_fnum_r  <= frame_fnum_nxt;
      nibble_high_r <= nibble_high_nxt;
      nibble_low_r  <= nibble_low_nxt;
      crc_r         <= crc_nxt;
      count_r       <= count_nxt;
      hold_r        <= hold_nxt;
      acc_r         <= acc_nxt;
      acc_count_r   <= acc_count_nxt;
      first_r       <= first_nxt;
      er_seen_r     <= er_seen_nxt;
      overflow_r    <= overflow_nxt;
      link_lost_r   <= link_lost_nxt;
      eof_word_r    <= eof_word_nxt;
      word_r        <= word_nxt;
      word_valid_r  <= word_valid_nxt;
    end
  end

  assign o_sfd        = sfd_r;
  assign o_word       = word_r;
  assign o_word_valid = word_valid_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [FNUM_W:0] frames_open;  // SFD events minus eof words, per crossing epoch

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_active) begin
      frames_open <= '0;
    end else begin
      frames_open <= frames_open + (FNUM_W + 1)'(sfd_nxt)
                   - (FNUM_W + 1)'(word_valid_r && i_word_ready && word_r.eof);
    end
  end

  // The SFD is sampled into rxd_r, sfd_r rises one edge later, and the synchronizer
  // takes sfd_r at the next edge. The parser compensates these 2 receive cycles.
  logic [7:0] sfd_sample_r;
  rx_word_t word_held_r;

  always_ff @(posedge i_clk) begin
    sfd_sample_r <= rxd_r;
    word_held_r  <= o_word;
  end

  a_sfd_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sfd_r |-> (mii ? sfd_sample_r[3:0] == SFD_NIBBLE : sfd_sample_r == SFD_BYTE));
  a_sfd_starts_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sfd_r |-> state_r == ST_DATA);
  a_word_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_active && state_r == ST_DATA && release_byte && acc_count_r == 3'(WORD_BYTES - 1)
    |-> out_free);
  a_word_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_active)
    o_word_valid && !i_word_ready |=> o_word_valid && o_word == word_held_r);
  a_one_frame_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_active) frames_open <= 1);
  a_tag_done_hsr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_done_r |-> tag_hsr_r);
  a_nbytes_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_word_valid |-> o_word.nbytes <= NBYTES_W'(WORD_BYTES)
                     && (o_word.eof || o_word.nbytes == NBYTES_W'(WORD_BYTES)));
`endif

endmodule
