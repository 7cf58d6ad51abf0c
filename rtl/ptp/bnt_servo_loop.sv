// Servo loop: combined offset, step decision, PI update and the addend.
module bnt_servo_loop
  import bnt_pkg::*;
  import bnt_servo_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_en,
    input  logic        [   GAIN_W-1:0] i_kp,
    input  logic        [   GAIN_W-1:0] i_ki,
    input  logic        [         31:0] i_threshold_ns,
    input  logic        [ ADDEND_W-1:0] i_nominal,  // TB_ADDEND registers
    input  logic        [  EPOCH_W-1:0] i_epoch,  // time base epoch now
    input  logic        [   SPAN_W-1:0] i_now_ns,  // residence counter now, whole ns
    input  logic                        i_step_pend,  // own step not yet visible
    input  logic                        i_job_valid,
    input  servo_job_t                  i_job,
    output logic                        o_job_take,
    input  logic                        i_holdover,  // strobe while idle: keep the frequency
    output logic                        o_busy,
    output logic                        o_step,
    output logic        [    SEC_W-1:0] o_adjust_sec,
    output logic        [     NS_W-1:0] o_adjust_ns,
    output logic                        o_update,
    output logic                        o_lock,
    output logic        [ ADDEND_W-1:0] o_addend
);

  typedef enum logic [4:0] {
    OP_IDLE    = 5'd0,
    OP_SUM_AB  = 5'd1,   // acc = off A + off B
    OP_SUM_C   = 5'd2,   // acc += off C
    OP_ABS     = 5'd3,   // mag = |acc|
    OP_SCALE   = 5'd4,   // m = mag x 1, 1/2 or 21845/65536
    OP_CMP     = 5'd5,   // m above the threshold?
    OP_ROUND   = 5'd6,   // acc = (m + 2^15) >> 16
    OP_FAR_RND = 5'd7,   // u = (fine + 2^15) >>> 16
    OP_FAR_ABS = 5'd8,   // acc = |u|
    OP_DIV     = 5'd9,   // acc -= 10^9 x 2^k if it fits, k = 3 to 0
    OP_FIX     = 5'd10,  // adjust ns = acc, or 10^9 - acc
    OP_SEC     = 5'd11,  // adjust seconds = quotient - far seconds
    OP_PI_MUL  = 5'd12,  // p = KP x e >> (k + 16), di = KI x e >> k
    OP_INTEG   = 5'd13,  // integ = sat(integ +- di)
    OP_U       = 5'd14,  // u = +-p + integ >>> 16
    OP_ADD_PI  = 5'd15,  // addend = N - u
    OP_ADD_I   = 5'd16   // frequency = N - integ >>> 16
  } op_e;

  typedef logic [SUM_W-1:0] word_t;

  localparam int PROD_W = GAIN_W + AVG_W;
  localparam int PROD_I_W = GAIN_W + ERR_W;
  localparam int HALF_W = SUM_W / 2;
  localparam int P_W = 40;
  localparam logic [SUM_W-1:0] HALF_NS = SUM_W'(1 << 15);
  localparam logic [AVG_W-1:0] LOCK_UNITS = AVG_W'(LOCK_NS) << 16;
  localparam logic [AVG_W-1:0] UNLOCK_UNITS = AVG_W'(UNLOCK_NS) << 16;
  localparam logic [AVG_W-1:0] ERR_MAX = AVG_W'((64'd1 << ERR_W) - 1);
  localparam word_t NS_SEC = SUM_W'(NS_PER_SEC_30);
  localparam logic [INTEG_W-1:0] INTEG_MAX = {1'b0, {(INTEG_W - 1) {1'b1}}};
  localparam logic [INTEG_W-1:0] INTEG_MIN = {1'b1, {(INTEG_W - 1) {1'b0}}};
  localparam logic [ADDEND_W-1:0] ADDEND_MAX = '1;

  function automatic word_t sext_off(input logic [OFF_W-1:0] value);
    return word_t'(signed'(value));
  endfunction

  // ---------------------------------------------------------------------------
  // DECLARATIONS
  // ---------------------------------------------------------------------------
  op_e                      op_r;
  logic [              1:0] phase_r;
  /* verilator lint_off UNUSEDSIGNAL */  // epoch and far flag are used at the take
  servo_job_t               job_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     take;
  logic                     job_ok;

  // adder, three cycles from operands to result
  word_t                    op_a;
  word_t                    op_b;
  logic                     op_cin;
  word_t                    add_a_r;
  word_t                    add_b_r;
  logic                     add_cin_r;
  logic [     HALF_W-1:0]   add_lo_r;
  logic                     add_carry_r;
  logic [     HALF_W-1:0]   add_a_hi_r;
  logic [     HALF_W-1:0]   add_b_hi_r;
  word_t                    res_r;
  word_t                    res;
  logic                     res_now;  // phase in which res holds this op's result

  // multipliers
  logic                     mul_start;
  logic [     GAIN_W-1:0]   mul_a;
  logic [      AVG_W-1:0]   mul_b;
  logic                     mul_done;
  /* verilator lint_off UNUSEDSIGNAL */  // products never reach the top bits
  logic [     PROD_W-1:0]   mul_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     mul_i_start;
  logic                     mul_i_done;
  /* verilator lint_off UNUSEDSIGNAL */  // the lower bits are truncated
  logic [   PROD_I_W-1:0]   mul_i_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     mul_go;  // multiplier op started, waiting for done
  logic                     wait_r;

  // loop values
  word_t                    acc_r;
  word_t                    u_r;
  logic                     neg_r;  // sign of the combined offset
  logic [      AVG_W-1:0]   mag_r;
  logic [      AVG_W-1:0]   m_r;  // magnitude of the combined offset
  logic [     ERR_W-1:0]    e_mag;
  logic [        P_W-1:0]   p_r;  // KP x e >> (k + 16), magnitude
  logic [INTEG_W-2:0]       di_r;  // KI x e >> k, magnitude
  /* verilator lint_off UNUSEDSIGNAL */  // bits below the shift are dropped
  logic [     PROD_W-1:0]   p_wide;
  logic [   PROD_I_W-1:0]   di_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     p_on_r;  // proportional term in the addend
  logic [     SPAN_W-1:0]   p_start_ns_r;
  logic [     SPAN_W-1:0]   p_mask_r;  // elapsed ns bits that end the term
  logic                     p_over_r;
  logic [     SPAN_W-1:0]   p_elapsed_r;  // ns since the term started, a cycle old
  logic                     p_fresh_r;  // the term started last cycle
  logic [    INTEG_W-1:0]   integ_r;
  logic [              1:0] div_k_r;  // quotient bit of OP_DIV
  logic [              4:0] quot_r;  // whole seconds of the step's ns part
  logic                     far_r;
  logic [      SEC_W-1:0]   adjust_sec_r;
  logic [       NS_W-1:0]   adjust_ns_r;
  logic                     stepped_r;
  logic                     again_r;  // the last update stepped
  logic [     GAIN_W-1:0]   ki;
  logic [   ADDEND_W-1:0]   addend_r;
  logic [   ADDEND_W-1:0]   freq_r;
  logic [   ADDEND_W-1:0]   clamped;
  logic                     step_r;
  logic                     update_r;
  logic [              2:0] lock_cnt_r;
  logic                     lock_r;
  logic [              1:0] paths;

  // ---------------------------------------------------------------------------
  // JOB
  // ---------------------------------------------------------------------------
  // A job whose epoch is not the present one, or that comes while the own step is
  // still on its way, measured time that no longer exists and is dropped.
  assign take   = i_en && (op_r == OP_IDLE) && i_job_valid;
  assign job_ok = (i_job.epoch == i_epoch) && !i_step_pend;
  assign o_job_take = take;

  always_ff @(posedge i_clk) begin
    if (take) begin
      job_r <= i_job;
    end
  end

  always_comb begin
    paths = 2'(job_r.mask[0]) + 2'(job_r.mask[1]) + 2'(job_r.mask[2]);
    p_wide  = mul_product >> (job_r.log + LOG_W'(16));
    di_wide = mul_i_product >> job_r.log;
    e_mag = (m_r > ERR_MAX) ? ERR_W'(ERR_MAX) : m_r[ERR_W-1:0];
  end

  // ---------------------------------------------------------------------------
  // ADDER
  // ---------------------------------------------------------------------------
  always_comb begin
    op_a   = '0;
    op_b   = '0;
    op_cin = 1'b0;
    unique case (op_r)
      OP_SUM_AB: begin
        op_a = job_r.mask[0] ? sext_off(job_r.off[0]) : '0;
        op_b = job_r.mask[1] ? sext_off(job_r.off[1]) : '0;
      end
      OP_SUM_C: begin
        op_a = acc_r;
        op_b = job_r.mask[2] ? sext_off(job_r.off[2]) : '0;
      end
      OP_ABS: begin
        op_a   = acc_r[SUM_W-1] ? ~acc_r : acc_r;
        op_cin = acc_r[SUM_W-1];
      end
      OP_CMP: begin
        op_a   = word_t'(i_threshold_ns) << 16;
        op_b   = ~word_t'(m_r);
        op_cin = 1'b1;
      end
      OP_ROUND: begin
        op_a = word_t'(m_r);
        op_b = HALF_NS;
      end
      OP_FAR_RND: begin
        op_a = word_t'(signed'(job_r.far_fine));
        op_b = HALF_NS;
      end
      OP_FAR_ABS: begin
        op_a   = u_r[SUM_W-1] ? ~u_r : u_r;
        op_cin = u_r[SUM_W-1];
      end
      OP_DIV: begin
        op_a   = acc_r;
        op_b   = ~(NS_SEC << div_k_r);
        op_cin = 1'b1;
      end
      OP_FIX: begin
        op_a   = NS_SEC;
        op_b   = ~acc_r;
        op_cin = 1'b1;
      end
      OP_SEC: begin
        op_a   = neg_r ? word_t'(quot_r) : word_t'(signed'(-{1'b0, quot_r}));
        op_b   = far_r ? ~word_t'(signed'(job_r.far_sec)) : '1;
        op_cin = 1'b1;
      end
      OP_INTEG: begin
        op_a   = word_t'(signed'(integ_r));
        op_b   = neg_r ? ~word_t'(di_r) : word_t'(di_r);
        op_cin = neg_r;
      end
      OP_U: begin
        op_a   = word_t'(signed'(integ_r[INTEG_W-1:16]));
        op_b   = neg_r ? ~word_t'(p_r) : word_t'(p_r);
        op_cin = neg_r;
      end
      OP_ADD_PI: begin
        op_a   = word_t'(i_nominal);
        op_b   = ~u_r;
        op_cin = 1'b1;
      end
      OP_ADD_I: begin
        op_a   = word_t'(i_nominal);
        op_b   = ~word_t'(signed'(integ_r[INTEG_W-1:16]));
        op_cin = 1'b1;
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    add_a_r   <= op_a;
    add_b_r   <= op_b;
    add_cin_r <= op_cin;
    {add_carry_r, add_lo_r} <= {1'b0, add_a_r[HALF_W-1:0]} + {1'b0, add_b_r[HALF_W-1:0]}
        + (HALF_W + 1)'(add_cin_r);
    add_a_hi_r <= add_a_r[SUM_W-1:HALF_W];
    add_b_hi_r <= add_b_r[SUM_W-1:HALF_W];
  end

  always_ff @(posedge i_clk) begin
    res_r <= {add_a_hi_r + add_b_hi_r + HALF_W'(add_carry_r), add_lo_r};
  end

  assign res     = res_r;
  assign res_now = (phase_r == 2'd3);

  // Addend result clamped to the register range
  assign clamped = res[SUM_W-1] ? '0 : (res[SUM_W-2:ADDEND_W] != '0) ? ADDEND_MAX
      : res[ADDEND_W-1:0];

  // ---------------------------------------------------------------------------
  // MULTIPLIERS
  // ---------------------------------------------------------------------------
  // A step that follows a step integrates its offset at the largest KI. The offset then is
  // the drift of one interval, which a time step of the grandmaster alone does not repeat.
  assign ki = stepped_r ? '1 : i_ki;

  // The first multiplier scales three paths, the far seconds and KP; the second
  // takes KI alongside KP.
  always_comb begin
    mul_start   = 1'b0;
    mul_i_start = 1'b0;
    mul_a       = '0;
    mul_b       = '0;
    if (phase_r == 2'd0) begin
      unique case (op_r)
        OP_SCALE: begin
          mul_start = (paths == 2'd3);
          mul_a     = GAIN_W'(THIRD);
          mul_b     = mag_r;
        end
        OP_PI_MUL: begin
          mul_start   = 1'b1;
          mul_i_start = 1'b1;
          mul_a       = i_kp;
          mul_b       = AVG_W'(e_mag);
        end
        default: ;
      endcase
    end
  end

  bnt_servo_mul #(
      .A_W(GAIN_W),
      .B_W(AVG_W)
  ) u_mul (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (mul_start),
      .i_a      (mul_a),
      .i_b      (mul_b),
      .o_done   (mul_done),
      .o_product(mul_product)
  );

  bnt_servo_mul #(
      .A_W(GAIN_W),
      .B_W(ERR_W)
  ) u_mul_i (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (mul_i_start),
      .i_a      (ki),
      .i_b      (e_mag),
      .o_done   (mul_i_done),
      .o_product(mul_i_product)
  );

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  // Adder ops take four cycles: operands, low half, high half, write-back.
  // Multiplier ops start in phase 0 and wait for the done strobe.
  assign mul_go = (op_r == OP_PI_MUL) || ((op_r == OP_SCALE) && (paths == 2'd3));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_en) begin
      op_r      <= OP_IDLE;
      phase_r   <= '0;
      wait_r    <= 1'b0;
      stepped_r <= 1'b0;
      again_r   <= 1'b0;
    end else begin
      if (i_holdover) begin
        again_r <= 1'b0;
      end
      if (op_r == OP_IDLE) begin
        phase_r <= '0;
        if (take && job_ok) begin
          op_r      <= i_job.far_path ? OP_FAR_RND : OP_SUM_AB;
          stepped_r <= 1'b0;
        end
      end else if (op_r == OP_SCALE && !mul_go) begin
        op_r <= OP_CMP;
      end else if (mul_go) begin
        wait_r <= (phase_r == 2'd0) || (wait_r && !mul_done);
        phase_r <= 2'd1;
        if (wait_r && mul_done) begin
          phase_r <= '0;
          wait_r  <= 1'b0;
          unique case (op_r)
            OP_SCALE: op_r <= OP_CMP;
            default:  op_r <= OP_INTEG;
          endcase
        end
      end else if (!res_now) begin
        phase_r <= phase_r + 1'b1;
      end else begin
        phase_r <= '0;
        unique case (op_r)
          OP_SUM_AB:  op_r <= OP_SUM_C;
          OP_SUM_C:   op_r <= OP_ABS;
          OP_ABS:     op_r <= OP_SCALE;
          OP_CMP:     op_r <= res[SUM_W-1] ? OP_ROUND : OP_PI_MUL;
          OP_ROUND:   op_r <= OP_DIV;
          OP_FAR_RND: op_r <= OP_FAR_ABS;
          OP_FAR_ABS: op_r <= OP_DIV;
          OP_DIV:     op_r <= (div_k_r == '0) ? OP_FIX : OP_DIV;
          OP_FIX:     op_r <= OP_SEC;
          OP_SEC: begin
            op_r      <= (again_r && !far_r) ? OP_PI_MUL : OP_ADD_I;
            stepped_r <= 1'b1;
            again_r   <= 1'b1;
          end
          OP_INTEG:   op_r <= stepped_r ? OP_ADD_I : OP_U;
          OP_U:       op_r <= OP_ADD_PI;
          OP_ADD_PI: begin
            op_r    <= OP_ADD_I;
            again_r <= 1'b0;
          end
          default:    op_r <= OP_IDLE;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // WRITE-BACK
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (op_r == OP_IDLE && take) begin
      far_r   <= i_job.far_path;
      div_k_r <= '1;
      quot_r  <= '0;
    end
    if (res_now && !mul_go) begin
      unique case (op_r)
        OP_SUM_AB, OP_SUM_C, OP_ROUND: acc_r <= (op_r == OP_ROUND) ? (res >> 16) : res;
        OP_FAR_ABS: begin
          acc_r <= res;
          neg_r <= u_r[SUM_W-1];
        end
        OP_DIV: begin
          div_k_r <= div_k_r - 1'b1;
          if (!res[SUM_W-1]) begin
            acc_r <= res;
            quot_r[{1'b0, div_k_r}] <= 1'b1;
          end
        end
        // a positive ns part is stepped as the next whole second less 10^9 - acc
        OP_FIX: begin
          if (!neg_r && (acc_r != '0)) begin
            adjust_ns_r <= res[NS_W-1:0];
            quot_r      <= quot_r + 1'b1;
          end else begin
            adjust_ns_r <= acc_r[NS_W-1:0];
          end
        end
        OP_SEC: adjust_sec_r <= res[SEC_W-1:0];
        OP_ABS: begin
          mag_r <= res[AVG_W-1:0];
          neg_r <= acc_r[SUM_W-1];
        end
        OP_FAR_RND: u_r <= word_t'($signed(res) >>> 16);
        OP_U:       u_r <= res;
        default: ;
      endcase
    end
    if (op_r == OP_SCALE && !mul_go) begin
      m_r <= (paths == 2'd2) ? (mag_r >> 1) : mag_r;
    end
    if (wait_r && mul_done) begin
      unique case (op_r)
        OP_SCALE: m_r <= mul_product[16+:AVG_W];
        default: begin
          p_r  <= (p_wide[PROD_W-1:P_W] != '0) ? '1 : p_wide[P_W-1:0];
          di_r <= (di_wide[PROD_I_W-1:INTEG_W-1] != '0) ? '1 : di_wide[INTEG_W-2:0];
        end
      endcase
    end
  end

  // The proportional term ends after 2^(k+1) ns without a new update, twice the octave of
  // the interval it was scaled for, so a missing Sync does not leave it in the addend.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_start_ns_r <= '0;
      p_mask_r     <= '0;
    end else if (res_now && (op_r == OP_ADD_PI)) begin
      p_start_ns_r <= i_now_ns;
      p_mask_r     <= ~((SPAN_W'(2) << job_r.log) - 1'b1);
    end
  end

  // The elapsed time is registered before its mask test to keep the subtraction alone in
  // its cycle, so the term ends one core cycle later than the mask alone would give.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_elapsed_r <= '0;
      p_fresh_r   <= 1'b0;
    end else begin
      p_elapsed_r <= i_now_ns - p_start_ns_r;
      p_fresh_r   <= res_now && (op_r == OP_ADD_PI);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= 1'b0;
    end else begin
      step_r <= i_en && res_now && (op_r == OP_SEC);
    end
  end

  // ---------------------------------------------------------------------------
  // INTEGRATOR, ADDEND AND LOCK
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_en) begin
      integ_r    <= '0;
      addend_r   <= i_nominal;
      freq_r     <= i_nominal;
      update_r   <= 1'b0;
      lock_cnt_r <= '0;
      lock_r     <= 1'b0;
      p_on_r     <= 1'b0;
      p_over_r   <= 1'b0;
    end else begin
      update_r <= res_now && (op_r == OP_ADD_PI);
      p_over_r <= !p_fresh_r && ((p_elapsed_r & p_mask_r) != '0);
      if (p_on_r && p_over_r) begin
        addend_r <= freq_r;
        p_on_r   <= 1'b0;
      end
      if (res_now && (op_r == OP_INTEG)) begin
        if (res[SUM_W-1:INTEG_W-1] == '0 || res[SUM_W-1:INTEG_W-1] == '1) begin
          integ_r <= res[INTEG_W-1:0];
        end else begin
          integ_r <= res[SUM_W-1] ? INTEG_MIN : INTEG_MAX;
        end
      end
      if (res_now && (op_r == OP_ADD_PI)) begin
        addend_r <= clamped;
        p_on_r   <= 1'b1;
        p_over_r <= 1'b0;
      end
      if (res_now && (op_r == OP_ADD_I)) begin
        freq_r <= clamped;
        if (stepped_r) begin
          addend_r <= clamped;
          p_on_r   <= 1'b0;
        end
      end
      if (i_holdover) begin
        addend_r   <= freq_r;
        p_on_r     <= 1'b0;
        lock_cnt_r <= '0;
        lock_r     <= 1'b0;
      end

      // lock after LOCK_COUNT updates below LOCK_NS, lost at UNLOCK_NS or a step
      if (res_now && (op_r == OP_CMP)) begin
        if (res[SUM_W-1]) begin
          lock_cnt_r <= '0;
          lock_r     <= 1'b0;
        end else if (m_r < LOCK_UNITS) begin
          lock_cnt_r <= (lock_cnt_r == 3'(LOCK_COUNT)) ? lock_cnt_r : lock_cnt_r + 1'b1;
          lock_r     <= lock_r || (lock_cnt_r >= 3'(LOCK_COUNT - 1));
        end else begin
          lock_cnt_r <= '0;
          lock_r     <= lock_r && (m_r < UNLOCK_UNITS);
        end
      end
      if (op_r == OP_FAR_RND) begin
        lock_cnt_r <= '0;
        lock_r     <= 1'b0;
      end
    end
  end

  assign o_busy      = (op_r != OP_IDLE);
  assign o_step       = step_r;
  assign o_adjust_sec = adjust_sec_r;
  assign o_adjust_ns  = adjust_ns_r;
  assign o_update    = update_r;
  assign o_lock      = lock_r;
  assign o_addend    = addend_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int UPDATE_CYCLES = 225;
  int busy_cycles;

  always_ff @(posedge i_clk) begin
    busy_cycles <= (op_r == OP_IDLE) ? 0 : busy_cycles + 1;
  end

  a_update_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_cycles < UPDATE_CYCLES);
  a_job_has_path :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> (i_job.mask != '0 || i_job.far_path));
  a_ki_before_kp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mul_i_done |-> (wait_r && (op_r == OP_PI_MUL) && !mul_done));
  a_holdover_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_holdover |-> (op_r == OP_IDLE));
  a_integ_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (res_now && (op_r == OP_INTEG)) |=> ($signed(integ_r) >= $signed(INTEG_MIN)));
  a_mul_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mul_start |-> (phase_r == 2'd0));
  a_step_ns_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_step |-> (o_adjust_ns < NS_PER_SEC_30));
  a_p_after_f :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (p_on_r && p_over_r) |-> !(res_now && (op_r == OP_ADD_I)));
  a_log_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> (i_job.log >= LOG_W'(LOG_MIN) && i_job.log <= LOG_W'(LOG_MAX)));
  a_div_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (res_now && (op_r == OP_FIX)) |-> (acc_r < word_t'(NS_PER_SEC_30)));
`endif

endmodule
