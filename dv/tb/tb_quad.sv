`timescale 1ps / 1ps

module tb_quad #(
    parameter int REBOOT_CYCLES = 4000
);
  import tb_pkg::*;
  import tb_env_pkg::*;
  import tb_quad_pkg::*;

  localparam int RING_NODES = 4;  // QuadBox 1 half, QuadBox 2 half, two DANH nodes
  localparam int NODES = 2 * RING_NODES;
  localparam int LINKS = NODES;  // link i joins node i port B to the next node of its ring, port A
  localparam int JOINS = 4;  // QuadBox q: join 2q from its ring 1 half to its ring 2 half, 2q+1 back
  localparam int MONITORS = 2 * LINKS;

  // ---------------------------------------------------------------------------
  // CLOCKS AND RESETS
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n[NODES];
  logic port_rst_n[NODES];

  tb_core_clock u_core_clock (.o_clk(clk));

  // ---------------------------------------------------------------------------
  // RING LINKS
  // ---------------------------------------------------------------------------
  // east[i] carries node i port B to the next node port A, west[i] the other way
  tb_gmii_if east[LINKS] ();
  tb_gmii_if west[LINKS] ();
  logic cut[LINKS];
  int east_delay[LINKS];
  int west_delay[LINKS];

  logic [7:0] a_rxd[NODES];
  logic a_rx_dv[NODES];
  logic a_rx_er[NODES];
  logic a_link[NODES];
  logic a_rx_clk[NODES];
  logic a_tx_clk[NODES];
  logic [7:0] a_txd[NODES];
  logic a_tx_en[NODES];
  logic a_tx_er[NODES];
  logic [7:0] b_rxd[NODES];
  logic b_rx_dv[NODES];
  logic b_rx_er[NODES];
  logic b_link[NODES];
  logic b_rx_clk[NODES];
  logic b_tx_clk[NODES];
  logic [7:0] b_txd[NODES];
  logic b_tx_en[NODES];
  logic b_tx_er[NODES];

  for (genvar i = 0; i < LINKS; i++) begin : g_link
    localparam int WEST_NODE = i;
    localparam int EAST_NODE = (i / RING_NODES) * RING_NODES + (i + 1) % RING_NODES;

    assign east[i].txd = b_txd[WEST_NODE];
    assign east[i].tx_en = b_tx_en[WEST_NODE];
    assign east[i].tx_er = b_tx_er[WEST_NODE];
    assign b_tx_clk[WEST_NODE] = east[i].tx_clk;
    assign a_rx_clk[EAST_NODE] = east[i].tx_clk;

    tb_quad_wire east_wire (
        .i_clk    (east[i].tx_clk),
        .i_txd    (b_txd[WEST_NODE]),
        .i_tx_en  (b_tx_en[WEST_NODE]),
        .i_tx_er  (b_tx_er[WEST_NODE]),
        .i_cut    (cut[i]),
        .i_delay  (east_delay[i]),
        .o_rxd    (a_rxd[EAST_NODE]),
        .o_rx_dv  (a_rx_dv[EAST_NODE]),
        .o_rx_er  (a_rx_er[EAST_NODE]),
        .o_link_up(a_link[EAST_NODE])
    );

    assign west[i].txd = a_txd[EAST_NODE];
    assign west[i].tx_en = a_tx_en[EAST_NODE];
    assign west[i].tx_er = a_tx_er[EAST_NODE];
    assign a_tx_clk[EAST_NODE] = west[i].tx_clk;
    assign b_rx_clk[WEST_NODE] = west[i].tx_clk;

    tb_quad_wire west_wire (
        .i_clk    (west[i].tx_clk),
        .i_txd    (a_txd[EAST_NODE]),
        .i_tx_en  (a_tx_en[EAST_NODE]),
        .i_tx_er  (a_tx_er[EAST_NODE]),
        .i_cut    (cut[i]),
        .i_delay  (west_delay[i]),
        .o_rxd    (b_rxd[WEST_NODE]),
        .o_rx_dv  (b_rx_dv[WEST_NODE]),
        .o_rx_er  (b_rx_er[WEST_NODE]),
        .o_link_up(b_link[WEST_NODE])
    );

    initial begin
      east[i].rx_stop = 1;  // only the transmit clock of each direction is used
      west[i].rx_stop = 1;
      east[i].tx_ppm  = 30 - 10 * i;
      west[i].tx_ppm  = 15 * i - 55;
    end
  end

  // ---------------------------------------------------------------------------
  // NODES
  // ---------------------------------------------------------------------------
  logic [31:0] s_tdata[NODES];
  logic [3:0] s_tkeep[NODES];
  logic s_tvalid[NODES];
  logic s_tready[NODES];
  logic s_tlast[NODES];
  logic [1:0] s_tuser[NODES];
  logic [31:0] m_tdata[NODES];
  logic [3:0] m_tkeep[NODES];
  logic m_tvalid[NODES];
  logic m_tready[NODES];
  logic m_tlast[NODES];
  logic [55:0] m_tuser[NODES];

  for (genvar n = 0; n < NODES; n++) begin : g_node
    localparam bit QUAD = n % RING_NODES < 2;

    if (!QUAD) begin : g_danh
      assign s_tdata[n] = '0;
      assign s_tkeep[n] = '0;
      assign s_tvalid[n] = 1'b0;
      assign s_tlast[n] = 1'b0;
      assign s_tuser[n] = '0;
      assign m_tready[n] = 1'b0;
    end

    tb_ring_node #(
        .INDEX(n),
        .REBOOT_CYCLES(REBOOT_CYCLES),
        .JOINED(QUAD)
    ) node (
        .i_clk          (clk),
        .i_rst_n        (rst_n[n]),
        .i_port_rst_n   (port_rst_n[n]),
        .i_a_rx_clk     (a_rx_clk[n]),
        .i_a_rxd        (a_rxd[n]),
        .i_a_rx_dv      (a_rx_dv[n]),
        .i_a_rx_er      (a_rx_er[n]),
        .i_a_link_up    (a_link[n]),
        .i_a_tx_clk     (a_tx_clk[n]),
        .o_a_txd        (a_txd[n]),
        .o_a_tx_en      (a_tx_en[n]),
        .o_a_tx_er      (a_tx_er[n]),
        .i_b_rx_clk     (b_rx_clk[n]),
        .i_b_rxd        (b_rxd[n]),
        .i_b_rx_dv      (b_rx_dv[n]),
        .i_b_rx_er      (b_rx_er[n]),
        .i_b_link_up    (b_link[n]),
        .i_b_tx_clk     (b_tx_clk[n]),
        .o_b_txd        (b_txd[n]),
        .o_b_tx_en      (b_tx_en[n]),
        .o_b_tx_er      (b_tx_er[n]),
        .i_s_axis_tdata (s_tdata[n]),
        .i_s_axis_tkeep (s_tkeep[n]),
        .i_s_axis_tvalid(s_tvalid[n]),
        .o_s_axis_tready(s_tready[n]),
        .i_s_axis_tlast (s_tlast[n]),
        .i_s_axis_tuser (s_tuser[n]),
        .o_m_axis_tdata (m_tdata[n]),
        .o_m_axis_tkeep (m_tkeep[n]),
        .o_m_axis_tvalid(m_tvalid[n]),
        .i_m_axis_tready(m_tready[n]),
        .o_m_axis_tlast (m_tlast[n]),
        .o_m_axis_tuser (m_tuser[n])
    );
  end

  // ---------------------------------------------------------------------------
  // JOINED INTERLINKS
  // ---------------------------------------------------------------------------
  int join_ready[JOINS];
  int join_delay_min[JOINS];
  int join_delay_max[JOINS];
  logic join_hold[JOINS];
  int join_in_beats[JOINS];
  int join_out_beats[JOINS];

  for (genvar j = 0; j < JOINS; j++) begin : g_join
    localparam int QUADBOX = j / 2;
    localparam int FROM = j % 2 == 0 ? QUADBOX : RING_NODES + QUADBOX;
    localparam int TO = j % 2 == 0 ? RING_NODES + QUADBOX : QUADBOX;

    tb_quad_link #(
        .INDEX(j)
    ) link (
        .i_clk          (clk),
        .i_sender_rst_n (rst_n[FROM]),
        .i_m_tdata      (m_tdata[FROM]),
        .i_m_tkeep      (m_tkeep[FROM]),
        .i_m_tvalid     (m_tvalid[FROM]),
        .o_m_tready     (m_tready[FROM]),
        .i_m_tlast      (m_tlast[FROM]),
        .i_m_tuser      (m_tuser[FROM]),
        .o_s_tdata      (s_tdata[TO]),
        .o_s_tkeep      (s_tkeep[TO]),
        .o_s_tvalid     (s_tvalid[TO]),
        .i_s_tready     (s_tready[TO]),
        .o_s_tlast      (s_tlast[TO]),
        .o_s_tuser      (s_tuser[TO]),
        .i_ready_percent(join_ready[j]),
        .i_delay_min    (join_delay_min[j]),
        .i_delay_max    (join_delay_max[j]),
        .i_hold         (join_hold[j]),
        .o_in_beats     (join_in_beats[j]),
        .o_out_beats    (join_out_beats[j])
    );
  end

  // ---------------------------------------------------------------------------
  // RING PORT MONITORS
  // ---------------------------------------------------------------------------
  // Monitor i watches node i port B, monitor LINKS + i the port A at the east end of link i
  tb_scoreboard scoreboard;
  tb_quad_mon monitor[MONITORS];

  for (genvar i = 0; i < LINKS; i++) begin : g_monitor
    localparam int EAST_NODE = (i / RING_NODES) * RING_NODES + (i + 1) % RING_NODES;
    initial begin
      string prefix;
      string out_dir;
      prefix = "quad";
      if ($value$plusargs("out_dir=%s", out_dir)) prefix = {out_dir, "/quad"};
      #1;
      monitor[i] = new(east[i], tb_ring_top_scoreboard::get(), $sformatf("node %0d port b", i),
                       $sformatf("%s_node%0d_b.pcap", prefix, i), i, PORT_B);
      monitor[LINKS+i] = new(west[i], tb_ring_top_scoreboard::get(),
                             $sformatf("node %0d port a", EAST_NODE),
                             $sformatf("%s_node%0d_a.pcap", prefix, EAST_NODE), EAST_NODE, PORT_A);
      fork
        monitor[i].run();
        monitor[LINKS+i].run();
      join_none
    end
  end

  function automatic int ring_of(int n);
    return n / RING_NODES;
  endfunction

  function automatic bit is_quad(int n);
    return n % RING_NODES < 2;
  endfunction

  // Monitor of a node's egress port, and of the port at the far end of the link it feeds
  function automatic int monitor_of(int n, int port);
    int base = ring_of(n) * RING_NODES;
    if (port == PORT_B) return n;
    return LINKS + base + (n - base + RING_NODES - 1) % RING_NODES;
  endfunction

  // Monitor of the port that sends into a node's port
  function automatic int feeder_of(int n, int port);
    int base = ring_of(n) * RING_NODES;
    if (port == PORT_B) return LINKS + n;
    return base + (n - base + RING_NODES - 1) % RING_NODES;
  endfunction

  // ---------------------------------------------------------------------------
  // CONFIGURATION
  // ---------------------------------------------------------------------------
  localparam bit [47:0] NODE_MAC = 48'h0200_00AA_0020;

  // QuadBox halves on one ring share its NetId and differ in LAN_B
  function automatic bit [31:0] mode_value(int n);
    int mode = is_quad(n) ? MODE_HSR_PRP : MODE_DANH;
    int net_id = is_quad(n) ? ring_of(n) + 1 : 0;
    bit lan_b = is_quad(n) && n % RING_NODES == 1;
    return {23'h0, lan_b, 1'b0, 3'(net_id), 2'b0, 2'(mode)};
  endfunction

  task automatic configure(int n);
    bit [31:0] status;
    bit [47:0] mac = NODE_MAC + n;
    int polls = 0;
    tb_axil axil = tb_slots::axil[n];
    axil.write(REG_MAC_LO, mac[31:0]);
    axil.write(REG_MAC_HI, {16'h0, mac[47:32]});
    axil.write(REG_FILTER_CTRL, 32'h2);
    axil.write(REG_PORT_CTRL, 32'h7);
    axil.write(REG_MODE, mode_value(n));
    do begin
      axil.read(REG_MODE_STATUS, status);
      polls++;
    end while (!(status[1] && !status[0]) && polls < 2000);
    if (polls >= 2000) scoreboard.error($sformatf("node %0d: mode never done", n));
    polls = 0;
    do begin
      axil.read(REG_PORT_STATUS, status);
      polls++;
      repeat (20) @(posedge clk);
    end while (status[4] && polls < 5000);
  endtask

  // A core reset empties the duplicate table of a node, so copies it handled before the reset
  // may be handled again after it
  longint reset_ps[NODES][$];

  function automatic bit reset_between(int n, longint first_ps, longint last_ps);
    foreach (reset_ps[n][r]) if (reset_ps[n][r] > first_ps && reset_ps[n][r] < last_ps) return 1;
    return 0;
  endfunction

  // Every domain of a node held in reset, as when it loses power
  task automatic kill(int n);
    @(posedge clk);
    #100;
    reset_ps[n].push_back($time);
    rst_n[n] = 0;
    port_rst_n[n] = 0;
    monitor[monitor_of(n, PORT_A)].cut_allowed = 1;
    monitor[monitor_of(n, PORT_B)].cut_allowed = 1;
  endtask

  task automatic revive(int n);
    repeat (4) @(posedge clk);
    #100;
    rst_n[n] = 1;
    port_rst_n[n] = 1;
    repeat (10) @(posedge clk);
    configure(n);
  endtask

  // ---------------------------------------------------------------------------
  // TRAFFIC
  // ---------------------------------------------------------------------------
  bytes_t sent_frames[NODES][$];
  int origin[string];  // untagged frame to node x 65536 + index

  function automatic tb_frame danh_frame(int n, int len);
    tb_frame_spec spec;
    tb_frame frame;
    spec = new_spec(CLS_PLAIN, len);
    spec.sa = NODE_MAC + n;
    spec.da = 48'hFFFF_FFFF_FFFF;
    spec.id = (n << 24) | sent_frames[n].size();
    frame = make(spec);
    frame.to_model = 0;
    origin[frame_key(frame.bytes)] = n * 65536 + sent_frames[n].size();
    sent_frames[n].push_back(frame.bytes);
    return frame;
  endfunction

  task automatic inject(int n, int count, int period_ns, int len_min, int len_max);
    for (int k = 0; k < count; k++) begin
      tb_slots::source[n].tx_queue.put(danh_frame(n, tb_rand::range(len_min, len_max)));
      #(longint'(tb_rand::range(period_ns / 2, period_ns * 3 / 2)) * 1000);
    end
  endtask

  task automatic inject_all(int count, int period_ns, int len_min, int len_max);
    for (int n = 0; n < NODES; n++) begin
      automatic int node = n;
      if (!is_quad(node))
        fork
          inject(node, count, period_ns, len_min, len_max);
        join_none
    end
    wait fork;
  endtask

  // Waits until every source is idle and no ring port or interlink has moved for settle_us
  task automatic settle(int settle_us);
    longint quiet_since;
    bit busy;
    for (int n = 0; n < NODES; n++) if (!is_quad(n)) tb_slots::source[n].wait_idle();
    quiet_since = $time;
    while ($time - quiet_since < longint'(settle_us) * 1_000_000) begin
      #(200_000);
      busy = 0;
      for (int n = 0; n < NODES; n++) begin
        if (a_tx_en[n] === 1'b1 || b_tx_en[n] === 1'b1) busy = 1;
        if (m_tvalid[n] === 1'b1 || s_tvalid[n] === 1'b1) busy = 1;
      end
      if (busy) quiet_since = $time;
    end
  endtask

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  // Every DANH frame reaches every other DANH node exactly once, in either ring
  function automatic void check_delivery(int lost_allowed);
    int seen[string];
    string key;
    int total = 0;
    int lost = 0;
    for (int n = 0; n < NODES; n++) begin
      if (is_quad(n)) continue;
      seen.delete();
      foreach (tb_slots::sink[n].out_log[k]) begin
        key = frame_key(tb_slots::sink[n].out_log[k]);
        if (seen.exists(key)) seen[key]++;
        else seen[key] = 1;
      end
      total += tb_slots::sink[n].out_log.size();
      for (int m = 0; m < NODES; m++) begin
        if (is_quad(m) || m == n) continue;
        for (int k = 0; k < sent_frames[m].size(); k++) begin
          key = frame_key(sent_frames[m][k]);
          if (!seen.exists(key)) begin
            lost++;
            if (lost > lost_allowed)
              scoreboard.error($sformatf("node %0d never delivered frame %0d of node %0d", n, k, m));
          end else begin
            if (seen[key] != 1)
              scoreboard.error($sformatf(
                               "node %0d delivered frame %0d of node %0d %0d times", n, k, m, seen[key]
                               ));
            seen.delete(key);
          end
        end
      end
      foreach (seen[left]) scoreboard.error($sformatf("node %0d delivered an unknown frame", n));
    end
    $display("QUAD DANH deliveries %0d, not delivered %0d", total, lost);
  endfunction

  // Node that injected a ring copy: DANH nodes inject with path 0 and their own SA, QuadBox
  // halves with their NetId and LAN
  function automatic int injector(const ref bytes_t frame);
    bit [3:0] path = frame[14][7:4];
    if (path == 0) return int'(frame_sa(frame) - NODE_MAC);
    return (int'(path[3:1]) - 1) * RING_NODES + int'(path[0]);
  endfunction

  // Per ring port: no {SA, seq} leaves twice as a good frame, every good frame is a whole DANH
  // frame with its own sequence number, and no node sends on a copy of its own injection. A core
  // reset of the node between the two copies ends the table window, so it excuses both.
  function automatic void check_ports(output int both_injected);
    longint good[longint];
    longint first_ps[longint];
    longint key;
    int other;
    bytes_t frame;
    bytes_t plain;
    string text;
    int node;
    int index;
    int feeder;
    int injectors[longint];
    both_injected = 0;
    for (int m = 0; m < MONITORS; m++) begin
      good.delete();
      first_ps.delete();
      node = monitor[m].node;
      feeder = feeder_of(node, monitor[m].port == PORT_A ? PORT_B : PORT_A);
      other = monitor_of(node, monitor[m].port == PORT_A ? PORT_B : PORT_A);
      foreach (monitor[other].frames[k]) begin
        frame = monitor[other].frames[k];
        if (!is_hsr(frame)) continue;
        key = {frame_sa(frame), get16(frame, 16)};
        if (!first_ps.exists(key)) first_ps[key] = monitor[other].sfd_ps[k];
      end
      foreach (monitor[m].frames[k]) begin
        frame = monitor[m].frames[k];
        if (!is_hsr(frame)) begin
          scoreboard.error($sformatf("%s: untagged frame", monitor[m].name));
          continue;
        end
        key = {frame_sa(frame), get16(frame, 16)};
        if (!first_ps.exists(key) || monitor[m].sfd_ps[k] < first_ps[key])
          first_ps[key] = monitor[m].sfd_ps[k];
        if (injector(frame) == node && !reset_between(node, first_ps[key], monitor[m].sfd_ps[k]))
          foreach (monitor[feeder].frames[f])
          if (monitor[feeder].sfd_ps[f] < monitor[m].sfd_ps[k] &&
              same_bytes(monitor[feeder].frames[f], frame))
            scoreboard.error($sformatf(
                             "%s: node %0d sends on its own frame, seq %0d",
                             monitor[m].name,
                             node,
                             get16(
                                 frame, 16
                             )
                             ));
        if (monitor[m].bad[k]) continue;
        if (good.exists(key) && !reset_between(node, good[key], monitor[m].sfd_ps[k]))
          scoreboard.error($sformatf(
                           "%s: source %h seq %0d left twice", monitor[m].name, key[63:16], key[15:0]));
        good[key] = monitor[m].sfd_ps[k];
        plain = untag(frame);
        text  = frame_key(plain);
        if (!origin.exists(text)) begin
          scoreboard.error($sformatf(
                           "%s: good frame of %0d bytes that no node sent", monitor[m].name, frame.size()));
          continue;
        end
        index = origin[text] % 65536;
        if (get16(frame, 16) != 16'(index))
          scoreboard.error($sformatf(
                           "%s: frame %0d of node %0d carries seq %0d",
                           monitor[m].name,
                           index,
                           origin[text] / 65536,
                           get16(
                               frame, 16
                           )
                           ));
        if (is_quad(injector(frame)) && frame[14][7:4] != 0) begin
          if (injectors.exists(key)) injectors[key] |= 1 << (injector(frame) % RING_NODES);
          else injectors[key] = 1 << (injector(frame) % RING_NODES);
        end
      end
    end
    foreach (injectors[k]) if (injectors[k] == 3) both_injected++;
  endfunction

  // Each joined interlink carries every DANH frame of its sending ring once, with an RCT of the
  // sender's LAN that holds the HSR sequence number. cut_allowed marks joins whose sender may be
  // reset; their frames may be cut, missing or sent twice.
  function automatic void check_joins(bit cut_allowed[JOINS]);
    int count[string];
    bytes_t plain;
    string text;
    bit [15:0] seq;
    bit [3:0] lan;
    int from;
    int total;
    for (int j = 0; j < JOINS; j++) begin
      from = j % 2 == 0 ? j / 2 : RING_NODES + j / 2;
      count.delete();
      total = 0;
      for (int k = 0; k < tb_quad_slots::joined[j].size(); k++) begin
        if (tb_quad_slots::joined[j][k].cut) begin
          if (!cut_allowed[j]) scoreboard.error($sformatf("join %0d: frame cut", j));
          continue;
        end
        plain = strip_rct(tb_quad_slots::joined[j][k].bytes, seq, lan);
        if (plain.size() == 0) begin
          scoreboard.error($sformatf("join %0d: frame without a valid RCT", j));
          continue;
        end
        total++;
        text = frame_key(plain);
        if (!origin.exists(text) || ring_of(origin[text] / 65536) != ring_of(from)) begin
          scoreboard.error($sformatf("join %0d: frame that no DANH node of its ring sent", j));
          continue;
        end
        if (lan != (from % RING_NODES == 1 ? 4'hB : 4'hA))
          scoreboard.error($sformatf("join %0d: RCT LAN %h", j, lan));
        if (seq != 16'(origin[text] % 65536))
          scoreboard.error($sformatf("join %0d: RCT seq %0d for frame %0d", j, seq, origin[text] % 65536));
        if (count.exists(text)) count[text]++;
        else count[text] = 1;
      end
      if (!cut_allowed[j])
        for (int n = 0; n < NODES; n++) begin
          if (is_quad(n) || ring_of(n) != ring_of(from)) continue;
          for (int k = 0; k < sent_frames[n].size(); k++) begin
            text = frame_key(sent_frames[n][k]);
            if (!count.exists(text) || count[text] != 1)
              scoreboard.error($sformatf(
                               "join %0d: frame %0d of node %0d crossed %0d times",
                               j,
                               k,
                               n,
                               count.exists(
                                   text
                               ) ? count[text] : 0
                               ));
          end
        end
      $display("QUAD join %0d frames %0d", j, total);
    end
  endfunction

  task automatic report_counters();
    bit [31:0] value;
    for (int n = 0; n < NODES; n++) begin
      if (!is_quad(n)) continue;
      tb_slots::axil[n].read(global_counter(0), value);
      $display("QUAD node %0d DUP_FWD_DISCARD %0d", n, value);
    end
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  int frames;
  string test_name;

  // Seeded ring delays up to max_ring clocks, and per join a base interlink delay with a jitter
  // of at least min_jitter drawn per frame, so the skew between the two QuadBoxes changes sign
  // from frame to frame
  task automatic draw_delays(int max_ring, int max_base, int min_jitter, int max_jitter);
    int base;
    int jitter;
    for (int i = 0; i < LINKS; i++) begin
      east_delay[i] = tb_rand::range(1, max_ring);
      west_delay[i] = tb_rand::range(1, max_ring);
    end
    for (int j = 0; j < JOINS; j++) begin
      base = tb_rand::range(0, max_base);
      jitter = tb_rand::range(min_jitter, max_jitter);
      join_delay_min[j] = base;
      join_delay_max[j] = base + jitter;
      $display("QUAD join %0d delay %0d to %0d cycles", j, join_delay_min[j], join_delay_max[j]);
    end
  endtask

  // Every join now and then stops taking beats for up to 4 us
  task automatic stall_joins(int ready[JOINS]);
    int j;
    forever begin
      #(longint'(tb_rand::range(2_000, 12_000)) * 1000);
      j = tb_rand::range(0, JOINS - 1);
      join_ready[j] = 0;
      #(longint'(tb_rand::range(500, 4_000)) * 1000);
      join_ready[j] = ready[j];
    end
  endtask

  task automatic run_skew(bit backpressure);
    int both;
    bit cut_allowed[JOINS];
    int ready[JOINS];
    draw_delays(200, 1000, 2000, 3000);
    for (int j = 0; j < JOINS; j++) begin
      join_ready[j] = backpressure ? tb_rand::range(10, 70) : 100;
      ready[j] = join_ready[j];
      cut_allowed[j] = 0;
      $display("QUAD join %0d ready %0d %%", j, join_ready[j]);
    end
    if (backpressure) begin
      fork
        inject_all(frames, 6000, 60, 240);
        stall_joins(ready);
      join_any
      disable fork;
      for (int j = 0; j < JOINS; j++) join_ready[j] = ready[j];
    end else begin
      inject_all(frames, 6000, 60, 240);
    end
    settle(30);
    check_delivery(0);
    check_ports(both);
    check_joins(cut_allowed);
    report_counters();
    $display("QUAD frames injected into one ring by both QuadBoxes: %0d", both);
    if (both < frames / 2)
      scoreboard.error($sformatf("only %0d frames were injected by both QuadBoxes", both));
  endtask

  // A short core reset of one QuadBox half while a frame is open on one of its joined
  // interlinks, on the receiving side or on the sending side, then the half is set up again
  task automatic reset_in_frame(int j, bit receiver, ref bit cut_allowed[JOINS]);
    int node;
    int partner_join;
    longint limit;
    node = receiver ? (j % 2 == 0 ? RING_NODES + j / 2 : j / 2) : (j % 2 == 0 ? j / 2 : RING_NODES + j / 2);
    partner_join = j % 2 == 0 ? j + 1 : j - 1;
    limit = $time + 400_000_000;
    while ((receiver ? join_out_beats[j] : join_in_beats[j]) < 40 && $time < limit) @(posedge clk);
    if ($time >= limit) begin
      scoreboard.error($sformatf("join %0d: no frame open on the %s side to reset into", j,
                                 receiver ? "receiving" : "sending"));
      return;
    end
    $display("%t QUAD reset node %0d with beat %0d of a frame open on join %0d as %s", $time, node,
             receiver ? join_out_beats[j] : join_in_beats[j], j, receiver ? "receiver" : "sender");
    cut_allowed[j] = 1;
    cut_allowed[partner_join] = 1;
    monitor[monitor_of(node, PORT_A)].cut_allowed = 1;
    monitor[monitor_of(node, PORT_B)].cut_allowed = 1;
    @(posedge clk);
    #100;
    rst_n[node] = 0;
    reset_ps[node].push_back($time);
    repeat (3) @(posedge clk);
    #100;
    rst_n[node] = 1;
    repeat (10) @(posedge clk);
    configure(node);
  endtask

  task automatic run_reset_mid_frame();
    int both;
    bit cut_allowed[JOINS];
    draw_delays(100, 400, 0, 400);
    for (int j = 0; j < JOINS; j++) begin
      join_ready[j] = 40;
      cut_allowed[j] = 0;
    end
    fork
      inject_all(frames, 40000, 300, 1500);
      begin
        // Each half of both QuadBoxes once: as receiver, then as sender
        #(20_000_000);
        reset_in_frame(1, 1, cut_allowed);
        #(20_000_000);
        reset_in_frame(2, 0, cut_allowed);
        #(20_000_000);
        reset_in_frame(0, 1, cut_allowed);
        #(20_000_000);
        reset_in_frame(3, 0, cut_allowed);
      end
    join
    settle(30);
    check_delivery(0);
    check_ports(both);
    check_joins(cut_allowed);
    for (int j = 0; j < JOINS; j++) begin
      int cut_frames = 0;
      for (int k = 0; k < tb_quad_slots::joined[j].size(); k++)
      if (tb_quad_slots::joined[j][k].cut) cut_frames++;
      $display("QUAD join %0d frames cut by a reset of the sender: %0d", j, cut_frames);
    end
    foreach (monitor[m])
    if (monitor[m].cut_frames != 0)
      $display("QUAD %s frames cut by a reset: %0d", monitor[m].name, monitor[m].cut_frames);
  endtask

  // ---------------------------------------------------------------------------
  // DYING REDBOX
  // ---------------------------------------------------------------------------
  // The ring 1 halves of the two QuadBoxes act as a RedBox pair. A frame from ring 2 reaches
  // QuadBox 1 first, while the interlink of QuadBox 2 is held. Its ring 1 half dies 300 bytes
  // into the injection on port B, which QuadBox 2 cuts through, and QuadBox 2 gets its copy on
  // the interlink during the fragment or after it. Its good copy must still leave both ports.
  localparam int FRAGMENT_SOURCE = RING_NODES + 2;
  localparam int FIRST_REDBOX = 0;
  localparam int SECOND_REDBOX = 1;
  localparam int SECOND_JOIN = 3;

  typedef enum int {
    TWIN_WHOLE,
    COPY_DURING_FRAGMENT,
    COPY_AFTER_FRAGMENT
  } redbox_case_e;

  localparam int FIRST_JOIN = 1;
  localparam int KILL_BYTE = 300;

  task automatic redbox_case(string name, redbox_case_e kind);
    tb_frame frame;
    bytes_t bytes;
    longint limit;
    int seq;
    int good[2];
    int bad_b;
    int m;
    bit [47:0] sa;
    longint fragment_end_ps;
    longint copy_end_ps;
    $display("%t QUAD REDBOX CASE %s", $time, name);
    join_hold[SECOND_JOIN] = 1;
    frame = danh_frame(FRAGMENT_SOURCE, 1000);
    seq = sent_frames[FRAGMENT_SOURCE].size() - 1;
    sa = NODE_MAC + FRAGMENT_SOURCE;
    tb_slots::source[FRAGMENT_SOURCE].tx_queue.put(frame);
    fork
      // The interlink takes about 2.6 us for the frame on either RedBox. Releasing the second
      // copy 100 beats before the first one ends makes it complete about 1.5 us into the
      // injection of the first RedBox, well inside its fragment.
      if (kind == COPY_DURING_FRAGMENT) begin
        limit = $time + 100_000_000;
        while (join_out_beats[FIRST_JOIN] < 150 && $time < limit) @(posedge clk);
        join_hold[SECOND_JOIN] = 0;
      end
      begin
        limit = $time + 100_000_000;
        while (b_tx_en[FIRST_REDBOX] !== 1'b1 && $time < limit) @(posedge b_tx_clk[FIRST_REDBOX]);
        if ($time >= limit) scoreboard.error($sformatf("%s: the first RedBox never injected", name));
        if (kind == TWIN_WHOLE) begin
          #(12_000_000);
        end else begin
          #(longint'(KILL_BYTE + 8) * 8000);
          kill(FIRST_REDBOX);
          $display("%t QUAD first RedBox dies %0d bytes into its injection", $time, KILL_BYTE);
          if (kind == COPY_AFTER_FRAGMENT) #(10_000_000);
        end
        join_hold[SECOND_JOIN] = 0;
      end
    join
    settle(20);

    // Copies of the frame sent by the second RedBox
    fragment_end_ps = 0;
    m = monitor_of(SECOND_REDBOX, PORT_B);
    foreach (monitor[m].frames[k]) begin
      bytes = monitor[m].frames[k];
      if (monitor[m].bad[k] && is_hsr(bytes) && frame_sa(bytes) == sa && get16(bytes, 16) == 16'(seq))
        fragment_end_ps = monitor[m].sfd_ps[k] + longint'(bytes.size() + 4) * 8000;
    end
    copy_end_ps = tb_quad_slots::passed_end_ps[SECOND_JOIN][$];
    if (kind != TWIN_WHOLE)
      $display("QUAD %s: interlink copy complete %0d ns %s the end of the fragment on port b", name,
               (copy_end_ps > fragment_end_ps ? copy_end_ps - fragment_end_ps : fragment_end_ps - copy_end_ps) / 1000,
               copy_end_ps > fragment_end_ps ? "after" : "before");
    if (kind != TWIN_WHOLE && (copy_end_ps < fragment_end_ps) != (kind == COPY_DURING_FRAGMENT))
      scoreboard.error($sformatf("%s: the interlink copy did not meet the fragment as planned", name));
    for (int port = 0; port < 2; port++) begin
      m = monitor_of(SECOND_REDBOX, port);
      good[port] = 0;
      bad_b = 0;
      foreach (monitor[m].frames[k]) begin
        bytes = monitor[m].frames[k];
        if (!is_hsr(bytes) || frame_sa(bytes) != sa || get16(bytes, 16) != 16'(seq)) continue;
        if (monitor[m].bad[k]) bad_b++;
        else good[port]++;
      end
      if (good[port] != 1)
        scoreboard.error($sformatf(
                         "%s: the second RedBox sent %0d good copies on port %s",
                         name,
                         good[port],
                         port_name(
                             port
                         )
                         ));
      if (port == PORT_B && kind != TWIN_WHOLE && bad_b == 0)
        scoreboard.error($sformatf("%s: the fragment was not cut through to port b", name));
      $display("QUAD %s: second RedBox port %s good %0d bad %0d", name, port_name(port), good[port],
               bad_b);
    end
    if (kind != TWIN_WHOLE) revive(FIRST_REDBOX);
    settle(10);
  endtask

  task automatic run_redbox_fragment();
    int both;
    bit cut_allowed[JOINS];
    for (int j = 0; j < JOINS; j++) cut_allowed[j] = j == 0;
    redbox_case("twin whole", TWIN_WHOLE);
    redbox_case("copy during the fragment", COPY_DURING_FRAGMENT);
    redbox_case("copy after the fragment", COPY_AFTER_FRAGMENT);
    check_delivery(0);
    check_ports(both);
    check_joins(cut_allowed);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "quad_skew";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("FRAMES=%d", frames)) frames = 30;
    tb_rand::seed(seed);
    scoreboard = tb_ring_top_scoreboard::get();
    for (int i = 0; i < LINKS; i++) begin
      cut[i] = 0;
      east_delay[i] = 1;
      west_delay[i] = 1;
    end
    for (int j = 0; j < JOINS; j++) begin
      join_ready[j] = 100;
      join_delay_min[j] = 0;
      join_delay_max[j] = 0;
      join_hold[j] = 0;
    end
    for (int n = 0; n < NODES; n++) begin
      rst_n[n] = 0;
      port_rst_n[n] = 0;
    end
    bnt_model_init(0);
    repeat (20) @(posedge clk);
    #100;
    for (int n = 0; n < NODES; n++) begin
      rst_n[n] = 1;
      port_rst_n[n] = 1;
    end
    repeat (10) @(posedge clk);
    for (int n = 0; n < NODES; n++) begin
      automatic int node = n;
      fork
        configure(node);
      join_none
    end
    wait fork;
    $display("%t two rings and two QuadBoxes configured, test %s seed %0d", $time, test_name, seed);

    case (test_name)
      "quad_skew": run_skew(0);
      "quad_backpressure": run_skew(1);
      "quad_reset_mid_frame": run_reset_mid_frame();
      "ring_redbox_fragment": run_redbox_fragment();
      default: scoreboard.error($sformatf("unknown test %s", test_name));
    endcase

    for (int n = 0; n < NODES; n++)
    check_node_relations(tb_slots::axil[n], scoreboard, $sformatf("node %0d", n));
    for (int n = 0; n < NODES; n++)
    if (!is_quad(n)) begin
      tb_slots::source[n].pcap.close();
      tb_slots::sink[n].pcap.close();
    end
    foreach (monitor[m]) monitor[m].pcap.close();
    if (scoreboard.errors != 0) $error("TEST %s FAILED with %0d errors", test_name, scoreboard.errors);
    else $display("TEST %s PASSED", test_name);
    $finish;
  end

  initial begin
    longint limit_us;
    if (!$value$plusargs("TIMEOUT_US=%d", limit_us)) limit_us = 2000;
    #(limit_us * 1_000_000);
    $error("watchdog: quad test still running after %0d us", limit_us);
    $finish;
  end
endmodule
