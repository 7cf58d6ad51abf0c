// Receive parser of one port: header and end records, PTP fields, ingress timestamp.
module bnt_rx_parser
  import bnt_pkg::*;
  import bnt_ptp_pkg::*;
  import bnt_cfg_pkg::*;
#(
    parameter port_e PORT = PORT_A,
    parameter int    TS_DEPTH = 4
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  rx_word_t                     i_word,
    input  logic                         i_word_fire,
    input  logic                         i_sfd,
    input  tstamp_t                      i_now,
    input  logic signed [SLEW_INC_W-1:0] i_slew_ahead,      // slew in i_now two cycles on
    input  speed_e                       i_speed,
    input  logic        [          31:0] i_rx_latency,
    output hdr_rec_t                     o_hdr,
    output logic                         o_hdr_valid,
    output eof_rec_t                     o_eof,
    output logic                         o_eof_valid,
    output ptp_fields_t                  o_ptp,
    output logic                         o_ptp_valid,
    output ptp_body_t                    o_ptp_body,
    output logic                         o_ptp_body_valid,
    output port_ev_t                     o_ev
);

  // Words of one port fire at most once per TDM round; records and the timestamp
  // pipeline rely on at least MIN_FIRE_GAP cycles between fires.
  localparam int MIN_FIRE_GAP = 4;

  localparam int HDR_WORDS = 11;  // bytes 0..87 hold every parsed field and the PTP body
  localparam int WIDX_W = 4;
  localparam int SEEN_W = 7;
  localparam logic [SEEN_W-1:0] SEEN_MAX = SEEN_W'(64);
  localparam int TS_PTR_W = $clog2(TS_DEPTH) + 1;

  localparam logic [MAC_W-1:0] LINK_LOCAL_DA = 48'h0180C2000000;
  localparam logic [MAC_W-9:0] SUPERVISION_DA = 40'h01154E0001;
  localparam logic [ETYPE_W-1:0] ETYPE_EMPTY = '0;
  localparam int ETH_HDR_BYTES = 14;

  // ---------------------------------------------------------------------------
  // TIMESTAMP COMPENSATION CONSTANTS (2^-16 ns)
  // ---------------------------------------------------------------------------
  // The MAC toggles the SFD synchronizer 2 receive cycles after the SFD sample edge.
  // The synchronizer takes the first core edge after the toggle (half a cycle late on
  // average), then two more edges until its pulse is seen, and the time base is
  // captured in that cycle: 2.5 core cycles on average. A time base value stands for
  // the core edge that starts its cycle. Port C is timed at the presentation cycle
  // itself, so it subtracts only the capture pipeline and no PHY latency.
  localparam logic [31:0] NS_CF = 32'd65536;
  localparam logic [31:0] MAC_CF_1000 = 2 * 8 * NS_CF;
  localparam logic [31:0] MAC_CF_100 = 2 * 40 * NS_CF;
  localparam logic [31:0] MAC_CF_10 = 2 * 400 * NS_CF;
  localparam logic [31:0] SYNC_CF = (5 * CORE_PERIOD_CF) / 2;
  localparam logic [31:0] CAPTURE_CF = 32'd0;  // i_now taken in the pulse cycle

  // SLEW WINDOW CONSTANTS
  // The same delay in core cycles, as whole cycles and a fraction in 2^-8, for the
  // slew taken off with it: 16 ns / T + 2.5 = 8.64, 33.22 and 309.70 cycles.
  localparam int WINDOW_W = 9;
  localparam int WEIGHT_W = 8;
  localparam logic [WINDOW_W-1:0] WINDOW_1000 = 9'd8;
  localparam logic [WINDOW_W-1:0] WINDOW_100 = 9'd33;
  localparam logic [WINDOW_W-1:0] WINDOW_10 = 9'd309;
  localparam logic [WEIGHT_W-1:0] WEIGHT_1000 = 8'd165;
  localparam logic [WEIGHT_W-1:0] WEIGHT_100 = 8'd56;
  localparam logic [WEIGHT_W-1:0] WEIGHT_10 = 8'd179;
  localparam int SLEW_SUM_W = SLEW_INC_W + WINDOW_W + 1;
  localparam int TOD_COMP_W = NS_W + SUBNS_W;
  localparam logic [TOD_COMP_W-1:0] SECOND_CF = {NS_PER_SEC[NS_W-1:0], {SUBNS_W{1'b0}}};
  localparam int WRAP_LOW_W = 34;  // low 32 bits and a signed carry into the high part
  localparam int CHANGE_DEPTH = 8;  // slew changes held for the window
  localparam int CHANGE_PTR_W = $clog2(CHANGE_DEPTH) + 1;
  localparam int STAMP_W = WINDOW_W + 1;

  typedef struct packed {
    logic [FNUM_W-1:0]     label;
    tstamp_t               now;
    logic [31:0]           tod_comp;  // compensation of the time of day, slew included
    logic [TOD_COMP_W-1:0] tod_wrap;  // one second less it
  } ts_entry_t;

  function automatic logic [7:0] get_byte(logic [HDR_WORDS-1:0][WORD_W-1:0] words, int index);
    return words[index/WORD_BYTES][8*(index%WORD_BYTES)+:8];
  endfunction

  // ---------------------------------------------------------------------------
  // WORD CAPTURE
  // ---------------------------------------------------------------------------
  logic [HDR_WORDS-1:0][WORD_W-1:0] words_r;
  logic [     WIDX_W:0]             words_seen_r;  // saturates at 16
  logic [   SEEN_W-1:0]             bytes_seen_r;  // saturates at 64
  logic [   SEEN_W-1:0]             bytes_seen_base;
  logic                             frame_open_r;
  logic                             eof_seen_r;
  logic [    LEN_W-1:0]             len_r;  // bytes of the full words so far
  logic [   WORD_W-1:0]             prev_data_r;
  logic                             sof_fire;
  logic                             eof_fire;
  logic [     WIDX_W:0]             word_index;

  assign sof_fire = i_word_fire && i_word.sof;
  assign eof_fire = i_word_fire && i_word.eof;
  assign word_index = i_word.sof ? '0 : words_seen_r;
  assign bytes_seen_base = i_word.sof ? '0 : bytes_seen_r;

  // Header words are reset because the class and record-valid logic reads them; a
  // netlist started from unknown values would otherwise leave reset with x on them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      words_r <= '0;
    end else if (i_word_fire && word_index < (WIDX_W + 1)'(HDR_WORDS)) begin
      words_r[word_index[WIDX_W-1:0]] <= i_word.data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_word_fire && !i_word.eof) begin
      prev_data_r <= i_word.data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      words_seen_r <= '0;
      bytes_seen_r <= '0;
      frame_open_r <= 1'b0;
      eof_seen_r   <= 1'b0;
      len_r        <= '0;
    end else if (i_word_fire) begin
      words_seen_r <= word_index[WIDX_W] ? word_index : word_index + 1'b1;
      bytes_seen_r <= (bytes_seen_base >= SEEN_MAX - SEEN_W'(WORD_BYTES))
                    ? SEEN_MAX : bytes_seen_base + SEEN_W'(i_word.nbytes);
      frame_open_r <= !i_word.eof;
      eof_seen_r <= i_word.eof;
      len_r <= (i_word.sof ? '0 : len_r) + (i_word.eof ? '0 : LEN_W'(WORD_BYTES));
    end
  end

  // ---------------------------------------------------------------------------
  // FIELD DECODE
  // ---------------------------------------------------------------------------
  // Layout from the VLAN and HSR tags: EtherType after SA at T (12 or 16), the
  // encapsulated EtherType at E (T or T + 6), the PTP header at P = E + 2. Each
  // field is a 2- or 4-way mux of fixed byte slices.
  localparam int PTP_BYTES = 32;  // through sequenceId
  localparam int TAG_BYTES = 4;  // path and LSDU size, sequence number

  logic         [      7:0] frame_byte  [HDR_WORDS*WORD_BYTES];
  logic         [      7:0] ptp_byte    [           PTP_BYTES];
  logic         [      7:0] tag_byte    [           TAG_BYTES];
  logic                     have_da;
  logic                     have_sa;
  logic                     vlan;
  logic                     hsr;
  logic                     lsdu_known;
  logic         [      5:0] p_off;
  logic                     etype_known;
  logic                     flag_known;
  logic                     ptp_known;
  logic         [     15:0] etype;
  logic                     is_ptp;
  logic         [MAC_W-1:0] da;
  logic         [MAC_W-1:0] sa;
  frame_class_e             cls;
  hdr_rec_t                 hdr_fields;
  ptp_fields_t              ptp_fields;

  always_comb begin
    for (int index = 0; index < HDR_WORDS * WORD_BYTES; index++) begin
      frame_byte[index] = get_byte(words_r, index);
    end
  end

  function automatic logic have_byte(logic [SEEN_W-1:0] seen, int index);
    return int'(seen) > index;
  endfunction

  assign have_da = have_byte(bytes_seen_r, 5);
  assign have_sa = have_byte(bytes_seen_r, 11);
  assign vlan    = have_byte(bytes_seen_r, 13) && {frame_byte[12], frame_byte[13]} == ETYPE_VLAN;

  // HSR tag
  always_comb begin
    if (vlan) begin
      hsr        = have_byte(bytes_seen_r, 17) && {frame_byte[16], frame_byte[17]} == ETYPE_HSR;
      lsdu_known = have_byte(bytes_seen_r, 19);
      for (int index = 0; index < TAG_BYTES; index++) begin
        tag_byte[index] = frame_byte[18+index];
      end
    end else begin
      hsr        = have_byte(bytes_seen_r, 13) && {frame_byte[12], frame_byte[13]} == ETYPE_HSR;
      lsdu_known = have_byte(bytes_seen_r, 15);
      for (int index = 0; index < TAG_BYTES; index++) begin
        tag_byte[index] = frame_byte[14+index];
      end
    end
  end

  // Encapsulated EtherType and PTP header
  always_comb begin
    unique case ({
      vlan, hsr
    })
      2'b00: begin
        p_off       = 6'd14;
        etype_known = have_byte(bytes_seen_r, 13);
        flag_known  = have_byte(bytes_seen_r, 21);
        ptp_known   = have_byte(bytes_seen_r, 45);
        for (int index = 0; index < PTP_BYTES; index++) begin
          ptp_byte[index] = frame_byte[14+index];
        end
      end
      2'b10: begin
        p_off       = 6'd18;
        etype_known = have_byte(bytes_seen_r, 17);
        flag_known  = have_byte(bytes_seen_r, 25);
        ptp_known   = have_byte(bytes_seen_r, 49);
        for (int index = 0; index < PTP_BYTES; index++) begin
          ptp_byte[index] = frame_byte[18+index];
        end
      end
      2'b01: begin
        p_off       = 6'd20;
        etype_known = have_byte(bytes_seen_r, 19);
        flag_known  = have_byte(bytes_seen_r, 27);
        ptp_known   = have_byte(bytes_seen_r, 51);
        for (int index = 0; index < PTP_BYTES; index++) begin
          ptp_byte[index] = frame_byte[20+index];
        end
      end
      default: begin
        p_off       = 6'd24;
        etype_known = have_byte(bytes_seen_r, 23);
        flag_known  = have_byte(bytes_seen_r, 31);
        ptp_known   = have_byte(bytes_seen_r, 55);
        for (int index = 0; index < PTP_BYTES; index++) begin
          ptp_byte[index] = frame_byte[24+index];
        end
      end
    endcase
  end

  always_comb begin
    unique case ({
      vlan, hsr
    })
      2'b00:   etype = {frame_byte[12], frame_byte[13]};
      2'b10:   etype = {frame_byte[16], frame_byte[17]};
      2'b01:   etype = {frame_byte[18], frame_byte[19]};
      default: etype = {frame_byte[22], frame_byte[23]};
    endcase
    if (!etype_known) begin
      etype = ETYPE_EMPTY;
    end
  end

  assign is_ptp = etype_known && etype == ETYPE_PTP;
  assign da = have_da ? {frame_byte[0], frame_byte[1], frame_byte[2],
                         frame_byte[3], frame_byte[4], frame_byte[5]} : '0;
  assign sa = have_sa ? {frame_byte[6], frame_byte[7], frame_byte[8],
                         frame_byte[9], frame_byte[10], frame_byte[11]} : '0;

  always_comb begin
    ptp_fields          = '0;
    ptp_fields.msg_type = ptp_byte[0][3:0];
    ptp_fields.domain   = ptp_byte[4];
    ptp_fields.flags    = {ptp_byte[6], ptp_byte[7]};
    for (int index = 0; index < 8; index++) begin
      ptp_fields.cf[8*(7-index)+:8] = ptp_byte[8+index];
    end
    for (int index = 0; index < 10; index++) begin
      ptp_fields.src_port_id[8*(9-index)+:8] = ptp_byte[20+index];
    end
    ptp_fields.seq_id     = {ptp_byte[30], ptp_byte[31]};
    ptp_fields.hdr_offset = p_off;
  end

  // Frame class
  always_comb begin
    if (is_ptp) begin
      unique case (ptp_fields.msg_type)
        PTP_SYNC, PTP_DELAY_REQ: cls = CLASS_PTP_EVENT;
        PTP_PDELAY_REQ, PTP_PDELAY_RESP, PTP_PDELAY_RESP_FU: cls = CLASS_PDELAY;
        default: cls = CLASS_PTP_GENERAL;
      endcase
    end else if (da[MAC_W-1:4] == LINK_LOCAL_DA[MAC_W-1:4]) begin
      cls = CLASS_LINK_LOCAL;
    end else if (etype == ETYPE_PRP_SUP && da[MAC_W-1:8] == SUPERVISION_DA) begin
      cls = CLASS_SUPERVISION;
    end else begin
      cls = CLASS_PLAIN;
    end
  end

  always_comb begin
    hdr_fields          = '0;
    hdr_fields.port     = PORT;
    hdr_fields.da       = da;
    hdr_fields.sa       = sa;
    hdr_fields.vlan     = vlan;
    hdr_fields.pcp      = vlan ? frame_byte[14][7:5] : '0;
    hdr_fields.hsr      = hsr;
    hdr_fields.hsr_path = hsr ? tag_byte[0][7:4] : '0;
    hdr_fields.hsr_lsdu = hsr ? {tag_byte[0][3:0], tag_byte[1]} : '0;
    hdr_fields.hsr_seq  = hsr ? {tag_byte[2], tag_byte[3]} : '0;
    hdr_fields.etype    = etype;
    hdr_fields.cls      = cls;
    hdr_fields.two_step = is_ptp && ptp_fields.flags[PTP_TWO_STEP_BIT];
    hdr_fields.ptp_msg  = is_ptp ? ptp_fields.msg_type : '0;
  end

  // ---------------------------------------------------------------------------
  // SPEED DECODE
  // ---------------------------------------------------------------------------
  // A ring port changes speed only while it is disabled, so the decode is registered.
  // The compensation follows a new speed four cycles later, far ahead of the first
  // SFD after the port is enabled again. A frame whose SFD came in before the change
  // keeps the compensation of its SFD cycle, and the MAC truncates it if it is still
  // arriving when the disable reaches the receive clock.
  logic [31:0] comp_fixed_nxt;
  logic [31:0] comp_fixed_r;

  always_comb begin
    if (PORT == PORT_C) begin
      comp_fixed_nxt = CAPTURE_CF;
    end else begin
      unique case (i_speed)
        SPEED_100: comp_fixed_nxt = MAC_CF_100 + SYNC_CF + CAPTURE_CF;
        SPEED_10:  comp_fixed_nxt = MAC_CF_10 + SYNC_CF + CAPTURE_CF;
        default:   comp_fixed_nxt = MAC_CF_1000 + SYNC_CF + CAPTURE_CF;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      comp_fixed_r <= '0;
    end else begin
      comp_fixed_r <= comp_fixed_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // COMPENSATION AND SLEW WINDOW
  // ---------------------------------------------------------------------------
  logic        [          31:0] comp_r;
  logic signed [WRAP_LOW_W-1:0] wrap_base_r;  // low part of one second less comp_r
  logic signed [WRAP_LOW_W-1:0] wrap_low;
  logic signed [           1:0] wrap_carry;
  logic        [          31:0] tod_comp_r;
  logic        [TOD_COMP_W-1:0] tod_wrap_r;
  logic signed [  SLEW_SUM_W:0] slew_part;  // window less its newest cycle, with the fraction
  logic signed [SLEW_INC_W-1:0] slew_newest;  // newest cycle of the window

  // One second less the compensation, for a result that wraps below zero ns. Both
  // values follow quasi-static settings, so the extra register stage is harmless.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      comp_r      <= '0;
      wrap_base_r <= WRAP_LOW_W'(SECOND_CF[31:0]);
    end else begin
      comp_r      <= comp_fixed_r + ((PORT == PORT_C) ? 32'd0 : i_rx_latency);
      wrap_base_r <= WRAP_LOW_W'(SECOND_CF[31:0]) - WRAP_LOW_W'(comp_r);
    end
  end

  // The time of day also takes off the slew of the window, which the time base adds on
  // top of the addend. The slew changes rarely, so its changes are kept with their
  // cycle and replayed when they leave the window. The sum never reaches the
  // compensation, because a slew step is below the addend.
  if (PORT == PORT_C) begin : g_no_slew
    /* verilator lint_off UNUSEDSIGNAL */  // the interlink has no synchronizer window
    logic signed [SLEW_INC_W-1:0] slew_unused;
    /* verilator lint_on UNUSEDSIGNAL */
    assign slew_unused = i_slew_ahead;
    assign slew_part   = '0;
    assign slew_newest = '0;
  end else begin : g_slew
    typedef struct packed {
      logic [STAMP_W-1:0]           due;   // cycle in which it leaves the window
      logic signed [SLEW_INC_W-1:0] slew;
    } change_t;

    change_t     [CHANGE_DEPTH-1:0] change_mem_r;
    logic        [CHANGE_PTR_W-1:0] change_wr_r;
    logic        [CHANGE_PTR_W-1:0] change_rd_r;
    logic        [CHANGE_PTR_W-1:0] change_level;
    logic        [     STAMP_W-1:0] head_due;
    change_t                        change_next;  // head after this cycle's pop
    logic signed [  SLEW_INC_W-1:0] change_next_slew;
    logic        [CHANGE_PTR_W-1:0] next_rd;
    logic        [CHANGE_PTR_W-1:0] stored_level;  // entries left after this cycle's pop
    logic                           change_push;
    logic                           pop_next;
    logic                           pop_r;
    logic        [     STAMP_W-1:0] head_age;  // cycles since the head change
    logic        [     STAMP_W-1:0] cycle_r;
    logic        [    WINDOW_W-1:0] window_nxt;
    speed_e                         speed_r;
    logic        [    WINDOW_W-1:0] window_r;
    logic                           change_seen;
    logic                           overflow;
    logic                           restart;
    logic signed [  SLEW_INC_W-1:0] slew_last_r;  // i_slew_ahead of the last cycle
    logic signed [  SLEW_INC_W-1:0] slew_out_r;  // i_slew_ahead of a window ago
    logic signed [  SLEW_SUM_W-1:0] held_sum_r;  // window less its newest cycle
    logic signed [  SLEW_SUM_W-1:0] weighted_1000;
    logic signed [  SLEW_SUM_W-1:0] weighted_100;
    logic signed [  SLEW_SUM_W-1:0] weighted_10;
    logic signed [  SLEW_SUM_W-1:0] weighted_next;
    logic signed [  SLEW_SUM_W-1:0] edge_r;  // slew_out_r times the fraction
    logic signed [    SLEW_SUM_W:0] part_nxt;
    logic signed [    SLEW_SUM_W:0] part_r;

    // Window decode
    always_comb begin
      unique case (i_speed)
        SPEED_100: window_nxt = WINDOW_100;
        SPEED_10:  window_nxt = WINDOW_10;
        default:   window_nxt = WINDOW_1000;
      endcase
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        speed_r  <= SPEED_1000;
        window_r <= WINDOW_1000;
      end else begin
        speed_r  <= i_speed;
        window_r <= window_nxt;
      end
    end

    // The restart cycle of a new speed still sees the old window and speed, but it
    // pushes nothing and clears every sum, so neither is used.
    assign change_seen = i_slew_ahead != slew_last_r;
    assign overflow = change_seen && change_level == CHANGE_PTR_W'(CHANGE_DEPTH) && !pop_r;
    assign restart = i_speed != speed_r || overflow;
    assign change_level = change_wr_r - change_rd_r;
    assign head_due = change_mem_r[change_rd_r[CHANGE_PTR_W-2:0]].due;
    assign change_push = change_seen && !restart;
    assign head_age = cycle_r - (head_due - STAMP_W'(window_r));

    // The pop and the leaving slew are registered a cycle ahead from the head that
    // follows this cycle's pop. A change pushed in this cycle cannot be due in the next,
    // so only the stored entries are looked at. The sums then take registers alone,
    // because a pop decided from the head's due would lead into their adders.
    assign next_rd = change_rd_r + CHANGE_PTR_W'(pop_r);
    assign stored_level = change_level - CHANGE_PTR_W'(pop_r);
    assign change_next = change_mem_r[next_rd[CHANGE_PTR_W-2:0]];
    assign change_next_slew = change_next.slew;
    assign pop_next = stored_level != '0 && change_next.due == cycle_r + 1'b1;

    // The leaving slew is weighted as it is read, a cycle before it leaves, so that the
    // multiply ends in a register of its own. Each weight is a constant, and the speed
    // only picks one of the three products.
    assign weighted_1000 = (SLEW_SUM_W'(change_next_slew) * signed'(SLEW_SUM_W'(WEIGHT_1000)))
        >>> WEIGHT_W;
    assign weighted_100 = (SLEW_SUM_W'(change_next_slew) * signed'(SLEW_SUM_W'(WEIGHT_100)))
        >>> WEIGHT_W;
    assign weighted_10 = (SLEW_SUM_W'(change_next_slew) * signed'(SLEW_SUM_W'(WEIGHT_10)))
        >>> WEIGHT_W;

    always_comb begin
      unique case (speed_r)
        SPEED_100: weighted_next = weighted_100;
        SPEED_10:  weighted_next = weighted_10;
        default:   weighted_next = weighted_1000;
      endcase
    end
    assign part_nxt = (SLEW_SUM_W + 1)'(held_sum_r) + (SLEW_SUM_W + 1)'(slew_last_r)
        - (SLEW_SUM_W + 1)'(slew_out_r) + (SLEW_SUM_W + 1)'(edge_r);

    always_ff @(posedge i_clk) begin
      if (change_push) begin
        change_mem_r[change_wr_r[CHANGE_PTR_W-2:0]] <= '{
            due: cycle_r + STAMP_W'(window_r),
            slew: i_slew_ahead
        };
      end
    end

    // The window of cycle t holds i_slew_ahead of cycles t-W to t-1, which is the slew
    // of the last W increments of i_now two cycles on. The partial cycle at the SFD is
    // the increment just before them, so the fraction weights the slew that left the
    // window in the last cycle. The newest cycle is added in the compensation stage, so
    // that no sum starts from the port.
    //
    // A new speed starts an empty window. So does a change that finds the store full,
    // because the replay would lose step with the slew for good without it.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || restart) begin
        change_wr_r <= '0;
        change_rd_r <= '0;
        pop_r       <= 1'b0;
        slew_last_r <= '0;
        slew_out_r  <= '0;
        held_sum_r  <= '0;
        edge_r      <= '0;
        part_r      <= '0;
      end else begin
        change_wr_r <= change_wr_r + CHANGE_PTR_W'(change_push);
        change_rd_r <= next_rd;
        pop_r       <= pop_next;
        slew_last_r <= i_slew_ahead;
        slew_out_r  <= pop_next ? change_next_slew : slew_out_r;
        held_sum_r  <= held_sum_r + SLEW_SUM_W'(slew_last_r) - SLEW_SUM_W'(slew_out_r);
        edge_r      <= pop_next ? weighted_next : edge_r;
        part_r      <= part_nxt;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cycle_r <= '0;
      end else begin
        cycle_r <= cycle_r + 1'b1;
      end
    end

    assign slew_part   = part_r;
    assign slew_newest = slew_last_r;
  end

  // The wrap value is summed over its low 32 bits only. Their signed carry, -2 to +1,
  // then moves the constant high part of one second, so no carry runs over all of it.
  assign wrap_low   = wrap_base_r - WRAP_LOW_W'(slew_part) - WRAP_LOW_W'(slew_newest);
  assign wrap_carry = wrap_low[WRAP_LOW_W-1:32];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tod_comp_r <= '0;
      tod_wrap_r <= '0;
    end else begin
      tod_comp_r <= comp_r + 32'(slew_part) + 32'(slew_newest);
      tod_wrap_r <= {
        SECOND_CF[TOD_COMP_W-1:32] + {{(TOD_COMP_W - 34) {wrap_carry[1]}}, wrap_carry},
        wrap_low[31:0]
      };
    end
  end

  // ---------------------------------------------------------------------------
  // SFD TIMESTAMP QUEUE AND PAIRING
  // ---------------------------------------------------------------------------
  ts_entry_t [TS_DEPTH-1:0] ts_mem_r;
  logic      [TS_PTR_W-1:0] ts_wr_r;
  logic      [TS_PTR_W-1:0] ts_rd_r;
  logic      [TS_PTR_W-1:0] ts_level;
  logic      [  FNUM_W-1:0] sfd_count_r;
  logic                     ts_push;
  logic                     ts_evict;  // a full queue gives up its oldest entry
  logic      [TS_PTR_W-1:0] ts_pop_count;
  logic                     pair_found;
  logic                     pair_head;
  logic      [TS_PTR_W-1:0] pair_index;

  assign ts_level = ts_wr_r - ts_rd_r;

  // On a ring port a frame's first word comes before the next SFD, so a new SFD that finds
  // the queue full can only meet entries of frames that a receive reset cut before their
  // first word, and it replaces the oldest. Dropping the new SFD would let the 4-bit count
  // run more than 8 past those entries, which then read as newer than every later frame.
  // The interlink can hold several frames between first beat and first word.
  if (PORT == PORT_C) begin : g_keep_oldest
    assign ts_push  = i_sfd && ts_level < TS_PTR_W'(TS_DEPTH);
    assign ts_evict = 1'b0;
  end else begin : g_evict_oldest
    assign ts_push = i_sfd;
    assign ts_evict = i_sfd && ts_level == TS_PTR_W'(TS_DEPTH) && !(sof_fire && ts_pop_count != '0);
  end

  // Drop entries older than the frame, take the matching one, keep newer ones
  always_comb begin
    logic              blocked;
    logic [FNUM_W-1:0] distance;
    logic [FNUM_W-1:0] entry_label;
    pair_found   = 1'b0;
    pair_index   = '0;
    ts_pop_count = '0;
    blocked      = 1'b0;
    for (int index = 0; index < TS_DEPTH; index++) begin
      entry_label = ts_mem_r[ts_rd_r[TS_PTR_W-2:0]+(TS_PTR_W-1)'(index)].label;
      distance = i_word.fnum - entry_label;
      if (TS_PTR_W'(index) < ts_level && !pair_found && !blocked) begin
        if (distance == '0) begin
          pair_found   = 1'b1;
          pair_index   = TS_PTR_W'(index);
          ts_pop_count = TS_PTR_W'(index + 1);
        end else if (!distance[FNUM_W-1] || distance == {1'b1, {(FNUM_W - 1) {1'b0}}}) begin
          ts_pop_count = TS_PTR_W'(index + 1);
        end else begin
          blocked = 1'b1;
        end
      end
    end
    pair_head = pair_found && pair_index == '0;
  end

  always_ff @(posedge i_clk) begin
    if (ts_push) begin
      ts_mem_r[ts_wr_r[TS_PTR_W-2:0]] <= '{
          label: sfd_count_r,
          now: i_now,
          tod_comp: tod_comp_r,
          tod_wrap: tod_wrap_r
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sfd_count_r <= '0;
      ts_wr_r     <= '0;
      ts_rd_r     <= '0;
    end else begin
      sfd_count_r <= sfd_count_r + FNUM_W'(i_sfd);
      ts_wr_r     <= ts_wr_r + TS_PTR_W'(ts_push);
      ts_rd_r     <= ts_rd_r + (sof_fire ? ts_pop_count : '0) + TS_PTR_W'(ts_evict);
    end
  end

  // ---------------------------------------------------------------------------
  // TIMESTAMP COMPENSATION PIPELINE
  // ---------------------------------------------------------------------------
  localparam int NS_LOW_W = 32 - SUBNS_W;  // ns bits in the low half

  tstamp_t                     raw_r;
  logic    [             31:0] raw_tod_comp_r;
  logic    [ NS_W+SUBNS_W-1:0] raw_tod_wrap_r;
  logic                        raw_valid_r;
  logic                        raw_ok_r;
  logic    [             31:0] rtime_low_r;
  logic                        rtime_borrow_r;
  logic    [     RTIME_W-33:0] rtime_high_r;
  logic    [     RTIME_W-33:0] rtime_high_dec_r;
  logic    [             31:0] tod_low_r;  // low ns and subns less the compensation
  logic                        tod_borrow_r;
  logic    [NS_W+SUBNS_W-33:0] tod_high_r;
  logic    [NS_W+SUBNS_W-33:0] tod_high_dec_r;
  logic                        tod_high_zero_r;
  logic    [             31:0] wrap_low_r;  // the same plus one second
  logic                        wrap_carry_r;
  logic    [NS_W+SUBNS_W-33:0] wrap_high_r;
  logic    [NS_W+SUBNS_W-33:0] wrap_high_inc_r;
  logic    [        SEC_W-1:0] sec_dec_r;
  logic                        tod_negative;
  logic    [         NS_W-1:0] tod_ns;
  logic    [         NS_W-1:0] wrap_ns;
  logic    [        SEC_W-1:0] sec_r;
  logic    [      EPOCH_W-1:0] epoch_r;
  logic                        mid_valid_r;
  logic                        mid_ok_r;
  tstamp_t                     ts_r;
  logic                        ts_ok_r;
  logic                        ts_ready_r;
  logic                        mismatch_r;

  // Stage 0: the paired capture
  always_ff @(posedge i_clk) begin
    if (sof_fire) begin
      raw_r          <= ts_mem_r[ts_rd_r[TS_PTR_W-2:0]+pair_index[TS_PTR_W-2:0]].now;
      raw_tod_comp_r <= ts_mem_r[ts_rd_r[TS_PTR_W-2:0]+pair_index[TS_PTR_W-2:0]].tod_comp;
      raw_tod_wrap_r <= ts_mem_r[ts_rd_r[TS_PTR_W-2:0]+pair_index[TS_PTR_W-2:0]].tod_wrap;
    end
  end

  // Stage 1: low halves, with both outcomes of each borrow prepared so that stage 2 is
  // only a choice
  always_ff @(posedge i_clk) begin
    if (raw_valid_r) begin
      {rtime_borrow_r, rtime_low_r} <= {1'b0, raw_r.rtime[31:0]} - {1'b0, comp_r};
      rtime_high_r <= raw_r.rtime[RTIME_W-1:32];
      rtime_high_dec_r <= raw_r.rtime[RTIME_W-1:32] - 1'b1;
      {tod_borrow_r, tod_low_r} <= {1'b0, raw_r.tod.ns[NS_LOW_W-1:0], raw_r.tod.subns}
          - {1'b0, raw_tod_comp_r};
      tod_high_r <= raw_r.tod.ns[NS_W-1:NS_LOW_W];
      tod_high_dec_r <= raw_r.tod.ns[NS_W-1:NS_LOW_W] - 1'b1;
      tod_high_zero_r <= raw_r.tod.ns[NS_W-1:NS_LOW_W] == '0;
      {wrap_carry_r, wrap_low_r} <= {1'b0, raw_r.tod.ns[NS_LOW_W-1:0], raw_r.tod.subns}
          + {1'b0, raw_tod_wrap_r[31:0]};
      wrap_high_r <= raw_r.tod.ns[NS_W-1:NS_LOW_W] + raw_tod_wrap_r[NS_W+SUBNS_W-1:32];
      wrap_high_inc_r <= raw_r.tod.ns[NS_W-1:NS_LOW_W] + raw_tod_wrap_r[NS_W+SUBNS_W-1:32] + 1'b1;
      sec_r <= raw_r.tod.sec;
      sec_dec_r <= raw_r.tod.sec - 1'b1;
      epoch_r <= raw_r.epoch;
    end
  end

  // Stage 2: high half and the nanosecond wrap
  assign tod_negative = tod_borrow_r && tod_high_zero_r;
  assign tod_ns       = {tod_borrow_r ? tod_high_dec_r : tod_high_r, tod_low_r[31:SUBNS_W]};
  assign wrap_ns      = {wrap_carry_r ? wrap_high_inc_r : wrap_high_r, wrap_low_r[31:SUBNS_W]};

  always_ff @(posedge i_clk) begin
    if (mid_valid_r) begin
      ts_r.rtime <= {rtime_borrow_r ? rtime_high_dec_r : rtime_high_r, rtime_low_r};
      if (tod_negative) begin
        ts_r.tod.ns    <= wrap_ns;
        ts_r.tod.subns <= wrap_low_r[SUBNS_W-1:0];
        ts_r.tod.sec   <= sec_dec_r;
      end else begin
        ts_r.tod.ns    <= tod_ns;
        ts_r.tod.subns <= tod_low_r[SUBNS_W-1:0];
        ts_r.tod.sec   <= sec_r;
      end
      ts_r.epoch <= epoch_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      raw_valid_r <= 1'b0;
      raw_ok_r    <= 1'b0;
      mid_valid_r <= 1'b0;
      mid_ok_r    <= 1'b0;
      ts_ok_r     <= 1'b0;
      ts_ready_r  <= 1'b0;
      mismatch_r  <= 1'b0;
    end else begin
      raw_valid_r <= sof_fire;
      raw_ok_r    <= sof_fire ? pair_head : raw_ok_r;
      mid_valid_r <= raw_valid_r;
      mid_ok_r    <= raw_valid_r ? raw_ok_r : mid_ok_r;
      ts_ok_r     <= mid_valid_r ? mid_ok_r : ts_ok_r;
      ts_ready_r  <= mid_valid_r || (ts_ready_r && !sof_fire);
      mismatch_r  <= sof_fire && !pair_head;
    end
  end

  // ---------------------------------------------------------------------------
  // HEADER AND PTP RECORDS
  // ---------------------------------------------------------------------------
  logic        decide;
  logic        decide_runt;
  logic        hdr_done_r;
  logic        ptp_done_r;
  hdr_rec_t    hdr_r;
  logic        hdr_valid_r;
  logic        ptp_valid_r;
  ptp_fields_t ptp_r;

  assign decide = (frame_open_r || eof_seen_r) && !hdr_done_r && ts_ready_r
                && etype_known && (!is_ptp || flag_known);
  assign decide_runt = eof_seen_r && !hdr_done_r && ts_ready_r && !decide;

  always_ff @(posedge i_clk) begin
    if (decide || decide_runt) begin
      hdr_r          <= hdr_fields;
      hdr_r.ts       <= ts_r;
      hdr_r.ts_valid <= ts_ok_r;
      if (decide_runt) begin
        hdr_r.cls      <= CLASS_RUNT;
        hdr_r.two_step <= 1'b0;
        hdr_r.ptp_msg  <= '0;
      end
    end
    if (!ptp_done_r && is_ptp && ptp_known) begin
      ptp_r <= ptp_fields;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_done_r  <= 1'b0;
      ptp_done_r  <= 1'b0;
      hdr_valid_r <= 1'b0;
      ptp_valid_r <= 1'b0;
    end else begin
      hdr_valid_r <= decide || decide_runt;
      ptp_valid_r <= (frame_open_r || eof_seen_r) && !ptp_done_r && is_ptp && ptp_known;
      if (sof_fire) begin
        hdr_done_r <= 1'b0;
        ptp_done_r <= 1'b0;
      end else begin
        hdr_done_r <= hdr_done_r || decide || decide_runt;
        ptp_done_r <= ptp_done_r || (is_ptp && ptp_known);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // END RECORD
  // ---------------------------------------------------------------------------
  // Stage 1 takes the last six bytes from the eof word and the word before it
  logic       [  WORD_W-1:0] eof_data_r;
  logic       [NBYTES_W-1:0] eof_nbytes_r;
  rx_status_t                eof_status_r;
  logic                      end1_valid_r;
  logic                      end2_valid_r;
  logic       [   LEN_W-1:0] end_len_r;
  logic       [   LEN_W-1:0] end_lsdu_r;  // expected LSDU size
  rx_status_t                end_status_r;
  logic                      end_hsr_r;
  logic       [        11:0] end_hsr_lsdu_r;
  logic       [        47:0] end_trailer_r;
  logic       [2*WORD_W-1:0] tail_window;
  logic       [        47:0] trailer;
  logic       [   LEN_W-1:0] end_len;
  eof_rec_t                  eof_r;
  logic                      eof_valid_r;
  port_ev_t                  ev_r;
  port_ev_t                  ev_nxt;
  eof_rec_t                  eof_nxt;
  logic                      eof_emit;

  always_ff @(posedge i_clk) begin
    if (eof_fire) begin
      eof_data_r   <= i_word.data;
      eof_nbytes_r <= i_word.nbytes;
      eof_status_r <= i_word.status;
    end
  end

  assign tail_window = {eof_data_r, prev_data_r};
  always_comb begin
    trailer = tail_window[8*(WORD_BYTES-RCT_BYTES)+:48];
    for (int count = 1; count <= WORD_BYTES; count++) begin
      if (eof_nbytes_r == NBYTES_W'(count)) begin
        trailer = tail_window[8*(WORD_BYTES+count-RCT_BYTES)+:48];
      end
    end
  end
  assign end_len = len_r + LEN_W'(eof_nbytes_r);

  always_ff @(posedge i_clk) begin
    if (end1_valid_r) begin
      end_len_r      <= end_len;
      end_lsdu_r     <= end_len - LEN_W'(ETH_HDR_BYTES) - (vlan ? LEN_W'(VLAN_TAG_BYTES) : '0);
      end_status_r   <= eof_status_r;
      end_hsr_r      <= hsr && lsdu_known;
      end_hsr_lsdu_r <= {tag_byte[0][3:0], tag_byte[1]};
      end_trailer_r  <= trailer;
    end
  end

  // Stage 2: size checks, counters
  logic        rct_suffix_ok;
  logic [11:0] rct_lsdu;
  logic        rct_long_enough;

  assign rct_suffix_ok = {end_trailer_r[39:32], end_trailer_r[47:40]} == ETYPE_PRP_SUP;
  assign rct_lsdu = {end_trailer_r[19:16], end_trailer_r[31:24]};
  assign rct_long_enough = end_lsdu_r >= LEN_W'(RCT_BYTES)
                        && end_len_r >= LEN_W'(ETH_HDR_BYTES + RCT_BYTES);

  always_comb begin
    eof_nxt             = '0;
    eof_nxt.port        = PORT;
    eof_nxt.len         = end_len_r;
    eof_nxt.status      = end_status_r;
    eof_nxt.hsr_lsdu_ok = end_hsr_r && end_hsr_lsdu_r == end_lsdu_r;
    eof_nxt.rct         = rct_long_enough && rct_suffix_ok && rct_lsdu == end_lsdu_r;
    eof_nxt.rct_seq     = {end_trailer_r[7:0], end_trailer_r[15:8]};
    eof_nxt.rct_lan     = end_trailer_r[23:20];
  end

  assign eof_emit = end2_valid_r && hdr_done_r;

  // PTP body, the message bytes 33 to 63 from the captured words, masked by the length
  localparam int BODY_FIRST = 33;
  localparam int BODY_BYTES = 31;

  logic      [7:0] body_byte    [BODY_BYTES];
  ptp_body_t       body_nxt;
  ptp_body_t       body_r;
  logic            body_valid_r;
  logic            hdr_is_ptp;

  always_comb begin
    for (int index = 0; index < BODY_BYTES; index++) begin
      unique case ({
        vlan, hsr
      })
        2'b00: begin
          body_byte[index] = (end_len_r > LEN_W'(14 + BODY_FIRST + index))
                           ? frame_byte[14+BODY_FIRST+index] : '0;
        end
        2'b10: begin
          body_byte[index] = (end_len_r > LEN_W'(18 + BODY_FIRST + index))
                           ? frame_byte[18+BODY_FIRST+index] : '0;
        end
        2'b01: begin
          body_byte[index] = (end_len_r > LEN_W'(20 + BODY_FIRST + index))
                           ? frame_byte[20+BODY_FIRST+index] : '0;
        end
        default: begin
          body_byte[index] = (end_len_r > LEN_W'(24 + BODY_FIRST + index))
                           ? frame_byte[24+BODY_FIRST+index] : '0;
        end
      endcase
    end
  end

  always_comb begin
    body_nxt.log_interval = body_byte[0];
    for (int index = 0; index < 6; index++) begin
      body_nxt.ts.sec[8*(5-index)+:8] = body_byte[1+index];
    end
    for (int index = 0; index < 4; index++) begin
      body_nxt.ts.ns[8*(3-index)+:8] = body_byte[7+index];
    end
    for (int index = 0; index < 10; index++) begin
      body_nxt.req_port_id[8*(9-index)+:8] = body_byte[11+index];
    end
    for (int index = 0; index < 10; index++) begin
      body_nxt.ext[8*(9-index)+:8] = body_byte[21+index];
    end
  end

  assign hdr_is_ptp = hdr_r.cls inside {CLASS_PTP_EVENT, CLASS_PTP_GENERAL, CLASS_PDELAY};

  always_ff @(posedge i_clk) begin
    if (eof_emit) begin
      body_r <= body_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      body_valid_r <= 1'b0;
    end else begin
      body_valid_r <= eof_emit && hdr_is_ptp;
    end
  end

  // One counter per frame, the first that applies. The status LSDU bit is left out on
  // purpose, so a frame whose only fault is its LSDU size counts RX_GOOD and RX_LSDU_ERR.
  always_comb begin
    ev_nxt                = '0;
    ev_nxt.rx_ts_mismatch = mismatch_r;
    if (eof_emit) begin
      if (end_status_r.trunc) begin
        ev_nxt.rx_trunc = 1'b1;
      end else if (end_status_r.oversize) begin
        ev_nxt.rx_oversize = 1'b1;
      end else if (end_status_r.runt) begin
        ev_nxt.rx_runt = 1'b1;
      end else if (end_status_r.align_err) begin
        ev_nxt.rx_align_err = 1'b1;
      end else if (end_status_r.rx_err) begin
        ev_nxt.rx_err = 1'b1;
      end else if (end_status_r.fcs_err) begin
        ev_nxt.rx_fcs_err = 1'b1;
      end else begin
        ev_nxt.rx_good     = 1'b1;
        ev_nxt.rx_lsdu_err = end_hsr_r && !eof_nxt.hsr_lsdu_ok;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end1_valid_r <= 1'b0;
      end2_valid_r <= 1'b0;
      eof_valid_r  <= 1'b0;
      eof_r        <= '0;
      ev_r         <= '0;
    end else begin
      end1_valid_r <= eof_fire;
      end2_valid_r <= end1_valid_r || (end2_valid_r && !eof_emit);
      eof_valid_r  <= eof_emit;
      if (eof_emit) begin
        eof_r <= eof_nxt;
      end
      ev_r <= ev_nxt;
    end
  end

  assign o_hdr            = hdr_r;
  assign o_hdr_valid      = hdr_valid_r;
  assign o_eof            = eof_r;
  assign o_eof_valid      = eof_valid_r;
  assign o_ptp            = ptp_r;
  assign o_ptp_valid      = ptp_valid_r;
  assign o_ptp_body       = body_r;
  assign o_ptp_body_valid = body_valid_r;
  assign o_ev             = ev_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic hdr_owed_eof;  // header out, end record not yet

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_owed_eof <= 1'b0;
    end else if (o_hdr_valid) begin
      hdr_owed_eof <= 1'b1;
    end else if (o_eof_valid) begin
      hdr_owed_eof <= 1'b0;
    end
  end

  for (genvar gap = 1; gap < MIN_FIRE_GAP; gap++) begin : g_fire_gap
    a_fire_gap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_word_fire |-> ##gap !i_word_fire);
  end
  a_sof_between_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_word_fire |-> i_word.sof == !frame_open_r);
  a_one_hdr_per_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hdr_valid |-> !hdr_owed_eof);
  a_eof_after_hdr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_eof_valid |-> hdr_owed_eof && !o_hdr_valid);
  a_eof_before_next_sof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sof_fire |-> !end1_valid_r && (!end2_valid_r || eof_emit));
  a_ts_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ts_level <= TS_PTR_W'(TS_DEPTH));
  // An SFD entry left behind at a ring frame's first word would stand for a later frame
  if (PORT != PORT_C) begin : g_ring_pairing
    a_pair_takes_all :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) sof_fire |-> ts_pop_count == ts_level);
  end
  a_ts_ready_for_hdr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (decide || decide_runt) |-> !raw_valid_r && !mid_valid_r);
  a_one_counter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      {o_ev.rx_good, o_ev.rx_fcs_err, o_ev.rx_err, o_ev.rx_align_err,
                o_ev.rx_runt, o_ev.rx_oversize, o_ev.rx_trunc}
  ) == (o_eof_valid ? 1 : 0));
  a_lsdu_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    eof_emit && !end_status_r.trunc && !end_status_r.oversize
    |-> end_status_r.lsdu_err == (end_hsr_r && !eof_nxt.hsr_lsdu_ok));
  a_body_with_eof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ptp_body_valid |-> o_eof_valid);
  a_body_of_ptp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_eof_valid |-> o_ptp_body_valid == (o_hdr.cls inside {CLASS_PTP_EVENT, CLASS_PTP_GENERAL,
                                                          CLASS_PDELAY}));
  a_ptp_msg_of_ptp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hdr_valid && !(o_hdr.cls inside {CLASS_PTP_EVENT, CLASS_PTP_GENERAL, CLASS_PDELAY})
    |-> o_hdr.ptp_msg == '0);
  a_no_ctx_from_parser :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hdr_valid |-> !o_hdr.ctx_valid && o_hdr.ctx == '0 && o_hdr.egress == '0);
  a_other_counters_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_ev.rx_wrong_lan && !o_ev.rx_own_drop && !o_ev.rx_adm_drop && !o_ev.tx_frames
    && !o_ev.tx_underrun && !o_ev.tx_tail_drop && !o_ev.tx_bad);

  // Wrap value against one subtraction over all its bits
  logic [TOD_COMP_W-1:0] comp_wrap_check_r;
  logic [TOD_COMP_W-1:0] tod_wrap_check_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      comp_wrap_check_r <= SECOND_CF;
      tod_wrap_check_r  <= '0;
    end else begin
      comp_wrap_check_r <= SECOND_CF - TOD_COMP_W'(comp_r);
      tod_wrap_check_r  <= comp_wrap_check_r - TOD_COMP_W'(slew_part) - TOD_COMP_W'(slew_newest);
    end
  end

  a_wrap_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tod_wrap_r == tod_wrap_check_r);

  if (PORT != PORT_C) begin : g_slew_checks
    a_change_in_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      g_slew.change_level != '0 && i_speed == g_slew.speed_r
      |-> g_slew.head_age <= STAMP_W'(g_slew.window_r));

    // Reference sum of the window over a plain history of every cycle
    localparam int HISTORY = 512;
    localparam int HISTORY_W = $clog2(HISTORY);
    logic signed [SLEW_INC_W-1:0] history_r[HISTORY];
    logic [HISTORY_W-1:0] history_at_r;
    logic signed [SLEW_SUM_W-1:0] history_sum_r;
    logic [WINDOW_W:0] settled_r;  // cycles summed since reset or a new speed
    logic signed [SLEW_INC_W-1:0] history_out;
    logic signed [SLEW_INC_W-1:0] history_partial;  // the cycle just before the window
    logic signed [SLEW_SUM_W-1:0] weight_wide;

    always_comb begin
      unique case (g_slew.speed_r)
        SPEED_100: weight_wide = SLEW_SUM_W'(WEIGHT_100);
        SPEED_10:  weight_wide = SLEW_SUM_W'(WEIGHT_10);
        default:   weight_wide = SLEW_SUM_W'(WEIGHT_1000);
      endcase
    end

    assign history_out = (settled_r >= (WINDOW_W + 1)'(g_slew.window_r))
        ? history_r[history_at_r - HISTORY_W'(g_slew.window_r)] : '0;
    assign history_partial = (settled_r > (WINDOW_W + 1)'(g_slew.window_r))
        ? history_r[history_at_r - HISTORY_W'(g_slew.window_r) - 1'b1] : '0;

    always_ff @(posedge i_clk) begin
      history_r[history_at_r] <= i_slew_ahead;
      if (!i_rst_n || g_slew.restart) begin
        history_at_r  <= '0;
        history_sum_r <= '0;
        settled_r     <= '0;
      end else begin
        history_at_r  <= history_at_r + 1'b1;
        history_sum_r <= history_sum_r + SLEW_SUM_W'(i_slew_ahead) - SLEW_SUM_W'(history_out);
        settled_r     <= (&settled_r) ? settled_r : settled_r + 1'b1;
      end
    end

    a_window_sum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      g_slew.held_sum_r + SLEW_SUM_W'(g_slew.slew_last_r) == history_sum_r);

    a_pop_ahead :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      g_slew.pop_r == (g_slew.change_level != '0 && g_slew.cycle_r == g_slew.head_due));

    a_edge_weighted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      g_slew.edge_r == (SLEW_SUM_W'(g_slew.slew_out_r) * weight_wide) >>> WEIGHT_W);

    // The total that meets i_now in the next cycle: the window and, weighted, the
    // increment of i_now just before it, in which the SFD instant lies on average
    a_slew_total :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slew_part + (SLEW_SUM_W + 1)'(slew_newest)
      == (SLEW_SUM_W + 1)'(history_sum_r)
         + (SLEW_SUM_W + 1)'((SLEW_SUM_W'(history_partial) * weight_wide) >>> WEIGHT_W));
  end
`endif

endmodule
