`timescale 1ps / 1ps

interface tb_gmii_if;
  logic         rx_clk;
  logic         rx_rst_n;
  logic   [7:0] rxd;
  logic         rx_dv;
  logic         rx_er;
  logic         tx_clk;
  logic         tx_rst_n;
  logic   [7:0] txd;
  logic         tx_en;
  logic         tx_er;
  logic         link_up;

  // CLOCK CONTROL
  int           speed = 0;  // 0 1000, 1 100, 2 10 Mb/s
  int           rx_ppm = 0;
  int           tx_ppm = 0;
  bit           rx_stop = 0;
  bit           tx_stop = 0;
  longint       rx_edge_ps;  // last rising edge of rx_clk
  longint       tx_edge_ps;  // last rising edge of tx_clk

  function automatic real period_ps(int ppm);
    real base;
    base = speed == 0 ? 8000.0 : (speed == 1 ? 40000.0 : 400000.0);
    return base * (1.0 + ppm * 1.0e-6);
  endfunction

  initial begin
    real    carry;
    longint step;
    rx_clk = 0;
    carry  = 0.0;
    forever begin
      if (rx_stop) wait (!rx_stop);
      carry = carry + period_ps(rx_ppm) / 2.0;
      step  = longint'($floor(carry));
      carry = carry - step;
      #(step);
      rx_clk = ~rx_clk;
      if (rx_clk) rx_edge_ps = $time;
    end
  end

  initial begin
    real    carry;
    longint step;
    tx_clk = 0;
    carry  = 0.0;
    #(1700);
    forever begin
      if (tx_stop) wait (!tx_stop);
      carry = carry + period_ps(tx_ppm) / 2.0;
      step  = longint'($floor(carry));
      carry = carry - step;
      #(step);
      tx_clk = ~tx_clk;
      if (tx_clk) tx_edge_ps = $time;
    end
  end
endinterface

interface tb_axis_if #(
    parameter int USER_W = 2
) (
    input logic clk
);
  logic              rst_n;
  logic [      31:0] tdata;
  logic [       3:0] tkeep;
  logic              tvalid;
  logic              tready;
  logic              tlast;
  logic [USER_W-1:0] tuser;
endinterface

interface tb_axil_if (
    input logic clk
);
  logic [15:0] awaddr;
  logic        awvalid;
  logic        awready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        wvalid;
  logic        wready;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready;
  logic [15:0] araddr;
  logic        arvalid;
  logic        arready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        rvalid;
  logic        rready;
endinterface

interface tb_core_if (
    input logic clk
);
  logic          rst_n;
  longint        cycles;
  logic   [47:0] tod_sec;
  logic   [31:0] tod_ns;
  logic   [15:0] tod_frac;
  logic          irq;

  initial cycles = 0;
  always @(posedge clk) cycles <= cycles + 1;
endinterface
