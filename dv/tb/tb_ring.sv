`timescale 1ps / 1ps

module tb_ring #(
    parameter int REBOOT_CYCLES = 12000
);
  import tb_pkg::*;
  import tb_env_pkg::*;
  import tb_quad_pkg::*;
  import tb_clock_pkg::*;
  import tb_clock_gm_pkg::*;
  import tb_clock_net_pkg::*;

  localparam int HSR_NODES = 4;
  localparam int NODES = 6;  // four in the ring, then the PRP pair
  localparam int LINKS = 6;  // ring links 0..3 from node i B to node i+1 A, LAN A and LAN B

  // ---------------------------------------------------------------------------
  // CLOCKS, RESETS AND LINKS
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n[NODES];
  logic port_rst_n;

  tb_core_clock u_core_clock (.o_clk(clk));

  // Each link has one interface per direction: "east" from the lower node, "west" back
  tb_gmii_if east[LINKS] ();
  tb_gmii_if west[LINKS] ();
  logic [LINKS-1:0] cut;

  // Port wires of each node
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

  // Ring link i joins node i port B (east end) and node i+1 port A (west end).
  // PRP link 4 joins the A ports of nodes 4 and 5, link 5 their B ports.
  for (genvar i = 0; i < LINKS; i++) begin : g_link
    localparam int WEST_NODE = i < HSR_NODES ? i : 4;
    localparam int EAST_NODE = i < HSR_NODES ? (i + 1) % HSR_NODES : 5;
    localparam bit WEST_PORT_B = i < HSR_NODES ? 1 : (i == 5);
    localparam bit EAST_PORT_B = i < HSR_NODES ? 0 : (i == 5);

    if (WEST_PORT_B) begin : g_west_b
      assign east[i].txd = b_txd[WEST_NODE];
      assign east[i].tx_en = b_tx_en[WEST_NODE];
      assign east[i].tx_er = b_tx_er[WEST_NODE];
      assign b_tx_clk[WEST_NODE] = east[i].tx_clk;
      assign b_rx_clk[WEST_NODE] = west[i].tx_clk;
      assign b_rxd[WEST_NODE] = cut[i] ? 8'h00 : west[i].txd;
      assign b_rx_dv[WEST_NODE] = !cut[i] && west[i].tx_en;
      assign b_rx_er[WEST_NODE] = !cut[i] && west[i].tx_er;
      assign b_link[WEST_NODE] = !cut[i];
    end else begin : g_west_a
      assign east[i].txd = a_txd[WEST_NODE];
      assign east[i].tx_en = a_tx_en[WEST_NODE];
      assign east[i].tx_er = a_tx_er[WEST_NODE];
      assign a_tx_clk[WEST_NODE] = east[i].tx_clk;
      assign a_rx_clk[WEST_NODE] = west[i].tx_clk;
      assign a_rxd[WEST_NODE] = cut[i] ? 8'h00 : west[i].txd;
      assign a_rx_dv[WEST_NODE] = !cut[i] && west[i].tx_en;
      assign a_rx_er[WEST_NODE] = !cut[i] && west[i].tx_er;
      assign a_link[WEST_NODE] = !cut[i];
    end

    if (EAST_PORT_B) begin : g_east_b
      assign west[i].txd = b_txd[EAST_NODE];
      assign west[i].tx_en = b_tx_en[EAST_NODE];
      assign west[i].tx_er = b_tx_er[EAST_NODE];
      assign b_tx_clk[EAST_NODE] = west[i].tx_clk;
      assign b_rx_clk[EAST_NODE] = east[i].tx_clk;
      assign b_rxd[EAST_NODE] = cut[i] ? 8'h00 : east[i].txd;
      assign b_rx_dv[EAST_NODE] = !cut[i] && east[i].tx_en;
      assign b_rx_er[EAST_NODE] = !cut[i] && east[i].tx_er;
      assign b_link[EAST_NODE] = !cut[i];
    end else begin : g_east_a
      assign west[i].txd = a_txd[EAST_NODE];
      assign west[i].tx_en = a_tx_en[EAST_NODE];
      assign west[i].tx_er = a_tx_er[EAST_NODE];
      assign a_tx_clk[EAST_NODE] = west[i].tx_clk;
      assign a_rx_clk[EAST_NODE] = east[i].tx_clk;
      assign a_rxd[EAST_NODE] = cut[i] ? 8'h00 : east[i].txd;
      assign a_rx_dv[EAST_NODE] = !cut[i] && east[i].tx_en;
      assign a_rx_er[EAST_NODE] = !cut[i] && east[i].tx_er;
      assign a_link[EAST_NODE] = !cut[i];
    end
  end

  // ---------------------------------------------------------------------------
  // NODES
  // ---------------------------------------------------------------------------
  for (genvar n = 0; n < NODES; n++) begin : g_node
    tb_ring_node #(
        .INDEX(n),
        .REBOOT_CYCLES(REBOOT_CYCLES)
    ) node (
        .i_clk       (clk),
        .i_rst_n     (rst_n[n]),
        .i_port_rst_n(port_rst_n),
        .i_a_rx_clk  (a_rx_clk[n]),
        .i_a_rxd     (a_rxd[n]),
        .i_a_rx_dv   (a_rx_dv[n]),
        .i_a_rx_er   (a_rx_er[n]),
        .i_a_link_up (a_link[n]),
        .i_a_tx_clk  (a_tx_clk[n]),
        .o_a_txd     (a_txd[n]),
        .o_a_tx_en   (a_tx_en[n]),
        .o_a_tx_er   (a_tx_er[n]),
        .i_b_rx_clk  (b_rx_clk[n]),
        .i_b_rxd     (b_rxd[n]),
        .i_b_rx_dv   (b_rx_dv[n]),
        .i_b_rx_er   (b_rx_er[n]),
        .i_b_link_up (b_link[n]),
        .i_b_tx_clk  (b_tx_clk[n]),
        .o_b_txd     (b_txd[n]),
        .o_b_tx_en   (b_tx_en[n]),
        .o_b_tx_er   (b_tx_er[n]),
        .i_s_axis_tdata (32'h0),
        .i_s_axis_tkeep (4'h0),
        .i_s_axis_tvalid(1'b0),
        .o_s_axis_tready(),
        .i_s_axis_tlast (1'b0),
        .i_s_axis_tuser (2'h0),
        .o_m_axis_tdata (),
        .o_m_axis_tkeep (),
        .o_m_axis_tvalid(),
        .i_m_axis_tready(1'b0),
        .o_m_axis_tlast (),
        .o_m_axis_tuser ()
    );
  end

  // ---------------------------------------------------------------------------
  // LINK MONITORS
  // ---------------------------------------------------------------------------
  tb_scoreboard scoreboard;
  tb_phy monitor[2*LINKS];

  for (genvar i = 0; i < LINKS; i++) begin : g_monitor
    initial begin
      string prefix;
      string out_dir;
      prefix = "ring";
      if ($value$plusargs("out_dir=%s", out_dir)) prefix = {out_dir, "/ring"};
      east[i].tx_ppm = 20 * i - 50;
      west[i].tx_ppm = 35 - 15 * i;
      #1;
      monitor[2*i] =
          new(east[i], 0, tb_ring_top_scoreboard::get(), $sformatf("%s_link%0d_east", prefix, i));
      monitor[2*i+1] =
          new(west[i], 1, tb_ring_top_scoreboard::get(), $sformatf("%s_link%0d_west", prefix, i));
      monitor[2*i].model_port = -1;
      monitor[2*i+1].model_port = -1;
      fork
        monitor[2*i].monitor_loop();
        monitor[2*i+1].monitor_loop();
      join_none
    end
  end

  // ---------------------------------------------------------------------------
  // CONFIGURATION
  // ---------------------------------------------------------------------------
  localparam bit [47:0] NODE_MAC = 48'h0200_00AA_0010;
  localparam bit [47:0] SOURCE_SA = 48'h0200_0000_5000;
  localparam bit [47:0] SAN_SA = 48'h0200_0000_7000;

  // A 60-byte interlink frame is 90 bytes on the wire with its tag or trailer, preamble and
  // gap. Each ring link carries the frames of all four ring nodes, each PRP LAN those of one node.
  localparam int HSR_PERIOD_NS = 4 * 720;
  localparam int PRP_PERIOD_NS = 720;

  string test_name;
  int unsigned seed;
  int mode[NODES];
  bit [2:0] net_id[NODES];
  bit [31:0] filter[NODES];
  int dup_tick;  // 0 keeps the reset value
  int dup_forget;
  int queue_limit[NODES];
  int cell_limit[NODES];

  task automatic configure(int n);
    configure_node(tb_slots::axil[n], scoreboard, n, NODE_MAC + n, mode[n], net_id[n], filter[n],
                   dup_tick, dup_forget, queue_limit[n], cell_limit[n]);
  endtask

  // ---------------------------------------------------------------------------
  // TRAFFIC
  // ---------------------------------------------------------------------------
  tb_frame sent[NODES][$];
  int origin[string];  // frame bytes to node x 65536 + index
  bit [47:0] source_sa[NODES];

  function automatic tb_frame source_frame(int n, bit [47:0] sa, int len);
    tb_frame_spec spec;
    tb_frame frame;
    spec = new_spec(CLS_PLAIN, len);
    spec.sa = sa;
    spec.da = 48'hFFFF_FFFF_FFFF;
    spec.id = (n << 24) | sent[n].size();
    frame = make(spec);
    frame.to_model = 0;
    origin[frame_key(frame.bytes)] = n * 65536 + sent[n].size();
    sent[n].push_back(frame);
    return frame;
  endfunction

  task automatic inject(int n, int count, int period_ns, int len_min = 60, int len_max = 60);
    for (int k = 0; k < count; k++) begin
      tb_slots::source[n].tx_queue.put(source_frame(n, source_sa[n], tb_rand::range(len_min, len_max)));
      #(longint'(period_ns) * 1000);
    end
  endtask

  task automatic wait_quiet(int settle_us);
    longint quiet_since;
    bit busy;
    for (int n = 0; n < NODES; n++) tb_slots::source[n].wait_idle();
    quiet_since = $time;
    while ($time - quiet_since < longint'(settle_us) * 1_000_000) begin
      #(200_000);
      busy = 0;
      for (int n = 0; n < NODES; n++) if (a_tx_en[n] === 1'b1 || b_tx_en[n] === 1'b1) busy = 1;
      if (busy) quiet_since = $time;
    end
  endtask

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  // Deliveries of frames from nodes first..last at each node of that range. Each frame arrives
  // exactly once unless lo/hi, keyed by receiver, source and index, say otherwise. With
  // strip_rct set, a delivery that ends in a valid RCT is compared without it.
  int allow_lo[string];
  int allow_hi[string];

  function automatic string allow_key(int n, int m, int k);
    return $sformatf("%0d:%0d:%0d", n, m, k);
  endfunction

  function automatic void check_delivery(int first, int last, bit strip, ref int delivered_total);
    int seen[string];
    string key;
    bytes_t frame;
    bytes_t plain;
    bit [15:0] seq;
    bit [3:0] lan;
    int lo;
    int hi;
    int count;
    for (int n = first; n <= last; n++) begin
      seen.delete();
      for (int k = 0; k < tb_slots::sink[n].out_log.size(); k++) begin
        frame = tb_slots::sink[n].out_log[k];
        if (strip) begin
          plain = strip_rct(frame, seq, lan);
          if (plain.size() != 0) frame = plain;
        end
        key = frame_key(frame);
        if (seen.exists(key)) seen[key]++;
        else seen[key] = 1;
      end
      delivered_total += tb_slots::sink[n].out_log.size();
      for (int m = first; m <= last; m++) begin
        if (m == n) continue;
        for (int k = 0; k < sent[m].size(); k++) begin
          key   = frame_key(sent[m][k].bytes);
          count = seen.exists(key) ? seen[key] : 0;
          lo    = allow_lo.exists(allow_key(n, m, k)) ? allow_lo[allow_key(n, m, k)] : 1;
          hi    = allow_hi.exists(allow_key(n, m, k)) ? allow_hi[allow_key(n, m, k)] : 1;
          if (count < lo || count > hi)
            scoreboard.error($sformatf(
                             "node %0d delivered frame %0d of node %0d %0d times, expected %0d to %0d",
                             n,
                             k,
                             m,
                             count,
                             lo,
                             hi
                             ));
          if (seen.exists(key)) seen.delete(key);
        end
      end
      foreach (seen[key_left])
      scoreboard.error($sformatf("node %0d delivered a frame that no other node sent", n));
    end
  endfunction

  // No HSR frame leaves one ring port twice for one source and sequence number within window_ps
  function automatic void check_ring_duplicates(longint window_ps);
    longint last_ps[longint];
    longint key;
    bytes_t frame;
    for (int m = 0; m < 2 * HSR_NODES; m++) begin
      last_ps.delete();
      foreach (monitor[m].out_log[k]) begin
        frame = monitor[m].out_log[k];
        if (frame.size() < 20) continue;
        if (get16(frame, 12) != 16'h892F) continue;
        key = {frame_sa(frame), get16(frame, 16)};
        if (last_ps.exists(key) && monitor[m].sfd_out_log[k] - last_ps[key] < window_ps)
          scoreboard.error(
              $sformatf(
              "link monitor %0d: source %h sequence %0d left twice", m, key[63:16], key[15:0]));
        last_ps[key] = monitor[m].sfd_out_log[k];
      end
    end
  endfunction

  // Load of each ring link over the frames that left before stop_ps: wire bytes (preamble,
  // frame, FCS and the 12-byte gap) against the time from the first preamble to the last gap
  function automatic void report_load(longint stop_ps);
    real load;
    real byte_ps;
    real sum = 0.0;
    real peak = 0.0;
    longint bytes;
    longint first_ps;
    longint last_ps;
    int count;
    for (int m = 0; m < 2 * HSR_NODES; m++) begin
      bytes = 0;
      count = 0;
      byte_ps = monitor[m].vif.period_ps(monitor[m].vif.tx_ppm);
      first_ps = 0;
      last_ps = 0;
      foreach (monitor[m].out_log[k]) begin
        if (monitor[m].sfd_out_log[k] >= stop_ps) break;
        if (count == 0) first_ps = monitor[m].sfd_out_log[k];
        last_ps = monitor[m].sfd_out_log[k] + longint'((monitor[m].out_log[k].size() + 16) * byte_ps);
        bytes += monitor[m].out_log[k].size() + 24;
        count++;
      end
      if (count < 2) continue;
      load = bytes * byte_ps / (last_ps - first_ps + 8 * byte_ps);
      sum += load;
      if (load > peak) peak = load;
      $display("RING link monitor %0d load %.1f %% over %0d frames", m, 100.0 * load, count);
    end
    $display("RING offered load per ring link 100.0 %%, achieved mean %.1f %%, peak %.1f %%",
             100.0 * sum / (2 * HSR_NODES), 100.0 * peak);
  endfunction

  function automatic void close_captures();
    for (int n = 0; n < NODES; n++) begin
      tb_slots::source[n].pcap.close();
      tb_slots::sink[n].pcap.close();
    end
    foreach (monitor[m]) begin
      monitor[m].pcap_in.close();
      monitor[m].pcap_out.close();
    end
  endfunction

  // ---------------------------------------------------------------------------
  // RING AT LINE RATE WITH A CUT
  // ---------------------------------------------------------------------------
  task automatic run_ring();
    int hsr_delivered;
    int prp_delivered;
    int hsr_count;
    int prp_count;
    int truncated;
    longint cut_ps;
    bit [31:0] value;
    hsr_delivered = 0;
    prp_delivered = 0;
    if (!$value$plusargs("FRAMES=%d", hsr_count)) hsr_count = 60;
    prp_count = 4 * hsr_count;
    for (int n = 0; n < NODES; n++) source_sa[n] = SOURCE_SA + 16 * n;
    fork
      for (int n = 0; n < HSR_NODES; n++) begin
        automatic int node = n;
        fork
          inject(node, hsr_count, HSR_PERIOD_NS);
        join_none
      end
      for (int n = HSR_NODES; n < NODES; n++) begin
        automatic int node = n;
        fork
          inject(node, prp_count, PRP_PERIOD_NS);
        join_none
      end
      begin
        // Cut ring link 1 and PRP LAN A in mid-run, most likely in mid-frame
        #(longint'(hsr_count) * HSR_PERIOD_NS * 1000 / 2 + 377_000);
        cut[1] = 1;
        cut[4] = 1;
        cut_ps = $time;
        $display("%t ring link 1 and PRP LAN A cut", $time);
      end
    join_none
    #(longint'(hsr_count) * HSR_PERIOD_NS * 1000 + 30_000_000);
    wait fork;

    // Frames the cut truncated, as counted by the receivers at both ends of ring link 1
    truncated = 0;
    for (int k = CNT_RX_FCS_ERR; k <= CNT_RX_TRUNC; k++) begin
      tb_slots::axil[1].read(port_counter(PORT_B, k), value);
      truncated += value;
      tb_slots::axil[2].read(port_counter(PORT_A, k), value);
      truncated += value;
    end
    check_delivery(0, HSR_NODES - 1, 0, hsr_delivered);
    check_delivery(HSR_NODES, NODES - 1, 0, prp_delivered);
    check_ring_duplicates(64'h7FFF_FFFF_FFFF_FFFF);
    $display("RING four DANH nodes, %0d frames injected per node, link 1 cut in mid-run",
             hsr_count);
    $display("RING interlink deliveries %0d, expected %0d", hsr_delivered,
             HSR_NODES * (HSR_NODES - 1) * hsr_count);
    $display("RING frames cut short at the ends of link 1: %0d", truncated);
    $display("RING PRP pair, %0d frames injected per node, LAN A cut in mid-run", prp_count);
    $display("RING interlink deliveries %0d, expected %0d", prp_delivered, 2 * prp_count);
    for (int i = 0; i < LINKS; i++)
    $display(
        "RING link %0d frames east %0d west %0d",
        i,
        monitor[2*i].out_log.size(),
        monitor[2*i+1].out_log.size()
    );
    report_load(cut_ps);
  endtask

  // ---------------------------------------------------------------------------
  // PROXY TABLE FULL
  // ---------------------------------------------------------------------------
  // Node 0 runs HSR-SAN with 80 sources behind its interlink, sent in bursts of one frame
  // each. Learning runs ahead of the ring, so the first sources of a burst are replaced in the
  // 64-entry proxy table before their frames come back. Those copies must not be delivered back
  // to the interlink.
  localparam int SAN_SOURCES = 80;

  task automatic run_san_proxy_full();
    int delivered;
    int returns;
    int missing;
    bit [31:0] value;
    bit [31:0] own_drops;
    bytes_t frame;
    delivered = 0;
    for (int n = 1; n < HSR_NODES; n++) begin
      automatic int node = n;
      fork
        inject(node, 20, 8000);
      join_none
    end
    for (int burst = 0; burst < 2; burst++) begin
      for (int s = 0; s < SAN_SOURCES; s++)
      tb_slots::source[0].tx_queue.put(source_frame(0, SAN_SA + s, 60));
      #(75_000_000);
    end
    wait fork;
    wait_quiet(20);

    // No frame of a source behind node 0 comes back to its interlink
    foreach (tb_slots::sink[0].out_log[k]) begin
      frame = tb_slots::sink[0].out_log[k];
      if (frame_sa(frame) >= SAN_SA && frame_sa(frame) < SAN_SA + SAN_SOURCES)
        scoreboard.error($sformatf("node 0 delivered the frame of its own source %h back",
                                   frame_sa(frame)));
    end
    check_delivery(0, HSR_NODES - 1, 0, delivered);
    check_ring_duplicates(64'h7FFF_FFFF_FFFF_FFFF);

    // Each injected copy comes back once on the other port, and is dropped as own only while
    // its source is in the table
    own_drops = 0;
    for (int port = 0; port < 2; port++) begin
      tb_slots::axil[0].read(port_counter(port, CNT_RX_OWN_DROP), value);
      own_drops += value;
    end
    returns = 2 * sent[0].size();
    missing = returns - int'(own_drops);
    tb_slots::axil[0].read(global_counter(1), value);
    $display("RING SAN node: %0d injected, %0d copies back, %0d dropped as own, %0d with the source missing from the proxy table, DUP_DELIV_DISCARD %0d",
             sent[0].size(), returns, own_drops, missing, value);
    if (missing <= 0)
      scoreboard.error("no copy came back while its source was missing from the proxy table");
  endtask

  // ---------------------------------------------------------------------------
  // REBOOT HOLD
  // ---------------------------------------------------------------------------
  // Node 0 injects sequence numbers 0 to 13 within the forget time, falls quiet and takes a
  // short core reset. Its numbers restart at 0 while the other nodes still hold live entries
  // for them. The hold of REBOOT_CYCLES is longer than the forget time, so every frame after
  // it must reach every other node.
  localparam int REBOOT_TICK = 64;
  localparam int REBOOT_FORGET = 160;  // 10,240 cycles, below REBOOT_CYCLES

  task automatic run_reboot_seq();
    int delivered;
    int first_after;
    longint release_ps;
    longint hold_ps;
    bit [31:0] status;
    delivered = 0;
    for (int n = 1; n < HSR_NODES; n++) begin
      automatic int node = n;
      fork
        inject(node, 24, 6000);
      join_none
    end
    inject(0, 14, 1500);
    first_after = sent[0].size();
    tb_slots::source[0].wait_idle();
    #(5_000_000);

    monitor[0].cut_allowed = 1;
    monitor[2*(HSR_NODES-1)+1].cut_allowed = 1;
    @(posedge clk);
    #100;
    rst_n[0] = 0;
    repeat (4) @(posedge clk);
    #100;
    rst_n[0] = 1;
    release_ps = $time;
    $display("%t node 0 leaves a short core reset", $time);
    for (int k = 0; k < 14; k++) tb_slots::source[0].tx_queue.put(source_frame(0, source_sa[0], 60));
    tb_slots::axil[0].read(REG_PORT_STATUS, status);
    if (!status[4]) scoreboard.error("REBOOT_HOLD low right after the core reset");
    configure(0);
    wait fork;
    wait_quiet(20);

    // Not one interlink frame is taken during the hold
    hold_ps = longint'((REBOOT_CYCLES - 2) * CORE_PERIOD_PS);
    for (int k = first_after; k < sent[0].size(); k++)
    if (sent[0][k].first_fire_ps - release_ps < hold_ps)
      scoreboard.error($sformatf("frame %0d of node 0 taken %0d ns after the reset", k,
                                 (sent[0][k].first_fire_ps - release_ps) / 1000));
    $display("RING node 0 first frame after the reset taken %0d ns after it, hold %0d ns",
             (sent[0][first_after].first_fire_ps - release_ps) / 1000,
             longint'(REBOOT_CYCLES * CORE_PERIOD_PS) / 1000);

    // Node 0 may miss what passes while it is reset, unconfigured or in its mode transition
    for (int m = 1; m < HSR_NODES; m++)
    for (int k = 0; k < sent[m].size(); k++)
    if (sent[m][k].first_fire_ps > release_ps - 10_000_000 &&
        sent[m][k].first_fire_ps < release_ps + 15_000_000)
      allow_lo[allow_key(0, m, k)] = 0;
    check_delivery(0, HSR_NODES - 1, 0, delivered);
    check_ring_duplicates(longint'((REBOOT_FORGET - 1) * REBOOT_TICK * CORE_PERIOD_PS));
  endtask

  // ---------------------------------------------------------------------------
  // MODE CHANGES IN A LIVE RING
  // ---------------------------------------------------------------------------
  // The ring nodes change mode one after the other under traffic, between DANH, HSR-SAN and
  // HSR-PRP. Every frame reaches every other node exactly once, except where the specification
  // allows otherwise: a copy decided during a transition is dropped, and a frame whose copies
  // are decided on both sides of the flush is delivered twice. The allowed counts follow from
  // when each copy reached each node. The sources use the node MACs, so own frames are always
  // dropped on their return whatever the table holds.
  localparam longint DECIDE_MIN_PS = 50_000;  // SFD in to header decision
  localparam longint DECIDE_MAX_PS = 1_000_000;
  localparam longint INJECT_MAX_PS = 2_000_000;  // first interlink beat to decision

  longint change_lo[NODES][$];  // write presented
  longint change_hi[NODES][$];  // write response
  longint change_done[NODES][$];  // DONE seen

  task automatic change_mode(int n, int new_mode, bit [2:0] new_net);
    bit [31:0] status;
    int polls = 0;
    mode[n] = new_mode;
    net_id[n] = new_net;
    change_lo[n].push_back($time);
    tb_slots::axil[n].write(REG_MODE, {25'h0, new_net, 2'b0, 2'(new_mode)});
    change_hi[n].push_back($time);
    do begin
      tb_slots::axil[n].read(REG_MODE_STATUS, status);
    end while (!(status[1] && !status[0]) && ++polls < 2000);
    change_done[n].push_back($time);
    if (status[5:4] != 2'(new_mode))
      scoreboard.error($sformatf("node %0d: ACTIVE_MODE %0d after a write of %0d", n, status[5:4],
                                 new_mode));
    $display("%t node %0d in mode %0d, transition seen within %0d ns", $time, n, new_mode,
             (change_done[n][$] - change_lo[n][$]) / 1000);
  endtask

  // What may become of a copy decided in [lo, hi] at node n: bit e of the result means it may be
  // decided in epoch e (after e transitions), bit 31 that it may be dropped by a transition
  function automatic int fates(int n, longint lo, longint hi);
    int result = 0;
    int epochs = change_lo[n].size();
    for (int e = 0; e <= epochs; e++) begin
      bit after_start = e == 0 || hi >= change_lo[n][e-1];
      bit before_next = e == epochs || lo < change_hi[n][e];
      if (after_start && before_next) result |= 1 << e;
    end
    for (int t = 0; t < epochs; t++)
    if (hi >= change_lo[n][t] && lo < change_done[n][t]) result |= 1 << 31;
    return result;
  endfunction

  task automatic run_mode_change();
    int delivered;
    int frames_each;
    int touched;
    int twice_allowed;
    longint arrival_ps[string][$];
    string text;
    bytes_t frame;
    int receiver;
    int fate[2];
    int options;
    int counts;
    bit source_drop;
    bit [31:0] value;
    int mode_drops;
    delivered = 0;
    touched = 0;
    twice_allowed = 0;
    if (!$value$plusargs("FRAMES=%d", frames_each)) frames_each = 24;
    for (int n = 0; n < HSR_NODES; n++) source_sa[n] = NODE_MAC + n;
    for (int n = 0; n < HSR_NODES; n++) begin
      automatic int node = n;
      fork
        inject(node, frames_each, 5000, 60, 120);
      join_none
    end
    #(20_000_000);
    change_mode(0, MODE_HSR_SAN, 0);
    #(15_000_000);
    change_mode(1, MODE_HSR_PRP, 1);
    #(15_000_000);
    change_mode(2, MODE_HSR_SAN, 0);
    #(15_000_000);
    change_mode(3, MODE_HSR_PRP, 2);
    #(15_000_000);
    change_mode(0, MODE_DANH, 0);
    #(15_000_000);
    change_mode(1, MODE_DANH, 0);
    wait fork;
    wait_quiet(20);

    // Arrivals of each frame at each ring node, from the monitors of the links into it
    for (int m = 0; m < 2 * HSR_NODES; m++) begin
      receiver = m % 2 == 0 ? (m / 2 + 1) % HSR_NODES : m / 2;
      foreach (monitor[m].out_log[k]) begin
        frame = monitor[m].out_log[k];
        if (!is_hsr(frame)) continue;
        text = $sformatf("%0d:%s", receiver, frame_key(untag(frame)));
        arrival_ps[text].push_back(monitor[m].sfd_out_log[k]);
      end
    end

    for (int m = 0; m < HSR_NODES; m++)
    for (int k = 0; k < sent[m].size(); k++) begin
      source_drop = 0;
      for (int t = 0; t < change_lo[m].size(); t++)
      if (sent[m][k].first_fire_ps + INJECT_MAX_PS >= change_lo[m][t] &&
          sent[m][k].first_fire_ps < change_done[m][t])
        source_drop = 1;
      for (int n = 0; n < HSR_NODES; n++) begin
        if (n == m) continue;
        text = $sformatf("%0d:%s", n, frame_key(sent[m][k].bytes));
        // Counts allowed: every choice of fate per copy, counting distinct epochs
        counts = 0;
        if (!arrival_ps.exists(text)) begin
          counts = 1;
        end else begin
          for (int c = 0; c < arrival_ps[text].size() && c < 2; c++)
          fate[c] = fates(n, arrival_ps[text][c] + DECIDE_MIN_PS,
                          arrival_ps[text][c] + DECIDE_MAX_PS);
          if (arrival_ps[text].size() > 2)
            scoreboard.error($sformatf("frame %0d of node %0d reached node %0d %0d times", k, m, n,
                                       arrival_ps[text].size()));
          if (arrival_ps[text].size() == 1) begin
            if (fate[0] & 32'h7FFF_FFFF) counts |= 2;
            if (fate[0] < 0) counts |= 1;
          end else begin
            for (int a = 0; a < 32; a++)
            for (int b = 0; b < 32; b++) begin
              if (!fate[0][a] || !fate[1][b]) continue;
              if (a == 31 && b == 31) counts |= 1;
              else if (a == 31 || b == 31 || a == b) counts |= 2;
              else counts |= 4;
            end
          end
        end
        if (source_drop) counts |= 1;
        if (counts != 2) touched++;
        if (counts[2]) twice_allowed++;
        allow_lo[allow_key(n, m, k)] = counts[0] ? 0 : (counts[1] ? 1 : 2);
        allow_hi[allow_key(n, m, k)] = counts[2] ? 2 : (counts[1] ? 1 : 0);
        if (!arrival_ps.exists(text) && !source_drop)
          scoreboard.error($sformatf("frame %0d of node %0d never reached node %0d", k, m, n));
      end
    end
    check_delivery(0, HSR_NODES - 1, 1, delivered);
    check_ring_duplicates(64'h7FFF_FFFF_FFFF_FFFF);
    mode_drops = 0;
    for (int n = 0; n < HSR_NODES; n++) begin
      tb_slots::axil[n].read(global_counter(2), value);
      mode_drops += value;
    end
    $display("RING mode changes: %0d deliveries, %0d frame and node pairs near a transition, %0d of them allowed twice, MODE_DROP %0d",
             delivered, touched, twice_allowed, mode_drops);
  endtask

  `include "ring_clock.svh"

  // ---------------------------------------------------------------------------
  // NODE TABLE IN THE RING
  // ---------------------------------------------------------------------------
  // Every node sends supervision rounds on a 1,024-cycle tick. Each node must hold the others of
  // its network with both paths alive. Ring link 1 is then cut: the paths whose frames crossed it
  // are lost, and the counters say which. After the link is back, node 3 and node 5 stop their
  // rounds and are removed by the others after NODE_FORGET ticks.
  localparam int NT_TICK = 1024;
  localparam int NT_LIFE_CHECK = 2;
  localparam int NT_PATH_FORGET = 6;
  localparam int NT_NODE_FORGET = 14;
  localparam longint NT_TICK_PS = longint'(NT_TICK * CORE_PERIOD_PS);

  int nt_lost[NODES][2];  // paths lost by the cut, per receiver and path
  longint nt_cut_ps[$];  // link 1 cut or restored

  task automatic nt_start(int n);
    tb_axil axil = tb_slots::axil[n];
    axil.write(REG_NODE_TICK, NT_TICK);
    axil.write(REG_LIFE_CHECK, NT_LIFE_CHECK);
    axil.write(REG_PATH_FORGET, NT_PATH_FORGET);
    axil.write(REG_NODE_FORGET, NT_NODE_FORGET);
    axil.write(REG_SUP_CTRL, 1);
  endtask

  // Monitor of the frames that node n sends, or receives, on a port
  function automatic int tx_monitor(int n, int port);
    if (n < HSR_NODES) return port == PORT_B ? 2 * n : 2 * ((n + HSR_NODES - 1) % HSR_NODES) + 1;
    return 2 * (port == PORT_A ? 4 : 5) + (n - HSR_NODES);
  endfunction

  function automatic int rx_monitor(int n, int port);
    if (n < HSR_NODES) return port == PORT_A ? 2 * ((n + HSR_NODES - 1) % HSR_NODES) : 2 * n + 1;
    return 2 * (port == PORT_A ? 4 : 5) + (1 - (n - HSR_NODES));
  endfunction

  // Body offset of a supervision frame, or -1 for any other frame
  function automatic int sup_body(bytes_t frame);
    int offset = 12;
    if (frame.size() < 60 || {frame[0], frame[1], frame[2], frame[3], frame[4]} != 40'h0115_4E00_01)
      return -1;
    if (get16(frame, offset) == 16'h892F) offset += 6;
    if (get16(frame, offset) != 16'h88FB) return -1;
    return offset + 2;
  endfunction

  function automatic bit [47:0] mac_at(bytes_t frame, int offset);
    bit [47:0] mac;
    for (int i = 0; i < 6; i++) mac = {mac[39:0], frame[offset+i]};
    return mac;
  endfunction

  // Whether the frames of ring node s reach ring node r on a port: eastward over links s to
  // r - 1 into A, westward over links r to s - 1 into B
  function automatic bit ring_path(int r, int s, int port);
    int link = port == PORT_A ? s : r;
    int last = port == PORT_A ? (r + HSR_NODES - 1) % HSR_NODES : (s + HSR_NODES - 1) % HSR_NODES;
    forever begin
      if (cut[link]) return 0;
      if (link == last) return 1;
      link = (link + 1) % HSR_NODES;
    end
  endfunction

  function automatic bit same_network(int n, int m);
    return n != m && (n < HSR_NODES) == (m < HSR_NODES);
  endfunction

  task automatic nt_lookup(int n, bit [47:0] mac, output bit [31:0] status);
    int polls = 0;
    tb_axil axil = tb_slots::axil[n];
    axil.write(REG_NT_KEY_LO, mac[31:0]);
    axil.write(REG_NT_KEY_HI, {16'h0, mac[47:32]});
    axil.write(REG_NT_CTRL, 32'h2);
    do begin
      axil.read(REG_NT_STATUS, status);
    end while (status[0] && ++polls < 20);
    if (status[0]) scoreboard.error($sformatf("node %0d: NT_STATUS stays BUSY", n));
  endtask

  // Entry of node m at node n: present or not, and the alive bit of each path
  task automatic nt_expect(string phase, int n, int m, bit found, bit alive_a, bit alive_b);
    bit [31:0] status;
    bit [1:0] node_type = m < HSR_NODES ? 2'd0 : 2'd1;
    nt_lookup(n, NODE_MAC + m, status);
    if (status[1] != found || (found && (status[17:16] != node_type || status[18] != alive_a ||
                                         status[19] != alive_b || status[21:20] != 2'b11)))
      scoreboard.error($sformatf(
                       "%s: node %0d entry of node %0d status %h, expected found %0d type %0d alive A %0d B %0d seen both",
                       phase, n, m, status, found, node_type, alive_a, alive_b));
  endtask

  task automatic nt_wait_ticks(int ticks);
    #(longint'(ticks) * NT_TICK_PS);
  endtask

  function automatic int own_sup_count(int n, int port, output bit consecutive);
    int count = 0;
    int body;
    bytes_t frame;
    int monitor_index = tx_monitor(n, port);
    consecutive = 1;
    foreach (monitor[monitor_index].out_log[k]) begin
      frame = monitor[monitor_index].out_log[k];
      body = sup_body(frame);
      if (body < 0 || frame_sa(frame) != NODE_MAC + n) continue;
      if (get16(frame, body + 2) != 16'(count)) consecutive = 0;
      count++;
    end
    return count;
  endfunction

  // SupSequenceNumber and SFD time of every own supervision frame that node n sent on a port
  function automatic void own_sup_log(int n, int port, output int numbers[$],
                                      output longint sfd_ps[$]);
    int body;
    bytes_t frame;
    int monitor_index = tx_monitor(n, port);
    numbers.delete();
    sfd_ps.delete();
    foreach (monitor[monitor_index].out_log[k]) begin
      frame = monitor[monitor_index].out_log[k];
      body = sup_body(frame);
      if (body < 0 || frame_sa(frame) != NODE_MAC + n) continue;
      numbers.push_back(int'(get16(frame, body + 2)));
      sfd_ps.push_back(monitor[monitor_index].sfd_out_log[k]);
    end
  endfunction

  // Whether a port of node n sits on ring link 1, the link the test cuts
  function automatic bit on_cut_link(int n, int port);
    return n < HSR_NODES && tx_monitor(n, port) / 2 == 1;
  endfunction

  // Link 1 at a time: 0 up, 1 within 2 us of a cut or restore, 2 down
  function automatic int link1_state(longint time_ps);
    for (int c = 0; c < nt_cut_ps.size(); c++)
    if (time_ps > nt_cut_ps[c] - 2_000_000 && time_ps < nt_cut_ps[c] + 2_000_000) return 1;
    for (int c = 0; c < nt_cut_ps.size(); c += 2)
    if (time_ps >= nt_cut_ps[c] && (c + 1 >= nt_cut_ps.size() || time_ps < nt_cut_ps[c+1]))
      return 2;
    return 0;
  endfunction

  // Every request taken by the generator counts SUP_SENT and takes the next SupSequenceNumber,
  // but no copy is made for a port whose link is down. A port off link 1 therefore carries every
  // number from 0 in order, and a port on link 1 misses exactly the numbers whose other copy
  // left while the link was down (give or take 2 us at each edge).
  task automatic check_own_sup(int n, int taken);
    int numbers[2][$];
    longint sfd_ps[2][$];
    for (int port = 0; port < 2; port++) own_sup_log(n, port, numbers[port], sfd_ps[port]);

    for (int port = 0; port < 2; port++) begin
      if (on_cut_link(n, port)) continue;
      if (numbers[port].size() != taken)
        scoreboard.error($sformatf("node %0d: SUP_SENT %0d, sent %0d on %s", n, taken,
                                   numbers[port].size(), port_name(port)));
      foreach (numbers[port][k])
      if (numbers[port][k] != k) begin
        scoreboard.error($sformatf("node %0d: SupSequenceNumber not consecutive on %s", n,
                                   port_name(port)));
        break;
      end
    end

    for (int port = 0; port < 2; port++) begin
      int other = port == PORT_A ? PORT_B : PORT_A;
      int next = 0;
      int missed = 0;
      if (!on_cut_link(n, port)) continue;
      foreach (numbers[other][k]) begin
        int state = link1_state(sfd_ps[other][k]);
        bit present = next < numbers[port].size() && numbers[port][next] == numbers[other][k];
        if (present) next++;
        else missed++;
        if (!present && state == 0)
          scoreboard.error($sformatf("node %0d: supervision frame %0d missing on %s with link 1 up",
                                     n, numbers[other][k], port_name(port)));
        if (present && state == 2)
          scoreboard.error($sformatf("node %0d: supervision frame %0d sent on %s with link 1 down",
                                     n, numbers[other][k], port_name(port)));
      end
      if (next != numbers[port].size())
        scoreboard.error($sformatf("node %0d: own supervision frames on %s out of order", n,
                                   port_name(port)));
      $display("RING node %0d: %0d own supervision frames not sent on %s while link 1 was down", n,
               missed, port_name(port));
    end
  endtask

  // Supervision frames of other nodes that reached node n whole, and those that a toggle of
  // link 1 may have cut
  function automatic void sup_arrivals(int n, output int sure, output int unsure);
    int body;
    bytes_t frame;
    bit near;
    sure = 0;
    unsure = 0;
    for (int port = 0; port < 2; port++) begin
      int monitor_index = rx_monitor(n, port);
      foreach (monitor[monitor_index].out_log[k]) begin
        frame = monitor[monitor_index].out_log[k];
        body = sup_body(frame);
        if (body < 0 || frame_sa(frame) == NODE_MAC + n) continue;
        near = 0;
        foreach (nt_cut_ps[c])
        if (monitor[monitor_index].sfd_out_log[k] > nt_cut_ps[c] - 2_000_000 &&
            monitor[monitor_index].sfd_out_log[k] < nt_cut_ps[c] + 2_000_000)
          near = 1;
        if (near && (monitor_index == 2 || monitor_index == 3)) unsure++;
        else if (monitor_index == 2 || monitor_index == 3) begin
          // Frames sent while link 1 was cut never arrived
          bit down = 0;
          for (int c = 0; c + 1 < nt_cut_ps.size(); c += 2)
          if (monitor[monitor_index].sfd_out_log[k] >= nt_cut_ps[c] &&
              monitor[monitor_index].sfd_out_log[k] < nt_cut_ps[c+1])
            down = 1;
          if (!down) sure++;
        end else sure++;
      end
    end
  endfunction

  task automatic run_node_table();
    bit [31:0] value;
    bit [31:0] lost_a;
    bit [31:0] lost_b;
    bit consecutive;
    int sure;
    int unsure;
    int polls;
    bit ready;
    for (int n = 0; n < NODES; n++) begin
      automatic int node = n;
      fork
        nt_start(node);
      join_none
    end
    wait fork;

    // The first rounds come at the first tick of the new period
    polls = 0;
    do begin
      #(1_000_000);
      ready = 1;
      for (int n = 0; n < NODES; n++) if (own_sup_count(n, PORT_B, consecutive) < 3) ready = 0;
    end while (!ready && ++polls < 2000);
    if (!ready) scoreboard.error("not every node sent three supervision rounds");
    $display("%t supervision rounds running on every node", $time);
    nt_wait_ticks(2 * NT_LIFE_CHECK);

    for (int n = 0; n < NODES; n++) begin
      tb_slots::axil[n].read(REG_NODE_COUNT, value);
      if (value != (n < HSR_NODES ? HSR_NODES - 1 : 1))
        scoreboard.error($sformatf("node %0d: NODE_COUNT %0d", n, value));
      for (int m = 0; m < NODES; m++) if (same_network(n, m)) nt_expect("ring whole", n, m, 1, 1, 1);
    end

    // A cut of link 1: which paths die follows from where the frames cross it
    cut[1] = 1;
    nt_cut_ps.push_back($time);
    $display("%t ring link 1 cut", $time);
    nt_wait_ticks(NT_PATH_FORGET + NT_LIFE_CHECK + 4);
    for (int r = 0; r < HSR_NODES; r++) begin
      nt_lost[r][0] = 0;
      nt_lost[r][1] = 0;
      for (int s = 0; s < HSR_NODES; s++) begin
        if (s == r) continue;
        nt_expect("link 1 cut", r, s, 1, ring_path(r, s, PORT_A), ring_path(r, s, PORT_B));
        for (int port = 0; port < 2; port++) if (!ring_path(r, s, port)) nt_lost[r][port]++;
      end
      tb_slots::axil[r].read(node_counter(NODE_A_PATH_LOST), lost_a);
      tb_slots::axil[r].read(node_counter(NODE_B_PATH_LOST), lost_b);
      tb_slots::axil[r].read(REG_IRQ_STATUS, value);
      $display("RING node %0d after the cut: A_PATH_LOST %0d B_PATH_LOST %0d, IRQ_STATUS %h", r,
               lost_a, lost_b, value);
      if (lost_a != nt_lost[r][0] || lost_b != nt_lost[r][1] || value[IRQ_PATH_LOST] != 1)
        scoreboard.error($sformatf(
                         "node %0d: A_PATH_LOST %0d B_PATH_LOST %0d PATH_LOST %0d, expected %0d %0d 1",
                         r, lost_a, lost_b, value[IRQ_PATH_LOST], nt_lost[r][0], nt_lost[r][1]));
    end

    // The link is back, then node 3 and node 5 leave
    cut[1] = 0;
    nt_cut_ps.push_back($time);
    $display("%t ring link 1 restored", $time);
    nt_wait_ticks(NT_LIFE_CHECK + 4);
    for (int n = 0; n < HSR_NODES; n++)
    for (int m = 0; m < HSR_NODES; m++) if (same_network(n, m)) nt_expect("link back", n, m, 1, 1, 1);
    tb_slots::axil[3].write(REG_SUP_CTRL, 0);
    tb_slots::axil[5].write(REG_SUP_CTRL, 0);
    $display("%t nodes 3 and 5 stop their rounds", $time);
    nt_wait_ticks(NT_NODE_FORGET + NT_LIFE_CHECK + 4);
    for (int n = 0; n < NODES; n++) begin
      int gone = n < HSR_NODES ? 3 : 5;
      for (int m = 0; m < NODES; m++) begin
        if (!same_network(n, m)) continue;
        if (m == gone) nt_expect("node left", n, m, 0, 0, 0);
        else if (n != gone) nt_expect("node left", n, m, 1, 1, 1);
      end
    end

    // Counters, with every round stopped
    for (int n = 0; n < NODES; n++) tb_slots::axil[n].write(REG_SUP_CTRL, 0);
    wait_quiet(10);
    for (int n = 0; n < NODES; n++) begin
      int others = n < HSR_NODES ? HSR_NODES - 1 : 1;
      bit leaves = n == 3 || n == 5;
      int taken;
      tb_slots::axil[n].read(node_counter(NODE_SUP_SENT), value);
      taken = int'(value);
      check_own_sup(n, taken);
      sup_arrivals(n, sure, unsure);
      tb_slots::axil[n].read(node_counter(NODE_SUP_RX), value);
      if (value < sure || value > sure + unsure)
        scoreboard.error($sformatf("node %0d: SUP_RX %0d, expected %0d to %0d", n, value, sure,
                                   sure + unsure));
      tb_slots::axil[n].read(node_counter(NODE_ADDED), value);
      if (value != others) scoreboard.error($sformatf("node %0d: NODE_ADDED %0d", n, value));
      tb_slots::axil[n].read(node_counter(NODE_REMOVED), value);
      if (value != (leaves ? 0 : 1)) scoreboard.error($sformatf("node %0d: NODE_REMOVED %0d", n, value));
      tb_slots::axil[n].read(node_counter(NODE_TABLE_FULL), value);
      if (value != 0) scoreboard.error($sformatf("node %0d: NODE_TABLE_FULL %0d", n, value));
      // A node that leaves falls silent on both paths within a tick or so, which may lose one
      for (int port = 0; port < 2; port++) begin
        int expected = n < HSR_NODES ? nt_lost[n][port] : 0;
        tb_slots::axil[n].read(node_counter(port == 0 ? NODE_A_PATH_LOST : NODE_B_PATH_LOST), value);
        if (value < expected || value > expected + (leaves ? 0 : 1))
          scoreboard.error($sformatf("node %0d: %s %0d, expected %0d%s", n,
                                     node_counter_name(NODE_A_PATH_LOST + port), value, expected,
                                     leaves ? "" : " or one more"));
      end
      tb_slots::axil[n].read(REG_IRQ_STATUS, value);
      if (value[IRQ_NODE_ADDED] != 1 || value[IRQ_NODE_REMOVED] != !leaves || value[IRQ_NODE_TABLE_FULL] != 0)
        scoreboard.error($sformatf("node %0d: IRQ_STATUS %h", n, value));
      $display("RING node %0d: SUP_SENT %0d, SUP_RX within %0d to %0d", n, taken, sure, sure + unsure);
    end

    // After the node counters, because the flush of each check takes time the node tables
    // keep aging in
    for (int n = 0; n < NODES; n++) check_ring_lre(n);
  endtask

  // The LRE counters of a node that saw supervision frames only: no frame counts LRE_MULTI or
  // arrives on C, and every copy that reached the node whole counts once in UNIQUE or DUPLICATE.
  // The copy counters count an entry when it leaves the duplicate table, so a write of the
  // present mode flushes the table first.
  task automatic check_ring_lre(int n);
    bit [31:0] value;
    int sure;
    int unsure;
    int tested = 0;
    change_mode(n, mode[n], net_id[n]);
    for (int port = 0; port < 3; port++) begin
      tb_slots::axil[n].read(lre_counter(port, LRE_MULTI), value);
      if (value != 0) scoreboard.error($sformatf("node %0d: LRE_MULTI %s %0d", n, port_name(port), value));
      for (int k = LRE_ERRORS; k <= LRE_DUPLICATE; k++) begin
        tb_slots::axil[n].read(lre_counter(port, k), value);
        if (port == PORT_C && value != 0)
          scoreboard.error($sformatf("node %0d: %s c %0d", n, lre_name(k), value));
        if (k != LRE_ERRORS && port != PORT_C) tested += value;
      end
    end
    sup_arrivals(n, sure, unsure);
    if (tested < sure || tested > sure + unsure)
      scoreboard.error($sformatf("node %0d: LRE_UNIQUE and LRE_DUPLICATE sum to %0d, expected %0d to %0d",
                                 n, tested, sure, sure + unsure));
  endtask

  // ---------------------------------------------------------------------------
  // TEST
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "ring";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    tb_rand::seed(seed);
    scoreboard = tb_ring_top_scoreboard::get();
    dup_tick = 0;
    dup_forget = 0;
    for (int n = 0; n < NODES; n++) begin
      mode[n] = n < HSR_NODES ? MODE_DANH : MODE_DANP;
      net_id[n] = 0;
      filter[n] = 32'h2;
      queue_limit[n] = 0;
      cell_limit[n] = 0;
      source_sa[n] = SOURCE_SA + 16 * n;
    end
    case (test_name)
      "ring_san_proxy_full": begin
        mode[0] = MODE_HSR_SAN;
        filter[0] = 32'h3;
        queue_limit[0] = 128;
        cell_limit[0] = 256;
      end
      "ring_reboot_seq": begin
        dup_tick = REBOOT_TICK;
        if (!$value$plusargs("FORGET=%d", dup_forget)) dup_forget = REBOOT_FORGET;
      end
      default: ;
    endcase
    cut = '0;
    port_rst_n = 0;
    for (int n = 0; n < NODES; n++) rst_n[n] = 0;
    bnt_model_init(0);
    repeat (20) @(posedge clk);
    #100;
    port_rst_n = 1;
    for (int n = 0; n < NODES; n++) rst_n[n] = 1;
    repeat (10) @(posedge clk);
    for (int n = 0; n < NODES; n++) begin
      automatic int node = n;
      fork
        configure(node);
      join_none
    end
    wait fork;
    $display("%t ring and PRP pair configured, test %s seed %0d", $time, test_name, seed);

    case (test_name)
      "ring": run_ring();
      "ring_san_proxy_full": run_san_proxy_full();
      "ring_reboot_seq": run_reboot_seq();
      "ring_mode_change": run_mode_change();
      "ring_node_table": run_node_table();
      "ring_clock_lock": run_ring_clock();
      default: scoreboard.error($sformatf("unknown test %s", test_name));
    endcase

    for (int n = 0; n < NODES; n++)
    check_node_relations(tb_slots::axil[n], scoreboard, $sformatf("node %0d", n));
    close_captures();
    if (scoreboard.errors != 0)
      $error("TEST %s FAILED with %0d errors", test_name, scoreboard.errors);
    else $display("TEST %s PASSED", test_name);
    $finish;
  end

  initial begin
    longint limit_us;
    if (!$value$plusargs("TIMEOUT_US=%d", limit_us)) limit_us = 2000;
    #(limit_us * 1_000_000);
    $error("watchdog: ring test still running after %0d us", limit_us);
    $finish;
  end
endmodule
