// Residence counter and time of day, advanced by the addend every core cycle.
module bnt_time_base
  import bnt_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // shared record, only the time base fields are used
    input  bnt_cfg_pkg::cfg_t                          i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bnt_ptp_pkg::servo_tb_t                     i_servo,
    output tstamp_t                                    o_now,
    output tstamp_t                                    o_next,        // o_now of the next cycle
    output logic                                       o_next_step,   // o_next is stepped
    output logic signed            [   SLEW_INC_W-1:0] o_slew_ahead,  // slew, 2 cycles early
    output logic                   [ ADDEND_INT_W-1:0] o_addend_int,  // addend in force
    output logic                   [ADDEND_FRAC_W-1:0] o_addend_frac
);

  // Both counters run as split adders with a registered carry between the low and high
  // parts. Every part is then delayed so that the visible value is one consistent sample
  // of both counters, two cycles after the accumulator stage that produced it.

  localparam int FRAC_W = 32;  // internal fraction of a nanosecond
  localparam int INC_W = ADDEND_INT_W + 1 + FRAC_W;  // one more integer bit for the slew
  localparam int TOD_INC_W = NS_W + FRAC_W;  // up to a second, for the servo step
  localparam int TOD_INT_W = NS_W;
  localparam int SEC_HALF_W = SEC_W / 2;
  localparam int RES_W = RTIME_W + 16;  // residence counter with the hidden fraction
  localparam int RES_LO_W = 40;
  localparam int RES_HI_W = RES_W - RES_LO_W;
  localparam int SLEW_W = 48;  // slew remainder in 2^-16 ns
  localparam int RATE_W = 17;
  localparam int SLEW_HI_W = SLEW_W - RATE_W;
  localparam int EPOCH_PIPE = 5;
  localparam int STEP_EPOCH_AT = 1;  // cycles from strobe to the visible step
  localparam int ADJUST_EPOCH_AT = 3;  // cycles from the servo step's injection
  localparam int SLEW_EPOCH_AT = 5;  // cycles from strobe to the first visible slew
  localparam logic [NS_W:0] NS_WRAP = (NS_W + 1)'(NS_PER_SEC);

  typedef logic [INC_W-1:0] inc_t;

  // ---------------------------------------------------------------------------
  // SERVO REQUESTS
  // ---------------------------------------------------------------------------
  // A servo request is registered before it acts. A register STEP or SLEW in the cycle
  // of the servo strobe or in the cycle after it wins, and the servo request is
  // dropped. The slew size is the magnitude of adjust_ns, formed in two halves.
  localparam int ADJ_HALF_W = 24;

  logic                  reg_event;
  logic                  step_req_r;
  logic [     SEC_W-1:0] adjust_sec_r;
  logic [      NS_W-1:0] adjust_ns_r;
  logic                  inject;  // servo step enters the increment
  logic                  slew_req_r;
  logic                  slew_mag_req_r;
  logic                  servo_slew_neg_r;
  logic                  servo_carry_r;
  logic [ADJ_HALF_W-1:0] servo_lo_r;
  logic [ADJ_HALF_W-1:0] servo_hi_r;
  logic                  servo_slew_go;
  logic [          31:0] servo_slew_ns;
  logic                  slew_start;
  logic                  slew_start_neg;
  logic [          31:0] slew_start_mag;
  logic                  tb_stop;  // a step of either source ends a slew

  assign reg_event = i_cfg.tb_step || i_cfg.tb_slew;
  assign inject    = step_req_r && !reg_event;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_req_r     <= 1'b0;
      slew_req_r     <= 1'b0;
      slew_mag_req_r <= 1'b0;
    end else begin
      step_req_r     <= i_servo.step && !reg_event;
      slew_req_r     <= i_servo.slew && !i_servo.step && !reg_event;
      slew_mag_req_r <= slew_req_r && !reg_event;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_servo.step) begin
      adjust_sec_r <= i_servo.adjust_sec;
      adjust_ns_r  <= i_servo.adjust_ns[NS_W-1:0];
    end
    if (i_servo.slew) begin
      servo_slew_neg_r <= i_servo.adjust_ns[47];
      servo_hi_r       <= i_servo.adjust_ns[47:ADJ_HALF_W];
      if (i_servo.adjust_ns[47]) begin
        {servo_carry_r, servo_lo_r} <= {1'b0, ~i_servo.adjust_ns[ADJ_HALF_W-1:0]}
            + (ADJ_HALF_W + 1)'(1);
      end else begin
        {servo_carry_r, servo_lo_r} <= {1'b0, i_servo.adjust_ns[ADJ_HALF_W-1:0]};
      end
    end
    if (slew_req_r) begin
      servo_hi_r <= servo_slew_neg_r ? ~servo_hi_r + ADJ_HALF_W'(servo_carry_r) : servo_hi_r;
    end
  end

  assign servo_slew_go = slew_mag_req_r && !reg_event;
  assign servo_slew_ns = (servo_hi_r[ADJ_HALF_W-1:32-ADJ_HALF_W] != '0) ? '1
      : {servo_hi_r[32-ADJ_HALF_W-1:0], servo_lo_r};

  assign tb_stop = i_cfg.tb_step || inject;
  assign slew_start = !tb_stop && (i_cfg.tb_slew || servo_slew_go);
  assign slew_start_neg = i_cfg.tb_slew ? i_cfg.tb_slew_ns[31] : servo_slew_neg_r;

  // ---------------------------------------------------------------------------
  // SLEW
  // ---------------------------------------------------------------------------
  // The remainder is kept as a high part, a low part as wide as the rate and a borrow
  // that the high part still owes. Only the low part is compared with the rate, which
  // keeps the full-width borrow chain off the path from the rate register. At the last
  // step the high part less its borrow is already zero, so only the low part and the
  // borrow are cleared.
  logic [SLEW_HI_W-1:0] slew_hi_r;
  logic [   RATE_W-1:0] slew_lo_r;
  logic                 slew_borrow_r;  // owed by slew_hi_r
  logic                 slew_neg_r;
  logic [   RATE_W-1:0] slew_rate;
  logic [     RATE_W:0] slew_lo_diff;
  logic                 slew_hi_last;
  logic                 slew_last;
  logic [   RATE_W-1:0] slew_step_nxt;
  logic [   RATE_W-1:0] slew_step_r;
  logic                 slew_neg_step_r;
  logic [         31:0] slew_mag;

  assign slew_rate = i_cfg.tb_slew_rate == '0 ? RATE_W'(1 << 16) : RATE_W'(i_cfg.tb_slew_rate);
  assign slew_lo_diff = {1'b0, slew_lo_r} - {1'b0, slew_rate};
  assign slew_hi_last = slew_borrow_r ? (slew_hi_r == SLEW_HI_W'(1)) : (slew_hi_r == '0);
  assign slew_last = slew_hi_last && slew_lo_diff[RATE_W];
  assign slew_step_nxt = slew_last ? slew_lo_r : slew_rate;
  assign slew_mag = i_cfg.tb_slew_ns[31] ? 32'(-i_cfg.tb_slew_ns) : 32'(i_cfg.tb_slew_ns);
  assign slew_start_mag = i_cfg.tb_slew ? slew_mag : servo_slew_ns;

  // A new slew replaces the one in progress, and a step cancels it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slew_hi_r       <= '0;
      slew_lo_r       <= '0;
      slew_borrow_r   <= 1'b0;
      slew_neg_r      <= 1'b0;
      slew_step_r     <= '0;
      slew_neg_step_r <= 1'b0;
    end else begin
      // one load select after the decrement keeps the borrow chain short
      if (tb_stop || slew_start) begin
        {slew_hi_r, slew_lo_r} <= slew_start ? {slew_start_mag, 16'h0} : '0;
        slew_borrow_r          <= 1'b0;
        if (slew_start) begin
          slew_neg_r <= slew_start_neg;
        end
      end else begin
        slew_hi_r     <= slew_hi_r - SLEW_HI_W'(slew_borrow_r);
        slew_lo_r     <= slew_last ? '0 : slew_lo_diff[RATE_W-1:0];
        slew_borrow_r <= slew_lo_diff[RATE_W] && !slew_hi_last;
      end
      slew_step_r     <= (tb_stop || slew_start) ? '0 : slew_step_nxt;
      slew_neg_step_r <= slew_neg_r;
    end
  end

  // ---------------------------------------------------------------------------
  // INCREMENT
  // ---------------------------------------------------------------------------
  // The servo's addend applies while it is enabled. A servo step adds its nanoseconds
  // to the increment of one cycle, which keeps it out of the nanosecond stage.
  logic [ ADDEND_INT_W-1:0] addend_int_r;
  logic [ADDEND_FRAC_W-1:0] addend_frac_r;
  inc_t                     addend;
  inc_t                     slew_inc;
  inc_t                     slewed;
  logic [    TOD_INC_W-1:0] tod_inc_r;
  inc_t                     res_inc_r;
  logic [    TOD_INT_W-1:0] inc_int_d_r;
  logic [           NS_W:0] inc_wrap_d_r;  // integer increment less one second

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addend_int_r  <= '0;
      addend_frac_r <= '0;
    end else begin
      addend_int_r  <= i_servo.en ? i_servo.addend_int : i_cfg.addend_int;
      addend_frac_r <= i_servo.en ? i_servo.addend_frac : i_cfg.addend_frac;
    end
  end

  assign addend   = {1'b0, addend_int_r, addend_frac_r};
  assign slew_inc = inc_t'(slew_step_r) << 16;
  assign slewed   = slew_neg_step_r ? addend - slew_inc : addend + slew_inc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tod_inc_r    <= '0;
      res_inc_r    <= '0;
      inc_int_d_r  <= '0;
      inc_wrap_d_r <= -NS_WRAP;
    end else begin
      // the increment that meets a step carries no slew
      if (inject) begin
        tod_inc_r <= {adjust_ns_r + NS_W'(addend_int_r), addend_frac_r};
      end else if (i_cfg.tb_step) begin
        tod_inc_r <= TOD_INC_W'(addend);
      end else begin
        tod_inc_r <= TOD_INC_W'(slewed);
      end
      res_inc_r <= addend;
      if (i_cfg.tb_step) begin
        inc_int_d_r  <= TOD_INT_W'(addend_int_r);
        inc_wrap_d_r <= (NS_W + 1)'(addend_int_r) - NS_WRAP;
      end else begin
        inc_int_d_r  <= tod_inc_r[TOD_INC_W-1:FRAC_W];
        inc_wrap_d_r <= {1'b0, tod_inc_r[TOD_INC_W-1:FRAC_W]} - NS_WRAP;
      end
    end
  end

  assign o_addend_int  = addend_int_r;
  assign o_addend_frac = addend_frac_r;

  // ---------------------------------------------------------------------------
  // SLEW PART OF THE INCREMENT
  // ---------------------------------------------------------------------------
  // The receive parsers take the slew of the synchronizer window off their timestamps.
  // The slew part leaves here two cycles before o_now shows it, which gives them the
  // time to fold it into their compensation.
  logic signed [SLEW_INC_W-1:0] slew_part_r;
  logic signed [SLEW_INC_W-1:0] slew_ahead_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slew_part_r  <= '0;
      slew_ahead_r <= '0;
    end else begin
      if (inject || i_cfg.tb_step) begin
        slew_part_r <= '0;
      end else if (slew_neg_step_r) begin
        slew_part_r <= -SLEW_INC_W'(slew_step_r);
      end else begin
        slew_part_r <= SLEW_INC_W'(slew_step_r);
      end
      slew_ahead_r <= slew_part_r;
    end
  end

  assign o_slew_ahead = slew_ahead_r;

  // ---------------------------------------------------------------------------
  // STEP SEQUENCE
  // ---------------------------------------------------------------------------
  // The fraction and the nanoseconds load together and the seconds a cycle later, when
  // their stage reaches the step.
  logic             step_sec_r;
  logic [SEC_W-1:0] set_sec_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_sec_r <= 1'b0;
      set_sec_r  <= '0;
    end else begin
      step_sec_r <= i_cfg.tb_step;
      if (i_cfg.tb_step) begin
        set_sec_r <= i_cfg.tb_set.sec;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // TIME OF DAY
  // ---------------------------------------------------------------------------
  logic [ FRAC_W-1:0] frac_r;
  logic [SUBNS_W-1:0] frac_d_r;
  logic [SUBNS_W-1:0] frac_dd_r;
  logic [   FRAC_W:0] frac_sum;
  logic               frac_carry_r;
  logic [   NS_W-1:0] ns_r;
  logic [   NS_W-1:0] ns_d_r;
  logic [   NS_W-1:0] ns_sum;
  logic [     NS_W:0] ns_sum_wrap;
  logic               ns_wrap_r;
  logic [  SEC_W-1:0] sec_r;

  assign frac_sum = {1'b0, frac_r} + {1'b0, tod_inc_r[FRAC_W-1:0]};

  // Both candidates for the nanoseconds are added in parallel, and the sign of the
  // wrapped one picks the result.
  assign ns_sum = ns_r + NS_W'(inc_int_d_r) + NS_W'(frac_carry_r);
  assign ns_sum_wrap = {1'b0, ns_r} + inc_wrap_d_r + (NS_W + 1)'(frac_carry_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frac_r       <= '0;
      frac_carry_r <= 1'b0;
      frac_d_r     <= '0;
      frac_dd_r    <= '0;
    end else begin
      // A step shows its own value first, then its value plus the addend without slew.
      if (i_cfg.tb_step) begin
        frac_r       <= addend_frac_r;
        frac_carry_r <= 1'b0;
        frac_d_r     <= '0;
      end else begin
        frac_r       <= frac_sum[FRAC_W-1:0];
        frac_carry_r <= frac_sum[FRAC_W];
        frac_d_r     <= frac_r[FRAC_W-1:FRAC_W-SUBNS_W];
      end
      frac_dd_r <= frac_d_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ns_r      <= '0;
      ns_wrap_r <= 1'b0;
      ns_d_r    <= '0;
    end else begin
      if (i_cfg.tb_step) begin
        ns_r      <= i_cfg.tb_set.ns;
        ns_wrap_r <= 1'b0;
      end else if (!ns_sum_wrap[NS_W]) begin
        ns_r      <= ns_sum_wrap[NS_W-1:0];
        ns_wrap_r <= 1'b1;
      end else begin
        ns_r      <= ns_sum;
        ns_wrap_r <= 1'b0;
      end
      ns_d_r <= ns_r;
    end
  end

  // The servo's seconds are added to a copy of the seconds of the injection cycle,
  // and the nanosecond wraps of that and the next two cycles are added to the copy.
  // Wraps come a second apart, so at most one falls in those three cycles. The wrap
  // caused by the injected nanoseconds then comes with the load, as every other wrap.
  logic [           2:0] inject_r;  // injection 1 to 3 cycles ago
  logic [SEC_HALF_W-1:0] adj_lo_r;
  logic                  adj_carry_r;
  logic [SEC_HALF_W-1:0] adj_sec_hi_r;
  logic [SEC_HALF_W-1:0] adj_now_hi_r;
  logic [     SEC_W-1:0] adj_base_r;
  logic [     SEC_W-1:0] adj_sum_r;
  logic [     SEC_W-1:0] adj_sum_next_r;  // adj_sum_r + 1
  logic                  adj_wrap_r;
  logic                  adj_load;

  assign adj_load = inject_r[2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inject_r   <= '0;
      adj_wrap_r <= 1'b0;
    end else begin
      inject_r   <= i_cfg.tb_step ? '0 : {inject_r[1:0], inject};
      adj_wrap_r <= inject ? ns_wrap_r : (adj_wrap_r || ns_wrap_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (inject) begin
      {adj_carry_r, adj_lo_r} <= {1'b0, sec_r[SEC_HALF_W-1:0]}
          + {1'b0, adjust_sec_r[SEC_HALF_W-1:0]};
      adj_now_hi_r <= sec_r[SEC_W-1:SEC_HALF_W];
      adj_sec_hi_r <= adjust_sec_r[SEC_W-1:SEC_HALF_W];
    end
    if (inject_r[0]) begin
      adj_base_r <= {adj_now_hi_r + adj_sec_hi_r + SEC_HALF_W'(adj_carry_r), adj_lo_r};
    end
    if (inject_r[1]) begin
      adj_sum_r      <= adj_base_r + SEC_W'(adj_wrap_r || ns_wrap_r);
      adj_sum_next_r <= adj_base_r + SEC_W'(1) + SEC_W'(adj_wrap_r || ns_wrap_r);
    end
  end

  logic [SEC_W-1:0] sec_nxt;

  always_comb begin
    if (step_sec_r) begin
      sec_nxt = set_sec_r;
    end else if (adj_load) begin
      sec_nxt = ns_wrap_r ? adj_sum_next_r : adj_sum_r;
    end else begin
      sec_nxt = sec_r + SEC_W'(ns_wrap_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sec_r <= '0;
    end else begin
      sec_r <= sec_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // RESIDENCE COUNTER
  // ---------------------------------------------------------------------------
  // The low part is added in two halves with a registered carry between them, so the
  // upper half takes its share of the increment a cycle late and the high part a cycle
  // after that.
  localparam int RES_A_W = 20;
  localparam int RES_B_W = RES_LO_W - RES_A_W;

  logic [ RES_A_W-1:0] res_a_r;
  logic [   RES_A_W:0] res_a_sum;
  logic                res_a_carry_r;
  logic [RES_A_W-17:0] res_a_d_r;
  logic [RES_A_W-17:0] res_a_dd_r;
  logic [ RES_B_W-1:0] res_inc_b_r;  // upper share of the increment, a cycle late
  logic [ RES_B_W-1:0] res_b_r;
  logic [   RES_B_W:0] res_b_sum;
  logic [ RES_B_W-1:0] res_b_d_r;
  logic                res_carry_r;
  logic [RES_HI_W-1:0] res_hi_r;

  assign res_a_sum = {1'b0, res_a_r} + {1'b0, res_inc_r[RES_A_W-1:0]};
  assign res_b_sum = {1'b0, res_b_r} + {1'b0, res_inc_b_r} + (RES_B_W + 1)'(res_a_carry_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_a_r       <= '0;
      res_a_carry_r <= 1'b0;
      res_a_d_r     <= '0;
      res_a_dd_r    <= '0;
      res_inc_b_r   <= '0;
      res_b_r       <= '0;
      res_carry_r   <= 1'b0;
      res_b_d_r     <= '0;
      res_hi_r      <= '0;
    end else begin
      res_a_r       <= res_a_sum[RES_A_W-1:0];
      res_a_carry_r <= res_a_sum[RES_A_W];
      res_a_d_r     <= res_a_r[RES_A_W-1:16];
      res_a_dd_r    <= res_a_d_r;
      res_inc_b_r   <= RES_B_W'(res_inc_r[INC_W-1:RES_A_W]);
      res_b_r       <= res_b_sum[RES_B_W-1:0];
      res_carry_r   <= res_b_sum[RES_B_W];
      res_b_d_r     <= res_b_r;
      res_hi_r      <= res_hi_r + RES_HI_W'(res_carry_r);
    end
  end

  // ---------------------------------------------------------------------------
  // EPOCH
  // ---------------------------------------------------------------------------
  // Bumps travel with the event, so the new epoch shows with the first stepped or
  // slewed value. Steps also travel in a pipe of their own, because a slew start
  // changes the epoch too.
  logic [EPOCH_PIPE-1:0] epoch_pipe_r;
  logic [EPOCH_PIPE-1:0] epoch_pipe_nxt;
  logic [EPOCH_PIPE-1:0] step_pipe_r;
  logic [EPOCH_PIPE-1:0] step_pipe_nxt;
  logic [   EPOCH_W-1:0] epoch_r;

  always_comb begin
    epoch_pipe_nxt = epoch_pipe_r >> 1;
    epoch_pipe_nxt[STEP_EPOCH_AT-1] |= i_cfg.tb_step;
    epoch_pipe_nxt[ADJUST_EPOCH_AT-1] |= inject;
    epoch_pipe_nxt[SLEW_EPOCH_AT-1] |= slew_start;
    step_pipe_nxt = step_pipe_r >> 1;
    step_pipe_nxt[STEP_EPOCH_AT-1] |= i_cfg.tb_step;
    step_pipe_nxt[ADJUST_EPOCH_AT-1] |= inject;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_pipe_r <= '0;
      step_pipe_r  <= '0;
      epoch_r      <= '0;
    end else begin
      epoch_pipe_r <= epoch_pipe_nxt;
      step_pipe_r <= step_pipe_nxt;
      epoch_r <= epoch_r + EPOCH_W'(epoch_pipe_r[0]);
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUT
  // ---------------------------------------------------------------------------
  assign o_now.rtime      = {res_hi_r, res_b_d_r, res_a_dd_r};
  assign o_now.tod.sec    = sec_r;
  assign o_now.tod.ns     = ns_d_r;
  assign o_now.tod.subns  = frac_dd_r;
  assign o_now.epoch      = epoch_r;

  assign o_next.rtime     = {res_hi_r + RES_HI_W'(res_carry_r), res_b_r, res_a_d_r};
  assign o_next.tod.sec   = sec_nxt;
  assign o_next.tod.ns    = ns_r;
  assign o_next.tod.subns = frac_d_r;
  assign o_next.epoch     = epoch_r + EPOCH_W'(epoch_pipe_r[0]);
  assign o_next_step      = step_pipe_r[0];

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_slew_borrow_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slew_borrow_r |-> slew_hi_r != '0);
  a_ns_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ns_r < NS_PER_SEC[NS_W-1:0]);
  a_inc_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(slew_neg_step_r && (slew_inc > addend)));
  a_servo_slew_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_servo.slew |-> !slew_req_r);
  a_servo_step_ns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_servo.step |-> (i_servo.adjust_ns >= 0 && i_servo.adjust_ns < 48'(NS_PER_SEC)));
  a_inject_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inject |-> (inject_r == '0));
  a_step_changes_epoch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_pipe_r[0] |-> epoch_pipe_r[0]);
  // Residence counter against one plain add, delayed as the visible value is
  logic [  RES_W-1:0] res_check_r;
  logic [RTIME_W-1:0] res_check_d_r;
  logic [RTIME_W-1:0] res_check_dd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_check_r    <= '0;
      res_check_d_r  <= '0;
      res_check_dd_r <= '0;
    end else begin
      res_check_r    <= res_check_r + RES_W'(res_inc_r);
      res_check_d_r  <= res_check_r[RES_W-1:16];
      res_check_dd_r <= res_check_d_r;
    end
  end

  a_rtime_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_now.rtime == res_check_dd_r && o_next.rtime == res_check_d_r);
  a_one_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (inject_r[0] || inject_r[1]) |-> !(adj_wrap_r && ns_wrap_r));
`endif

endmodule
