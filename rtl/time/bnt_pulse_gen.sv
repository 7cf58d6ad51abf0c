// 1PPS and sampling pulses from the time of day.
module bnt_pulse_gen
  import bnt_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // shared record, and the seconds are not needed
    input  bnt_cfg_pkg::cfg_t i_cfg,
    input  tstamp_t           i_next,         // the time base output of the next cycle
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              i_next_step,    // i_next is the first stepped time
    output logic              o_pps,
    output logic              o_sample_pulse
);

  // Every decision is made on the time the outputs will show in the next cycle, so the
  // registered outputs change in exactly the cycle whose time of day reaches an edge.

  localparam int FRAC_W = 32;  // period fraction
  localparam int EXT_W = FRAC_W - SUBNS_W;
  localparam int T_W = NS_W + SUBNS_W;  // time within the second in 2^-16 ns
  localparam int PERIOD_W = NS_W + FRAC_W;  // 2^-32 ns
  localparam int INSTANT_W = PERIOD_W + 1;  // reaches past the end of the second
  localparam int QUOTIENT_W = NS_W;  // enough for a period of 1 ns or more
  localparam int COUNT_W = $clog2(QUOTIENT_W);
  localparam logic [NS_W-1:0] MIN_PERIOD_NS = NS_W'(1000);

  typedef logic [T_W-1:0] time_t;
  typedef logic [T_W:0] instant_time_t;
  typedef logic [PERIOD_W-1:0] period_t;

  // ---------------------------------------------------------------------------
  // STEP AND BOUNDARY
  // ---------------------------------------------------------------------------
  // Only a step re-aims. A slew start changes the epoch as well, but the time of day
  // runs on forward through a slew, so the pending instants stay valid. Reset counts as
  // a step, so the sampling generator is aimed by the same path.
  logic  [NS_W-1:0] ns_prev_r;
  logic             aim_req_r;
  logic             step;
  logic             wrap;  // a second boundary without a step
  time_t            now_next;

  assign now_next = {i_next.tod.ns, i_next.tod.subns};
  assign step     = aim_req_r || i_next_step;
  assign wrap     = !step && (i_next.tod.ns < ns_prev_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ns_prev_r <= '0;
      aim_req_r <= 1'b1;
    end else begin
      ns_prev_r <= i_next.tod.ns;
      aim_req_r <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // 1PPS
  // ---------------------------------------------------------------------------
  // Only a second entered through its boundary gives a pulse.
  logic [NS_W-1:0] width_r;
  logic            armed_r;
  logic            armed_nxt;
  logic            pps_r;

  assign armed_nxt = step ? 1'b0 : (wrap || armed_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      width_r <= '0;
      armed_r <= 1'b0;
      pps_r   <= 1'b0;
    end else begin
      width_r <= i_cfg.pulse_width_ns;
      armed_r <= armed_nxt;
      pps_r   <= i_cfg.pps_en && armed_nxt && (i_next.tod.ns < width_r);
    end
  end

  // ---------------------------------------------------------------------------
  // RE-AIM DIVIDER
  // ---------------------------------------------------------------------------
  // Restoring division of the stepped time by the period, one quotient bit every two
  // cycles. Only the remainder is kept, and the first instant after the step is the time
  // less the remainder plus one period. The top bits of the dividend start the remainder,
  // because they are below any period of 1 ns or more.
  //
  // The trial subtract is split at bit 32 to meet the clock. The first cycle registers
  // the low difference with its borrow and the high difference both with and without a
  // borrow in, and the second selects the high half and then partial or trial.
  localparam int LOW_W = 32;
  localparam int HIGH_W = INSTANT_W + 1 - LOW_W;  // high trial bits and the sign

  period_t                  period_r;
  period_t                  dividend;
  period_t                  base_r;  // the stepped time
  logic    [QUOTIENT_W-1:0] shift_r;  // dividend bits still to enter
  logic    [  PERIOD_W-1:0] remainder_r;
  logic    [ INSTANT_W-1:0] partial;
  logic    [       LOW_W:0] low_diff_r;  // borrow and low trial bits
  logic    [    HIGH_W-1:0] high_diff_r;  // high trial bits without a borrow in
  logic    [    HIGH_W-1:0] high_less_r;  // the same less one
  logic    [    HIGH_W-1:0] high_diff;
  logic    [   INSTANT_W:0] trial;
  logic    [   COUNT_W-1:0] count_r;
  logic                     select_phase_r;  // second cycle of a quotient bit
  period_t                  gap_r;  // period less remainder
  logic                     dividing_r;
  logic                     gap_phase_r;
  logic                     load_phase_r;
  logic                     sum_phase_r;
  logic                     live_r;
  logic                     mute_r;  // first live cycle
  logic                     wrapped_r;  // a boundary passed during the re-aim

  assign dividend  = {now_next, EXT_W'(0)};
  assign partial   = {remainder_r, shift_r[QUOTIENT_W-1]};
  assign high_diff = low_diff_r[LOW_W] ? high_less_r : high_diff_r;
  assign trial     = {high_diff, low_diff_r[LOW_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      period_r <= '0;
    end else begin
      period_r <= {i_cfg.sample_period_ns, i_cfg.sample_period_frac};
    end
  end

  always_ff @(posedge i_clk) begin
    if (step) begin
      base_r      <= dividend;
      remainder_r <= PERIOD_W'(dividend[PERIOD_W-1:QUOTIENT_W]);
      shift_r     <= dividend[QUOTIENT_W-1:0];
    end else if (dividing_r && !select_phase_r) begin
      low_diff_r  <= {1'b0, partial[LOW_W-1:0]} - {1'b0, period_r[LOW_W-1:0]};
      high_diff_r <= HIGH_W'(partial[INSTANT_W-1:LOW_W]) - HIGH_W'(period_r[PERIOD_W-1:LOW_W]);
      high_less_r <= HIGH_W'(partial[INSTANT_W-1:LOW_W]) + ~HIGH_W'(period_r[PERIOD_W-1:LOW_W]);
    end else if (dividing_r) begin
      remainder_r <= trial[INSTANT_W] ? partial[PERIOD_W-1:0] : trial[PERIOD_W-1:0];
      shift_r     <= shift_r << 1;
    end
    if (gap_phase_r) begin
      gap_r <= period_r - remainder_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r        <= '0;
      dividing_r     <= 1'b0;
      select_phase_r <= 1'b0;
      gap_phase_r    <= 1'b0;
      load_phase_r   <= 1'b0;
      sum_phase_r    <= 1'b0;
      live_r         <= 1'b0;
      mute_r         <= 1'b0;
      wrapped_r      <= 1'b0;
    end else if (step) begin
      count_r        <= '0;
      dividing_r     <= 1'b1;
      select_phase_r <= 1'b0;
      gap_phase_r    <= 1'b0;
      load_phase_r   <= 1'b0;
      sum_phase_r    <= 1'b0;
      live_r         <= 1'b0;
      mute_r         <= 1'b0;
      wrapped_r      <= 1'b0;
    end else begin
      count_r        <= dividing_r ? count_r + COUNT_W'(select_phase_r) : '0;
      dividing_r     <= dividing_r && !(select_phase_r && (count_r == COUNT_W'(QUOTIENT_W - 1)));
      select_phase_r <= dividing_r && !select_phase_r;
      gap_phase_r    <= dividing_r && select_phase_r && (count_r == COUNT_W'(QUOTIENT_W - 1));
      load_phase_r   <= gap_phase_r;
      sum_phase_r    <= load_phase_r;
      live_r         <= live_r || sum_phase_r;
      mute_r         <= sum_phase_r;
      wrapped_r      <= wrapped_r || wrap;
    end
  end

  // ---------------------------------------------------------------------------
  // SAMPLE INSTANTS
  // ---------------------------------------------------------------------------
  // The pending instant keeps the full period fraction and is compared at 2^-16 ns. The
  // next one and the end of the pending pulse are added a cycle behind it, which the
  // shortest period leaves time for. An instant past the second is never reached, and
  // the boundary restarts the count.
  logic          [INSTANT_W-1:0] next_r;
  logic          [INSTANT_W-1:0] next_sum_r;
  instant_time_t                 next_time;
  instant_time_t                 end_r;  // end of the pulse of the pending instant
  instant_time_t                 fall_r;  // end of the pulse that is high
  logic                          hit;
  logic                          pulse_r;
  logic                          pulse_nxt;
  logic                          sample_r;

  assign next_time = next_r[INSTANT_W-1:EXT_W];
  assign hit       = live_r && !step && !wrap && ({1'b0, now_next} >= next_time);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_sum_r <= '0;
      end_r      <= '0;
    end else begin
      next_sum_r <= next_r + INSTANT_W'(period_r);
      end_r      <= next_time + {1'b0, width_r, SUBNS_W'(0)};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_r <= '1;
      fall_r <= '0;
    end else if (wrap) begin
      next_r <= INSTANT_W'(period_r);
      fall_r <= {1'b0, width_r, SUBNS_W'(0)};
    end else if (load_phase_r && !wrapped_r) begin
      next_r <= INSTANT_W'(base_r) + INSTANT_W'(gap_r);
    end else if (hit) begin
      next_r <= next_sum_r;
      fall_r <= end_r;
    end
  end

  // An instant reached before the generator is live again, or in its first live cycle,
  // gives no pulse.
  always_comb begin
    if (step) begin
      pulse_nxt = 1'b0;
    end else if (wrap) begin
      pulse_nxt = live_r && !mute_r && (i_next.tod.ns < width_r);
    end else if (hit) begin
      pulse_nxt = !mute_r && ({1'b0, now_next} < end_r);
    end else begin
      pulse_nxt = pulse_r && ({1'b0, now_next} < fall_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pulse_r  <= 1'b0;
      sample_r <= 1'b0;
    end else begin
      pulse_r  <= pulse_nxt;
      sample_r <= i_cfg.sample_en && pulse_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  assign o_pps          = pps_r;
  assign o_sample_pulse = sample_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_next_in_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_next.tod.ns < NS_PER_SEC[NS_W-1:0]);
  // Without a step the time of day only moves back at a second boundary, which is why a
  // slew needs no re-aim.
  a_back_only_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !step && (i_next.tod.ns < ns_prev_r)
    |-> (ns_prev_r - i_next.tod.ns) > NS_PER_SEC[NS_W-1:0] - MIN_PERIOD_NS);
  a_one_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {dividing_r, gap_phase_r, load_phase_r, sum_phase_r, live_r}
  ));
  a_remainder_below_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (dividing_r || gap_phase_r) |-> remainder_r < period_r);
  a_aimed_after_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (load_phase_r && !wrapped_r && !wrap && !step) |=> next_r > INSTANT_W'(base_r));
  a_hits_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hit |=> !hit);
  a_period_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_cfg.sample_en && live_r) |-> period_r[PERIOD_W-1:FRAC_W] >= MIN_PERIOD_NS);
  a_width_below_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_cfg.sample_en && live_r) |-> width_r < period_r[PERIOD_W-1:FRAC_W]);
`endif

endmodule
