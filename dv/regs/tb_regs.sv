// Unit testbench of the register file: counters, cycle races, interrupts, mode status and node table.
module tb_regs;

  import bnt_pkg::*;
  import bnt_ptp_pkg::*;
  import bnt_cfg_pkg::*;

  localparam longint WATCHDOG_CYCLES = 400_000;
  localparam int NUM_EV = $bits(stat_ev_t);

  // Addresses as the interface specification gives them
  localparam int A_CTRL = 'h008;
  localparam int A_MODE = 'h010;
  localparam int A_MODE_STATUS = 'h014;
  localparam int A_IRQ_STATUS = 'h100;
  localparam int A_IRQ_ENABLE = 'h104;
  localparam int A_SUP_CTRL = 'h190;
  localparam int A_NODE_TICK = 'h194;
  localparam int A_LIFE_CHECK = 'h198;
  localparam int A_NODE_FORGET = 'h19C;
  localparam int A_PATH_FORGET = 'h1A0;
  localparam int A_NT_CTRL = 'h1A4;
  localparam int A_NT_INDEX = 'h1A8;
  localparam int A_NT_KEY_LO = 'h1AC;
  localparam int A_NT_KEY_HI = 'h1B0;
  localparam int A_NT_STATUS = 'h1B4;
  localparam int A_NT_MAC_LO = 'h1B8;
  localparam int A_NT_MAC_HI = 'h1BC;
  localparam int A_NT_COUNT_A = 'h1C0;
  localparam int A_NT_COUNT_B = 'h1C4;
  localparam int A_NT_AGE_A = 'h1C8;
  localparam int A_NT_AGE_B = 'h1CC;
  localparam int A_NODE_COUNT = 'h1D0;
  localparam int A_PROXY_COUNT = 'h1D4;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                    clk;
  logic                    rst_n;
  logic       [      15:0] awaddr;
  logic                    awvalid;
  logic                    awready;
  logic       [      31:0] wdata;
  logic       [       3:0] wstrb;
  logic                    wvalid;
  logic                    wready;
  logic       [       1:0] bresp;
  logic                    bvalid;
  logic       [      15:0] araddr;
  logic                    arvalid;
  logic                    arready;
  logic       [      31:0] rdata;
  logic       [       1:0] rresp;
  logic                    rvalid;
  cfg_t                    cfg;
  status_t                 status;
  status_t                 status_in;
  logic       [NUM_EV-1:0] ev_flat;
  tstamp_t                 now;
  logic       [ IRQ_W-1:0] irq_ev;
  logic       [ IRQ_W-1:0] irq_ev_in;
  logic                    irq;

  bnt_regs u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_s_axil_awaddr (awaddr),
      .i_s_axil_awvalid(awvalid),
      .o_s_axil_awready(awready),
      .i_s_axil_wdata  (wdata),
      .i_s_axil_wstrb  (wstrb),
      .i_s_axil_wvalid (wvalid),
      .o_s_axil_wready (wready),
      .o_s_axil_bresp  (bresp),
      .o_s_axil_bvalid (bvalid),
      .i_s_axil_bready (1'b1),
      .i_s_axil_araddr (araddr),
      .i_s_axil_arvalid(arvalid),
      .o_s_axil_arready(arready),
      .o_s_axil_rdata  (rdata),
      .o_s_axil_rresp  (rresp),
      .o_s_axil_rvalid (rvalid),
      .i_s_axil_rready (1'b1),
      .o_cfg           (cfg),
      .i_status        (status_in),
      .i_ev            (stat_ev_t'(ev_flat)),
      .i_now           (now),
      .i_irq_ev        (irq_ev_in),
      .o_irq           (irq)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // MODE HANDSHAKE OF THE FORWARDING UNIT
  // ---------------------------------------------------------------------------
  // A MODE write strobe seen while idle raises BUSY at the next edge. MODE_CYCLES
  // cycles later BUSY falls with a one-cycle done strobe, and the newest written mode
  // becomes active at that edge. The done strobe is also the MODE_DONE event, as in the
  // node.
  localparam int MODE_CYCLES = 12;

  logic  fwd_busy;
  logic  fwd_done;
  mode_e fwd_active;
  mode_e fwd_next;
  int    fwd_count;
  int    done_strobes;

  always @(posedge clk) begin
    if (!rst_n) begin
      fwd_busy     <= 1'b0;
      fwd_done     <= 1'b0;
      fwd_active   <= MODE_DANH;
      fwd_next     <= MODE_DANH;
      fwd_count    <= 0;
      done_strobes <= 0;
    end else begin
      fwd_done <= 1'b0;
      if (cfg.mode_write) fwd_next <= cfg.mode;
      if (!fwd_busy) begin
        if (cfg.mode_write) begin
          fwd_busy  <= 1'b1;
          fwd_count <= MODE_CYCLES;
        end
      end else if (fwd_count != 0) begin
        fwd_count <= fwd_count - 1;
      end else begin
        fwd_busy     <= 1'b0;
        fwd_done     <= 1'b1;
        fwd_active   <= cfg.mode_write ? cfg.mode : fwd_next;
        done_strobes <= done_strobes + 1;
      end
    end
  end

  always_comb begin
    status_in                = status;
    status_in.mode_busy      = fwd_busy;
    status_in.mode_done      = fwd_done;
    status_in.mode_active    = fwd_active;
    irq_ev_in                = irq_ev;
    irq_ev_in[IRQ_MODE_DONE] = irq_ev[IRQ_MODE_DONE] || fwd_done;
  end

  // ---------------------------------------------------------------------------
  // MONITORS
  // ---------------------------------------------------------------------------
  int     errors;
  longint cycle;
  int     nt_strobes;
  nt_cmd_t last_cmd;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (cfg.nt_cmd.read_index || cfg.nt_cmd.read_mac) begin
        nt_strobes <= nt_strobes + 1;
        last_cmd   <= cfg.nt_cmd;
      end
      if (cycle > WATCHDOG_CYCLES) begin
        $fatal(1, "watchdog: %0d cycles", WATCHDOG_CYCLES);
      end
    end
  end

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  task automatic step(input int n = 1);
    repeat (n) @(posedge clk);
    #0.5;
  endtask

  // ---------------------------------------------------------------------------
  // AXI4-LITE
  // ---------------------------------------------------------------------------
  // Every task starts and ends just after a clock edge. A channel driven there fires
  // at the next edge when its ready is high, which it is whenever the slave is idle.
  task automatic write(input int addr, input logic [31:0] data, input logic [3:0] strb = 4'hF);
    awaddr  = 16'(addr);
    wdata   = data;
    wstrb   = strb;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    do step(); while (!(u_dut.o_s_axil_awready === 1'b0 && u_dut.o_s_axil_wready === 1'b0));
    awvalid = 1'b0;
    wvalid  = 1'b0;
    while (!bvalid) step();
    step();
  endtask

  // AR driven now fires at the next edge
  task automatic read_issue(input int addr);
    araddr  = 16'(addr);
    arvalid = 1'b1;
    step();
    arvalid = 1'b0;
  endtask

  task automatic read_finish(output logic [31:0] data);
    int waited = 0;
    while (!rvalid) begin
      step();
      waited++;
    end
    data = rdata;
    check(waited == 2, $sformatf("rvalid %0d cycles after the read cycle, expected 3", waited + 1));
    step();
  endtask

  task automatic read(input int addr, output logic [31:0] data);
    check(arready === 1'b1, "arready low with no read outstanding");
    read_issue(addr);
    read_finish(data);
  endtask

  task automatic expect_read(input int addr, input logic [31:0] expected, input string what);
    logic [31:0] value;
    read(addr, value);
    check(value === expected, $sformatf(
          "%s: %h reads %h, expected %h", what, addr, value, expected));
  endtask

  // ---------------------------------------------------------------------------
  // COUNTER ADDRESSES FROM THE MAP
  // ---------------------------------------------------------------------------
  // Bit b of stat_ev_t: port counters, global, PTP, LRE, then node counters
  function automatic int counter_addr(int b);
    int port_bits = 3 * 16;
    int lre_first = port_bits + 4 + 27;
    int node_first = lre_first + 3 * 4;
    if (b < port_bits) return 'h200 + 'h40 * (b / 16) + 4 * (b % 16);
    if (b < port_bits + 4) return 'h2C0 + 4 * (b - port_bits);
    if (b < lre_first) return 'h2D0 + 4 * (b - port_bits - 4);
    if (b < node_first) return 'h340 + 'h20 * ((b - lre_first) / 4) + 4 * ((b - lre_first) % 4);
    return 'h3A0 + 4 * (b - node_first);
  endfunction

  task automatic pulse_event(input int b);
    ev_flat[b] = 1'b1;
    step();
    ev_flat[b] = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  // Bit b counts b + 1 times, so every counter holds a value that names it.
  task automatic test_counter_map();
    int expected[int];
    logic [31:0] value;
    check(NUM_EV == 98, $sformatf("stat_ev_t has %0d bits, the map has 98 counters", NUM_EV));
    for (int round = 0; round < NUM_EV; round++) begin
      for (int b = 0; b < NUM_EV; b++) ev_flat[b] = round <= b;
      step();
    end
    ev_flat = '0;
    step(3);
    for (int b = 0; b < NUM_EV; b++) expected[counter_addr(b)] = b + 1;
    for (int addr = 'h200; addr < 'h400; addr += 4) begin
      read(addr, value);
      check(value == (expected.exists(addr) ? expected[addr] : 0), $sformatf(
            "counter %h reads %0d, expected %0d", addr, value,
            expected.exists(addr) ? expected[addr] : 0));
    end
    write(A_CTRL, 32'h1);
    for (int b = 0; b < NUM_EV; b++) expect_read(counter_addr(b), 0, "after CLEAR_COUNTERS");
  endtask

  // The read's AR fires in cycle 0 and the event is in cycle offset.
  task automatic race_read(input int b, input int offset, output logic [31:0] value);
    fork
      begin
        step(2);
        read_issue(counter_addr(b));
        read_finish(value);
      end
      begin
        step(2 + offset);
        pulse_event(b);
      end
    join
    step(3);
  endtask

  task automatic test_counter_read_race();
    int bits[] = '{0, 60, 79, 86, 97};
    logic [31:0] value;
    foreach (bits[n]) begin
      automatic int b = bits[n];
      automatic int addr = counter_addr(b);
      write(A_CTRL, 32'h1);
      race_read(b, 0, value);
      check(value == 0, $sformatf("counter %h read in its event cycle returns %0d", addr, value));
      expect_read(addr, 1, "after an event in the read cycle");
      race_read(b, -1, value);
      check(value == 2, $sformatf("counter %h read after its event returns %0d", addr, value));
      race_read(b, 1, value);
      check(value == 2, $sformatf("counter %h read before its event returns %0d", addr, value));
      expect_read(addr, 3, "after three events");
    end
  endtask

  // CLEAR_COUNTERS commits in cycle 0, the event is in cycle offset.
  task automatic race_clear(input int b, input int offset);
    fork
      begin
        step(2);
        write(A_CTRL, 32'h1);
      end
      begin
        step(2 + offset);
        pulse_event(b);
      end
    join
    step(3);
  endtask

  task automatic test_clear_race();
    int bits[] = '{5, 52, 83, 91};
    logic [31:0] value;
    foreach (bits[n]) begin
      automatic int b = bits[n];
      automatic int addr = counter_addr(b);
      pulse_event(b);
      race_clear(b, -1);
      expect_read(addr, 0, "event in the cycle before CLEAR_COUNTERS");
      race_clear(b, 0);
      expect_read(addr, 1, "event in the commit cycle of CLEAR_COUNTERS");
      race_clear(b, 1);
      expect_read(addr, 1, "event in the cycle after CLEAR_COUNTERS");
      // a read in the commit cycle returns the count before the clear
      pulse_event(b);
      step(3);
      fork
        begin
          step(2);
          write(A_CTRL, 32'h1);
        end
        begin
          step(2);
          read_issue(addr);
          read_finish(value);
        end
      join
      check(value == 2, $sformatf("read in the commit cycle of the clear returns %0d", value));
      expect_read(addr, 0, "read after the clear");
    end
  endtask

  // W1C of IRQ_STATUS commits in cycle 0, the event strobe is in cycle offset. A strobe
  // shows to a read in its own cycle, so the event it stands for is that of the cycle
  // before.
  task automatic race_w1c(input int bit_index, input int offset);
    fork
      begin
        step(2);
        write(A_IRQ_STATUS, 32'(1) << bit_index);
      end
      begin
        step(2 + offset);
        irq_ev[bit_index] = 1'b1;
        step();
        irq_ev[bit_index] = 1'b0;
      end
    join
    step(3);
  endtask

  task automatic test_irq();
    logic [31:0] value;
    irq_ev = '1;
    step();
    irq_ev = '0;
    step();
    expect_read(A_IRQ_STATUS, 32'h00FF_FFFF, "every event bit");
    check(irq == 1'b0, "o_irq with IRQ_ENABLE 0");
    write(A_IRQ_ENABLE, 32'hFFFF_FFFF);
    expect_read(A_IRQ_ENABLE, 32'h00FF_FFFF, "IRQ_ENABLE holds 24 bits");
    check(irq == 1'b1, "o_irq with every bit enabled");
    write(A_IRQ_STATUS, 32'h00FF_FFFF, 4'b0100);
    expect_read(A_IRQ_STATUS, 32'h0000_FFFF, "W1C of byte 2 only");
    write(A_IRQ_STATUS, 32'hFFFF_FFFF);
    expect_read(A_IRQ_STATUS, 32'h0, "after W1C of every bit");
    step(2);
    check(irq == 1'b0, "o_irq after W1C");
    for (int bit_index = 14; bit_index < IRQ_W; bit_index += 3) begin
      race_w1c(bit_index, 0);
      expect_read(A_IRQ_STATUS, 32'h0, $sformatf("bit %0d set the cycle before its W1C", bit_index));
      race_w1c(bit_index, 1);
      expect_read(A_IRQ_STATUS, 32'(1) << bit_index, $sformatf(
                  "bit %0d set in the commit cycle of its W1C", bit_index));
      race_w1c(bit_index, 2);
      expect_read(A_IRQ_STATUS, 32'(1) << bit_index, $sformatf(
                  "bit %0d set the cycle after its W1C", bit_index));
      write(A_IRQ_STATUS, 32'hFFFF_FFFF);
    end
    // a read in the strobe cycle already shows the bit
    for (int offset = 0; offset < 2; offset++) begin
      fork
        begin
          step(2);
          read_issue(A_IRQ_STATUS);
          read_finish(value);
        end
        begin
          step(2 + offset);
          irq_ev[IRQ_NODE_ADDED] = 1'b1;
          step();
          irq_ev[IRQ_NODE_ADDED] = 1'b0;
        end
      join
      step(3);
      check(value[IRQ_NODE_ADDED] == !offset, $sformatf(
            "IRQ_STATUS read %0d cycles before the event reads %h", offset, value));
      write(A_IRQ_STATUS, 32'hFFFF_FFFF);
    end
    // o_irq shows in the cycle after a read would first see the status and enable
    irq_ev[IRQ_LINK_A] = 1'b1;
    step();
    irq_ev[IRQ_LINK_A] = 1'b0;
    write(A_IRQ_ENABLE, 32'h0);
    check(irq == 1'b0, "o_irq with IRQ_ENABLE 0");
    for (int w1c = 0; w1c < 2; w1c++) begin
      fork
        begin
          step(2);
          if (w1c) write(A_IRQ_STATUS, 32'(1) << IRQ_LINK_A);
          else write(A_IRQ_ENABLE, 32'(1) << IRQ_LINK_A);
        end
        begin
          step(3);
          check(irq == w1c, $sformatf("o_irq changed in the cycle after the commit (W1C %0d)", w1c));
          step();
          check(irq == !w1c, $sformatf("o_irq unchanged two cycles after the commit (W1C %0d)", w1c));
        end
      join
    end
    fork
      begin
        step(2);
        irq_ev[IRQ_LINK_A] = 1'b1;
        step();
        irq_ev[IRQ_LINK_A] = 1'b0;
      end
      begin
        step(2);
        check(irq == 1'b0, "o_irq in the event cycle");
        step();
        check(irq == 1'b1, "o_irq not set in the cycle after the event");
      end
    join
    write(A_IRQ_STATUS, 32'hFFFF_FFFF);
    write(A_IRQ_ENABLE, 32'h0);
  endtask

  // MODE_STATUS as the interface gives it: BUSY 1 and DONE 0 from the cycle after the
  // commit of a MODE write, then BUSY 0, DONE 1 and the new ACTIVE_MODE at one edge, at
  // which IRQ_STATUS.MODE_DONE is set too.
  function automatic logic [31:0] mode_status(bit busy, bit done, mode_e active);
    return {26'h0, 2'(active), 2'b00, done, busy};
  endfunction

  task automatic wait_mode_idle();
    while (fwd_busy || fwd_done) step();
    step(3);
  endtask

  // MODE write committing in cycle 0 and a read of addr in cycle offset
  task automatic mode_race(input mode_e mode, input int addr, input int offset,
                           output logic [31:0] value);
    fork
      begin
        step(2);
        write(A_MODE, 32'(mode));
      end
      begin
        step(2 + offset);
        read_issue(addr);
        read_finish(value);
      end
    join
    wait_mode_idle();
  endtask

  task automatic test_mode_status();
    localparam int LAST_OFFSET = MODE_CYCLES + 8;
    logic [31:0] value;
    logic [31:0] irq_value;
    int done_at;
    int irq_at;
    int strobes;

    expect_read(A_MODE_STATUS, 32'h0, "MODE_STATUS reset");
    write(A_MODE, 32'(MODE_HSR_SAN));
    wait_mode_idle();
    expect_read(A_MODE_STATUS, mode_status(0, 1, MODE_HSR_SAN), "after the first transition");

    // a read in every cycle from the commit to past the end of the transition
    done_at = -1;
    irq_at  = -1;
    for (int offset = 0; offset <= LAST_OFFSET; offset++) begin
      write(A_IRQ_STATUS, 32'(1) << IRQ_MODE_DONE);
      mode_race(MODE_DANP, A_MODE_STATUS, offset, value);
      write(A_IRQ_STATUS, 32'(1) << IRQ_MODE_DONE);
      mode_race(MODE_HSR_SAN, A_IRQ_STATUS, offset, irq_value);
      if (offset == 0) begin
        check(value == mode_status(0, 1, MODE_HSR_SAN), $sformatf(
              "MODE_STATUS read in the commit cycle of MODE reads %h", value));
      end else if (value == mode_status(0, 1, MODE_DANP)) begin
        if (done_at < 0) done_at = offset;
      end else begin
        check(value == mode_status(1, 0, MODE_HSR_SAN) && done_at < 0, $sformatf(
              "MODE_STATUS read %0d cycles after the commit of MODE reads %h", offset, value));
      end
      if (offset > 0 && irq_value[IRQ_MODE_DONE]) begin
        if (irq_at < 0) irq_at = offset;
      end else if (offset > 0) begin
        check(irq_at < 0, $sformatf(
              "IRQ_STATUS.MODE_DONE read %0d cycles after the commit of MODE is clear again", offset));
      end
    end
    check(done_at > 0, "MODE_STATUS never showed the end of the transition");
    check(irq_at == done_at, $sformatf(
          "IRQ_STATUS.MODE_DONE reads 1 from %0d cycles after the commit, DONE from %0d", irq_at,
          done_at));

    // A second write around the end of a running transition. Reads from the cycle after
    // its commit show BUSY without DONE, or the end of a transition that applied it.
    for (int delay = MODE_CYCLES - 2; delay <= MODE_CYCLES + 6; delay++) begin
      for (int offset = 1; offset <= 3; offset++) begin
        strobes = done_strobes;
        fork
          begin
            step(2);
            write(A_MODE, 32'(MODE_DANP));
          end
          begin
            step(2 + delay);
            fork
              begin
                step(2);
                write(A_MODE, 32'(MODE_HSR_PRP));
              end
              begin
                step(2 + offset);
                read_issue(A_MODE_STATUS);
                read_finish(value);
              end
            join
          end
        join
        wait_mode_idle();
        check(value[1:0] == 2'b01 || value == mode_status(0, 1, MODE_HSR_PRP), $sformatf(
              "MODE_STATUS read %0d cycles after a MODE write %0d cycles after another reads %h",
              offset, delay, value));
        expect_read(A_MODE_STATUS, mode_status(0, 1, MODE_HSR_PRP), $sformatf(
                    "after two MODE writes %0d cycles apart", delay));
        check(done_strobes - strobes inside {[1 : 2]}, "two MODE writes gave no transition end");
      end
    end
    write(A_IRQ_STATUS, 32'hFFFF_FFFF);
  endtask

  task automatic test_supervision_registers();
    expect_read(A_SUP_CTRL, 32'h0, "SUP_CTRL reset");
    expect_read(A_NODE_TICK, 32'd384000, "NODE_TICK reset");
    expect_read(A_LIFE_CHECK, 32'd2000, "LIFE_CHECK reset");
    expect_read(A_NODE_FORGET, 32'd60000, "NODE_FORGET reset");
    expect_read(A_PATH_FORGET, 32'd6000, "PATH_FORGET reset");
    check(cfg.node_tick_cycles == 24'd384000 && cfg.life_check == 16'd2000 &&
          cfg.node_forget == 16'd60000 && cfg.path_forget == 16'd6000 && !cfg.sup_en,
          "configuration after reset");
    write(A_SUP_CTRL, 32'hFFFF_FFFF);
    write(A_NODE_TICK, 32'hFFAB_CDEF);
    write(A_LIFE_CHECK, 32'hFFFF_1234);
    write(A_NODE_FORGET, 32'hFFFF_4321);
    write(A_PATH_FORGET, 32'hFFFF_0777);
    expect_read(A_SUP_CTRL, 32'h1, "SUP_CTRL");
    expect_read(A_NODE_TICK, 32'h00AB_CDEF, "NODE_TICK");
    expect_read(A_LIFE_CHECK, 32'h1234, "LIFE_CHECK");
    expect_read(A_NODE_FORGET, 32'h4321, "NODE_FORGET");
    expect_read(A_PATH_FORGET, 32'h0777, "PATH_FORGET");
    check(cfg.sup_en && cfg.node_tick_cycles == 24'hAB_CDEF && cfg.life_check == 16'h1234 &&
          cfg.node_forget == 16'h4321 && cfg.path_forget == 16'h0777, "configuration after writes");
    write(A_SUP_CTRL, 32'h0);
  endtask

  task automatic test_node_table();
    nt_result_t result;
    logic [31:0] value;
    int strobes;

    expect_read(A_NT_INDEX, 32'h0, "NT_INDEX reset");
    expect_read(A_NT_KEY_LO, 32'h0, "NT_KEY_LO reset");
    expect_read(A_NT_KEY_HI, 32'h0, "NT_KEY_HI reset");
    expect_read(A_NT_CTRL, 32'h0, "NT_CTRL");
    write(A_NT_INDEX, 32'hFFFF_FF5A);
    write(A_NT_KEY_LO, 32'h2233_4455);
    write(A_NT_KEY_HI, 32'hFFFF_0011);
    expect_read(A_NT_INDEX, 32'h5A, "NT_INDEX");
    expect_read(A_NT_KEY_HI, 32'h0011, "NT_KEY_HI");

    // READ_INDEX: one strobe with the index, BUSY from the cycle after the commit
    strobes = nt_strobes;
    for (int offset = 0; offset < 2; offset++) begin
      fork
        begin
          step(2);
          write(A_NT_CTRL, 32'h1);
        end
        begin
          step(2 + offset);
          read_issue(A_NT_STATUS);
          read_finish(value);
        end
      join
      step(3);
      check(value[0] == 1'(offset), $sformatf(
            "NT_STATUS read %0d cycles after the NT_CTRL commit shows BUSY %0d", offset, value[0]));
    end
    check(nt_strobes == strobes + 2, "READ_INDEX gave no single strobe");
    check(last_cmd.read_index && !last_cmd.read_mac && last_cmd.index == 8'h5A,
          "READ_INDEX strobe fields");
    strobes += 1;
    status.nt_busy = 1'b1;
    expect_read(A_NT_STATUS, 32'h1, "BUSY from the node table");

    // commands while BUSY are ignored
    write(A_NT_CTRL, 32'h2);
    write(A_NT_CTRL, 32'h1);
    check(nt_strobes == strobes + 1, "command while BUSY was taken");

    // result in place as BUSY falls
    result           = '0;
    result.found     = 1'b1;
    result.index     = 8'hA7;
    result.node_type = NODE_REDBOX;
    result.alive     = 2'b10;
    result.seen      = 2'b01;
    result.mac       = 48'h0A0B_0C0D_0E0F;
    result.count[0]  = 32'h1234_5678;
    result.count[1]  = 32'h9ABC_DEF0;
    result.age[0]    = 17'h1_2345;
    result.age[1]    = 17'h0_0F0F;
    status.nt_result = result;
    status.nt_busy   = 1'b0;
    expect_read(A_NT_STATUS, 32'h001B_A702, "NT_STATUS fields");
    expect_read(A_NT_MAC_LO, 32'h0C0D_0E0F, "NT_MAC_LO");
    expect_read(A_NT_MAC_HI, 32'h0000_0A0B, "NT_MAC_HI");
    expect_read(A_NT_COUNT_A, 32'h1234_5678, "NT_COUNT_A");
    expect_read(A_NT_COUNT_B, 32'h9ABC_DEF0, "NT_COUNT_B");
    expect_read(A_NT_AGE_A, 32'h0001_2345, "NT_AGE_A");
    expect_read(A_NT_AGE_B, 32'h0000_0F0F, "NT_AGE_B");

    // READ_MAC, both bits, and a write whose byte 0 is not strobed
    write(A_NT_CTRL, 32'h2);
    check(nt_strobes == strobes + 2 && last_cmd.read_mac && !last_cmd.read_index &&
          last_cmd.mac == 48'h0011_2233_4455, "READ_MAC strobe fields");
    step(4);
    write(A_NT_CTRL, 32'h3);
    check(nt_strobes == strobes + 3 && last_cmd.read_index && !last_cmd.read_mac,
          "both bits run READ_INDEX only");
    step(4);
    write(A_NT_CTRL, 32'h3, 4'b1110);
    write(A_NT_CTRL, 32'h0);
    check(nt_strobes == strobes + 3, "a write without a command bit in byte 0 gave a strobe");

    status.node_count  = 9'h100;
    status.proxy_count = 7'h40;
    expect_read(A_NODE_COUNT, 32'h100, "NODE_COUNT");
    expect_read(A_PROXY_COUNT, 32'h40, "PROXY_COUNT");
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    errors     = 0;
    nt_strobes = 0;
    last_cmd   = '0;
    rst_n      = 1'b0;
    awaddr     = '0;
    awvalid    = 1'b0;
    wdata      = '0;
    wstrb      = '0;
    wvalid     = 1'b0;
    araddr     = '0;
    arvalid    = 1'b0;
    status     = '0;
    ev_flat    = '0;
    now        = '0;
    irq_ev     = '0;
    step(5);
    rst_n = 1'b1;
    step(3);

    test_mode_status();
    test_supervision_registers();
    test_counter_map();
    test_counter_read_race();
    test_clear_race();
    test_irq();
    test_node_table();

    step(10);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
