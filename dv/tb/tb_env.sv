`timescale 1ps / 1ps

package tb_env_pkg;

  import tb_pkg::*;

  class tb_env;
    virtual tb_core_if core;
    virtual tb_gmii_if gmii[2];
    tb_scoreboard scoreboard;
    tb_phy phy[2];
    tb_axis_src source;
    tb_axis_sink sink;
    tb_axil axil;
    string name;
    int reboot_cycles;
    bit [47:0] own_mac = 48'h0200_00AA_0001;
    longint core_release_ps;

    function new(string name, virtual tb_core_if core, virtual tb_gmii_if gmii_a,
                 virtual tb_gmii_if gmii_b, virtual tb_axis_if #(2) s_axis,
                 virtual tb_axis_if #(56) m_axis, virtual tb_axil_if axil_if, int reboot_cycles);
      string prefix;
      string out_dir;
      prefix = name;
      if ($value$plusargs("out_dir=%s", out_dir)) prefix = {out_dir, "/", name};
      this.name = name;
      this.core = core;
      this.reboot_cycles = reboot_cycles;
      gmii[0] = gmii_a;
      gmii[1] = gmii_b;
      scoreboard = new();
      phy[0] = new(gmii_a, PORT_A, scoreboard, {prefix, "_a"});
      phy[1] = new(gmii_b, PORT_B, scoreboard, {prefix, "_b"});
      source = new(s_axis, scoreboard, {prefix, "_c"});
      sink = new(m_axis, scoreboard, {prefix, "_c"});
      axil = new(axil_if, scoreboard);
    endfunction

    function void start();
      int ppm;
      if ($value$plusargs("RX_PPM=%d", ppm)) begin
        gmii[0].rx_ppm = ppm;
        gmii[1].rx_ppm = ppm;
      end
      if ($value$plusargs("TX_PPM=%d", ppm)) begin
        gmii[0].tx_ppm = ppm;
        gmii[1].tx_ppm = ppm;
      end
      core.rst_n = 0;
      for (int port = 0; port < 2; port++) begin
        gmii[port].rx_rst_n = 0;
        gmii[port].tx_rst_n = 0;
        phy[port].start();
      end
      source.start();
      sink.start();
      axil.start();
    endfunction

    // ---------------------------------------------------------------------------
    // RESETS
    // ---------------------------------------------------------------------------
    task automatic reset_all();
      core.rst_n = 0;
      for (int port = 0; port < 2; port++) begin
        gmii[port].rx_rst_n = 0;
        gmii[port].tx_rst_n = 0;
      end
      bnt_model_time($time);
      bnt_model_init($test$plusargs("MODEL_VERBOSE") ? 1 : 0);
      bnt_model_link(PORT_A, 1);
      bnt_model_link(PORT_B, 1);
      fork
        begin
          repeat (16) @(posedge core.clk);
          #100;
          core.rst_n = 1;
          core_release_ps = $time;
        end
        for (int port = 0; port < 2; port++) begin
          automatic int p = port;
          fork
            begin
              repeat (4) @(posedge gmii[p].rx_clk);
              #100;
              gmii[p].rx_rst_n = 1;
            end
            begin
              repeat (4) @(posedge gmii[p].tx_clk);
              #100;
              gmii[p].tx_rst_n = 1;
            end
          join
        end
      join
      repeat (8) @(posedge core.clk);
    endtask

    // Holds one reset for the given number of its own clocks.
    // which: 0 core, 1 A rx, 2 A tx, 3 B rx, 4 B tx
    task automatic pulse_reset(int which, int clocks);
      case (which)
        0: begin
          @(posedge core.clk);
          #100;
          core.rst_n = 0;
          repeat (clocks) @(posedge core.clk);
          #100;
          core.rst_n = 1;
        end
        1, 3: begin
          automatic int p = (which - 1) / 2;
          @(posedge gmii[p].rx_clk);
          #100;
          gmii[p].rx_rst_n = 0;
          repeat (clocks) @(posedge gmii[p].rx_clk);
          #100;
          gmii[p].rx_rst_n = 1;
        end
        default: begin
          automatic int p = (which - 2) / 2;
          @(posedge gmii[p].tx_clk);
          #100;
          gmii[p].tx_rst_n = 0;
          repeat (clocks) @(posedge gmii[p].tx_clk);
          #100;
          gmii[p].tx_rst_n = 1;
        end
      endcase
    endtask

    // ---------------------------------------------------------------------------
    // REGISTERS
    // ---------------------------------------------------------------------------
    task automatic reg_write(int addr, bit [31:0] data, bit [3:0] strb = 4'hF);
      axil.write(addr, data, strb);
      bnt_model_time($time);
      bnt_model_reg_write(addr, int'(data), int'(strb));
    endtask

    task automatic reg_read(int addr, output bit [31:0] data);
      axil.read(addr, data);
    endtask

    task automatic set_mode(int mode, int net_id = 0, bit lan_b = 0);
      bit [31:0] status;
      int polls = 0;
      reg_write(REG_MODE, {23'h0, lan_b, 1'b0, 3'(net_id), 2'b0, 2'(mode)});
      forever begin
        reg_read(REG_MODE_STATUS, status);
        if (status[1] && !status[0]) break;
        if (++polls > 2000) begin
          scoreboard.error($sformatf("mode %0d: MODE_STATUS stays %h", mode, status));
          return;
        end
      end
      if (status[5:4] != 2'(mode))
        scoreboard.error($sformatf("ACTIVE_MODE %0d after a write of %0d", status[5:4], mode));
    endtask

    // Speeds change only while the ports are disabled
    task automatic set_speeds(int speed_a, int speed_b, bit [2:0] enables = 3'b111);
      bit [31:0] value;
      reg_read(REG_PORT_CTRL, value);
      reg_write(REG_PORT_CTRL, {value[31:3], 3'b000});
      repeat (64) @(posedge core.clk);
      gmii[0].speed = speed_a;
      gmii[1].speed = speed_b;
      reg_write(REG_PORT_CTRL, {24'h0, 2'(speed_b), 2'(speed_a), 4'b0000});
      repeat (64) @(posedge core.clk);
      reg_write(REG_PORT_CTRL, {24'h0, 2'(speed_b), 2'(speed_a), 1'b0, enables});
      // Let the MACs settle on the new clocks
      #(speed_a == SPEED_10 || speed_b == SPEED_10 ? 20_000_000 : 4_000_000);
    endtask

    task automatic configure(int mode, int speed_a = SPEED_1000, int speed_b = SPEED_1000,
                             bit promisc = 0, bit all_multi = 1);
      reg_write(REG_MAC_LO, own_mac[31:0]);
      reg_write(REG_MAC_HI, {16'h0, own_mac[47:32]});
      reg_write(REG_FILTER_CTRL, {30'h0, all_multi, promisc});
      set_speeds(speed_a, speed_b);
      set_mode(mode);
    endtask

    task automatic wait_reboot();
      bit [31:0] status;
      int polls = 0;
      forever begin
        reg_read(REG_PORT_STATUS, status);
        if (!status[4]) break;
        if (++polls > reboot_cycles + 10000) begin
          scoreboard.error("REBOOT_HOLD never clears");
          return;
        end
        repeat (20) @(posedge core.clk);
      end
    endtask

    // ---------------------------------------------------------------------------
    // TRAFFIC
    // ---------------------------------------------------------------------------
    function void send_ring(int port, tb_frame frame);
      if (phy[port].tx_queue.try_put(frame) == 0) scoreboard.error("ring queue refused a frame");
    endfunction

    function void send_c(tb_frame frame);
      if (source.tx_queue.try_put(frame) == 0) scoreboard.error("interlink queue refused a frame");
    endfunction

    task automatic wait_sent();
      phy[0].wait_idle();
      phy[1].wait_idle();
      source.wait_idle();
    endtask

    task automatic delay_ns(int ns);
      #(longint'(ns) * 1000);
    endtask

    // Waits for every predicted frame and for the egress ports to fall quiet, then reports what
    // is missing or was never predicted
    task automatic drain(int timeout_us = 200, int settle_us = 5);
      longint limit;
      longint settle;
      longint start;
      longint quiet_since;
      longint wire_ps;
      int missing;
      wait_sent();
      limit   = $time + longint'(timeout_us) * 1_000_000;
      settle  = longint'(settle_us) * 1_000_000;
      start   = $time;
      wire_ps = start;
      // A ring frame is seen only at its end, and a maximum frame outlasts the settle time, so a
      // frame still on the wire counts as activity. Otherwise its prediction, when lossy, would
      // be taken below as a tail drop before the frame is seen.
      while ($time < limit) begin
        if (phy[0].out_open || phy[1].out_open) wire_ps = $time;
        quiet_since = scoreboard.last_activity_ps > wire_ps ? scoreboard.last_activity_ps : wire_ps;
        if (scoreboard.outstanding() == 0 && $time - quiet_since >= settle) break;
        #(100_000);
      end

      // no verdict while a frame leaves
      for (int port = 0; port < 2; port++) begin
        phy[port].wait_out_closed();
        if (phy[port].out_open)
          scoreboard.error(
              $sformatf("egress %s: drain ended while a frame was on the wire", port_name(port)));
      end

      for (int port = 0; port < 3; port++) begin
        for (int held = bnt_model_unmatched(port); held != 0; held = bnt_model_unmatched(port))
        scoreboard.error($sformatf("egress %s: %s", port_name(port), bnt_model_message()));
        missing = bnt_model_outstanding(port);
        if (missing != 0) begin
          scoreboard.error($sformatf(
                           "egress %s: %0d predicted frames never left", port_name(port), missing));
          bnt_model_dump(port);
        end
        void'(bnt_model_drop_optional(port));
      end
      bnt_model_time($time);
      for (int port = 0; port < 2; port++)
      while (bnt_model_sup_missing(port, $time) != 0)
      scoreboard.error($sformatf("egress %s: %s", port_name(port), bnt_model_sup_message()));
    endtask

    // END OF TEST
    // A frame that leaves after the test's last drain is still checked. The ports get a bounded
    // time to fall quiet, counting a frame on any egress as activity, and a last drain then
    // reports every frame without a prediction and every prediction that never left. The settle
    // time spans several inter-frame gaps at 10 Mb/s.
    task automatic finish(int timeout_us = 500, int settle_us = 50);
      longint limit;
      longint settle;
      longint busy_ps;
      wait_sent();
      limit   = $time + longint'(timeout_us) * 1_000_000;
      settle  = longint'(settle_us) * 1_000_000;
      busy_ps = $time;
      while ($time < limit) begin
        if (phy[0].out_open || phy[1].out_open || sink.out_open) busy_ps = $time;
        if (scoreboard.last_activity_ps > busy_ps) busy_ps = scoreboard.last_activity_ps;
        if (sink.last_beat_ps > busy_ps) busy_ps = sink.last_beat_ps;
        if (scoreboard.outstanding() == 0 && $time - busy_ps >= settle) break;
        #(100_000);
      end
      if ($time >= limit)
        $display("%t end of test: the egress ports were still busy after %0d us", $time,
                 timeout_us);
      drain(timeout_us, settle_us);
      if (sink.out_open) scoreboard.error("egress C: test ended while a frame was on the bus");
    endtask

    task automatic check_counters(bit quiet = 1);
      bit [31:0] value;
      int unsigned expected;
      for (int port = 0; port < 3; port++)
        for (int k = 0; k < 16; k++) begin
          reg_read(port_counter(port, k), value);
          expected = bnt_model_counter(port_counter(port, k));
          if (!quiet && value != 0) $display("  counter %s.%0d = %0d", port_name(port), k, value);
          if (expected != DONT_CARE && value != expected)
            scoreboard.error(
                $sformatf(
                "counter port %s k %0d: read %0d, model %0d", port_name(port), k, value, expected));
        end
      for (int k = 0; k < 4; k++) begin
        reg_read(global_counter(k), value);
        expected = bnt_model_counter(global_counter(k));
        if (!quiet && value != 0) $display("  global counter %0d = %0d", k, value);
        if (expected != DONT_CARE && value != expected)
          scoreboard.error($sformatf("global counter %0d: read %0d, model %0d", k, value, expected
                           ));
      end
      check_lre_counters(quiet);
    endtask

    // A counter the model cannot pin reads within its slack above the model's value
    function automatic void compare_counter(string what, bit [31:0] value, int addr, bit quiet);
      int unsigned expected = bnt_model_counter(addr);
      int unsigned slack = bnt_model_counter_slack(addr);
      if (!quiet && value != 0) $display("  %s = %0d", what, value);
      if (expected == DONT_CARE) return;
      if (value < expected || value > expected + slack)
        scoreboard.error($sformatf(
                         "%s: read %0d, model %0d%s",
                         what,
                         value,
                         expected,
                         slack != 0 ? $sformatf(" to %0d", expected + slack) : ""
                         ));
    endfunction

    // The LRE counters count duplicate-table entries as they leave the table. A write of MODE
    // with its present value flushes the table and counts every entry, so the comparison is
    // exact. The write raises MODE_DONE, which is cleared again unless it was already set.
    task automatic flush_lre_counts();
      bit [31:0] irq;
      bit [31:0] mode;
      if (bnt_model_lre_held() == 0) return;
      reg_read(REG_IRQ_STATUS, irq);
      mode = 32'(bnt_model_mode_value());
      set_mode(int'(mode[1:0]), int'(mode[6:4]), mode[8]);
      if (!irq[0]) reg_write(REG_IRQ_STATUS, 32'h1);
    endtask

    task automatic check_lre_counters(bit quiet = 1, bit flush = 1);
      bit [31:0] value;
      if (flush) flush_lre_counts();
      bnt_model_time($time);
      for (int port = 0; port < 3; port++)
      for (int k = 0; k < 4; k++) begin
        reg_read(lre_counter(port, k), value);
        compare_counter($sformatf("%s %s", lre_name(k), port_name(port)), value,
                        lre_counter(port, k), quiet);
      end
      for (int k = 0; k < 7; k++) begin
        reg_read(node_counter(k), value);
        compare_counter(node_counter_name(k), value, node_counter(k), quiet);
      end
      reg_read(REG_NODE_COUNT, value);
      compare_counter("NODE_COUNT", value, REG_NODE_COUNT, quiet);
      reg_read(REG_PROXY_COUNT, value);
      compare_counter("PROXY_COUNT", value, REG_PROXY_COUNT, quiet);
    endtask

    // IRQ_STATUS bits of the node table events against the model
    task automatic check_irq_node();
      bit [31:0] value;
      int unsure;
      int unsigned expected;
      bnt_model_time($time);
      reg_read(REG_IRQ_STATUS, value);
      expected = bnt_model_irq_node(unsure);
      for (int bit_index = IRQ_NODE_ADDED; bit_index <= IRQ_NODE_TABLE_FULL; bit_index++)
      if (!unsure[bit_index] && value[bit_index] != expected[bit_index])
        scoreboard.error($sformatf("IRQ_STATUS bit %0d reads %0d, model %0d", bit_index,
                                   value[bit_index], expected[bit_index]));
    endtask

    // ---------------------------------------------------------------------------
    // NODE TABLE ACCESS
    // ---------------------------------------------------------------------------
    // One READ_INDEX or READ_MAC command, its result checked against the model. BUSY must
    // clear within 32 cycles of the command; a read of NT_STATUS adds a few cycles of its own.
    task automatic nt_read(bit by_mac, int index, bit [47:0] mac = 0, output bit found);
      bit [31:0] status;
      bit [31:0] mac_lo;
      bit [31:0] mac_hi;
      bit [31:0] count_a;
      bit [31:0] count_b;
      bit [31:0] age_a;
      bit [31:0] age_b;
      longint command_ps;
      int polls = 0;
      if (by_mac) begin
        reg_write(REG_NT_KEY_LO, mac[31:0]);
        reg_write(REG_NT_KEY_HI, {16'h0, mac[47:32]});
      end else begin
        reg_write(REG_NT_INDEX, 32'(index));
      end
      reg_write(REG_NT_CTRL, by_mac ? 32'h2 : 32'h1);
      command_ps = $time;
      do begin
        reg_read(REG_NT_STATUS, status);
      end while (status[0] && ++polls < 20);
      if (status[0] || $time - command_ps > longint'(44 * CORE_PERIOD_PS))
        scoreboard.error($sformatf("node table %s: BUSY for %0d ns", by_mac ? "READ_MAC" : "READ_INDEX",
                                   ($time - command_ps) / 1000));
      reg_read(REG_NT_MAC_LO, mac_lo);
      reg_read(REG_NT_MAC_HI, mac_hi);
      reg_read(REG_NT_COUNT_A, count_a);
      reg_read(REG_NT_COUNT_B, count_b);
      reg_read(REG_NT_AGE_A, age_a);
      reg_read(REG_NT_AGE_B, age_b);
      bnt_model_time($time);
      found = status[1];
      if (bnt_model_nt_check(
              by_mac, index, longint'(mac), command_ps, int'(status), int'(mac_lo), int'(mac_hi),
              int'(count_a), int'(count_b), int'(age_a), int'(age_b)
          ) != 0)
        scoreboard.error(bnt_model_sup_message());
    endtask

    function void close();
      phy[0].pcap_in.close();
      phy[0].pcap_out.close();
      phy[1].pcap_in.close();
      phy[1].pcap_out.close();
      source.pcap.close();
      sink.pcap.close();
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // COUNTER RELATIONS WITHOUT A MODEL
  // ---------------------------------------------------------------------------
  // For the nodes of the ring tops, which run without a model of their own: LRE_ERRORS is the
  // sum of the six ordered error counters of its port, a tested frame is a received one, and
  // the node table's count follows from its added and removed nodes.
  task automatic check_node_relations(tb_axil axil, tb_scoreboard scoreboard, string who);
    bit [31:0] value;
    bit [31:0] errors;
    bit [31:0] good;
    bit [31:0] tested;
    bit [31:0] added;
    bit [31:0] removed;
    for (int port = 0; port < 3; port++) begin
      errors = 0;
      for (int k = CNT_RX_FCS_ERR; k <= CNT_RX_TRUNC; k++) begin
        axil.read(port_counter(port, k), value);
        errors += value;
      end
      axil.read(port_counter(port, CNT_RX_GOOD), good);
      axil.read(lre_counter(port, LRE_ERRORS), value);
      if (value != errors)
        scoreboard.error($sformatf("%s: LRE_ERRORS %s %0d, ordered error counters %0d", who,
                                   port_name(port), value, errors));
      tested = 0;
      for (int k = LRE_UNIQUE; k <= LRE_MULTI; k++) begin
        axil.read(lre_counter(port, k), value);
        tested += value;
      end
      if (tested > good + errors)
        scoreboard.error($sformatf("%s: %0d frames of %s counted by their duplicate test, %0d received",
                                   who, tested, port_name(port), good + errors));
    end
    axil.read(node_counter(NODE_ADDED), added);
    axil.read(node_counter(NODE_REMOVED), removed);
    axil.read(REG_NODE_COUNT, value);
    if (value != added - removed)
      scoreboard.error($sformatf("%s: NODE_COUNT %0d, NODE_ADDED %0d, NODE_REMOVED %0d", who, value,
                                 added, removed));
  endtask

  // ---------------------------------------------------------------------------
  // FRAME HELPERS
  // ---------------------------------------------------------------------------
  int unsigned next_frame_id = 1;

  function automatic tb_frame_spec new_spec(int cls = CLS_PLAIN, int len = 60);
    tb_frame_spec spec = new();
    spec_class(spec, cls);
    spec.len = len;
    spec.id  = next_frame_id++;
    return spec;
  endfunction

  function automatic tb_frame make(tb_frame_spec spec);
    tb_frame frame = new(build_frame(spec));
    frame.id = spec.id;
    return frame;
  endfunction

  // HSR-tagged ring frame from a remote source
  function automatic tb_frame ring_frame(bit [47:0] sa, bit [15:0] seq, bit [47:0] da, int len = 80,
                                         int cls = CLS_PLAIN, bit vlan = 0, bit [2:0] pcp = 0);
    tb_frame_spec spec = new_spec(cls, len);
    spec.sa   = sa;
    spec.seq  = seq;
    spec.hsr  = 1;
    spec.vlan = vlan;
    spec.pcp  = pcp;
    if (cls == CLS_PLAIN) spec.da = da;
    return make(spec);
  endfunction

  function automatic tb_frame plain_frame(bit [47:0] sa, bit [47:0] da, int len = 80,
                                          int cls = CLS_PLAIN, bit vlan = 0, bit [2:0] pcp = 0);
    tb_frame_spec spec = new_spec(cls, len);
    spec.sa   = sa;
    spec.vlan = vlan;
    spec.pcp  = pcp;
    if (cls == CLS_PLAIN) spec.da = da;
    return make(spec);
  endfunction

  function automatic tb_frame prp_frame(bit [47:0] sa, bit [15:0] seq, bit [3:0] lan, bit [47:0] da,
                                        int len = 80);
    tb_frame_spec spec = new_spec(CLS_PLAIN, len);
    spec.sa = sa;
    spec.da = da;
    spec.rct = 1;
    spec.rct_seq = seq;
    spec.rct_lan = lan;
    return make(spec);
  endfunction

  function automatic tb_frame copy_frame(tb_frame frame);
    tb_frame other = new(frame.bytes);
    other.id = frame.id;
    return other;
  endfunction

  // ---------------------------------------------------------------------------
  // NODE SLOTS OF THE RING TOP
  // ---------------------------------------------------------------------------
  class tb_ring_top_scoreboard;
    static tb_scoreboard shared;

    static function tb_scoreboard get();
      if (shared == null) shared = new();
      return shared;
    endfunction
  endclass

  class tb_slots;
    static tb_axil axil[8];
    static tb_axis_src source[8];
    static tb_axis_sink sink[8];
  endclass

  // ---------------------------------------------------------------------------
  // TEST BASE
  // ---------------------------------------------------------------------------
  virtual class tb_test;
    tb_env env;
    pure virtual task run();

    // TX_FRAMES, TX_BAD, TX_UNDERRUN and TX_TAIL_DROP of a port, then DUP_FWD_DISCARD
    task automatic read_tx_counts(int port, output bit [31:0] counts[5]);
      env.reg_read(port_counter(port, CNT_TX_FRAMES), counts[0]);
      env.reg_read(port_counter(port, CNT_TX_BAD), counts[1]);
      env.reg_read(port_counter(port, CNT_TX_UNDERRUN), counts[2]);
      env.reg_read(port_counter(port, CNT_TX_TAIL_DROP), counts[3]);
      env.reg_read(global_counter(0), counts[4]);
    endtask

    // Waits at most limit_ps for tx_en of the port to rise, sampled on the falling edge as the
    // monitor does. Returns the rising edge that launched the first preamble byte, 0 for none.
    task automatic wait_tx_start(int port, longint limit_ps, output longint start_ps);
      start_ps = 0;
      while ($time < limit_ps) begin
        @(negedge env.gmii[port].tx_clk);
        if (env.gmii[port].tx_en === 1'b1) begin
          start_ps = env.gmii[port].tx_edge_ps;
          return;
        end
      end
    endtask
  endclass

endpackage
