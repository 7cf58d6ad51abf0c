// Transmit MAC in the transmit clock domain: preamble, data, FCS and gap on GMII or MII.
module bnt_tx_gmii
  import bnt_pkg::*;
#(
    parameter int LEVEL_W = 4
) (
    input  logic                    i_tx_clk,
    input  logic                    i_tx_rst_n,
    input  logic                    i_active,      // crossing up, else the frame is cut
    input  logic                    i_enable,      // synchronized
    input  speed_e                  i_speed,       // synchronized, changed only while disabled
    input  mac_word_t               i_word,        // FIFO head
    input  logic                    i_cut,         // the head's frame is a cut-through copy
    input  logic                    i_word_valid,
    output logic                    o_word_ready,
    input  logic      [LEVEL_W-1:0] i_level,
    output logic      [        7:0] o_txd,
    output logic                    o_tx_en,
    output logic                    o_tx_er,
    output logic                    o_start,       // high in the cycle before tx_en rises
    output logic                    o_skip,        // a frame dropped before its start
    output logic                    o_underrun,
    output logic                    o_bad,         // FCS inverted other than by an underrun
    output logic                    o_end,         // last FCS byte out, or a frame dropped by rule
    output logic                    o_cut_good,    // a cut-through copy ended good on the wire
    output logic                    o_cut_bad      // a cut-through copy ended bad or never started
);

  localparam int COUNT_W = 4;
  localparam int LANE_W = 3;
  localparam logic [COUNT_W-1:0] PREAMBLE_LAST = COUNT_W'(7);  // 7 x 0x55, then the SFD
  localparam logic [COUNT_W-1:0] FCS_LAST = COUNT_W'(FCS_BYTES - 1);
  localparam logic [COUNT_W-1:0] GAP_LAST = COUNT_W'(11);  // 12 byte times
  localparam logic [7:0] PREAMBLE_BYTE = 8'h55;
  localparam logic [7:0] SFD_BYTE = 8'hD5;
  localparam logic [31:0] CRC_POLY = 32'hEDB88320;  // reflected
  localparam logic [LEVEL_W-1:0] START_LEVEL = LEVEL_W'(2);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_PREAMBLE,
    ST_DATA,
    ST_FCS,
    ST_GAP
  } state_e;

  function automatic logic [31:0] crc_byte(logic [31:0] crc, logic [7:0] data);
    logic [31:0] value;
    value = crc;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      value = (value >> 1) ^ ((value[0] ^ data[bit_index]) ? CRC_POLY : 32'h0);
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  state_e                  state_r;
  state_e                  state_nxt;
  logic      [COUNT_W-1:0] count_r;
  logic      [COUNT_W-1:0] count_nxt;
  logic                    half_r;  // second nibble of a byte at MII speeds
  logic                    half_nxt;
  mac_word_t               word_r;
  mac_word_t               word_nxt;
  logic      [ LANE_W-1:0] lane_r;
  logic      [ LANE_W-1:0] lane_nxt;
  logic                    bad_r;  // FCS goes out inverted
  logic                    bad_nxt;
  logic      [       31:0] crc_r;
  logic      [       31:0] crc_nxt;
  logic                    drop_r;  // discarding the rest of an aborted frame
  logic                    drop_nxt;
  logic                    cut_r;  // the frame on the wire is a cut-through copy
  logic      [        7:0] txd_r;
  logic                    tx_en_r;
  logic                    tx_er_r;

  logic                    gmii;
  logic                    slot_end;
  logic                    start;
  state_e                  slot_state;
  logic      [        7:0] slot_byte;
  logic      [       31:0] fcs;
  logic                    head_zero_eof;
  logic                    word_done;
  logic                    tx_en_nxt;
  logic      [        7:0] txd_nxt;
  logic                    tx_er_nxt;

  assign gmii = i_speed == SPEED_1000;
  assign slot_end = gmii || half_r;
  assign head_zero_eof = i_word.eof && (i_word.nbytes == '0);
  assign word_done = ({1'b0, lane_r} + NBYTES_W'(1)) >= word_r.nbytes;

  // A frame starts once two words are queued or its eof word is in, so the first word
  // goes out in the same cycle as the start decision to save a cycle of latency.
  assign start = i_active && (state_r == ST_IDLE) && !drop_r && i_enable && i_word_valid &&
      i_word.sof && ((i_level >= START_LEVEL) || i_word.eof);
  assign slot_state = start ? ST_PREAMBLE : state_r;

  // ---------------------------------------------------------------------------
  // BYTE OF THE SLOT
  // ---------------------------------------------------------------------------
  assign fcs = bad_r ? crc_r : ~crc_r;

  always_comb begin
    slot_byte = '0;
    case (slot_state)
      ST_PREAMBLE: slot_byte = (count_r == PREAMBLE_LAST) ? SFD_BYTE : PREAMBLE_BYTE;
      ST_DATA:     slot_byte = word_r.data[8*lane_r+:8];
      ST_FCS:      slot_byte = fcs[8*count_r[1:0]+:8];
      default:     slot_byte = '0;
    endcase
  end

  always_comb begin
    tx_en_nxt = i_active && ((slot_state == ST_PREAMBLE) || (slot_state == ST_DATA) ||
                             (slot_state == ST_FCS));
    txd_nxt = '0;
    if (tx_en_nxt) begin
      txd_nxt = gmii ? slot_byte : {4'h0, half_r ? slot_byte[7:4] : slot_byte[3:0]};
    end
    tx_er_nxt = tx_en_nxt && (slot_state == ST_FCS) && (count_r == FCS_LAST) && bad_r;
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  always_comb begin
    state_nxt    = state_r;
    count_nxt    = count_r;
    half_nxt     = 1'b0;
    word_nxt     = word_r;
    lane_nxt     = lane_r;
    bad_nxt      = bad_r;
    crc_nxt      = crc_r;
    drop_nxt     = drop_r;
    o_word_ready = 1'b0;
    o_underrun   = 1'b0;
    o_bad        = 1'b0;

    if (slot_state != ST_IDLE) begin
      half_nxt = !gmii && !half_r;
    end

    // discard
    if ((slot_state == ST_IDLE) || (slot_state == ST_FCS) || (slot_state == ST_GAP)) begin
      if (drop_r) begin
        if (i_word_valid && i_word.sof) begin
          drop_nxt = 1'b0;
        end else if (i_word_valid) begin
          o_word_ready = 1'b1;
          drop_nxt     = !i_word.eof;
        end
      end else if ((slot_state == ST_IDLE) && i_word_valid && (!i_enable || !i_word.sof)) begin
        o_word_ready = 1'b1;
      end
    end

    case (slot_state)
      ST_PREAMBLE: begin
        state_nxt = ST_PREAMBLE;
        if (start) begin
          o_word_ready = 1'b1;
          word_nxt     = i_word;
          lane_nxt     = '0;
          bad_nxt      = 1'b0;
          crc_nxt      = '1;
          count_nxt    = '0;
        end
        if (slot_end) begin
          count_nxt = count_r + COUNT_W'(1);
          if (!i_enable) begin
            // No frame byte is out yet, so tx_en simply drops.
            state_nxt = ST_GAP;
            count_nxt = '0;
            half_nxt  = 1'b0;
            drop_nxt  = !word_r.eof;
          end else if (count_r == PREAMBLE_LAST) begin
            state_nxt = ST_DATA;
            count_nxt = '0;
          end
        end
      end

      ST_DATA: begin
        if (slot_end) begin
          crc_nxt  = crc_byte(crc_r, slot_byte);
          lane_nxt = lane_r + LANE_W'(1);
          if (!word_done) begin
            if (!i_enable) begin
              state_nxt = ST_FCS;
              count_nxt = '0;
              bad_nxt   = 1'b1;
              drop_nxt  = !word_r.eof;
              o_bad     = 1'b1;
            end
          end else if (word_r.eof) begin
            state_nxt = ST_FCS;
            count_nxt = '0;
            bad_nxt   = word_r.bad;
            o_bad     = word_r.bad;
          end else if (i_enable && i_word_valid && !i_word.sof) begin
            o_word_ready = 1'b1;
            word_nxt     = i_word;
            lane_nxt     = '0;
            if (head_zero_eof) begin
              state_nxt = ST_FCS;
              count_nxt = '0;
              bad_nxt   = i_word.bad;
              o_bad     = i_word.bad;
            end
          end else begin
            // Underrun, or the frame lost its end. Close it bad at once and drop the
            // rest of its words when they come. A copy cut short this way counts as an
            // underrun only, even when its bad end word arrives later, so that a
            // cut-through copy ended by the writer stall timeout is counted once.
            state_nxt  = ST_FCS;
            count_nxt  = '0;
            bad_nxt    = 1'b1;
            drop_nxt   = !(i_word_valid && i_word.sof);
            o_underrun = i_enable;
            o_bad      = !i_enable;
          end
        end
      end

      ST_FCS: begin
        if (slot_end) begin
          count_nxt = count_r + COUNT_W'(1);
          if (count_r == FCS_LAST) begin
            state_nxt = ST_GAP;
            count_nxt = '0;
          end
        end
      end

      ST_GAP: begin
        if (slot_end) begin
          count_nxt = count_r + COUNT_W'(1);
          if (count_r == GAP_LAST) begin
            state_nxt = ST_IDLE;
            count_nxt = '0;
          end
        end
      end

      default: begin
        state_nxt = ST_IDLE;
        count_nxt = '0;
      end
    endcase

    // Crossing down: cut the frame on the wire and keep the gap before the next one.
    if (!i_active) begin
      state_nxt    = ST_GAP;
      count_nxt    = '0;
      half_nxt     = 1'b0;
      drop_nxt     = 1'b0;
      o_word_ready = 1'b0;
      o_underrun   = 1'b0;
      o_bad        = 1'b0;
    end
  end

  always_ff @(posedge i_tx_clk) begin
    if (!i_tx_rst_n) begin
      state_r <= ST_GAP;
      count_r <= '0;
      half_r  <= 1'b0;
      bad_r   <= 1'b0;
      drop_r  <= 1'b0;
      cut_r   <= 1'b0;
      lane_r  <= '0;
      txd_r   <= '0;
      tx_en_r <= 1'b0;
      tx_er_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      count_r <= count_nxt;
      half_r  <= half_nxt;
      bad_r   <= bad_nxt;
      drop_r  <= drop_nxt;
      lane_r  <= lane_nxt;
      if (start) begin
        cut_r <= i_cut;
      end
      txd_r   <= txd_nxt;
      tx_en_r <= tx_en_nxt;
      tx_er_r <= tx_er_nxt;
    end
  end

  always_ff @(posedge i_tx_clk) begin
    word_r <= word_nxt;
    crc_r  <= crc_nxt;
  end

  assign o_txd = txd_r;
  assign o_tx_en = tx_en_r;
  assign o_tx_er = tx_er_r;
  assign o_start = start;
  assign o_skip = i_active && !drop_r && (state_r == ST_IDLE) && i_word_valid && i_word.sof &&
      !i_enable;

  // A frame ends once its last FCS byte is on the wire, so a frame cut by the crossing
  // in its FCS gives no end. A disable in the preamble or before the start drops it.
  assign o_end = o_skip || (i_active && slot_end && (((state_r == ST_FCS) && (count_r == FCS_LAST))
      || ((state_r == ST_PREAMBLE) && !i_enable)));

  // CUT-THROUGH VERDICT
  // A cut-through copy is good only once its last FCS byte is out uninverted. One dropped
  // in its preamble or before its start never left.
  logic frame_end;
  logic sent_good;

  assign frame_end  = o_end && !o_skip;
  assign sent_good  = (state_r == ST_FCS) && !bad_r;
  assign o_cut_good = frame_end && cut_r && sent_good;
  assign o_cut_bad  = (frame_end && cut_r && !sent_good) || (o_skip && i_cut);

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_mii_upper_zero :
  assert property (@(posedge i_tx_clk) disable iff (!i_tx_rst_n)
    (i_speed != SPEED_1000) |=> (o_txd[7:4] == 4'h0));
  a_er_with_en :
  assert property (@(posedge i_tx_clk) disable iff (!i_tx_rst_n) o_tx_er |-> o_tx_en);
  a_en_low_when_down :
  assert property (@(posedge i_tx_clk) disable iff (!i_tx_rst_n) !i_active |=> !o_tx_en);
  a_pop_valid :
  assert property (@(posedge i_tx_clk) disable iff (!i_tx_rst_n) o_word_ready |-> i_word_valid);
  a_start_idle :
  assert property (@(posedge i_tx_clk) disable iff (!i_tx_rst_n) start |-> !o_tx_en);
  a_skip_pops :
  assert property (@(posedge i_tx_clk) disable iff (!i_tx_rst_n) o_skip |-> o_word_ready);
  a_sof_pop_start_or_skip :
  assert property (@(posedge i_tx_clk) disable iff (!i_tx_rst_n)
    o_word_ready && i_word.sof |-> start || o_skip);
  a_first_word_bytes :
  assert property (@(posedge i_tx_clk) disable iff (!i_tx_rst_n) start |-> i_word.nbytes != '0);
  a_one_end_event :
  assert property (@(posedge i_tx_clk) disable iff (!i_tx_rst_n) !(o_bad && o_underrun));
  // The checks across an edge start only with the reset seen high, because a reset of
  // one edge is released at the edge that samples it.
  a_bad_closes_frame :
  assert property (@(posedge i_tx_clk) disable iff (!i_tx_rst_n)
    i_tx_rst_n && o_bad |=> (state_r == ST_FCS) && bad_r);
  a_end_not_start :
  assert property (@(posedge i_tx_clk) disable iff (!i_tx_rst_n) !(o_end && start));
  a_end_closes_frame :
  assert property (@(posedge i_tx_clk) disable iff (!i_tx_rst_n)
    i_tx_rst_n && o_end && !o_skip |=> state_r == ST_GAP);
  a_underrun_only_cut :
  assert property (@(posedge i_tx_clk) disable iff (!i_tx_rst_n) o_underrun |-> cut_r);
  a_one_cut_verdict :
  assert property (@(posedge i_tx_clk) disable iff (!i_tx_rst_n) !(o_cut_good && o_cut_bad));
  a_gap_after_frame :
  assert property (@(posedge i_tx_clk) disable iff (!i_tx_rst_n)
    o_tx_en && (state_r == ST_GAP) |=> !o_tx_en);
`endif

endmodule
