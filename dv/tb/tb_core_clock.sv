`timescale 1ps / 1ps

// Core clock of the testbench tops at its exact fractional period.
module tb_core_clock
  import tb_pkg::*;
(
    output logic o_clk
);

  // Each half period is rounded to whole picoseconds and the remainder carried on.
  initial begin
    real    carry;
    longint step;
    o_clk = 0;
    carry = 0.0;
    forever begin
      carry = carry + CORE_PERIOD_PS / 2.0;
      step  = longint'($floor(carry));
      carry = carry - step;
      #(step);
      o_clk = ~o_clk;
    end
  end

endmodule
