// Local frame generator: PTP and supervision frames built from request records.
module bnt_frame_gen
  import bnt_pkg::*;
  import bnt_ptp_pkg::*;
  import bnt_cfg_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // shared record, only the own address is used
    input  cfg_t                       i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [NUM_GEN_REQ-1:0] i_req_valid,
    output logic     [NUM_GEN_REQ-1:0] o_req_ready,
    input  gen_req_t [NUM_GEN_REQ-1:0] i_req,
    output ptp_ctx_t                   o_req_ctx,     // context taken, with the ready
    input  logic                       i_ctx_avail,   // bnt_tc o_ctx_avail[PORT_LOCAL]
    input  ptp_ctx_t                   i_ctx_next,
    output logic                       o_ctx_take,
    output gen_ctx_t                   o_ctx_data,
    output rx_word_t                   o_word,        // local writer of the buffer
    output logic                       o_word_valid,
    input  logic                       i_word_ready,
    output hdr_rec_t                   o_hdr,         // local ingress records to bnt_fwd
    output logic                       o_hdr_valid,
    output eof_rec_t                   o_eof,
    output logic                       o_eof_valid,
    output logic                       o_frame,       // one strobe per frame written
    output logic                       o_sup_open     // supervision frame not yet settled
);

  localparam int WORD_IDX_W = 4;
  localparam int TAIL_BYTES = 20;  // PTP bytes 44 to 63, after the message timestamp
  localparam int SUP_BODY_BYTES = BODY_W / 8;
  localparam int ETH_HDR_BYTES = 14;
  localparam logic [7:0] PTP_VERSION = 8'h02;
  localparam logic [7:0] LOG_INTERVAL_NONE = 8'h7F;
  localparam logic [MAC_W-1:0] SUPERVISION_MAC = 48'h01_15_4E_00_01_00;
  // Time from the end record of a supervision frame to the reservation of its copies
  localparam int SUP_SETTLE_CYCLES = 128;
  localparam int SETTLE_W = $clog2(SUP_SETTLE_CYCLES + 1);

  // message and frame lengths
  localparam logic [15:0] LEN_SYNC = 16'd44;
  localparam logic [15:0] LEN_ANNOUNCE = 16'd64;
  localparam logic [15:0] LEN_PDELAY = 16'd54;
  localparam logic [LEN_W-1:0] FRAME_SHORT = LEN_W'(MIN_FRAME_BYTES);  // Sync, Follow_Up, supervision
  localparam logic [LEN_W-1:0] FRAME_PDELAY = LEN_W'(68);
  localparam logic [LEN_W-1:0] FRAME_ANNOUNCE = LEN_W'(78);

  // controlField
  localparam logic [7:0] CONTROL_SYNC = 8'd0;
  localparam logic [7:0] CONTROL_FOLLOW_UP = 8'd2;
  localparam logic [7:0] CONTROL_OTHER = 8'd5;

  typedef logic [7:0] byte_t;

  // Byte k of a field sent most significant byte first
  function automatic byte_t field_byte(logic [BODY_W-1:0] field, int bytes, int k);
    return field[8*(bytes-1-k)+:8];
  endfunction

  // Frame constants derived from the kind at the accept, so the word muxes stay shallow
  typedef struct packed {
    logic                  sup;
    logic [MAC_W-1:0]      da;
    logic [3:0]            msg_type;
    logic [15:0]           msg_len;
    logic [7:0]            control;
    logic [7:0]            log_interval;
    logic [LEN_W-1:0]      len;
    logic [WORD_IDX_W-1:0] last_word;
    logic [NBYTES_W-1:0]   last_nbytes;
    frame_class_e          cls;
  } frame_info_t;

  // ---------------------------------------------------------------------------
  // ROUND ROBIN ARBITER
  // ---------------------------------------------------------------------------
  logic     [NUM_GEN_REQ-1:0] eligible;
  logic     [NUM_GEN_REQ-1:0] upper_r;  // requesters after the last one served
  logic     [NUM_GEN_REQ-1:0] masked;
  logic     [NUM_GEN_REQ-1:0] pick;
  logic     [NUM_GEN_REQ-1:0] grant;
  logic                       busy_r;
  logic                       accept;
  gen_req_t                   grant_req;

  always_comb begin
    for (int i = 0; i < NUM_GEN_REQ; i++) begin
      eligible[i] = i_req_valid[i] && (!i_req[i].ctx_want || i_ctx_avail);
    end
  end

  // Lowest eligible index after the last grant, else the lowest eligible index
  assign masked = eligible & upper_r;
  assign pick   = (masked != '0) ? masked : eligible;
  assign grant  = pick & ~(pick - NUM_GEN_REQ'(1));
  assign accept = (grant != '0) && !busy_r;

  always_comb begin
    grant_req = '0;
    for (int i = 0; i < NUM_GEN_REQ; i++) begin
      grant_req = grant_req | (grant[i] ? i_req[i] : '0);
    end
  end

  assign o_req_ready = accept ? grant : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upper_r <= '0;
    end else if (accept) begin
      upper_r <= ~(grant | (grant - NUM_GEN_REQ'(1)));
    end
  end

  // ---------------------------------------------------------------------------
  // CONTEXT
  // ---------------------------------------------------------------------------
  frame_info_t info;

  assign o_req_ctx  = i_ctx_next;
  assign o_ctx_take = accept && grant_req.ctx_want;

  always_comb begin
    o_ctx_data            = grant_req.ctx_data;
    o_ctx_data.msg_type   = info.msg_type;
    o_ctx_data.hdr_offset = 6'(ETH_HDR_BYTES);
  end

  // ---------------------------------------------------------------------------
  // FRAME CONSTANTS
  // ---------------------------------------------------------------------------
  always_comb begin
    info              = '0;
    info.da           = PTP_MCAST_MAC;
    info.control      = CONTROL_OTHER;
    info.log_interval = grant_req.log_interval;
    unique case (grant_req.kind)
      GEN_SYNC: begin
        info.msg_type = PTP_SYNC;
        info.msg_len  = LEN_SYNC;
        info.control  = CONTROL_SYNC;
        info.len      = FRAME_SHORT;
        info.cls      = CLASS_PTP_EVENT;
      end
      GEN_FOLLOW_UP: begin
        info.msg_type = PTP_FOLLOW_UP;
        info.msg_len  = LEN_SYNC;
        info.control  = CONTROL_FOLLOW_UP;
        info.len      = FRAME_SHORT;
        info.cls      = CLASS_PTP_GENERAL;
      end
      GEN_ANNOUNCE: begin
        info.msg_type = PTP_ANNOUNCE;
        info.msg_len  = LEN_ANNOUNCE;
        info.len      = FRAME_ANNOUNCE;
        info.cls      = CLASS_PTP_GENERAL;
      end
      GEN_PDELAY_REQ: begin
        info.da       = PDELAY_MCAST_MAC;
        info.msg_type = PTP_PDELAY_REQ;
        info.msg_len  = LEN_PDELAY;
        info.len      = FRAME_PDELAY;
        info.cls      = CLASS_PDELAY;
      end
      GEN_PDELAY_RESP: begin
        info.da           = PDELAY_MCAST_MAC;
        info.msg_type     = PTP_PDELAY_RESP;
        info.msg_len      = LEN_PDELAY;
        info.log_interval = LOG_INTERVAL_NONE;
        info.len          = FRAME_PDELAY;
        info.cls          = CLASS_PDELAY;
      end
      GEN_PDELAY_RESP_FU: begin
        info.da           = PDELAY_MCAST_MAC;
        info.msg_type     = PTP_PDELAY_RESP_FU;
        info.msg_len      = LEN_PDELAY;
        info.log_interval = LOG_INTERVAL_NONE;
        info.len          = FRAME_PDELAY;
        info.cls          = CLASS_PDELAY;
      end
      default: begin  // GEN_SUPERVISION
        info.sup = 1'b1;
        info.da  = SUPERVISION_MAC;
        info.len = FRAME_SHORT;
        info.cls = CLASS_SUPERVISION;
      end
    endcase
    info.last_word   = WORD_IDX_W'((info.len - LEN_W'(1)) >> 3);
    info.last_nbytes = NBYTES_W'(info.len - {info.last_word, 3'd0});
  end

  // ---------------------------------------------------------------------------
  // FRAME RECORD
  // ---------------------------------------------------------------------------
  // The bytes after the message timestamp are requestingPortIdentity for the responses,
  // the Announce body, or zero (reserved bytes of Pdelay_Req and padding).
  /* verilator lint_off UNUSEDSIGNAL */  // class, kind, egress and context data serve the accept only
  frame_info_t                         info_r;
  gen_req_t                            req_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [  TAIL_BYTES-1:0][7:0] tail_r;
  logic        [TAIL_BYTES*8-1:0]      tail_nxt;
  logic        [       MAC_W-1:0]      sa_r;
  logic        [  WORD_IDX_W-1:0]      word_idx_r;
  logic                                load;
  logic                                load_last;

  always_comb begin
    tail_nxt = '0;
    unique case (grant_req.kind)
      GEN_ANNOUNCE: tail_nxt = grant_req.body;
      GEN_PDELAY_RESP, GEN_PDELAY_RESP_FU: begin
        tail_nxt = {grant_req.req_port_id, (TAIL_BYTES * 8 - PORT_ID_W)'(0)};
      end
      default: tail_nxt = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      info_r <= info;
      req_r  <= grant_req;
      sa_r   <= i_cfg.own_mac;
      for (int k = 0; k < TAIL_BYTES; k++) begin
        tail_r[k] <= field_byte(tail_nxt, TAIL_BYTES, k);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // WORD MUXES
  // ---------------------------------------------------------------------------
  byte_t [WORD_BYTES-1:0] lane;
  byte_t [SUP_BODY_BYTES-1:0] sup_body;
  byte_t [5:0] da_byte;
  byte_t [5:0] sa_byte;
  byte_t [7:0] cf_byte;
  byte_t [9:0] port_id_byte;
  byte_t [5:0] sec_byte;
  byte_t [3:0] ns_byte;
  logic [15:0] flags;

  always_comb begin
    for (int k = 0; k < 6; k++) begin
      da_byte[k]  = info_r.da[8*(5-k)+:8];
      sa_byte[k]  = sa_r[8*(5-k)+:8];
      sec_byte[k] = req_r.ts.sec[8*(5-k)+:8];
    end
    for (int k = 0; k < 8; k++) begin
      cf_byte[k] = req_r.cf[8*(7-k)+:8];
    end
    for (int k = 0; k < 10; k++) begin
      port_id_byte[k] = req_r.src_port_id[8*(9-k)+:8];
    end
    for (int k = 0; k < 4; k++) begin
      ns_byte[k] = req_r.ts.ns[8*(3-k)+:8];
    end
    for (int k = 0; k < SUP_BODY_BYTES; k++) begin
      sup_body[k] = field_byte(req_r.body, SUP_BODY_BYTES, k);
    end
    flags = req_r.flags | (16'(req_r.two_step) << PTP_TWO_STEP_BIT);
  end

  always_comb begin
    lane = '0;
    unique case (word_idx_r)
      // DA, SA
      4'd0: begin
        for (int k = 0; k < 6; k++) lane[k] = da_byte[k];
        lane[6] = sa_byte[0];
        lane[7] = sa_byte[1];
      end
      // SA, EtherType, messageType, versionPTP
      4'd1: begin
        for (int k = 0; k < 4; k++) lane[k] = sa_byte[k+2];
        if (info_r.sup) begin
          lane[4] = ETYPE_PRP_SUP[15:8];
          lane[5] = ETYPE_PRP_SUP[7:0];
          lane[6] = sup_body[0];
          lane[7] = sup_body[1];
        end else begin
          lane[4] = ETYPE_PTP[15:8];
          lane[5] = ETYPE_PTP[7:0];
          lane[6] = {4'h0, info_r.msg_type};
          lane[7] = PTP_VERSION;
        end
      end
      // messageLength, domainNumber, flagField, correctionField
      4'd2: begin
        if (info_r.sup) begin
          for (int k = 0; k < 8; k++) lane[k] = sup_body[k+2];
        end else begin
          lane[0] = info_r.msg_len[15:8];
          lane[1] = info_r.msg_len[7:0];
          lane[2] = req_r.domain;
          lane[4] = flags[15:8];
          lane[5] = flags[7:0];
          lane[6] = cf_byte[0];
          lane[7] = cf_byte[1];
        end
      end
      // correctionField, reserved
      4'd3: begin
        if (info_r.sup) begin
          for (int k = 0; k < 8; k++) lane[k] = sup_body[k+10];
        end else begin
          for (int k = 0; k < 6; k++) lane[k] = cf_byte[k+2];
        end
      end
      // reserved, sourcePortIdentity
      4'd4: begin
        if (info_r.sup) begin
          lane[0] = sup_body[18];
          lane[1] = sup_body[19];
        end else begin
          for (int k = 0; k < 6; k++) lane[k+2] = port_id_byte[k];
        end
      end
      // sourcePortIdentity, sequenceId, controlField, logMessageInterval
      4'd5: begin
        if (!info_r.sup) begin
          for (int k = 0; k < 4; k++) lane[k] = port_id_byte[k+6];
          lane[4] = req_r.seq_id[15:8];
          lane[5] = req_r.seq_id[7:0];
          lane[6] = info_r.control;
          lane[7] = info_r.log_interval;
        end
      end
      // message timestamp
      4'd6: begin
        if (!info_r.sup) begin
          for (int k = 0; k < 6; k++) lane[k] = sec_byte[k];
          lane[6] = ns_byte[0];
          lane[7] = ns_byte[1];
        end
      end
      4'd7: begin
        if (!info_r.sup) begin
          lane[0] = ns_byte[2];
          lane[1] = ns_byte[3];
          for (int k = 0; k < 6; k++) lane[k+2] = tail_r[k];
        end
      end
      4'd8: begin
        for (int k = 0; k < 8; k++) lane[k] = tail_r[k+6];
      end
      4'd9: begin
        for (int k = 0; k < 6; k++) lane[k] = tail_r[k+14];
      end
      default: lane = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // WORD OUTPUT
  // ---------------------------------------------------------------------------
  rx_word_t             word_r;
  logic                 word_valid_r;
  logic                 word_fire;
  logic     [LEN_W-1:0] eof_len_r;
  logic                 last_sup_r;  // last word belongs to a supervision frame

  assign word_fire = word_valid_r && i_word_ready;
  assign load      = busy_r && (!word_valid_r || word_fire);
  assign load_last = load && word_idx_r == info_r.last_word;

  always_ff @(posedge i_clk) begin
    if (load) begin
      word_r.data   <= lane;
      word_r.sof    <= word_idx_r == '0;
      word_r.eof    <= load_last;
      word_r.nbytes <= load_last ? info_r.last_nbytes : NBYTES_W'(WORD_BYTES);
      word_r.fnum   <= '0;
      word_r.status <= '0;
    end
    if (load_last) begin
      eof_len_r  <= info_r.len;
      last_sup_r <= info_r.sup;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r       <= 1'b0;
      word_idx_r   <= '0;
      word_valid_r <= 1'b0;
    end else begin
      if (accept) begin
        busy_r     <= 1'b1;
        word_idx_r <= '0;
      end else if (load) begin
        busy_r     <= !load_last;
        word_idx_r <= word_idx_r + WORD_IDX_W'(1);
      end
      if (load) begin
        word_valid_r <= 1'b1;
      end else if (word_fire) begin
        word_valid_r <= 1'b0;
      end
    end
  end

  assign o_word       = word_r;
  assign o_word_valid = word_valid_r;

  // ---------------------------------------------------------------------------
  // HEADER AND END RECORDS
  // ---------------------------------------------------------------------------
  // Local frames carry no ingress timestamp. ts_valid is set so that the forwarding
  // engine does not take an own Sync for a frame whose SFD pairing failed.
  hdr_rec_t hdr_r;
  logic     hdr_valid_r;
  logic     eof_valid_r;
  hdr_rec_t hdr_nxt;

  always_comb begin
    hdr_nxt           = '0;
    hdr_nxt.port      = PORT_LOCAL;
    hdr_nxt.da        = info.da;
    hdr_nxt.sa        = i_cfg.own_mac;
    hdr_nxt.etype     = info.sup ? ETYPE_PRP_SUP : ETYPE_PTP;
    hdr_nxt.cls       = info.cls;
    hdr_nxt.two_step  = !info.sup && grant_req.two_step;
    hdr_nxt.ptp_msg   = info.sup ? 4'h0 : info.msg_type;
    hdr_nxt.ts_valid  = 1'b1;
    hdr_nxt.ctx_valid = grant_req.ctx_want;
    hdr_nxt.ctx       = grant_req.ctx_want ? i_ctx_next : '0;
    hdr_nxt.egress    = grant_req.egress;
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      hdr_r <= hdr_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_valid_r <= 1'b0;
      eof_valid_r <= 1'b0;
    end else begin
      hdr_valid_r <= word_fire && word_r.sof;
      eof_valid_r <= word_fire && word_r.eof;
    end
  end

  always_comb begin
    o_eof        = '0;
    o_eof.port   = PORT_LOCAL;
    o_eof.len    = eof_len_r;
    o_eof.status = '0;
  end

  assign o_hdr       = hdr_r;
  assign o_hdr_valid = hdr_valid_r;
  assign o_eof_valid = eof_valid_r;
  assign o_frame     = eof_valid_r;

  // ---------------------------------------------------------------------------
  // SUPERVISION SETTLE
  // ---------------------------------------------------------------------------
  // A supervision frame stays open from its accept until the settle time after its end
  // record. A second one accepted meanwhile stops the count, and its own end restarts it.
  logic                sup_open_r;
  logic                settle_on_r;
  logic [SETTLE_W-1:0] settle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sup_open_r  <= 1'b0;
      settle_on_r <= 1'b0;
      settle_r    <= '0;
    end else begin
      if (accept && info.sup) begin
        sup_open_r  <= 1'b1;
        settle_on_r <= 1'b0;
      end else if (word_fire && word_r.eof && last_sup_r) begin
        settle_on_r <= 1'b1;
        settle_r    <= SETTLE_W'(SUP_SETTLE_CYCLES);
      end else if (settle_on_r && (settle_r == '0)) begin
        sup_open_r  <= 1'b0;
        settle_on_r <= 1'b0;
      end else if (settle_on_r) begin
        settle_r <= settle_r - SETTLE_W'(1);
      end
    end
  end

  assign o_sup_open = sup_open_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic frame_open_r;  // between the sof and eof fires
  logic hdr_sent_r;  // header record issued, end record not yet

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_open_r <= 1'b0;
      hdr_sent_r   <= 1'b0;
    end else begin
      if (word_fire) begin
        frame_open_r <= !word_r.eof;
      end
      if (o_hdr_valid) begin
        hdr_sent_r <= 1'b1;
      end else if (o_eof_valid) begin
        hdr_sent_r <= 1'b0;
      end
    end
  end

  for (genvar r = 0; r < NUM_GEN_REQ; r++) begin : g_req_check
    a_req_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid[r] && !o_req_ready[r] |=> i_req_valid[r] && $stable(
        i_req[r]
    ))
    else $error("generator request %0d changed or left before it was taken", r);

    a_ready_with_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_ready[r] |-> i_req_valid[r])
    else $error("generator request %0d taken without valid", r);
  end

  a_one_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_req_ready))
  else $error("two generator requests taken in one cycle");

  a_take_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ctx_take |-> i_ctx_avail)
  else $error("context taken while none is available");

  a_accept_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !busy_r)
  else $error("request taken while a frame is being built");

  a_word_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_word_valid && !i_word_ready |=> o_word_valid && $stable(
      o_word
  ))
  else $error("local word changed before it fired");

  a_sof_outside_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    word_fire && word_r.sof |-> !frame_open_r)
  else $error("sof word inside an open local frame");

  a_word_inside_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    word_fire && !word_r.sof |-> frame_open_r)
  else $error("local word written without an open frame");

  a_one_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hdr_valid |-> !hdr_sent_r)
  else $error("second header record for one local frame");

  a_end_after_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_eof_valid |-> hdr_sent_r)
  else $error("end record without a header record");

  a_frame_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_eof_valid |-> o_eof.len inside {FRAME_SHORT, FRAME_PDELAY, FRAME_ANNOUNCE})
  else $error("local frame of unexpected length %0d", o_eof.len);

  a_sup_open_at_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept && info.sup |=> o_sup_open)
  else $error("supervision frame taken without opening the pacing window");

  a_kind_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> grant_req.kind inside {GEN_SYNC, GEN_FOLLOW_UP, GEN_ANNOUNCE, GEN_PDELAY_REQ,
                                      GEN_PDELAY_RESP, GEN_PDELAY_RESP_FU, GEN_SUPERVISION})
  else $error("generator request of unknown kind");
`endif

endmodule
