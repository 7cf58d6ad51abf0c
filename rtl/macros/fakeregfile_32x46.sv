// Simulation model of the ASAP7 32 x 46 register file macro, one read and one write port.
module fakeregfile_32x46 (
    output logic [45:0] rdata_out,
    input  logic [ 4:0] raddr_in,
    input  logic        ren_in,
    input  logic [45:0] wdata_in,
    input  logic [ 4:0] waddr_in,
    input  logic        wen_in,
    input  logic [45:0] wmask_in,
    input  logic        rclk,
    input  logic        wclk
);

  logic [45:0] mem_r[32];

  // A read of the word written in the same cycle returns the old word.
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_r[waddr_in] <= (mem_r[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_r[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
