// Cover points of every branch of the BMCA dataset comparison, bound into each comparator.
module bnt_bmca_cmp_cover
  import bnt_pkg::*;
  import bnt_ptp_pkg::*;
  import bnt_bmca_pkg::*;
#(
    parameter int STEPS_DIFF_W = 17
) (
    input fm_rec_t                           i_a,
    input fm_rec_t                           i_b,
    input logic                              i_same_gm,
    input logic signed [STEPS_DIFF_W-1:0]    i_steps_diff,
    input logic                              i_same_sender,
    input fm_cmp_t                           i_cmp
);

  typedef enum logic [3:0] {
    DECIDE_INVALID,
    DECIDE_GM_A,
    DECIDE_GM_B,
    DECIDE_STEPS_A,
    DECIDE_STEPS_B,
    DECIDE_ONE_STEP_A,
    DECIDE_ONE_STEP_B,
    DECIDE_SENDER_A,
    DECIDE_SENDER_B,
    DECIDE_PORT_A,
    DECIDE_PORT_B,
    DECIDE_SAME
  } decide_e;

  decide_e decision;

  always_comb begin
    if (!i_a.valid || !i_b.valid) begin
      decision = DECIDE_INVALID;
    end else if (!i_same_gm) begin
      decision = i_cmp.a_wins ? DECIDE_GM_A : DECIDE_GM_B;
    end else if (i_steps_diff > 1 || i_steps_diff < -1) begin
      decision = i_cmp.a_wins ? DECIDE_STEPS_A : DECIDE_STEPS_B;
    end else if (i_steps_diff != 0) begin
      decision = i_cmp.a_wins ? DECIDE_ONE_STEP_A : DECIDE_ONE_STEP_B;
    end else if (!i_same_sender) begin
      decision = i_cmp.a_wins ? DECIDE_SENDER_A : DECIDE_SENDER_B;
    end else if (i_a.port != i_b.port) begin
      decision = i_cmp.a_wins ? DECIDE_PORT_A : DECIDE_PORT_B;
    end else begin
      decision = DECIDE_SAME;
    end
  end

  covergroup cg_bmca_compare with function sample (decide_e kind, logic topo);
    cp_decision: coverpoint kind {
      bins invalid = {DECIDE_INVALID};
      bins gm_a = {DECIDE_GM_A};
      bins gm_b = {DECIDE_GM_B};
      bins steps_a = {DECIDE_STEPS_A};
      bins steps_b = {DECIDE_STEPS_B};
      bins one_step_a = {DECIDE_ONE_STEP_A};
      bins one_step_b = {DECIDE_ONE_STEP_B};
      bins sender_a = {DECIDE_SENDER_A};
      bins sender_b = {DECIDE_SENDER_B};
      bins port_a = {DECIDE_PORT_A};
      bins port_b = {DECIDE_PORT_B};
      bins same = {DECIDE_SAME};
    }
    cp_one_step_topo: coverpoint topo iff (kind inside {DECIDE_ONE_STEP_A, DECIDE_ONE_STEP_B}) {
      bins by_quality = {0};
      bins by_topology = {1};
    }
  endgroup

  cg_bmca_compare compare = new();

  // The comparator has no clock, so a decision is sampled whenever it changes.
  always @(decision or i_cmp) begin
    compare.sample(decision, i_cmp.topo);
  end

endmodule

bind bnt_bmca_cmp bnt_bmca_cmp_cover u_cmp_cover (
    .i_a          (i_a),
    .i_b          (i_b),
    .i_same_gm    (same_gm),
    .i_steps_diff (steps_diff),
    .i_same_sender(same_sender),
    .i_cmp        (o_cmp)
);
