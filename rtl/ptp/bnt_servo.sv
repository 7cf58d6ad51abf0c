// Servo: path offsets of the parent's Syncs, their combination and the time base loop.
module bnt_servo
  import bnt_pkg::*;
  import bnt_ptp_pkg::*;
  import bnt_cfg_pkg::*;
  import bnt_servo_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // shared records, only the servo fields and the epoch
    input  cfg_t                              i_cfg,
    input  tstamp_t                           i_now,
    input  logic                              i_sample_valid,
    input  sync_sample_t                      i_sample,
    input  bmca_sel_t                         i_sel,
    /* verilator lint_on UNUSEDSIGNAL */
    output servo_tb_t                         o_tb,
    output logic [NUM_EGRESS-1:0][31:0]       o_path_offset,
    output logic                              o_lock,
    output logic                              o_holdover,
    output servo_ev_t                         o_ev
);

  typedef logic [OFF_W-1:0] off_t;
  typedef logic [FINE_W-1:0] fine_t;

  localparam int SEC_HALF_W = SEC_W / 2;
  localparam int FINE_HALF_W = FINE_W / 2;
  localparam int OFF_LO_W = 26;
  localparam int OFF_HI_W = OFF_W - OFF_LO_W;
  localparam logic [SUBNS_W-1:0] SUBNS_ZERO = '0;

  // Sample fields carried down the offset pipeline
  typedef struct packed {
    port_e              port;
    logic               loop;  // also taken into the loop
    logic [SEQ_W-1:0]   seq;
    logic [EPOCH_W-1:0] epoch;
  } tag_t;

  // ---------------------------------------------------------------------------
  // DECLARATIONS
  // ---------------------------------------------------------------------------
  logic                               en;
  logic [US_W-1:0]                    us_count_r;
  logic                               tick_r;
  logic [NUM_EGRESS-1:0]              eligible;
  logic [NUM_EGRESS-1:0]              eligible_r;

  // acceptance
  logic                               state_ok;
  logic                               sample_ok;
  logic                               origin_ok;
  logic                               corr_ok;
  logic                               step_pend_r;
  logic [EPOCH_W-1:0]                 step_epoch_r;
  logic                               step_hold;  // own step made, its epoch not yet shown

  // offset pipeline
  logic                               p1_valid_r;
  tag_t                               p1_tag_r;
  logic [SEC_W-1:0]                   p1_sec_in_r;
  logic [SEC_W-1:0]                   p1_sec_org_r;
  fine_t                              p1_x_r;  // ingress ns and sub-ns
  fine_t                              p1_y_r;  // origin ns
  fine_t                              p1_z_r;  // correction
  fine_t                              p1_csa_sum;
  fine_t                              p1_csa_carry;
  logic                               p2_valid_r;
  tag_t                               p2_tag_r;
  logic [SEC_HALF_W-1:0]              p2_sec_lo_r;
  logic                               p2_sec_borrow_r;
  logic [SEC_HALF_W-1:0]              p2_sec_in_hi_r;
  logic [SEC_HALF_W-1:0]              p2_sec_org_hi_r;
  logic [FINE_HALF_W-1:0]             p2_fine_lo_r;
  logic                               p2_fine_carry_r;
  logic [FINE_HALF_W-1:0]             p2_sum_hi_r;
  logic [FINE_HALF_W-1:0]             p2_carry_hi_r;
  logic                               p3_valid_r;
  tag_t                               p3_tag_r;
  logic [SEC_W-1:0]                   p3_sec_r;
  fine_t                              p3_fine_r;
  logic                               p3_near;
  off_t                               p3_base;
  logic                               p4_valid_r;
  tag_t                               p4_tag_r;
  logic                               p4_near_r;
  logic [SEC_W-1:0]                   p4_sec_r;
  fine_t                              p4_fine_r;
  off_t                               p4_base_r;
  logic                               p5_valid_r;
  tag_t                               p5_tag_r;
  logic                               p5_near_r;
  logic [SEC_W-1:0]                   p5_sec_r;
  fine_t                              p5_fine_r;
  logic [OFF_LO_W-1:0]                p5_lo_r;
  logic                               p5_carry_r;
  logic [OFF_HI_W-1:0]                p5_base_hi_r;
  logic [OFF_HI_W-1:0]                p5_fine_hi_r;
  logic                               s_valid_r;
  tag_t                               s_tag_r;
  logic                               s_near_r;
  logic [SEC_W-1:0]                   s_sec_r;
  fine_t                              s_fine_r;
  off_t                               s_off_r;

  // path offsets
  logic [NUM_EGRESS-1:0][31:0]        path_offset_r;
  logic [OFF_W-17:0]                  s_ns;

  // window and job
  logic                               s_loop;
  logic [NUM_EGRESS-1:0]              s_port;  // one-hot
  logic                               joins;
  logic                               win_open_r;
  logic [SEQ_W-1:0]                   win_seq_r;
  logic [EPOCH_W-1:0]                 win_epoch_r;
  logic [NUM_EGRESS-1:0]              win_mask_r;
  off_t [NUM_EGRESS-1:0]              win_off_r;
  logic                               win_far_r;
  logic [SEC_W-1:0]                   win_far_sec_r;
  fine_t                              win_far_fine_r;
  logic [TIMER_W-1:0]                 win_timer_r;
  logic                               win_expired_r;
  logic                               win_done;
  logic                               win_close;
  logic [SPAN_W-1:0]                  now_ns;  // residence counter, whole ns
  logic [SPAN_W-1:0]                  open_ns_r;  // last window opened
  logic                               open_known_r;
  logic [SPAN_W-1:0]                  win_span_r;  // Sync interval, ns
  logic [LOG_W-1:0]                   win_log;
  logic                               job_valid_r;
  servo_job_t                         job_r;
  logic                               job_take;
  logic                               job_free;

  // holdover and loop
  logic [TIMER_W-1:0]                 hold_timer_r;
  logic                               hold_expired_r;
  logic                               have_r;
  logic                               holdover_r;
  logic                               hold_enter;
  logic                               loop_busy;
  logic                               loop_step;
  logic [SEC_W-1:0]                   loop_adjust_sec;
  logic [NS_W-1:0]                    loop_adjust_ns;
  logic                               loop_update;
  logic                               loop_lock;
  logic [ADDEND_W-1:0]                loop_addend;

  assign en = i_cfg.servo_en;
  assign now_ns = i_now.rtime[16+:SPAN_W];

  always_comb begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      eligible[p] = (i_sel.state[p] == PS_SLAVE) || (i_sel.state[p] == PS_PASSIVE_SLAVE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eligible_r <= '0;
    end else begin
      eligible_r <= eligible;
    end
  end

  // ---------------------------------------------------------------------------
  // MICROSECOND TICK
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      us_count_r <= '0;
      tick_r     <= 1'b0;
    end else begin
      tick_r     <= (us_count_r == US_W'(US_CYCLES - 1));
      us_count_r <= (us_count_r == US_W'(US_CYCLES - 1)) ? '0 : us_count_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // ACCEPTANCE
  // ---------------------------------------------------------------------------
  // Samples of the parent through a port in SLAVE or PASSIVE_SLAVE state, of the own
  // domain and of the present epoch. The origin nanoseconds must be below one second
  // and the correction within +-2^30 ns.
  always_comb begin
    state_ok = 1'b0;
    for (int p = 0; p < NUM_EGRESS; p++) begin
      if (i_sample.in_port == port_e'(p)) begin
        state_ok = eligible[p];
      end
    end
    origin_ok = (i_sample.origin.ns < NS_PER_SEC);
    corr_ok   = (i_sample.corr[CF_W-1:FINE_W-2] == '0) || (i_sample.corr[CF_W-1:FINE_W-2] == '1);
    sample_ok = i_sample_valid && i_sel.gm_valid && state_ok
        && (i_sample.src_port_id == i_sel.parent_port_id)
        && (i_sample.domain == i_cfg.ptp_domain) && (i_sample.in_epoch == i_now.epoch)
        && origin_ok && corr_ok;
  end

  // The own step is pending from its strobe until the epoch moves on. Until then the
  // offsets still describe the time before the step.
  assign step_hold = (step_pend_r && (i_now.epoch == step_epoch_r)) || loop_step;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !en) begin
      step_pend_r  <= 1'b0;
      step_epoch_r <= '0;
    end else if (loop_step) begin
      step_pend_r  <= 1'b1;
      step_epoch_r <= i_now.epoch;
    end else if (i_now.epoch != step_epoch_r) begin
      step_pend_r <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // OFFSET
  // ---------------------------------------------------------------------------
  // offset = (in sec - origin sec) x 10^9 x 2^16 + fine, with
  // fine = in ns x 2^16 + in sub-ns - origin ns x 2^16 - corr, all in 2^-16 ns.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
    end else begin
      p1_valid_r <= sample_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sample_ok) begin
      p1_tag_r <= '{
          port: i_sample.in_port,
          loop: en && !step_hold,
          seq: i_sample.seq_id,
          epoch: i_sample.in_epoch
      };
      p1_sec_in_r  <= i_sample.in_tod.sec;
      p1_sec_org_r <= i_sample.origin.sec;
      p1_x_r       <= FINE_W'({i_sample.in_tod.ns, i_sample.in_tod.subns});
      p1_y_r       <= FINE_W'({i_sample.origin.ns[NS_W-1:0], SUBNS_ZERO});
      p1_z_r       <= i_sample.corr[FINE_W-1:0];
    end
  end

  // fine = x + ~y + ~z + 2, reduced by a carry-save row
  always_comb begin
    p1_csa_sum   = p1_x_r ^ ~p1_y_r ^ ~p1_z_r;
    p1_csa_carry = ((p1_x_r & ~p1_y_r) | (p1_x_r & ~p1_z_r) | (~p1_y_r & ~p1_z_r)) << 1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_valid_r <= 1'b0;
      p3_valid_r <= 1'b0;
      p4_valid_r <= 1'b0;
      p5_valid_r <= 1'b0;
      s_valid_r  <= 1'b0;
    end else begin
      p2_valid_r <= p1_valid_r;
      p3_valid_r <= p2_valid_r;
      p4_valid_r <= p3_valid_r;
      p5_valid_r <= p4_valid_r;
      s_valid_r  <= p5_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    p2_tag_r <= p1_tag_r;
    {p2_sec_borrow_r, p2_sec_lo_r} <= {1'b0, p1_sec_in_r[SEC_HALF_W-1:0]}
        - {1'b0, p1_sec_org_r[SEC_HALF_W-1:0]};
    p2_sec_in_hi_r <= p1_sec_in_r[SEC_W-1:SEC_HALF_W];
    p2_sec_org_hi_r <= p1_sec_org_r[SEC_W-1:SEC_HALF_W];
    {p2_fine_carry_r, p2_fine_lo_r} <= {1'b0, p1_csa_sum[FINE_HALF_W-1:0]}
        + {1'b0, p1_csa_carry[FINE_HALF_W-1:0]} + (FINE_HALF_W + 1)'(2);
    p2_sum_hi_r <= p1_csa_sum[FINE_W-1:FINE_HALF_W];
    p2_carry_hi_r <= p1_csa_carry[FINE_W-1:FINE_HALF_W];
  end

  always_ff @(posedge i_clk) begin
    p3_tag_r  <= p2_tag_r;
    p3_sec_r  <= {p2_sec_in_hi_r - p2_sec_org_hi_r - SEC_HALF_W'(p2_sec_borrow_r), p2_sec_lo_r};
    p3_fine_r <= {p2_sum_hi_r + p2_carry_hi_r + FINE_HALF_W'(p2_fine_carry_r), p2_fine_lo_r};
  end

  // A seconds difference of -8 to 7 gives the offset exactly; any other is far, at
  // least 5.9 s, and is stepped.
  always_comb begin
    p3_near = (p3_sec_r[SEC_W-1:NEAR_W-1] == '0) || (p3_sec_r[SEC_W-1:NEAR_W-1] == '1);
    p3_base = '0;
    for (int k = -8; k < 8; k++) begin
      if (p3_sec_r[NEAR_W-1:0] == NEAR_W'(k)) begin
        p3_base = off_t'(longint'(k) * longint'(SEC_UNITS));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    p4_tag_r  <= p3_tag_r;
    p4_near_r <= p3_near;
    p4_sec_r  <= p3_sec_r;
    p4_fine_r <= p3_fine_r;
    p4_base_r <= p3_base;
  end

  always_ff @(posedge i_clk) begin
    p5_tag_r  <= p4_tag_r;
    p5_near_r <= p4_near_r;
    p5_sec_r  <= p4_sec_r;
    p5_fine_r <= p4_fine_r;
    {p5_carry_r, p5_lo_r} <= {1'b0, p4_base_r[OFF_LO_W-1:0]} + {1'b0, p4_fine_r[OFF_LO_W-1:0]};
    p5_base_hi_r <= p4_base_r[OFF_W-1:OFF_LO_W];
    p5_fine_hi_r <= OFF_HI_W'(signed'(p4_fine_r[FINE_W-1:OFF_LO_W]));
  end

  always_ff @(posedge i_clk) begin
    s_tag_r  <= p5_tag_r;
    s_near_r <= p5_near_r;
    s_sec_r  <= p5_sec_r;
    s_fine_r <= p5_fine_r;
    s_off_r  <= {p5_base_hi_r + p5_fine_hi_r + OFF_HI_W'(p5_carry_r), p5_lo_r};
  end

  // ---------------------------------------------------------------------------
  // PATH OFFSETS
  // ---------------------------------------------------------------------------
  // Whole ns, rounded down, saturated to 32 bits
  assign s_ns = s_off_r[OFF_W-1:16];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      path_offset_r <= '0;
    end else if (s_valid_r) begin
      for (int p = 0; p < NUM_EGRESS; p++) begin
        if (s_tag_r.port == port_e'(p)) begin
          if (!s_near_r) begin
            path_offset_r[p] <= s_sec_r[SEC_W-1] ? 32'h8000_0000 : 32'h7FFF_FFFF;
          end else if (s_ns[OFF_W-17:31] == '0 || s_ns[OFF_W-17:31] == '1) begin
            path_offset_r[p] <= s_ns[31:0];
          end else begin
            path_offset_r[p] <= s_ns[OFF_W-17] ? 32'h8000_0000 : 32'h7FFF_FFFF;
          end
        end
      end
    end
  end

  assign o_path_offset = path_offset_r;

  // ---------------------------------------------------------------------------
  // COMBINATION WINDOW
  // ---------------------------------------------------------------------------
  // The first sample opens a window. Samples of its sequenceId and epoch from ports
  // not yet in it join. It closes after COMBINE_WINDOW us, once every port in SLAVE or
  // PASSIVE_SLAVE state has joined, or when a sample that cannot join arrives, which
  // then opens the next window.
  always_comb begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      s_port[p] = (s_tag_r.port == port_e'(p));
    end
  end

  assign s_loop    = s_valid_r && s_tag_r.loop && en;
  assign win_done  = win_open_r && (win_expired_r || ((eligible_r & ~win_mask_r) == '0));
  assign joins     = win_open_r && !win_done && s_loop && (s_tag_r.seq == win_seq_r)
      && (s_tag_r.epoch == win_epoch_r) && ((win_mask_r & s_port) == '0);
  assign win_close = win_done || (win_open_r && s_loop && !joins);
  assign job_free  = !job_valid_r || job_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !en) begin
      win_open_r  <= 1'b0;
      win_mask_r  <= '0;
      win_far_r   <= 1'b0;
      win_timer_r <= '0;
      win_expired_r <= 1'b0;
    end else begin
      win_expired_r <= (win_timer_r >= i_cfg.combine_window_us);
      if (s_loop && !joins) begin
        win_open_r  <= 1'b1;
        win_mask_r  <= s_port;
        win_far_r   <= !s_near_r;
        win_timer_r <= '0;
        win_expired_r <= 1'b0;
      end else if (win_close) begin
        win_open_r <= 1'b0;
      end else begin
        if (joins) begin
          win_mask_r <= win_mask_r | s_port;
          win_far_r <= win_far_r || !s_near_r;
        end
        if (tick_r && (win_timer_r != '1)) begin
          win_timer_r <= win_timer_r + 1'b1;
        end
      end
    end
  end

  // Sync interval, from one window opening to the next by the residence counter. It is
  // unknown after SERVO_EN rises and after holdover, and then taken as the longest.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !en) begin
      open_ns_r    <= '0;
      open_known_r <= 1'b0;
      win_span_r   <= '1;
    end else if (s_loop && !joins) begin
      open_ns_r    <= now_ns;
      open_known_r <= 1'b1;
      win_span_r   <= open_known_r ? now_ns - open_ns_r : '1;
    end else if (hold_enter) begin
      open_known_r <= 1'b0;
    end
  end

  always_comb begin
    win_log = LOG_W'(LOG_MIN);
    for (int b = LOG_MIN + 1; b < SPAN_W; b++) begin
      if (win_span_r[b]) begin
        win_log = LOG_W'(b);
      end
    end
  end

  // The first far path of a window is kept.
  always_ff @(posedge i_clk) begin
    if (s_loop && (!joins || !win_far_r)) begin
      win_far_sec_r  <= s_sec_r;
      win_far_fine_r <= s_fine_r;
    end
    if (s_loop && !joins) begin
      win_seq_r   <= s_tag_r.seq;
      win_epoch_r <= s_tag_r.epoch;
    end
    for (int p = 0; p < NUM_EGRESS; p++) begin
      if (s_loop && s_port[p]) begin
        win_off_r[p] <= s_off_r;
      end
    end
  end

  // A window that closes while the loop still holds the one before is dropped.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !en) begin
      job_valid_r <= 1'b0;
    end else begin
      job_valid_r <= (job_valid_r && !job_take) || (win_close && job_free);
    end
  end

  always_ff @(posedge i_clk) begin
    if (win_close && job_free) begin
      job_r.mask     <= win_far_r ? '0 : win_mask_r;
      job_r.off      <= win_off_r;
      job_r.far_path      <= win_far_r;
      job_r.far_sec  <= win_far_sec_r;
      job_r.far_fine <= win_far_fine_r;
      job_r.epoch    <= win_epoch_r;
      job_r.log      <= win_log;
    end
  end

  // ---------------------------------------------------------------------------
  // HOLDOVER
  // ---------------------------------------------------------------------------
  assign hold_enter = en && have_r && !holdover_r && hold_expired_r
      && !loop_busy && !job_valid_r && !win_open_r && !s_loop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !en) begin
      hold_timer_r <= '0;
      hold_expired_r <= 1'b0;
      have_r       <= 1'b0;
      holdover_r   <= 1'b0;
    end else begin
      hold_expired_r <= !s_loop && (hold_timer_r >= i_cfg.holdover_us);
      if (s_loop) begin
        hold_timer_r <= '0;
        have_r       <= 1'b1;
        holdover_r   <= 1'b0;
      end else begin
        if (tick_r && (hold_timer_r != '1)) begin
          hold_timer_r <= hold_timer_r + 1'b1;
        end
        if (hold_enter) begin
          holdover_r <= 1'b1;
        end
      end
    end
  end

  assign o_holdover = holdover_r;

  // ---------------------------------------------------------------------------
  // LOOP
  // ---------------------------------------------------------------------------
  bnt_servo_loop u_loop (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_en          (en),
      .i_kp          (i_cfg.servo_kp),
      .i_ki          (i_cfg.servo_ki),
      .i_threshold_ns(i_cfg.step_threshold_ns),
      .i_nominal     ({i_cfg.addend_int, i_cfg.addend_frac}),
      .i_epoch       (i_now.epoch),
      .i_now_ns      (now_ns),
      .i_step_pend   (step_hold),
      .i_job_valid   (job_valid_r),
      .i_job         (job_r),
      .o_job_take    (job_take),
      .i_holdover    (hold_enter),
      .o_busy        (loop_busy),
      .o_step        (loop_step),
      .o_adjust_sec  (loop_adjust_sec),
      .o_adjust_ns   (loop_adjust_ns),
      .o_update      (loop_update),
      .o_lock        (loop_lock),
      .o_addend      (loop_addend)
  );

  assign o_lock = loop_lock;

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  always_comb begin
    o_tb             = '0;
    o_tb.en          = en;
    o_tb.addend_int  = loop_addend[ADDEND_W-1:ADDEND_FRAC_W];
    o_tb.addend_frac = loop_addend[ADDEND_FRAC_W-1:0];
    o_tb.step        = loop_step;
    o_tb.adjust_sec  = loop_adjust_sec;
    o_tb.adjust_ns   = 48'(loop_adjust_ns);
  end

  always_comb begin
    o_ev          = '0;
    o_ev.holdover = hold_enter;
    o_ev.step     = loop_step;
    o_ev.sample   = loop_update;
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_window_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) win_open_r |-> (win_mask_r != '0));
  a_join_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) joins |-> !win_close);
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_take |-> job_valid_r);
  a_step_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) loop_step |-> !step_pend_r);
  a_no_slew :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_tb.slew);
  a_path_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s_valid_r |-> (s_tag_r.port != PORT_LOCAL));
`endif

endmodule
