class test_regs extends tb_test;
  typedef struct {
    int addr;
    bit [31:0] reset;
    bit [31:0] mask;
  } reg_info_t;

  reg_info_t regs[$];

  function void add(int addr, bit [31:0] reset, bit [31:0] mask);
    regs.push_back('{addr, reset, mask});
  endfunction

  // Read-write registers with reset values and field masks of sw/bnt_node_regs.h
  function void list_registers();
    add('h010, 32'h0000_0000, 32'h0000_0173);  // MODE
    add('h018, 32'h0000_0000, 32'hFFFF_FFFF);  // MAC_LO
    add('h01C, 32'h0000_0000, 32'h0000_FFFF);  // MAC_HI
    add('h020, 32'h0000_0000, 32'h0000_00F7);  // PORT_CTRL
    add('h028, 32'h0000_0000, 32'h0000_0003);  // FILTER_CTRL
    add('h030, 32'h0000_0000, 32'hFFFF_FFFF);  // MCAST_LO 0
    add('h034, 32'h0000_0000, 32'h8000_FFFF);  // MCAST_HI 0
    add('h038, 32'h0000_0000, 32'hFFFF_FFFF);  // MCAST_LO 1
    add('h03C, 32'h0000_0000, 32'h8000_FFFF);  // MCAST_HI 1
    add('h040, 32'h0000_0000, 32'hFFFF_FFFF);  // MCAST_LO 2
    add('h044, 32'h0000_0000, 32'h8000_FFFF);  // MCAST_HI 2
    add('h048, 32'h0000_0000, 32'hFFFF_FFFF);  // MCAST_LO 3
    add('h04C, 32'h0000_0000, 32'h8000_FFFF);  // MCAST_HI 3
    add('h050, 32'd64, 32'h0000_03FF);  // QUEUE_FRAME_LIMIT
    add('h054, 32'd192, 32'h0000_03FF);  // PORT_CELL_LIMIT
    add('h058, 32'h0000_0000, 32'h0000_0007);  // PRIO_CTRL
    add('h060, 32'd400, 32'h0000_03FF);  // DUP_FORGET
    add('h064, 32'd384000, 32'h00FF_FFFF);  // DUP_TICK
    add('h084, 32'h9AAA_AAAB, 32'hFFFF_FFFF);  // TB_ADDEND_FRAC
    add('h088, 32'd2, 32'h0000_000F);  // TB_ADDEND_INT
    add('h08C, 32'h0000_0000, 32'hFFFF_FFFF);  // TB_SET_SEC_LO
    add('h090, 32'h0000_0000, 32'h0000_FFFF);  // TB_SET_SEC_HI
    add('h094, 32'h0000_0000, 32'h3FFF_FFFF);  // TB_SET_NS
    add('h098, 32'h0000_0000, 32'hFFFF_FFFF);  // TB_SLEW_NS
    add('h09C, 32'h0001_0000, 32'h0001_FFFF);  // TB_SLEW_RATE
    add('h0C0, 32'h0000_0000, 32'h0000_0003);  // PULSE_CTRL
    add('h0C4, 32'd1000, 32'h3FFF_FFFF);  // PULSE_WIDTH
    add('h0C8, 32'd208333, 32'h3FFF_FFFF);  // SAMPLE_PERIOD_NS
    add('h0CC, 32'h5555_5555, 32'hFFFF_FFFF);  // SAMPLE_PERIOD_FRAC
    add('h0D0, 32'h0000_0000, 32'hFFFF_FFFF);  // A_RX_LAT
    add('h0D4, 32'h0000_0000, 32'hFFFF_FFFF);  // A_TX_LAT
    add('h0D8, 32'h0000_0000, 32'hFFFF_FFFF);  // B_RX_LAT
    add('h0DC, 32'h0000_0000, 32'hFFFF_FFFF);  // B_TX_LAT
    add('h0E0, 32'h0000_0000, 32'h0000_FF37);  // PTP_CTRL
    add('h0E4, 32'h0000_0000, 32'hFFFF_FFFF);  // CLOCK_ID_LO
    add('h0E8, 32'h0000_0000, 32'hFFFF_FFFF);  // CLOCK_ID_HI
    add('h0EC, 32'h0000_0000, 32'hFFFF_FFFF);  // A_ASYM
    add('h0F0, 32'h0000_0000, 32'hFFFF_FFFF);  // B_ASYM
    add('h0F4, 32'd1000, 32'h0000_FFFF);  // FU_TIMEOUT
    add('h0F8, 32'd1000000, 32'h00FF_FFFF);  // PDELAY_INTERVAL
    add('h0FC, 32'd10000, 32'h00FF_FFFF);  // PDELAY_TIMEOUT
    add('h104, 32'h0000_0000, 32'h00FF_FFFF);  // IRQ_ENABLE
    add('h108, 32'd3, 32'h0000_000F);  // PDELAY_FILTER
    add('h120, 32'h0000_0300, 32'h0000_0F17);  // BMCA_CTRL
    add('h124, 32'hFEF8_8080, 32'hFFFF_FFFF);  // DATASET_0
    add('h128, 32'h00A0_FFFF, 32'h00FF_FFFF);  // DATASET_1
    add('h12C, 32'd37, 32'h0000_FFFF);  // UTC_OFFSET
    add('h130, 32'd125000, 32'h00FF_FFFF);  // SYNC_INTERVAL
    add('h134, 32'd1000000, 32'h00FF_FFFF);  // ANNOUNCE_INTERVAL
    add('h140, 32'h0000_0000, 32'h0000_0001);  // SERVO_CTRL
    add('h144, 32'h8000_0000, 32'hFFFF_FFFF);  // SERVO_KP
    add('h148, 32'h1000_0000, 32'hFFFF_FFFF);  // SERVO_KI
    add('h14C, 32'd20000, 32'hFFFF_FFFF);  // STEP_THRESHOLD
    add('h150, 32'd100, 32'h00FF_FFFF);  // COMBINE_WINDOW
    add('h154, 32'd3000000, 32'h00FF_FFFF);  // HOLDOVER_TIME
    add('h190, 32'h0000_0000, 32'h0000_0001);  // SUP_CTRL
    add('h194, 32'd384000, 32'h00FF_FFFF);  // NODE_TICK
    add('h198, 32'd2000, 32'h0000_FFFF);  // LIFE_CHECK
    add('h19C, 32'd60000, 32'h0000_FFFF);  // NODE_FORGET
    add('h1A0, 32'd6000, 32'h0000_FFFF);  // PATH_FORGET
    add('h1A8, 32'h0000_0000, 32'h0000_00FF);  // NT_INDEX
    add('h1AC, 32'h0000_0000, 32'hFFFF_FFFF);  // NT_KEY_LO
    add('h1B0, 32'h0000_0000, 32'h0000_FFFF);  // NT_KEY_HI
  endfunction

  // Read-only registers that hold 0 while the PTP ports are disabled, and unmapped addresses
  int quiet[] = '{
      'h10C,  // PDELAY_STATUS
      'h110,  // A_LINK_DELAY
      'h114,  // B_LINK_DELAY
      'h160,  // PTP_STATUS
      'h164,  // GM_ID_LO
      'h168,  // GM_ID_HI
      'h16C,  // PARENT_ID_LO
      'h170,  // PARENT_ID_HI
      'h174,  // PARENT_PORT
      'h178,  // A_OFFSET
      'h17C,  // B_OFFSET
      'h180,  // C_OFFSET
      'h1B4,  // NT_STATUS
      'h1B8,  // NT_MAC_LO
      'h1BC,  // NT_MAC_HI
      'h1C0,  // NT_COUNT_A
      'h1C4,  // NT_COUNT_B
      'h1C8,  // NT_AGE_A
      'h1CC,  // NT_AGE_B
      'h1D0,  // NODE_COUNT
      'h1D4,  // PROXY_COUNT
      'h340,  // LRE counters
      'h38C,
      'h3A0,  // node counters
      'h3B8,
      'h00C,
      'h02C,
      'h05C,
      'h068,
      'h0BC,
      'h118,
      'h11C,
      'h138,
      'h13C,
      'h158,
      'h15C,
      'h18C,
      'h1FC,
      'h2D0,  // PTP counters
      'h2D4,
      'h30C,
      'h338,
      'h33C,
      'h350,
      'h39C,
      'h3BC,
      'h3C0,
      'h3FC,
      'h1D8,
      'hFFC
  };

  task automatic check_quiet(string what);
    foreach (quiet[n]) check_read(quiet[n], 32'h0, what);
  endtask

  int ar_fires;
  int r_fires;
  int aw_fires;
  int b_fires;

  // Counts handshakes at the falling edge, where both sides hold stable values
  task automatic watch_handshakes();
    forever begin
      @(negedge env.axil.vif.clk);
      if (env.core.rst_n !== 1'b1) continue;
      if (env.axil.vif.arvalid && env.axil.vif.arready === 1'b1) ar_fires++;
      if (env.axil.vif.awvalid && env.axil.vif.awready === 1'b1) aw_fires++;
      if (env.axil.vif.rvalid === 1'b1 && env.axil.vif.rready) begin
        r_fires++;
        if (r_fires > ar_fires)
          env.scoreboard.error($sformatf("read response %0d without a read address", r_fires));
      end
      if (env.axil.vif.bvalid === 1'b1 && env.axil.vif.bready) b_fires++;
    end
  endtask

  // MODE, PORT_CTRL and NODE_TICK get legal values only: a mode of 0 to 3, disabled ports with
  // defined speeds and a tick of at least 1,024 cycles, because a written value takes effect at
  // once. SUP_CTRL ends with supervision off.
  function automatic bit [31:0] pattern(int addr, int pass);
    bit [31:0] value = tb_rand::next();
    if (pass == 1) value = ~value;
    case (addr)
      'h010:   return pass == 0 ? 32'hFFFF_FE53 : 32'h0000_0122;
      'h020:   return pass == 0 ? 32'hFFFF_FF64 : 32'h0000_0098;
      // SAMPLE_EN stays low, because the random PULSE_WIDTH and SAMPLE_PERIOD of a pass break
      // the rule of a width below a period of at least 1 us
      'h0C0:   return pass == 0 ? 32'hFFFF_FFFD : 32'h0000_0000;
      'h190:   return pass == 0 ? 32'hFFFF_FFFF : 32'h0000_0000;
      'h194:   return pass == 0 ? 32'hFFFF_F5A5 : 32'h0000_0A5A;
      default: return value;
    endcase
  endfunction

  task automatic check_read(int addr, bit [31:0] expected, string what);
    bit [31:0] value;
    env.reg_read(addr, value);
    if (value !== expected)
      env.scoreboard.error($sformatf(
                           "%s: register %h reads %h, expected %h", what, addr, value, expected));
  endtask

  task automatic check_all(bit [31:0] values[$], string what);
    foreach (regs[n]) check_read(regs[n].addr, values[n], what);
  endtask

  task automatic wait_mode_done();
    bit [31:0] status;
    for (int polls = 0; polls < 2000; polls++) begin
      env.reg_read(REG_MODE_STATUS, status);
      if (status[1] && !status[0]) return;
    end
    env.scoreboard.error($sformatf("MODE_STATUS stays %h after a MODE write", status));
  endtask

  // Core reset with a read address already valid in the first cycle after the reset ends
  task automatic reset_with_read(int addr, bit [31:0] expected);
    int cycles = 0;
    int responses = r_fires;
    bit [31:0] value;
    @(posedge env.core.clk);
    #100;
    env.core.rst_n = 0;
    bnt_model_core_reset();
    repeat (10) @(posedge env.core.clk);
    #100;
    env.core.rst_n = 1;
    env.axil.vif.araddr = 16'(addr);
    env.axil.vif.arvalid = 1;
    env.axil.vif.rready = 1;
    forever begin
      @(negedge env.axil.vif.clk);
      if (env.axil.vif.arready === 1'b1) break;
      if (++cycles > 100) begin
        env.scoreboard.error("read after reset: no arready");
        break;
      end
    end
    @(posedge env.core.clk);
    #100;
    env.axil.vif.arvalid = 0;
    forever begin
      @(negedge env.axil.vif.clk);
      if (env.axil.vif.rvalid === 1'b1) break;
      if (++cycles > 100) begin
        env.scoreboard.error("read after reset: no response");
        break;
      end
    end
    value = env.axil.vif.rdata;
    repeat (20) @(posedge env.core.clk);
    #100;
    env.axil.vif.rready = 0;
    if (value !== expected)
      env.scoreboard.error(
          $sformatf("read of %h after reset returns %h, expected %h", addr, value, expected));
    if (r_fires - responses != 1)
      env.scoreboard.error($sformatf(
                           "read after reset: %0d responses instead of one", r_fires - responses));
  endtask

  task run();
    bit [31:0] resets [$];
    bit [31:0] written[$];
    bit [31:0] value;
    env.reset_all();
    fork
      watch_handshakes();
    join_none

    list_registers();
    foreach (regs[n]) resets.push_back(regs[n].reset);
    written = resets;

    // FIRST READ AFTER RESET
    reset_with_read(REG_DUP_TICK, 32'd384000);
    reset_with_read(REG_ID, 32'h424E_5448);
    reset_with_read('h0D0, 32'h0);

    // RESET VALUES
    check_read(REG_ID, 32'h424E_5448, "ID");
    check_read(REG_VERSION, 32'h0001_0000, "VERSION");
    check_all(resets, "reset value");

    // READ-ONLY AND UNMAPPED: 0, and writes change nothing. The addend in force reads the reset
    // addend while the servo is off.
    check_quiet("read-only or unmapped at reset");
    check_read('h184, 32'h9AAA_AAAB, "ADDEND_FRAC_NOW at reset");
    check_read('h188, 32'd2, "ADDEND_INT_NOW at reset");
    foreach (quiet[n]) env.reg_write(quiet[n], 32'hFFFF_FFFF);
    env.reg_write('h184, 32'h0);
    env.reg_write('h188, 32'h0);
    check_quiet("read-only or unmapped after a write");
    check_read('h184, 32'h9AAA_AAAB, "ADDEND_FRAC_NOW after a write");
    check_read('h188, 32'd2, "ADDEND_INT_NOW after a write");
    check_all(resets, "after writes to read-only and unmapped addresses");

    // WRITE AND READ BACK, twice with complementary data
    for (int pass = 0; pass < 2; pass++) begin
      foreach (regs[n]) begin
        value = pattern(regs[n].addr, pass);
        written[n] = value & regs[n].mask;
        env.reg_write(regs[n].addr, value);
        if (regs[n].addr == REG_MODE) wait_mode_done();
        check_read(regs[n].addr, written[n], "read back");
      end
      // every register once more, so a value that leaks into another address shows
      check_all(written, "after all writes");
    end

    // A core reset restores every reset value
    reset_with_read('h0DC, 32'h0);
    check_all(resets, "after core reset");
    env.check_counters(0);

    if (ar_fires != r_fires || aw_fires != b_fires)
      env.scoreboard.error(
          $sformatf("handshakes: AR %0d R %0d, AW %0d B %0d", ar_fires, r_fires, aw_fires, b_fires
          ));
  endtask
endclass
