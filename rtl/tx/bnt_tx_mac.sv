// Transmit MAC of a ring port: word crossing into the transmit clock and GMII/MII sender.
module bnt_tx_mac
  import bnt_pkg::*;
#(
    parameter int FIFO_DEPTH_LOG2 = 3
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  mac_word_t       i_word,
    input  logic            i_word_cut,    // with a sof word: a cut-through copy
    input  logic            i_word_valid,
    output logic            o_word_ready,
    input  logic            i_enable,
    input  speed_e          i_speed,
    output logic            o_start,       // core pulse per preamble start
    output logic            o_skip,        // core pulse per frame dropped before its start
    output logic            o_open,        // a frame taken now is sent or gives o_skip
    output logic            o_underrun,    // core pulse
    output logic            o_bad,         // core pulse per frame sent bad, underruns excepted
    output logic            o_frame,       // strobe per frame sent or dropped by rule (TX_FRAMES)
    output logic            o_tail_drop,   // strobe per frame lost to the crossing (TX_TAIL_DROP)
    input  logic            i_drop_busy,   // another TX_TAIL_DROP strobe in this cycle
    output logic            o_cut_done,    // core pulse per cut-through copy taken, in order
    output logic            o_cut_bad,     // with o_cut_done: the copy did not leave good
    output logic            o_active,
    input  logic            i_path_busy,   // a copy taken for this port is still on its way
    output logic            o_flush,       // the core drops the copies of this port
    input  logic            i_tx_clk,
    input  logic            i_tx_rst_n,
    output logic      [7:0] o_txd,
    output logic            o_tx_en,
    output logic            o_tx_er
);

  localparam int MAC_WORD_W = $bits(mac_word_t);
  localparam int CROSS_W = MAC_WORD_W + 1;  // word and its cut-through mark
  localparam int LEVEL_W = FIFO_DEPTH_LOG2 + 1;
  localparam int CTRL_W = 3;
  localparam int FRAMES_W = FIFO_DEPTH_LOG2 + 2;

  // ---------------------------------------------------------------------------
  // CORE SIDE
  // ---------------------------------------------------------------------------
  // Words are taken and dropped while the crossing is down or the port is disabled,
  // so the buffer can flush the port's queue.
  // The flush outlasts the crossing until the reader and the transmit path hold no
  // copy. A copy taken just before a reset of one or two edges can otherwise reach
  // this side after the crossing is up again and leave as a frame.
  localparam mac_word_t CLOSE_WORD = '{data: '0, sof: 1'b0, eof: 1'b1, nbytes: '0, bad: 1'b1};

  logic      run_r;  // out of reset, so no word is taken in reset
  logic      flush_r;  // crossing was down and a copy taken before may still come
  logic      wr_ready;
  logic      wr_active;
  logic      wr_open;
  logic      start_active;
  logic      skip_active;
  logic      underrun_active;
  logic      bad_active;
  logic      end_active;
  logic      cut_good_active;
  logic      cut_bad_active;
  logic      end_pulse;
  logic      frame_open_r;  // a frame is in the crossing without its eof
  logic      cut_r;  // dropping the rest of a frame
  logic      close_r;  // the open frame was hit by a disable and is not closed yet
  logic      closing;
  logic      write;
  logic      take;
  mac_word_t wr_word;
  logic      wr_cut;
  logic      skid_valid_r;  // a written word waits for room in the crossing
  mac_word_t skid_word_r;
  logic      skid_cut_r;
  logic      fifo_valid;
  mac_word_t fifo_word;
  logic      fifo_cut;

  // Words enter the crossing only while every event crossing is up, so that each frame
  // written gives exactly one start or skip event.
  assign wr_open = o_active && i_enable && !flush_r;

  // A disable in mid-frame writes an empty bad eof word in place of the next word, so
  // the frame leaves with an inverted FCS and the sender never waits for the rest. The
  // rest of the frame is dropped. The disable is kept until that word comes, because the
  // patch lets the copy go unpatched in the cycle it sees the port closed, even when the
  // enable is back before the next word.
  assign closing = frame_open_r && o_active && (!i_enable || close_r);
  assign write = closing || (wr_open && !(cut_r && !i_word.sof));
  assign wr_word = closing ? CLOSE_WORD : i_word;
  assign wr_cut = !closing && i_word_cut;

  // The ready comes from flops alone: a word is taken whenever the skid entry is free
  // and is decided at once, to be written or dropped. A word that the crossing cannot
  // take yet waits in the skid entry. Without it, the ready would pass from the
  // crossing's handshake and fill level through the patch and edit stages in one cycle.
  assign o_word_ready = i_rst_n && run_r && !skid_valid_r;  // no take in a reset's first cycle
  assign take = i_word_valid && o_word_ready;
  assign fifo_valid = (skid_valid_r && o_active) || (take && write);
  assign fifo_word = skid_valid_r ? skid_word_r : wr_word;
  assign fifo_cut = skid_valid_r ? skid_cut_r : wr_cut;

  // SKID ENTRY
  // The entry is lost with the crossing, like the words already in it, and enters the
  // crossing only while every event crossing is up.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skid_valid_r <= 1'b0;
    end else if (!o_active) begin
      skid_valid_r <= 1'b0;
    end else begin
      skid_valid_r <= fifo_valid && !wr_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!skid_valid_r) begin
      skid_word_r <= wr_word;
      skid_cut_r  <= wr_cut;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r        <= 1'b0;
      frame_open_r <= 1'b0;
      cut_r        <= 1'b0;
      close_r      <= 1'b0;
    end else begin
      run_r   <= 1'b1;
      close_r <= closing && !take;
      if (take) begin
        if (write && !closing) begin
          frame_open_r <= !i_word.eof;
          cut_r        <= 1'b0;
        end else begin
          frame_open_r <= 1'b0;
          cut_r        <= !i_word.eof;
        end
      end
      if (!o_active) begin
        frame_open_r <= 1'b0;
      end
    end
  end

  assign o_active = wr_active && start_active && skip_active && underrun_active && bad_active
      && end_active && cut_good_active && cut_bad_active;
  assign o_open = wr_open;

  // FLUSH
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r <= 1'b1;
    end else if (!o_active) begin
      flush_r <= 1'b1;
    end else if (!i_path_busy) begin
      flush_r <= 1'b0;
    end
  end

  assign o_flush = !o_active || flush_r;

  // ---------------------------------------------------------------------------
  // FRAME COUNTS
  // ---------------------------------------------------------------------------
  // A frame is decided at its first word. One written into the crossing counts sent at
  // its end event, and one still without an end when the end crossing goes down was cut
  // or lost by the transmit reset. A first word dropped here counts lost in a flush and
  // sent otherwise (port disabled).
  logic                sof_take;
  logic                sof_write;
  logic                sof_drop;
  logic [FRAMES_W-1:0] open_frames_r;  // written, no end event yet
  logic [FRAMES_W-1:0] sent_pend_r;
  logic [FRAMES_W-1:0] lost_pend_r;
  logic [FRAMES_W-1:0] lost_new;

  assign sof_take    = take && i_word.sof;
  assign sof_write   = sof_take && write && !closing;
  assign sof_drop    = sof_take && !(write && !closing);
  assign lost_new    = (end_active ? '0 : open_frames_r) + FRAMES_W'(sof_drop && o_flush);

  // A tail drop waits while the buffer strobes TX_TAIL_DROP of this port, because the
  // statistics take one increment per cycle.
  assign o_frame     = sent_pend_r != '0;
  assign o_tail_drop = (lost_pend_r != '0) && !i_drop_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_frames_r <= '0;
      sent_pend_r   <= '0;
      lost_pend_r   <= '0;
    end else begin
      if (!end_active) begin
        open_frames_r <= '0;
      end else begin
        open_frames_r <= open_frames_r + FRAMES_W'(sof_write) - FRAMES_W'(end_pulse);
      end
      sent_pend_r <= sent_pend_r + FRAMES_W'(end_pulse) + FRAMES_W'(sof_drop && !o_flush)
          - FRAMES_W'(o_frame);
      lost_pend_r <= lost_pend_r + lost_new - FRAMES_W'(o_tail_drop);
    end
  end

  // ---------------------------------------------------------------------------
  // CUT-THROUGH VERDICTS
  // ---------------------------------------------------------------------------
  // Each cut-through copy taken here gets one verdict, in the order of the copies. A copy
  // dropped here is bad at once. One written into the crossing waits for the sender,
  // which gives its verdict once the last FCS byte is out, or is bad once the crossing
  // goes down. A verdict leaves only from the oldest copy, so a copy dropped behind one
  // still in the crossing never overtakes it. A sender pulse that comes after the
  // crossing went down finds every copy decided and is dropped.
  localparam int CUT_DEPTH = 4;
  localparam int CUT_W = $clog2(CUT_DEPTH + 1);
  localparam int CUT_IDX_W = $clog2(CUT_DEPTH);

  logic                 cut_good_pulse;
  logic                 cut_bad_pulse;
  logic [CUT_DEPTH-1:0] cut_known_r;  // verdict decided
  logic [CUT_DEPTH-1:0] cut_bad_r;
  logic [    CUT_W-1:0] cut_count_r;
  logic [CUT_DEPTH-1:0] cut_known;
  logic [CUT_DEPTH-1:0] cut_bad;
  logic                 cut_pop;
  logic                 cut_push;
  logic [    CUT_W-1:0] cut_slot;  // place of a push after the pop
  logic                 cut_waiting;  // a copy in the crossing still waits for the sender

  assign cut_pop = (cut_count_r != '0) && cut_known_r[0];
  assign cut_push = sof_take && i_word_cut;
  assign cut_slot = cut_count_r - CUT_W'(cut_pop);

  assign o_cut_done = cut_pop;
  assign o_cut_bad = cut_bad_r[0];

  // The oldest undecided copy takes the sender's pulse, and a crossing that went down
  // decides every copy in it as lost.
  always_comb begin
    cut_known   = cut_known_r;
    cut_bad     = cut_bad_r;
    cut_waiting = 1'b0;
    for (int k = 0; k < CUT_DEPTH; k++) begin
      if ((CUT_W'(k) < cut_count_r) && !cut_known_r[k]) begin
        if (!o_active) begin
          cut_known[k] = 1'b1;
          cut_bad[k]   = 1'b1;
        end else if (!cut_waiting && (cut_good_pulse || cut_bad_pulse)) begin
          cut_known[k] = 1'b1;
          cut_bad[k]   = cut_bad_pulse;
        end
        cut_waiting = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_count_r <= '0;
      cut_known_r <= '0;
    end else begin
      cut_count_r <= cut_slot + CUT_W'(cut_push);
      cut_known_r <= cut_pop ? (cut_known >> 1) : cut_known;
      if (cut_push) begin
        cut_known_r[cut_slot[CUT_IDX_W-1:0]] <= !(write && !closing);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    cut_bad_r <= cut_pop ? (cut_bad >> 1) : cut_bad;
    if (cut_push) begin
      cut_bad_r[cut_slot[CUT_IDX_W-1:0]] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // CROSSING
  // ---------------------------------------------------------------------------
  logic                 rd_valid;
  logic                 rd_ready;
  logic   [CROSS_W-1:0] rd_data;
  logic                 rd_active;
  logic   [LEVEL_W-1:0] rd_level;
  logic                 tx_start;
  logic                 tx_skip;
  logic                 tx_underrun;
  logic                 tx_bad;
  logic                 tx_enable;
  speed_e               tx_speed;
  logic   [ CTRL_W-1:0] tx_ctrl;
  logic                 start_src_active;
  logic                 skip_src_active;
  logic                 underrun_src_active;
  logic                 bad_src_active;
  logic                 tx_end;
  logic                 end_src_active;
  logic                 tx_cut_good;
  logic                 cut_good_src_active;
  logic                 tx_cut_bad;
  logic                 cut_bad_src_active;
  logic                 tx_active;

  bnt_cdc_fifo #(
      .WIDTH     (CROSS_W),
      .DEPTH_LOG2(FIFO_DEPTH_LOG2)
  ) u_fifo (
      .i_wr_clk   (i_clk),
      .i_wr_rst_n (i_rst_n),
      .i_wr_valid (fifo_valid),
      .o_wr_ready (wr_ready),
      .i_wr_data  ({fifo_cut, fifo_word}),
      .o_wr_active(wr_active),
      .i_rd_clk   (i_tx_clk),
      .i_rd_rst_n (i_tx_rst_n),
      .o_rd_valid (rd_valid),
      .i_rd_ready (rd_ready),
      .o_rd_data  (rd_data),
      .o_rd_active(rd_active),
      .o_rd_level (rd_level)
  );

  bnt_sync_bit #(
      .WIDTH      (CTRL_W),
      .RESET_VALUE({1'b0, SPEED_1000})
  ) u_sync_ctrl (
      .i_clk  (i_tx_clk),
      .i_rst_n(i_tx_rst_n),
      .i_async({i_enable, i_speed}),
      .o_sync (tx_ctrl)
  );

  assign tx_enable = tx_ctrl[CTRL_W-1];
  assign tx_speed  = speed_e'(tx_ctrl[CTRL_W-2:0]);

  bnt_sync_pulse u_sync_start (
      .i_src_clk   (i_tx_clk),
      .i_src_rst_n (i_tx_rst_n),
      .i_src_pulse (tx_start),
      .o_src_active(start_src_active),
      .i_dst_clk   (i_clk),
      .i_dst_rst_n (i_rst_n),
      .o_dst_pulse (o_start),
      .o_dst_active(start_active)
  );

  bnt_sync_pulse u_sync_skip (
      .i_src_clk   (i_tx_clk),
      .i_src_rst_n (i_tx_rst_n),
      .i_src_pulse (tx_skip),
      .o_src_active(skip_src_active),
      .i_dst_clk   (i_clk),
      .i_dst_rst_n (i_rst_n),
      .o_dst_pulse (o_skip),
      .o_dst_active(skip_active)
  );

  bnt_sync_pulse u_sync_underrun (
      .i_src_clk   (i_tx_clk),
      .i_src_rst_n (i_tx_rst_n),
      .i_src_pulse (tx_underrun),
      .o_src_active(underrun_src_active),
      .i_dst_clk   (i_clk),
      .i_dst_rst_n (i_rst_n),
      .o_dst_pulse (o_underrun),
      .o_dst_active(underrun_active)
  );

  bnt_sync_pulse u_sync_bad (
      .i_src_clk   (i_tx_clk),
      .i_src_rst_n (i_tx_rst_n),
      .i_src_pulse (tx_bad),
      .o_src_active(bad_src_active),
      .i_dst_clk   (i_clk),
      .i_dst_rst_n (i_rst_n),
      .o_dst_pulse (o_bad),
      .o_dst_active(bad_active)
  );

  bnt_sync_pulse u_sync_end (
      .i_src_clk   (i_tx_clk),
      .i_src_rst_n (i_tx_rst_n),
      .i_src_pulse (tx_end),
      .o_src_active(end_src_active),
      .i_dst_clk   (i_clk),
      .i_dst_rst_n (i_rst_n),
      .o_dst_pulse (end_pulse),
      .o_dst_active(end_active)
  );

  bnt_sync_pulse u_sync_cut_good (
      .i_src_clk   (i_tx_clk),
      .i_src_rst_n (i_tx_rst_n),
      .i_src_pulse (tx_cut_good),
      .o_src_active(cut_good_src_active),
      .i_dst_clk   (i_clk),
      .i_dst_rst_n (i_rst_n),
      .o_dst_pulse (cut_good_pulse),
      .o_dst_active(cut_good_active)
  );

  bnt_sync_pulse u_sync_cut_bad (
      .i_src_clk   (i_tx_clk),
      .i_src_rst_n (i_tx_rst_n),
      .i_src_pulse (tx_cut_bad),
      .o_src_active(cut_bad_src_active),
      .i_dst_clk   (i_clk),
      .i_dst_rst_n (i_rst_n),
      .o_dst_pulse (cut_bad_pulse),
      .o_dst_active(cut_bad_active)
  );

  // ---------------------------------------------------------------------------
  // TRANSMIT SIDE
  // ---------------------------------------------------------------------------
  // The sender runs only while all eight crossings are up, so no frame event is lost.
  assign tx_active = rd_active && start_src_active && skip_src_active && underrun_src_active
      && bad_src_active && end_src_active && cut_good_src_active && cut_bad_src_active;

  bnt_tx_gmii #(
      .LEVEL_W(LEVEL_W)
  ) u_gmii (
      .i_tx_clk    (i_tx_clk),
      .i_tx_rst_n  (i_tx_rst_n),
      .i_active    (tx_active),
      .i_enable    (tx_enable),
      .i_speed     (tx_speed),
      .i_word      (mac_word_t'(rd_data[MAC_WORD_W-1:0])),
      .i_cut       (rd_data[CROSS_W-1]),
      .i_word_valid(rd_valid),
      .o_word_ready(rd_ready),
      .i_level     (rd_level),
      .o_txd       (o_txd),
      .o_tx_en     (o_tx_en),
      .o_tx_er     (o_tx_er),
      .o_start     (tx_start),
      .o_skip      (tx_skip),
      .o_underrun  (tx_underrun),
      .o_bad       (tx_bad),
      .o_end       (tx_end),
      .o_cut_good  (tx_cut_good),
      .o_cut_bad   (tx_cut_bad)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The flush outlasts the crossing by the reader's slot, its read pipeline and one
  // maximum frame with a tag and a trailer, which the edit stage may give out whole.
  localparam int FLUSH_HOLD_MAX = 512;

  int flush_hold_cycles;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !(o_active && flush_r)) begin
      flush_hold_cycles <= 0;
    end else begin
      flush_hold_cycles <= flush_hold_cycles + 1;
    end
  end

  logic disabled_open_r;  // the open frame saw the port disabled in a cycle without a take

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !o_active || take) begin
      disabled_open_r <= 1'b0;
    end else if (frame_open_r && !i_enable) begin
      disabled_open_r <= 1'b1;
    end
  end

  a_ready_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r && !skid_valid_r |-> o_word_ready);
  a_write_only_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write |-> o_active);
  a_no_write_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write |-> !o_flush);
  a_flush_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_hold_cycles < FLUSH_HOLD_MAX);
  a_skid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    skid_valid_r && !wr_ready && o_active |=> skid_valid_r && $stable(
      skid_word_r
  ));
  a_no_take_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_word_ready);
  a_open_needs_crossing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_open |-> o_active);
  a_open_frames_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (sof_write |-> open_frames_r != '1) and (end_pulse |-> open_frames_r != '0));
  a_sent_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    end_pulse || (sof_drop && !o_flush) |-> sent_pend_r < FRAMES_W'(2 ** FRAMES_W - 2));
  a_lost_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    {1'b0, lost_pend_r} + {1'b0, lost_new} <= (FRAMES_W + 1)'(2 ** FRAMES_W - 1));
  a_disable_closes_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && disabled_open_r && o_active |-> write && (wr_word == CLOSE_WORD));
  a_cut_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cut_push |-> cut_slot != CUT_W'(CUT_DEPTH));
  a_cut_pulse_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_active && (cut_good_pulse || cut_bad_pulse) |-> cut_waiting);
  a_tx_en_needs_crossing :
  assert property (@(posedge i_tx_clk) disable iff (!i_tx_rst_n) !tx_active |=> !o_tx_en);
`endif

endmodule
