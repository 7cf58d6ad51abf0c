// Simulation model of the ASAP7 256 x 64 single-port fakeram macro.
module fakeram_256x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  localparam int DEPTH = 256;

  logic [63:0] mem[DEPTH];

  // Read data after a write is left unknown, since the macro's Liberty does not define it.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out       <= 'x;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge clk) ce_in |-> int'(addr_in) < DEPTH);
  a_controls_known :
  assert property (@(posedge clk) ce_in |-> !$isunknown({we_in, addr_in}));
`endif

endmodule
