// Node table learning from the frames of one ring port.
module bnt_sup_rx
  import bnt_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic      [MAC_W-1:0] i_own_mac,
    /* verilator lint_off UNUSEDSIGNAL */  // only data, sof, eof and the two tag flags are read
    input  rx_word_t              i_word,
    input  logic                  i_word_fire,
    input  hdr_rec_t              i_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  i_hdr_valid,
    input  nt_note_t              i_note,
    input  logic                  i_note_valid,
    output nt_learn_t             o_learn,
    output logic                  o_learn_valid,
    output logic                  o_sup_rx
);

  // The TLV fields are body bytes 4 to 19. With the body at frame byte 14, 18, 20 or 24
  // they lie within frame bytes 18 to 43, which are kept as they pass.
  localparam int CAPTURE_FIRST = 18;
  localparam int CAPTURE_BYTES = 26;
  localparam int TLV_FIRST = 4;
  localparam int TLV_BYTES = 16;
  localparam int BODY_UNTAGGED = 14;
  localparam int WORD_INDEX_W = 3;
  localparam logic [WORD_INDEX_W-1:0] WORD_INDEX_MAX = '1;

  localparam logic [7:0] TLV_PRP_NODE = 8'd20;  // duplicate discard
  localparam logic [7:0] TLV_PRP_NODE_ACCEPT = 8'd21;  // duplicate accept
  localparam logic [7:0] TLV_HSR_NODE = 8'd23;
  localparam logic [7:0] TLV_REDBOX = 8'd30;
  localparam logic [7:0] TLV_MAC_LEN = 8'd6;

  typedef logic [7:0] byte_t;

  // ---------------------------------------------------------------------------
  // WORD CAPTURE
  // ---------------------------------------------------------------------------
  logic  [ WORD_INDEX_W-1:0] word_index_r;
  logic  [ WORD_INDEX_W-1:0] word_index;
  byte_t [CAPTURE_BYTES-1:0] capture_r;
  logic                      sof_fire;
  logic                      eof_fire;

  assign sof_fire   = i_word_fire && i_word.sof;
  assign eof_fire   = i_word_fire && i_word.eof;
  assign word_index = i_word.sof ? '0 : word_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_index_r <= '0;
    end else if (i_word_fire) begin
      word_index_r <= (word_index == WORD_INDEX_MAX) ? word_index : word_index + 1'b1;
    end
  end

  // Every kept byte has a fixed word and lane
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CAPTURE_BYTES; c++) begin
      if (i_word_fire && word_index == WORD_INDEX_W'((CAPTURE_FIRST + c) / WORD_BYTES)) begin
        capture_r[c] <= i_word.data[8*((CAPTURE_FIRST+c)%WORD_BYTES)+:8];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // TAGS OF THE FRAME
  // ---------------------------------------------------------------------------
  logic vlan_r;
  logic hsr_r;
  logic hdr_seen_r;  // header record of the open frame has arrived

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_seen_r <= 1'b0;
    end else if (sof_fire) begin
      hdr_seen_r <= 1'b0;
    end else if (i_hdr_valid) begin
      hdr_seen_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_hdr_valid && !sof_fire) begin
      vlan_r <= i_hdr.vlan;
      hsr_r  <= i_hdr.hsr;
    end
  end

  // ---------------------------------------------------------------------------
  // TLV FIELDS
  // ---------------------------------------------------------------------------
  // In the cycle after the eof word the fields are picked from the kept bytes by the
  // tags and checked, and the results wait for the note.
  byte_t [TLV_BYTES-1:0] tlv;
  logic  [    MAC_W-1:0] mac_a;
  logic  [    MAC_W-1:0] redbox_mac;
  logic                  end_r;

  always_comb begin
    for (int k = 0; k < TLV_BYTES; k++) begin
      unique case ({
        vlan_r, hsr_r
      })
        2'b00: tlv[k] = capture_r[BODY_UNTAGGED+TLV_FIRST-CAPTURE_FIRST+k];
        2'b10: tlv[k] = capture_r[BODY_UNTAGGED+VLAN_TAG_BYTES+TLV_FIRST-CAPTURE_FIRST+k];
        2'b01: tlv[k] = capture_r[BODY_UNTAGGED+HSR_TAG_BYTES+TLV_FIRST-CAPTURE_FIRST+k];
        default: begin
          tlv[k] = capture_r[BODY_UNTAGGED+VLAN_TAG_BYTES+HSR_TAG_BYTES+TLV_FIRST-CAPTURE_FIRST+k];
        end
      endcase
    end
    for (int k = 0; k < MAC_W / 8; k++) begin
      mac_a[MAC_W-8-8*k+:8]      = tlv[2+k];
      redbox_mac[MAC_W-8-8*k+:8] = tlv[10+k];
    end
  end

  logic             pending_r;  // fields of the last ended frame not yet noted
  logic             hold_hdr_r;
  logic             hold_tlv1_ok_r;
  logic             hold_hsr_node_r;
  logic             hold_tlv2_ok_r;
  logic             hold_redbox_r;  // RedBoxMacAddress equals MacAddressA
  logic [MAC_W-1:0] hold_mac_r;

  always_ff @(posedge i_clk) begin
    if (end_r) begin
      hold_hdr_r <= hdr_seen_r;
      hold_tlv1_ok_r  <= tlv[0] inside {TLV_PRP_NODE, TLV_PRP_NODE_ACCEPT, TLV_HSR_NODE}
                      && tlv[1] == TLV_MAC_LEN;
      hold_hsr_node_r <= tlv[0] == TLV_HSR_NODE;
      hold_tlv2_ok_r <= tlv[8] == TLV_REDBOX && tlv[9] == TLV_MAC_LEN;
      hold_redbox_r <= redbox_mac == mac_a;
      hold_mac_r <= mac_a;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_r     <= 1'b0;
      pending_r <= 1'b0;
    end else begin
      end_r <= eof_fire;
      if (end_r) begin
        pending_r <= 1'b1;
      end else if (i_note_valid) begin
        pending_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LEARN
  // ---------------------------------------------------------------------------
  logic       sup_ok;
  logic       own;
  node_type_e sup_type;
  nt_learn_t  learn_r;
  logic       learn_valid_r;
  logic       sup_rx_r;

  assign sup_ok = i_note.sup && hold_tlv1_ok_r;
  assign own    = (sup_ok ? hold_mac_r : i_note.sa) == i_own_mac;

  always_comb begin
    if (hold_tlv2_ok_r) begin
      sup_type = hold_redbox_r ? NODE_REDBOX : NODE_VDAN;
    end else begin
      sup_type = hold_hsr_node_r ? NODE_DANH : NODE_DANP;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_note_valid) begin
      learn_r.mac       <= sup_ok ? hold_mac_r : i_note.sa;
      learn_r.node_type <= sup_ok ? sup_type : (i_note.prp ? NODE_DANP : NODE_DANH);
      learn_r.sup       <= sup_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      learn_valid_r <= 1'b0;
      sup_rx_r      <= 1'b0;
    end else begin
      learn_valid_r <= i_note_valid && !own;
      sup_rx_r      <= i_note_valid && sup_ok && !own;
    end
  end

  assign o_learn       = learn_r;
  assign o_learn_valid = learn_valid_r;
  assign o_sup_rx      = sup_rx_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_note_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_note_valid |-> pending_r && !end_r)
  else $error("node table note without an ended frame waiting for it");

  a_note_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_note_valid |-> hold_hdr_r)
  else $error("node table note for a frame that had no header record");

  a_never_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_learn_valid |-> o_learn.mac != $past(
      i_own_mac
  ))
  else $error("OWN_MAC learned");

  a_sup_rx_learn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sup_rx |-> o_learn_valid && o_learn.sup)
  else $error("SUP_RX without a supervision learn");
`endif

endmodule
