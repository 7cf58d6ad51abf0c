// Ring port receive MAC: receive-clock half, crossings and core-side word stream.
module bnt_rx_mac
  import bnt_pkg::*;
#(
    parameter int FIFO_DEPTH_LOG2 = 3
) (
    input  logic           i_rx_clk,
    input  logic           i_rx_rst_n,
    input  logic     [7:0] i_rxd,
    input  logic           i_rx_dv,
    input  logic           i_rx_er,
    input  logic           i_link_up,
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_enable,
    input  speed_e         i_speed,
    output rx_word_t       o_word,
    output logic           o_word_valid,
    input  logic           i_word_ready,
    output logic           o_sfd,
    output logic           o_active
);

  localparam int CFG_W = 3;

  // ---------------------------------------------------------------------------
  // RECEIVE CLOCK SIDE
  // ---------------------------------------------------------------------------
  logic     [CFG_W-1:0] rx_cfg;
  logic                 rx_enable;
  speed_e               rx_speed;
  logic                 rx_link_up;
  logic                 rx_fifo_active;
  logic                 rx_pulse_active;
  logic                 rx_sfd;
  rx_word_t             rx_word;
  logic                 rx_word_valid;
  logic                 rx_word_ready;

  bnt_sync_bit #(
      .WIDTH(CFG_W)
  ) u_cfg_sync (
      .i_clk  (i_rx_clk),
      .i_rst_n(i_rx_rst_n),
      .i_async({i_enable, i_speed}),
      .o_sync (rx_cfg)
  );

  assign rx_enable = rx_cfg[CFG_W-1];
  assign rx_speed  = speed_e'(rx_cfg[1:0]);

  bnt_sync_bit u_link_sync (
      .i_clk  (i_rx_clk),
      .i_rst_n(i_rx_rst_n),
      .i_async(i_link_up),
      .o_sync (rx_link_up)
  );

  bnt_rx_gmii u_gmii (
      .i_clk       (i_rx_clk),
      .i_rst_n     (i_rx_rst_n),
      .i_rxd       (i_rxd),
      .i_rx_dv     (i_rx_dv),
      .i_rx_er     (i_rx_er),
      .i_enable    (rx_enable),
      .i_speed     (rx_speed),
      .i_link_up   (rx_link_up),
      .i_active    (rx_fifo_active && rx_pulse_active),
      .o_sfd       (rx_sfd),
      .o_word      (rx_word),
      .o_word_valid(rx_word_valid),
      .i_word_ready(rx_word_ready)
  );

  // ---------------------------------------------------------------------------
  // CROSSINGS
  // ---------------------------------------------------------------------------
  // The core drains one word per TDM round (8 core cycles, 21 ns) against one word per
  // 64 ns at 1 Gb/s, so eight entries leave room for an eof word right behind the last
  // data word and for the pointer synchronizer delays.
  logic                         core_pulse;
  logic                         core_pulse_active;
  logic                         core_fifo_active;
  rx_word_t                     fifo_word;
  logic                         fifo_valid;
  logic                         fifo_ready;
  logic     [FIFO_DEPTH_LOG2:0] fifo_level;

  bnt_sync_pulse u_sfd_sync (
      .i_src_clk   (i_rx_clk),
      .i_src_rst_n (i_rx_rst_n),
      .i_src_pulse (rx_sfd),
      .o_src_active(rx_pulse_active),
      .i_dst_clk   (i_clk),
      .i_dst_rst_n (i_rst_n),
      .o_dst_pulse (core_pulse),
      .o_dst_active(core_pulse_active)
  );

  bnt_cdc_fifo #(
      .WIDTH     (RX_WORD_W),
      .DEPTH_LOG2(FIFO_DEPTH_LOG2)
  ) u_word_fifo (
      .i_wr_clk   (i_rx_clk),
      .i_wr_rst_n (i_rx_rst_n),
      .i_wr_valid (rx_word_valid),
      .o_wr_ready (rx_word_ready),
      .i_wr_data  (rx_word),
      .o_wr_active(rx_fifo_active),
      .i_rd_clk   (i_clk),
      .i_rd_rst_n (i_rst_n),
      .o_rd_valid (fifo_valid),
      .i_rd_ready (fifo_ready),
      .o_rd_data  (fifo_word),
      .o_rd_active(core_fifo_active),
      .o_rd_level (fifo_level)
  );

  // ---------------------------------------------------------------------------
  // CORE SIDE
  // ---------------------------------------------------------------------------
  // Frame closing rule: when either crossing drops, the receive side abandons its frame
  // and the words still in flight are lost. A frame whose sof word already went out is
  // then closed here with an empty eof word marked trunc, ahead of any later word, so
  // the parser sees exactly one eof per sof. A frame whose SFD event came through but
  // whose sof word did not is closed after that with an empty sof and eof word marked
  // trunc, which carries the label of its SFD event, so the parser pairs the event and
  // counts the frame RX_TRUNC.
  //
  // Frame numbers: the receive side restarts its SFD count at 0 whenever a crossing is
  // down, while the parser keeps counting core pulses. The count of core pulses at the
  // moment the pulse crossing drops is kept as a base and added to every later fnum, so
  // both counts agree again from the first frame after the crossing returns.
  logic                  core_active;
  logic                  pulse_active_r;
  logic     [FNUM_W-1:0] pulse_count_r;
  logic     [FNUM_W-1:0] pulse_count_nxt;
  logic     [FNUM_W-1:0] fnum_base_r;
  logic     [FNUM_W-1:0] fnum_base_nxt;
  logic                  frame_open_r;
  logic                  frame_open_nxt;
  logic                  close_owed_r;
  logic                  close_owed_nxt;
  logic     [FNUM_W-1:0] label_r;  // SFD event of the next sof word
  logic     [FNUM_W-1:0] label_nxt;
  logic                  cut_open_r;  // SFD events before fnum_base_r still lack a sof word
  logic                  cut_open_nxt;
  logic                  cut_owed;
  logic                  pulse_drop;
  rx_word_t              out_word_r;
  rx_word_t              out_word_nxt;
  logic                  out_valid_r;
  logic                  out_valid_nxt;
  logic                  out_load;
  rx_word_t              close_word;
  rx_word_t              cut_word;
  rx_word_t              next_word;

  assign core_active = core_fifo_active && core_pulse_active;
  assign out_load    = !out_valid_r || i_word_ready;
  assign pulse_drop  = pulse_active_r && !core_pulse_active;
  assign cut_owed    = cut_open_r && label_r != fnum_base_r;
  assign fifo_ready  = out_load && !close_owed_nxt && !cut_owed;

  always_comb begin
    close_word              = '0;
    close_word.eof          = 1'b1;
    close_word.status.trunc = 1'b1;
  end

  always_comb begin
    cut_word              = '0;
    cut_word.sof          = 1'b1;
    cut_word.eof          = 1'b1;
    cut_word.fnum         = label_r;
    cut_word.status.trunc = 1'b1;
  end

  always_comb begin
    next_word      = fifo_word;
    next_word.fnum = fifo_word.fnum + fnum_base_r;
  end

  always_comb begin
    pulse_count_nxt = pulse_count_r + FNUM_W'(core_pulse);
    fnum_base_nxt   = fnum_base_r;
    if (pulse_drop) begin
      fnum_base_nxt = pulse_count_nxt;
    end
  end

  always_comb begin
    out_word_nxt   = out_word_r;
    out_valid_nxt  = out_valid_r && !i_word_ready;
    frame_open_nxt = frame_open_r;
    close_owed_nxt = close_owed_r || (frame_open_r && !core_active);
    label_nxt      = label_r;

    if (out_load) begin
      if (close_owed_nxt) begin
        out_word_nxt   = close_word;
        out_valid_nxt  = 1'b1;
        frame_open_nxt = 1'b0;
        close_owed_nxt = 1'b0;
      end else if (cut_owed) begin
        out_word_nxt  = cut_word;
        out_valid_nxt = 1'b1;
        label_nxt     = label_r + 1'b1;
      end else if (fifo_valid) begin
        out_word_nxt   = next_word;
        out_valid_nxt  = 1'b1;
        frame_open_nxt = !fifo_word.eof;
        if (fifo_word.sof) begin
          label_nxt = next_word.fnum + 1'b1;
        end
      end
    end

    cut_open_nxt = pulse_drop || (cut_open_r && label_nxt != fnum_base_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pulse_active_r <= 1'b0;
      pulse_count_r  <= '0;
      fnum_base_r    <= '0;
      frame_open_r   <= 1'b0;
      close_owed_r   <= 1'b0;
      label_r        <= '0;
      cut_open_r     <= 1'b0;
      out_word_r     <= '0;
      out_valid_r    <= 1'b0;
    end else begin
      pulse_active_r <= core_pulse_active;
      pulse_count_r  <= pulse_count_nxt;
      fnum_base_r    <= fnum_base_nxt;
      frame_open_r   <= frame_open_nxt;
      close_owed_r   <= close_owed_nxt;
      label_r        <= label_nxt;
      cut_open_r     <= cut_open_nxt;
      out_word_r     <= out_word_nxt;
      out_valid_r    <= out_valid_nxt;
    end
  end

  assign o_word       = out_word_r;
  assign o_word_valid = out_valid_r;
  assign o_sfd        = core_pulse;
  assign o_active     = core_active;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  rx_word_t word_held_r;

  always_ff @(posedge i_clk) begin
    word_held_r <= o_word;
  end

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_word_valid && !i_word_ready |=> o_word_valid && o_word == word_held_r);
  a_sof_only_between_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_load && !close_owed_nxt && fifo_valid |-> fifo_word.sof == !frame_open_r);
  a_fifo_level_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fifo_level <= (FIFO_DEPTH_LOG2 + 1)'(2 ** FIFO_DEPTH_LOG2));
  a_rx_no_overflow :
  assert property (@(posedge i_rx_clk) disable iff (!i_rx_rst_n)
    rx_word_valid && rx_fifo_active && rx_pulse_active |-> rx_word_ready);
  // Every SFD event gets exactly one sof word, in order, from the FIFO or as a cut word
  a_sof_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_load && !close_owed_nxt && !cut_owed && fifo_valid && fifo_word.sof
    |-> next_word.fnum == label_r);
  a_cut_fifo_inactive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_load && !close_owed_nxt && cut_owed |-> !core_fifo_active);
  a_no_pulse_inactive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    core_pulse |-> core_pulse_active || !pulse_active_r);
`endif

endmodule
