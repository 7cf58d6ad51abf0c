// Formal stand-in for the register file wrapper whose read data is left free.
module bnt_ram_rf #(
    parameter int WIDTH = 46
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             i_clk,
    input  logic             i_re,
    input  logic [      4:0] i_raddr,
    output logic [WIDTH-1:0] o_rdata,
    input  logic             i_we,
    input  logic [      4:0] i_waddr,
    input  logic [WIDTH-1:0] i_wdata
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Left undriven on purpose. The proof flow turns an undriven net into a free
  // value each cycle, and no control state of the table depends on the data.
  logic [WIDTH-1:0] rdata;

  assign o_rdata = rdata;

endmodule
