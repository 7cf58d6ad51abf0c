// AXI4-Lite register file driving the node configuration.
module bnt_regs
  import bnt_pkg::*;
  import bnt_ptp_pkg::*;
  import bnt_cfg_pkg::*;
  import bnt_regs_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic     [15:0] i_s_axil_awaddr,
    input  logic            i_s_axil_awvalid,
    output logic            o_s_axil_awready,
    input  logic     [31:0] i_s_axil_wdata,
    input  logic     [ 3:0] i_s_axil_wstrb,
    input  logic            i_s_axil_wvalid,
    output logic            o_s_axil_wready,
    output logic     [ 1:0] o_s_axil_bresp,
    output logic            o_s_axil_bvalid,
    input  logic            i_s_axil_bready,
    input  logic     [15:0] i_s_axil_araddr,
    input  logic            i_s_axil_arvalid,
    output logic            o_s_axil_arready,
    output logic     [31:0] o_s_axil_rdata,
    output logic     [ 1:0] o_s_axil_rresp,
    output logic            o_s_axil_rvalid,
    input  logic            i_s_axil_rready,
    output cfg_t            o_cfg,
    input  status_t         i_status,
    input  stat_ev_t        i_ev,
    input  tstamp_t         i_now,
    input  logic     [IRQ_W-1:0] i_irq_ev,
    output logic            o_irq
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam int PAGE_W = WORD_ADDR_W - COUNTER_SLOT_W;
  localparam logic [PAGE_W-1:0] COUNTER_PAGE = PAGE_W'(word(ADDR_COUNTERS) >> COUNTER_SLOT_W);

  // ---------------------------------------------------------------------------
  // AXI4-LITE WRITE
  // ---------------------------------------------------------------------------
  // AW and W are each held in a register until both have arrived, so they can come in
  // either order. The register write then happens in one cycle, and B follows it. The
  // readies also take the reset input, so none is high in the first cycle of a reset.
  logic                    ready_en_r;  // low in reset and in the first cycle after it
  logic                    aw_have_r;
  logic       [ADDR_W-1:0] aw_addr_r;
  logic                    w_have_r;
  logic       [      31:0] w_data_r;
  logic       [       3:0] w_strb_r;
  logic                    bvalid_r;
  logic                    write_do;
  logic       [      31:0] byte_mask;
  word_addr_t              write_word;

  assign o_s_axil_awready = i_rst_n & ready_en_r & ~aw_have_r & ~bvalid_r;
  assign o_s_axil_wready  = i_rst_n & ready_en_r & ~w_have_r & ~bvalid_r;
  assign o_s_axil_bvalid  = bvalid_r;
  assign o_s_axil_bresp   = RESP_OKAY;
  assign write_do         = aw_have_r & w_have_r;
  assign write_word       = word(aw_addr_r);

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      byte_mask[8*b+:8] = {8{w_strb_r[b]}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_en_r <= 1'b0;
      aw_have_r  <= 1'b0;
      aw_addr_r  <= '0;
      w_have_r   <= 1'b0;
      w_data_r   <= '0;
      w_strb_r   <= '0;
      bvalid_r   <= 1'b0;
    end else begin
      ready_en_r <= 1'b1;
      if (o_s_axil_awready && i_s_axil_awvalid) begin
        aw_have_r <= 1'b1;
        aw_addr_r <= i_s_axil_awaddr;
      end else if (write_do) begin
        aw_have_r <= 1'b0;
      end
      if (o_s_axil_wready && i_s_axil_wvalid) begin
        w_have_r <= 1'b1;
        w_data_r <= i_s_axil_wdata;
        w_strb_r <= i_s_axil_wstrb;
      end else if (write_do) begin
        w_have_r <= 1'b0;
      end
      if (write_do) begin
        bvalid_r <= 1'b1;
      end else if (i_s_axil_bready) begin
        bvalid_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // READ/WRITE REGISTERS
  // ---------------------------------------------------------------------------
  logic [31:0] rw_r [ NUM_RW];
  logic [31:0] lat_r[NUM_LAT];

  for (genvar i = 0; i < NUM_RW; i++) begin : g_rw
    logic hit;
    assign hit = write_do && write_word == word(rw_addr(i));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rw_r[i] <= rw_reset(rw_e'(i));
      end else if (hit) begin
        rw_r[i] <= ((rw_r[i] & ~byte_mask) | (w_data_r & byte_mask)) & rw_mask(rw_e'(i));
      end
    end
  end

  for (genvar i = 0; i < NUM_LAT; i++) begin : g_lat
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lat_r[i] <= '0;
      end else if (write_do && write_word == word(lat_addr(i))) begin
        lat_r[i] <= (lat_r[i] & ~byte_mask) | (w_data_r & byte_mask);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STROBES
  // ---------------------------------------------------------------------------
  logic   ctrl_write;
  logic   tb_ctrl_write;
  logic   clear_counters;
  logic   mode_write;
  logic   mode_write_r;
  logic   step_r;
  logic   slew_r;
  logic   snapshot;
  tod_t   snap_tod_r;
  rtime_t snap_res_r;
  /* verilator lint_off UNUSEDSIGNAL */  // the snapshot has no epoch
  tstamp_t now_prev_r;  // time of the commit cycle, one cycle before write_do
  /* verilator lint_on UNUSEDSIGNAL */

  assign ctrl_write     = write_do && write_word == word(ADDR_CTRL);
  assign tb_ctrl_write  = write_do && write_word == word(ADDR_TB_CTRL);
  assign clear_counters = ctrl_write && w_strb_r[0] && w_data_r[CTRL_CLEAR_COUNTERS];
  assign mode_write     = write_do && write_word == word(ADDR_MODE);
  assign snapshot       = tb_ctrl_write && w_strb_r[0] && w_data_r[TB_CTRL_SNAPSHOT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_write_r <= 1'b0;
      step_r       <= 1'b0;
      slew_r       <= 1'b0;
      snap_tod_r   <= '0;
      snap_res_r   <= '0;
      now_prev_r   <= '0;
    end else begin
      mode_write_r <= mode_write;
      now_prev_r   <= i_now;
      step_r       <= tb_ctrl_write && w_strb_r[0] && w_data_r[TB_CTRL_STEP];
      slew_r       <= tb_ctrl_write && w_strb_r[0] && w_data_r[TB_CTRL_SLEW];
      if (snapshot) begin
        snap_tod_r <= now_prev_r.tod;
        snap_res_r <= now_prev_r.rtime;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // NODE TABLE COMMANDS
  // ---------------------------------------------------------------------------
  // The command strobe leaves one cycle after the write, before the node table can
  // raise its own BUSY, so the strobe itself reads as BUSY for that cycle. A write
  // with both bits set runs READ_INDEX only.
  logic nt_ctrl_write;
  logic nt_busy;
  logic nt_read_index_r;
  logic nt_read_mac_r;

  assign nt_busy       = i_status.nt_busy || nt_read_index_r || nt_read_mac_r;
  assign nt_ctrl_write = write_do && write_word == word(ADDR_NT_CTRL) && w_strb_r[0] && !nt_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nt_read_index_r <= 1'b0;
      nt_read_mac_r   <= 1'b0;
    end else begin
      nt_read_index_r <= nt_ctrl_write && w_data_r[NT_CTRL_READ_INDEX];
      nt_read_mac_r   <= nt_ctrl_write && !w_data_r[NT_CTRL_READ_INDEX] && w_data_r[NT_CTRL_READ_MAC];
    end
  end

  // ---------------------------------------------------------------------------
  // STATUS AND INTERRUPTS
  // ---------------------------------------------------------------------------
  logic              mode_busy;
  logic              mode_done_r;
  mode_e             mode_active_r;
  logic  [IRQ_W-1:0] irq_status_r;
  logic  [IRQ_W-1:0] irq_clear;
  logic  [IRQ_W-1:0] irq_status_nxt;
  logic  [IRQ_W-1:0] irq_enable_nxt;
  logic              irq_r;

  assign irq_clear = (write_do && write_word == word(
      ADDR_IRQ_STATUS
  )) ? w_data_r[IRQ_W-1:0] & byte_mask[IRQ_W-1:0] : '0;

  // o_irq is taken from the next status and enable, so it shows in the cycle after
  // a read would first see them.
  assign irq_status_nxt = (irq_status_r & ~irq_clear) | i_irq_ev;
  assign irq_enable_nxt = (write_do && write_word == word(
      ADDR_IRQ_ENABLE
  )) ? (rw_r[RW_IRQ_ENABLE][IRQ_W-1:0] & ~byte_mask[IRQ_W-1:0]) | (w_data_r[IRQ_W-1:0] & byte_mask[IRQ_W-1:0]) :
      rw_r[RW_IRQ_ENABLE][IRQ_W-1:0];

  // BUSY is held through the done strobe of the forwarding unit and ACTIVE_MODE is read
  // one cycle late. The unit clears its BUSY and changes the mode in the strobe cycle,
  // while DONE and IRQ_STATUS.MODE_DONE are set from the strobe one cycle later. The MODE
  // write strobe reads as BUSY until the unit raises its own.
  assign mode_busy = i_status.mode_busy || i_status.mode_done || mode_write_r;

  // A done strobe in the commit cycle of a MODE write or in the next cycle belongs to the
  // previous transition, because the forwarding unit takes the write as a new one. It
  // leaves DONE clear.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_done_r  <= 1'b0;
      irq_status_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      if (mode_write || mode_write_r) begin
        mode_done_r <= 1'b0;
      end else if (i_status.mode_done) begin
        mode_done_r <= 1'b1;
      end
      irq_status_r <= (irq_status_r & ~irq_clear) | i_irq_ev;
      irq_r        <= |(irq_status_nxt & irq_enable_nxt);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_active_r <= MODE_DANH;
    end else begin
      mode_active_r <= i_status.mode_active;
    end
  end

  assign o_irq = irq_r;

  // ---------------------------------------------------------------------------
  // AXI4-LITE READ
  // ---------------------------------------------------------------------------
  // The address is registered first. Every source is sampled in the next cycle, the
  // read cycle, into a register of its group (read/write registers, status registers,
  // counter banks). The groups are merged one cycle later, so no stage carries the
  // whole map. Sampling stays in the read cycle, so the races of the map hold.
  logic                      ar_have_r;  // read cycle
  addr_t                     ar_addr_r;
  logic                      merge_r;  // group values in place
  logic                      rvalid_r;
  logic       [        31:0] rdata_r;
  logic       [        31:0] read_value;
  logic       [        31:0] rw_value_r;
  logic       [        31:0] status_value;
  logic       [        31:0] counter_value;
  logic                      counter_hit;
  logic                      counter_hit_r;
  word_addr_t                read_word;

  assign o_s_axil_arready = i_rst_n & ready_en_r & ~ar_have_r & ~merge_r & ~rvalid_r;
  assign o_s_axil_rvalid  = rvalid_r;
  assign o_s_axil_rdata   = rdata_r;
  assign o_s_axil_rresp   = RESP_OKAY;
  assign read_word        = word(ar_addr_r);
  assign counter_hit      = read_word[WORD_ADDR_W-1:COUNTER_SLOT_W] == COUNTER_PAGE;

  // Read/write group
  always_comb begin
    read_value = '0;
    for (int i = 0; i < NUM_RW; i++) begin
      read_value |= (read_word == word(rw_addr(i))) ? rw_r[i] : '0;
    end
    for (int i = 0; i < NUM_LAT; i++) begin
      read_value |= (read_word == word(lat_addr(i))) ? lat_r[i] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rw_value_r    <= '0;
      counter_hit_r <= 1'b0;
    end else if (ar_have_r) begin
      rw_value_r    <= read_value;
      counter_hit_r <= counter_hit;
    end
  end

  bnt_regs_status u_status (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sample     (ar_have_r),
      .i_word       (read_word),
      .i_status     (i_status),
      .i_mode_busy  (mode_busy),
      .i_mode_done  (mode_done_r),
      .i_mode_active(mode_active_r),
      .i_irq_status (irq_status_r),
      .i_epoch      (i_now.epoch),
      .i_snap_tod   (snap_tod_r),
      .i_snap_res   (snap_res_r),
      .i_nt_busy    (nt_busy),
      .o_value      (status_value)
  );

  bnt_stats u_stats (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_ev    (i_ev),
      .i_clear (clear_counters),
      .i_sample(ar_have_r),
      .i_slot  (read_word[COUNTER_SLOT_W-1:0]),
      .o_value (counter_value)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_have_r <= 1'b0;
      ar_addr_r <= '0;
      merge_r   <= 1'b0;
      rvalid_r  <= 1'b0;
      rdata_r   <= '0;
    end else begin
      if (o_s_axil_arready && i_s_axil_arvalid) begin
        ar_have_r <= 1'b1;
        ar_addr_r <= i_s_axil_araddr;
      end else if (ar_have_r) begin
        ar_have_r <= 1'b0;
      end
      merge_r <= ar_have_r;
      if (merge_r) begin
        rvalid_r <= 1'b1;
        rdata_r  <= rw_value_r | status_value | (counter_hit_r ? counter_value : '0);
      end else if (i_s_axil_rready) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CONFIGURATION
  // ---------------------------------------------------------------------------
  logic [31:0] slew_rate_reg;

  assign slew_rate_reg = rw_r[RW_TB_SLEW_RATE];

  always_comb begin
    o_cfg            = '0;
    o_cfg.mode       = mode_e'(rw_r[RW_MODE][1:0]);
    o_cfg.net_id     = rw_r[RW_MODE][MODE_NET_ID_LSB+:3];
    o_cfg.lan_b      = rw_r[RW_MODE][MODE_LAN_B_BIT];
    o_cfg.mode_write = mode_write_r;
    o_cfg.own_mac    = {rw_r[RW_MAC_HI][15:0], rw_r[RW_MAC_LO]};
    o_cfg.port_en    = rw_r[RW_PORT_CTRL][NUM_EGRESS-1:0];
    o_cfg.speed_a    = speed_e'(rw_r[RW_PORT_CTRL][PORT_SPEED_A_LSB+:2]);
    o_cfg.speed_b    = speed_e'(rw_r[RW_PORT_CTRL][PORT_SPEED_B_LSB+:2]);
    o_cfg.promisc    = rw_r[RW_FILTER_CTRL][0];
    o_cfg.all_multi  = rw_r[RW_FILTER_CTRL][1];
    for (int n = 0; n < NUM_MCAST; n++) begin
      o_cfg.mcast[n].valid = rw_r[int'(RW_MCAST_HI0)+2*n][MCAST_VALID_BIT];
      o_cfg.mcast[n].mac   = {rw_r[int'(RW_MCAST_HI0)+2*n][15:0], rw_r[int'(RW_MCAST_LO0)+2*n]};
    end
    o_cfg.queue_frame_limit  = rw_r[RW_QUEUE_FRAME_LIMIT][QLIM_W-1:0];
    o_cfg.port_cell_limit    = rw_r[RW_PORT_CELL_LIMIT][QLIM_W-1:0];
    o_cfg.default_pcp        = rw_r[RW_PRIO_CTRL][PCP_W-1:0];
    o_cfg.forget_ticks       = rw_r[RW_DUP_FORGET][DUP_AGE_W-1:0];
    o_cfg.tick_cycles        = rw_r[RW_DUP_TICK][23:0];
    o_cfg.addend_int         = rw_r[RW_TB_ADDEND_INT][ADDEND_INT_W-1:0];
    o_cfg.addend_frac        = rw_r[RW_TB_ADDEND_FRAC];
    o_cfg.tb_step            = step_r;
    o_cfg.tb_set.sec         = {rw_r[RW_TB_SET_SEC_HI][15:0], rw_r[RW_TB_SET_SEC_LO]};
    o_cfg.tb_set.ns          = rw_r[RW_TB_SET_NS][NS_W-1:0];
    o_cfg.tb_set.subns       = '0;
    o_cfg.tb_slew            = slew_r;
    o_cfg.tb_slew_ns         = rw_r[RW_TB_SLEW_NS];
    // The register holds up to 0x10000 (its reset value, 1 ns). The unit field is 16 bits
    // with 0 meaning 1 ns, so anything from 0x10000 up is sent as 0.
    o_cfg.tb_slew_rate       = slew_rate_reg[SLEW_RATE_ONE_NS] ? 16'h0 : slew_rate_reg[15:0];
    o_cfg.pps_en             = rw_r[RW_PULSE_CTRL][0];
    o_cfg.sample_en          = rw_r[RW_PULSE_CTRL][1];
    o_cfg.pulse_width_ns     = rw_r[RW_PULSE_WIDTH][NS_W-1:0];
    o_cfg.sample_period_ns   = rw_r[RW_SAMPLE_PERIOD_NS][NS_W-1:0];
    o_cfg.sample_period_frac = rw_r[RW_SAMPLE_PERIOD_FRAC];
    o_cfg.rx_lat_a           = lat_r[0];
    o_cfg.tx_lat_a           = lat_r[1];
    o_cfg.rx_lat_b           = lat_r[2];
    o_cfg.tx_lat_b           = lat_r[3];
    o_cfg.two_step           = rw_r[RW_PTP_CTRL][NUM_EGRESS-1:0];
    o_cfg.pdelay_en          = rw_r[RW_PTP_CTRL][PTP_PDELAY_EN_LSB+:NUM_RING];
    o_cfg.ptp_domain         = rw_r[RW_PTP_CTRL][PTP_DOMAIN_LSB+:8];
    o_cfg.clock_id           = {rw_r[RW_CLOCK_ID_HI], rw_r[RW_CLOCK_ID_LO]};
    o_cfg.asym_a             = rw_r[RW_A_ASYM];
    o_cfg.asym_b             = rw_r[RW_B_ASYM];
    o_cfg.fu_timeout_us      = rw_r[RW_FU_TIMEOUT][15:0];
    o_cfg.pdelay_interval_us = rw_r[RW_PDELAY_INTERVAL][23:0];
    o_cfg.pdelay_timeout_us  = rw_r[RW_PDELAY_TIMEOUT][23:0];
    o_cfg.pdelay_filter      = rw_r[RW_PDELAY_FILTER][3:0];
    o_cfg.ptp_port_en          = rw_r[RW_BMCA_CTRL][NUM_EGRESS-1:0];
    o_cfg.slave_only           = rw_r[RW_BMCA_CTRL][BMCA_SLAVE_ONLY_BIT];
    o_cfg.announce_timeout     = rw_r[RW_BMCA_CTRL][BMCA_TIMEOUT_LSB+:4];
    o_cfg.priority1            = rw_r[RW_DATASET_0][7:0];
    o_cfg.priority2            = rw_r[RW_DATASET_0][15:8];
    o_cfg.clock_class          = rw_r[RW_DATASET_0][23:16];
    o_cfg.clock_accuracy       = rw_r[RW_DATASET_0][31:24];
    o_cfg.clock_variance       = rw_r[RW_DATASET_1][15:0];
    o_cfg.time_source          = rw_r[RW_DATASET_1][23:16];
    o_cfg.utc_offset           = rw_r[RW_UTC_OFFSET][15:0];
    o_cfg.sync_interval_us     = rw_r[RW_SYNC_INTERVAL][23:0];
    o_cfg.announce_interval_us = rw_r[RW_ANNOUNCE_INTERVAL][23:0];
    o_cfg.servo_en             = rw_r[RW_SERVO_CTRL][0];
    o_cfg.servo_kp             = rw_r[RW_SERVO_KP];
    o_cfg.servo_ki             = rw_r[RW_SERVO_KI];
    o_cfg.step_threshold_ns    = rw_r[RW_STEP_THRESHOLD];
    o_cfg.combine_window_us    = rw_r[RW_COMBINE_WINDOW][23:0];
    o_cfg.holdover_us          = rw_r[RW_HOLDOVER_TIME][23:0];
    o_cfg.sup_en               = rw_r[RW_SUP_CTRL][0];
    o_cfg.node_tick_cycles     = rw_r[RW_NODE_TICK][23:0];
    o_cfg.life_check           = rw_r[RW_LIFE_CHECK][NODE_FORGET_W-1:0];
    o_cfg.node_forget          = rw_r[RW_NODE_FORGET][NODE_FORGET_W-1:0];
    o_cfg.path_forget          = rw_r[RW_PATH_FORGET][NODE_FORGET_W-1:0];
    o_cfg.nt_cmd.read_index    = nt_read_index_r;
    o_cfg.nt_cmd.read_mac      = nt_read_mac_r;
    o_cfg.nt_cmd.index         = rw_r[RW_NT_INDEX][NODE_INDEX_W-1:0];
    o_cfg.nt_cmd.mac           = {rw_r[RW_NT_KEY_HI][15:0], rw_r[RW_NT_KEY_LO]};
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_ready_after_reset :
  assert property (@(posedge i_clk) $rose(
      i_rst_n
  ) |-> !o_s_axil_awready && !o_s_axil_wready && !o_s_axil_arready);
  a_bvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axil_bvalid && !i_s_axil_bready |=> o_s_axil_bvalid);
  a_rvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axil_rvalid && !i_s_axil_rready |=> o_s_axil_rvalid && $stable(
      o_s_axil_rdata
  ));
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_do |-> !bvalid_r);
  a_nt_command_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(nt_read_index_r && nt_read_mac_r));
  a_nt_command_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    nt_read_index_r || nt_read_mac_r |-> !$past(
      nt_busy
  ));
  a_read_pipeline :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_have_r |=> merge_r && !ar_have_r ##1 rvalid_r);
  a_mode_done_as_busy_falls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(mode_busy) |-> $rose(mode_done_r));
  a_strobes_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step_r || slew_r || mode_write_r |=> !(step_r || slew_r || mode_write_r));
`endif

endmodule
