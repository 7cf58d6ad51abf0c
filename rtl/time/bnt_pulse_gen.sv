// 1PPS and sampling pulses from the time of day.
module bnt_pulse_gen
  import bnt_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // shared record, and seconds are not needed
    input  bnt_cfg_pkg::cfg_t i_cfg,
    input  tod_t              i_tod,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              o_pps,
    output logic              o_sample_pulse
);

  // Decisions are made on the time of day predicted two cycles ahead from the addend, so
  // the registered outputs line up with the cycle whose time they describe. A slew in
  // progress is left out of the prediction, which moves an edge by at most two slew steps.

  localparam int T_W = NS_W + SUBNS_W;  // ns with 16 fraction bits
  localparam int PERIOD_W = NS_W + 32;  // ns with 32 fraction bits
  localparam logic [T_W:0] SECOND = (T_W + 1)'(NS_PER_SEC) << SUBNS_W;
  localparam logic [T_W-1:0] CONTINUITY = T_W'(64) << SUBNS_W;  // largest step between cycles

  typedef logic [T_W-1:0] time_t;

  // ---------------------------------------------------------------------------
  // PREDICTION
  // ---------------------------------------------------------------------------
  logic  [T_W-1:0] ahead_r;  // twice the addend
  logic  [  T_W:0] ahead_wrap_r;  // twice the addend less one second
  logic  [  T_W:0] now_time;
  logic  [T_W-1:0] pred_sum;
  logic  [  T_W:0] pred_sum_wrap;
  time_t           pred_r;
  time_t           prev_r;

  assign now_time      = {1'b0, i_tod.ns, i_tod.subns};
  assign pred_sum      = now_time[T_W-1:0] + ahead_r;
  assign pred_sum_wrap = now_time + ahead_wrap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_r      <= '0;
      ahead_wrap_r <= -SECOND;
      pred_r       <= '0;
      prev_r       <= '0;
    end else begin
      ahead_r      <= T_W'({i_cfg.addend_int, i_cfg.addend_frac[31:16], 1'b0});
      ahead_wrap_r <= (T_W + 1)'({i_cfg.addend_int, i_cfg.addend_frac[31:16], 1'b0}) - SECOND;
      pred_r       <= pred_sum_wrap[T_W] ? pred_sum : pred_sum_wrap[T_W-1:0];
      prev_r       <= pred_r;
    end
  end

  // ---------------------------------------------------------------------------
  // CONTINUITY
  // ---------------------------------------------------------------------------
  // A small forward move is normal running, a small move across the end of the second is
  // a boundary, and anything else is a step.
  logic [T_W:0] forward;
  logic [T_W:0] across;
  logic         running;
  logic         boundary;

  assign forward  = {1'b0, pred_r} - {1'b0, prev_r};
  assign across   = {1'b0, pred_r} + SECOND - {1'b0, prev_r};
  assign running  = !forward[T_W] && forward[T_W-1:0] < CONTINUITY;
  assign boundary = forward[T_W] && !across[T_W] && across[T_W-1:0] < CONTINUITY;

  // ---------------------------------------------------------------------------
  // SAMPLE INSTANTS
  // ---------------------------------------------------------------------------
  // The next instant is kept with the full period fraction. After a step it is parked
  // beyond the second, so sampling resumes at the next boundary. The following instant is
  // added up a cycle ahead, which needs a period of at least two cycles.
  logic  [PERIOD_W-1:0] period_r;
  logic  [PERIOD_W-1:0] next_r;
  logic  [PERIOD_W-1:0] next_sum_r;  // next_r plus one period, a cycle behind next_r
  time_t                next_time;
  time_t                width_r;
  time_t                end_r;
  logic                 instant;

  assign next_time = next_r[PERIOD_W-1:PERIOD_W-T_W];
  assign instant   = running && pred_r >= next_time;

  // Period, width and the following instant are registered first, which keeps the wide
  // adders off the paths into next_r and end_r.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      period_r   <= '0;
      width_r    <= '0;
      next_sum_r <= '0;
    end else begin
      period_r   <= {i_cfg.sample_period_ns, i_cfg.sample_period_frac};
      width_r    <= {i_cfg.pulse_width_ns, SUBNS_W'(0)};
      next_sum_r <= next_r + period_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_r <= '1;
      end_r  <= '0;
    end else if (boundary) begin
      next_r <= period_r;
      end_r  <= width_r;
    end else if (instant) begin
      next_r <= next_sum_r;
      end_r  <= next_time + width_r;
    end else if (!running) begin
      next_r <= '1;
      end_r  <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  logic pps_r;
  logic sample_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pps_r    <= 1'b0;
      sample_r <= 1'b0;
    end else begin
      pps_r    <= i_cfg.pps_en && pred_r < width_r;
      sample_r <= i_cfg.sample_en && (boundary || instant || (running && pred_r < end_r));
    end
  end

  assign o_pps          = pps_r;
  assign o_sample_pulse = sample_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_pred_in_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pred_r < SECOND[T_W-1:0]);
  a_instant_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) instant |=> !instant);
  a_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(running && boundary));
`endif

endmodule
