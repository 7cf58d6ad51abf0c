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
  localparam int NS_LO_W = 6;
  localparam int NS_HI_W = NS_W - NS_LO_W;
  localparam logic [NS_HI_W-1:0] SECOND_HI = NS_HI_W'(NS_PER_SEC >> NS_LO_W);
  localparam int CONT_W = NS_LO_W + SUBNS_W;  // largest step between cycles is 2^CONT_W
  localparam int CONT_HI_W = T_W - CONT_W;
  localparam logic [CONT_HI_W:0] SECOND_CONT = (CONT_HI_W + 1)'(SECOND >> CONT_W);

  typedef logic [T_W-1:0] time_t;

  // ---------------------------------------------------------------------------
  // PREDICTION
  // ---------------------------------------------------------------------------
  // The prediction adds at most 32 ns, and one second is a multiple of 64 ns. The sum
  // is built from the fraction and the low six nanosecond bits alone, and their carry
  // only picks between the high nanosecond bits and their successor, which comes
  // straight from the input and wraps to zero at the end of the second.
  logic  [    T_W-1:0] ahead;  // twice the addend
  logic  [SUBNS_W-1:0] ahead_frac_r;
  logic  [NS_LO_W-1:0] ahead_ns_r;
  logic  [  SUBNS_W:0] frac_sum;
  logic  [  NS_LO_W:0] ns_lo_sum;
  logic  [NS_HI_W-1:0] ns_hi;
  logic  [NS_HI_W-1:0] ns_hi_next;
  logic  [NS_HI_W-1:0] ns_hi_sum;
  time_t               pred_r;

  assign ahead = T_W'({i_cfg.addend_int, i_cfg.addend_frac[31:16], 1'b0});
  assign frac_sum = {1'b0, i_tod.subns} + {1'b0, ahead_frac_r};
  assign ns_lo_sum = {1'b0, i_tod.ns[NS_LO_W-1:0]} + {1'b0, ahead_ns_r}
      + (NS_LO_W + 1)'(frac_sum[SUBNS_W]);
  assign ns_hi = i_tod.ns[NS_W-1:NS_LO_W];
  assign ns_hi_next = ns_hi == SECOND_HI - NS_HI_W'(1) ? '0 : ns_hi + NS_HI_W'(1);
  assign ns_hi_sum = ns_lo_sum[NS_LO_W] ? ns_hi_next : ns_hi;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_frac_r <= '0;
      ahead_ns_r   <= '0;
      pred_r       <= '0;
    end else begin
      ahead_frac_r <= ahead[SUBNS_W-1:0];
      ahead_ns_r <= NS_LO_W'(ahead[T_W-1:SUBNS_W]);
      pred_r <= {ns_hi_sum, ns_lo_sum[NS_LO_W-1:0], frac_sum[SUBNS_W-1:0]};
    end
  end

  // ---------------------------------------------------------------------------
  // CONTINUITY
  // ---------------------------------------------------------------------------
  // A small forward move is normal running, a small move across the end of the second is
  // a boundary, and anything else is a step. Both limits are 64 ns and the second is a
  // multiple of it, so only the borrow of the bits below 64 ns is computed here. The high
  // bits are compared for equality with the previous ones, plus that borrow and less one
  // second for a boundary, all of which are added up a cycle ahead.
  logic [CONT_HI_W-1:0]              pred_hi;
  logic [   CONT_W-1:0]              prev_lo_r;
  logic [          1:0][CONT_HI_W:0] prev_hi_r;
  logic [          1:0][CONT_HI_W:0] prev_wrap_r;
  logic                              lo_borrow;
  logic [          1:0]              run_match;
  logic [          1:0]              wrap_match;
  logic                              running;
  logic                              boundary;

  assign pred_hi   = pred_r[T_W-1:CONT_W];
  assign lo_borrow = pred_r[CONT_W-1:0] < prev_lo_r;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      run_match[b]  = {1'b0, pred_hi} == prev_hi_r[b];
      wrap_match[b] = {1'b0, pred_hi} == prev_wrap_r[b];
    end
  end

  assign running  = run_match[lo_borrow];
  assign boundary = wrap_match[lo_borrow];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_lo_r   <= '0;
      prev_hi_r   <= {(CONT_HI_W + 1)'(1), (CONT_HI_W + 1)'(0)};
      prev_wrap_r <= {(CONT_HI_W + 1)'(1) - SECOND_CONT, -SECOND_CONT};
    end else begin
      prev_lo_r <= pred_r[CONT_W-1:0];
      for (int b = 0; b < 2; b++) begin
        prev_hi_r[b]   <= {1'b0, pred_hi} + (CONT_HI_W + 1)'(b);
        prev_wrap_r[b] <= {1'b0, pred_hi} + (CONT_HI_W + 1)'(b) - SECOND_CONT;
      end
    end
  end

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
  // The end of the pulse is kept as a net of its own. Synthesis would otherwise share
  // one adder with the width loaded at a boundary and put the late select of the
  // instant in front of its carry chain.
  (* keep *)
  time_t                end_next;

  assign next_time = next_r[PERIOD_W-1:PERIOD_W-T_W];
  assign end_next  = next_time + width_r;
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
      end_r  <= end_next;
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
  if ((NS_PER_SEC % (1 << NS_LO_W)) != 0 || ADDEND_INT_W + 1 > NS_LO_W) begin : g_split_check
    $error("the nanosecond split fits neither the second nor the addend");
  end

  a_tod_in_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tod.ns < NS_PER_SEC[NS_W-1:0]);
  a_pred_in_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pred_r < SECOND[T_W-1:0]);
  a_instant_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) instant |=> !instant);
  a_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(running && boundary));
`endif

endmodule
