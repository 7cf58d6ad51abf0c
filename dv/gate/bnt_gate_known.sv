// Checks that the node's control outputs are known in every cycle after reset.
module bnt_gate_known (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_a_tx_clk,
    input logic i_a_tx_rst_n,
    input logic i_b_tx_clk,
    input logic i_b_tx_rst_n,
    input logic o_a_tx_en,
    input logic o_a_tx_er,
    input logic o_b_tx_en,
    input logic o_b_tx_er,
    input logic o_s_axis_tready,
    input logic o_m_axis_tvalid,
    input logic o_m_axis_tlast,
    input logic o_s_axil_awready,
    input logic o_s_axil_wready,
    input logic o_s_axil_bvalid,
    input logic o_s_axil_arready,
    input logic o_s_axil_rvalid,
    input logic o_pps,
    input logic o_sample_pulse,
    input logic o_irq
);

  // CORE OUTPUTS
  // The first cycle after reset is skipped, because a register with a synchronous
  // reset takes its value at the edge that ends reset. The counters are two-state
  // and start at zero.
  logic       core_out_of_reset_r;
  int         core_checks;
  int         port_checks;

  logic [8:0] core_outputs;
  assign core_outputs = {
    o_s_axis_tready,
    o_m_axis_tvalid,
    o_s_axil_awready,
    o_s_axil_wready,
    o_s_axil_bvalid,
    o_s_axil_arready,
    o_s_axil_rvalid,
    o_pps,
    o_sample_pulse
  };

  always_ff @(posedge i_clk) begin
    core_out_of_reset_r <= i_rst_n === 1'b1;
    if (core_out_of_reset_r && i_rst_n === 1'b1) begin
      core_checks <= core_checks + 1;
      if ($isunknown({core_outputs, o_irq})) begin
        $error("core control output unknown after reset: %b irq %b", core_outputs, o_irq);
      end
      // The stream's last flag counts only with its valid
      if (o_m_axis_tvalid === 1'b1 && $isunknown(o_m_axis_tlast)) begin
        $error("interlink transmit last flag unknown with valid");
      end
    end
  end

  // PORT OUTPUTS
  logic a_out_of_reset_r;
  logic b_out_of_reset_r;

  always_ff @(posedge i_a_tx_clk) begin
    a_out_of_reset_r <= i_a_tx_rst_n === 1'b1;
    if (a_out_of_reset_r && i_a_tx_rst_n === 1'b1) begin
      port_checks <= port_checks + 1;
      if ($isunknown({o_a_tx_en, o_a_tx_er})) begin
        $error("port A transmit control unknown after reset: en %b er %b", o_a_tx_en, o_a_tx_er);
      end
    end
  end

  always_ff @(posedge i_b_tx_clk) begin
    b_out_of_reset_r <= i_b_tx_rst_n === 1'b1;
    if (b_out_of_reset_r && i_b_tx_rst_n === 1'b1 && $isunknown({o_b_tx_en, o_b_tx_er})) begin
      $error("port B transmit control unknown after reset: en %b er %b", o_b_tx_en, o_b_tx_er);
    end
  end

  // A run that never left reset checked nothing.
  final begin
    if (core_checks == 0 || port_checks == 0) begin
      $error("no cycle after reset was checked (core %0d, port %0d)", core_checks, port_checks);
    end else begin
      $display("known outputs: %0d core and %0d port A cycles checked", core_checks, port_checks);
    end
  end

endmodule

bind bnt_node bnt_gate_known u_gate_known (.*);
