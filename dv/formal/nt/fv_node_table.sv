// Formal harness: no set of the node table holds one MAC twice, and a lookup hits one way at most.
module fv_node_table
  import bnt_pkg::*;
  import bnt_node_table_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic       [                  23:0] i_tick_cycles,
    input logic       [     NODE_FORGET_W-1:0] i_node_forget,
    input logic       [     NODE_FORGET_W-1:0] i_path_forget,
    input nt_learn_t  [          NUM_RING-1:0] i_learn,
    input logic       [          NUM_RING-1:0] i_learn_valid,
    input nt_cmd_t                             i_cmd
);

  logic                    busy;
  nt_result_t              result;
  logic [NODE_COUNT_W-1:0] node_count;
  logic                    tick;
  node_ev_t                ev;

  bnt_node_table u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tick_cycles(i_tick_cycles),
      .i_node_forget(i_node_forget),
      .i_path_forget(i_path_forget),
      .i_learn      (i_learn),
      .i_learn_valid(i_learn_valid),
      .i_cmd        (i_cmd),
      .o_busy       (busy),
      .o_result     (result),
      .o_node_count (node_count),
      .o_tick       (tick),
      .o_ev         (ev)
  );

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  // Reset in the first cycle only. A port strobes a learn only when its
  // previous one has been taken, as the forwarding engine and the
  // supervision unit do (the unit's own a_learn_spacing).
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    assume (i_rst_n == !init_r);
    if (i_rst_n) begin
      assume ((i_learn_valid & u_dut.learn_pending_r & ~u_dut.learn_take) == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // WATCHED SET
  // ---------------------------------------------------------------------------
  function automatic logic unique_macs(nt_set_t set);
    unique_macs = 1'b1;
    for (int a = 0; a < NODE_WAYS; a++) begin
      for (int b = a + 1; b < NODE_WAYS; b++) begin
        if (set[a].valid && set[b].valid && set[a].mac == set[b].mac) unique_macs = 1'b0;
      end
    end
  endfunction

  logic [NODE_SET_W-1:0] watch;
  nt_set_t               stored;

  assign watch  = u_dut.u_ram.watch;
  assign stored = nt_set_t'(u_dut.u_ram.word_r);

  // The RAM holds stale data after a reset until the clear has passed the
  // watched set
  logic clean_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clean_r <= 1'b0;
    end else if (u_dut.clearing && u_dut.clear_set_r == watch) begin
      clean_r <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  always_comb begin
    if (i_rst_n && !init_r) begin
      assert (!clean_r || !u_dut.clearing || u_dut.clear_set_r > watch);
      assert (clean_r || !(!u_dut.clearing || u_dut.clear_set_r > watch));
      assert (u_dut.clearing || !u_dut.s1_r.valid || clean_r);
    end
    if (i_rst_n && clean_r) begin
      // the watched set as stored, as written, and at the lookup
      assert (unique_macs(stored));
      if (u_dut.s6_we_r && u_dut.s6_set_r == watch) assert (unique_macs(u_dut.s6_data_r));
      if (u_dut.s4_r.valid && u_dut.s4_r.set == watch) assert ((u_dut.hit_vec & (u_dut.hit_vec - 1'b1)) == '0);

      // lemmas: the sets in flight
      if (u_dut.s5_valid_r && u_dut.s5_set_r == watch) assert (unique_macs(u_dut.s5_data_r));
      if (u_dut.s4_r.valid && u_dut.s4_r.set == watch) assert (unique_macs(u_dut.s4_data_r));
    end
  end

  always_comb begin
    if (i_rst_n && clean_r) begin
      cover (u_dut.s4_r.valid && u_dut.s4_r.set == watch && u_dut.learn_op && u_dut.hit
             && stored[0].valid && stored[1].valid);
    end
  end

endmodule
