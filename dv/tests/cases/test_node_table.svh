// ---------------------------------------------------------------------------
// SUPERVISION AND NODE TABLE HELPERS
// ---------------------------------------------------------------------------
localparam int ENCAP_HSR = 0;
localparam int ENCAP_RCT = 1;
localparam int ENCAP_NONE = 2;

localparam bit [47:0] SUP_DA = 48'h0115_4E00_0100;
localparam bit [47:0] NODE_BASE = 48'h0200_0000_4000;

// Supervision frame from sa about mac_a, with an HSR tag, an RCT or neither
function automatic tb_frame sup_frame(bit [47:0] sa, bit [47:0] mac_a, bit [7:0] tlv1_type,
                                      bit [7:0] tlv1_len, bit [7:0] tlv2_type,
                                      bit [7:0] tlv2_len, bit [47:0] redbox, int encap,
                                      bit [15:0] seq, bit [3:0] lan = 4'hA);
  bytes_t data;
  tb_frame frame;
  push_mac(data, SUP_DA);
  push_mac(data, sa);
  if (encap == ENCAP_HSR) begin
    push16(data, 16'h892F);
    push16(data, 16'h0000);
    push16(data, seq);
  end
  push16(data, 16'h88FB);
  push16(data, 16'h0001);
  push16(data, seq);
  data.push_back(tlv1_type);
  data.push_back(tlv1_len);
  push_mac(data, mac_a);
  data.push_back(tlv2_type);
  data.push_back(tlv2_len);
  push_mac(data, redbox);
  while (data.size() < (encap == ENCAP_HSR ? 66 : 60)) data.push_back(8'h00);
  if (encap == ENCAP_HSR) put16(data, 14, 16'(data.size() - 14));
  if (encap == ENCAP_RCT) begin
    int lsdu = data.size() + 6 - 14;
    push16(data, seq);
    push16(data, {lan, 12'(lsdu)});
    push16(data, 16'h88FB);
  end
  frame = new(data);
  frame.id = next_frame_id++;
  return frame;
endfunction

// Ordinary ring frame of the mode's encapsulation
function automatic tb_frame node_frame(int mode, bit [47:0] sa, bit [15:0] seq, int port,
                                       bit [47:0] da = OTHER_DA);
  if (mode == MODE_DANP) return prp_frame(sa, seq, port == PORT_A ? 4'hA : 4'hB, da);
  return ring_frame(sa, seq, da);
endfunction

// MACs of one node table set: the XOR fold of {k, k} in the two low groups is 0
function automatic bit [47:0] same_set(bit [47:0] base, int k);
  return base ^ 48'({6'(k), 6'(k)});
endfunction

// Waits for the middle of a node tick, so that frames sent now land clear of the next tick
task automatic mid_tick(tb_env env, int ahead = 0);
  longint tick_ps;
  bnt_model_time($time);
  tick_ps = bnt_model_tick_time($time, ahead);
  if (tick_ps < 0) begin
    env.scoreboard.error("node tick stopped in the model");
    return;
  end
  #(tick_ps - $time + longint'(110 * CORE_PERIOD_PS));
  bnt_model_time($time);
endtask

// Sets a short node tick and waits for the first tick at the new period
task automatic short_tick(tb_env env, int cycles, int life_check, int path_forget,
                          int node_forget);
  longint tick_ps;
  env.reg_write(REG_LIFE_CHECK, life_check);
  env.reg_write(REG_PATH_FORGET, path_forget);
  env.reg_write(REG_NODE_FORGET, node_forget);
  env.reg_write(REG_NODE_TICK, cycles);
  tick_ps = bnt_model_tick_time($time, 1);
  $display("%t node tick of %0d cycles in force from %0d ns", $time, cycles, tick_ps / 1000);
  #(tick_ps - $time + 1000);
  bnt_model_time($time);
endtask

// Reads every valid entry of the model by index and the listed MACs by key
task automatic nt_check_all(tb_env env, bit [47:0] macs[$]);
  bit found;
  longint mac;
  bnt_model_time($time);
  for (int index = 0; index < 256; index++)
  if (bnt_model_nt_mac(index, mac) != 0) env.nt_read(0, index, 0, found);
  env.nt_read(0, 255, 0, found);
  foreach (macs[i]) env.nt_read(1, 0, macs[i], found);
endtask

// ---------------------------------------------------------------------------
// SUPERVISION FRAMES RECEIVED
// ---------------------------------------------------------------------------
// In each mode, supervision frames with valid and invalid TLVs arrive on A and B, next to
// ordinary frames of the same sources. The table is read by key and by index after each mode.
class test_sup_rx extends tb_test;
  int seq = 100;
  bit [47:0] macs[$];

  task send(int port, tb_frame frame);
    frame.gap = 40;
    env.send_ring(port, frame);
  endtask

  // Both copies of one frame, each with the trailer of its LAN in DANP
  task both(bit [47:0] sa, bit [47:0] mac_a, bit [7:0] tlv1_type, bit [7:0] tlv2_type,
            bit [47:0] redbox, int encap, bit [7:0] tlv2_len = 6);
    bit [15:0] number = 16'(seq++);
    send(PORT_A, sup_frame(sa, mac_a, tlv1_type, 6, tlv2_type, tlv2_len, redbox, encap, number,
                           4'hA));
    send(PORT_B, sup_frame(sa, mac_a, tlv1_type, 6, tlv2_type, tlv2_len, redbox, encap, number,
                           4'hB));
  endtask

  task batch(int mode, int round);
    bit [47:0] base = NODE_BASE + 48'h100 * round;
    int encap = mode == MODE_DANP ? ENCAP_RCT : ENCAP_HSR;
    bit [7:0] node_tlv = mode == MODE_DANP ? 8'd20 : 8'd23;
    bit [3:0] lan_b = 4'hB;
    for (int k = 0; k < 12; k++) macs.push_back(base + k);
    macs.push_back(base + 48'h80);

    // Valid first TLV: plain node, RedBox, VDAN behind a RedBox, PRP node of type 21
    both(base + 0, base + 0, node_tlv, 0, 0, encap, 0);
    both(base + 1, base + 1, node_tlv, 30, base + 1, encap);
    both(base + 2, base + 3, node_tlv, 30, base + 2, encap);
    send(PORT_B, sup_frame(base + 4, base + 4, 21, 6, 0, 0, 0, encap, 16'(seq++), lan_b));

    // Invalid first TLV: the frame updates the entry of its SA as an ordinary frame
    send(PORT_A, sup_frame(base + 5, base + 6, 22, 6, 0, 0, 0, encap, 16'(seq++)));
    send(PORT_A, sup_frame(base + 7, base + 7, node_tlv, 5, 0, 0, 0, encap, 16'(seq++)));
    send(PORT_B, sup_frame(base + 8, base + 8, 0, 0, 0, 0, 0, encap, 16'(seq++), lan_b));

    // Invalid second TLV: the node type follows the first
    both(base + 9, base + 9, node_tlv, 30, base + 9, encap, 5);

    // An ordinary frame first, then a supervision frame replaces the type, and a later
    // ordinary frame keeps it
    send(PORT_A, node_frame(mode, base + 10, 16'(seq++), PORT_A));
    send(PORT_A, sup_frame(base + 10, base + 10, 21, 6, 0, 0, 0, encap, 16'(seq++)));
    send(PORT_B, node_frame(mode, base + 10, 16'(seq++), PORT_B));

    // Never learned: the own MAC as MacAddressA, an untagged frame in an HSR mode, or a
    // trailer of the other LAN in DANP
    send(PORT_A, sup_frame(base + 11, env.own_mac, node_tlv, 6, 0, 0, 0, encap, 16'(seq++)));
    if (mode == MODE_DANP)
      send(PORT_A, sup_frame(base + 48'h80, base + 48'h80, 20, 6, 0, 0, 0, ENCAP_RCT, 16'(seq++),
                             4'hB));
    else
      send(PORT_A, sup_frame(base + 48'h80, base + 48'h80, 23, 6, 0, 0, 0, ENCAP_NONE,
                             16'(seq++)));
    env.drain(200);
  endtask

  task run();
    int modes[4] = '{MODE_DANH, MODE_HSR_SAN, MODE_HSR_PRP, MODE_DANP};
    env.reset_all();
    env.configure(MODE_DANH);
    env.wait_reboot();
    foreach (modes[m]) begin
      if (m != 0) env.set_mode(modes[m], 1, 0);
      batch(modes[m], m);
      nt_check_all(env, macs);
      env.check_counters(0);
    end
    env.check_irq_node();
  endtask
endclass

// ---------------------------------------------------------------------------
// ONE SET FILLED
// ---------------------------------------------------------------------------
// Six MACs of one set: the first four take ways 0 to 3, the other two count NODE_TABLE_FULL
// with every frame and are not learned. A MAC of another set is still learned.
class test_nt_full extends tb_test;
  task run();
    bit [47:0] macs[$];
    bit [47:0] base = NODE_BASE + 48'h0A5;
    int seq = 0;
    env.reset_all();
    env.configure(MODE_DANH);
    env.wait_reboot();
    for (int k = 0; k < 6; k++) macs.push_back(same_set(base, k + 1));
    macs.push_back(base + 1);
    for (int pass = 0; pass < 2; pass++)
    foreach (macs[i]) begin
      tb_frame frame = ring_frame(macs[i], 16'(seq++), OTHER_DA);
      frame.gap = 40;
      env.send_ring(i % 2 == 0 ? PORT_A : PORT_B, frame);
    end
    env.drain(200);
    nt_check_all(env, macs);
    env.check_counters(0);
    env.check_irq_node();
    env.reg_write(REG_IRQ_STATUS, 32'h0003_C000);
    env.check_irq_node();

    // More new nodes of the full set after a counter clear
    env.reg_write(REG_CTRL, 1);
    for (int k = 6; k < 8; k++) begin
      tb_frame frame = ring_frame(same_set(base, k + 1), 16'(seq++), OTHER_DA);
      env.send_ring(PORT_A, frame);
    end
    env.drain(200);
    nt_check_all(env, macs);
    env.check_counters(0);
  endtask
endclass

// ---------------------------------------------------------------------------
// AGING
// ---------------------------------------------------------------------------
// A short node tick with PATH_FORGET 4 and NODE_FORGET 12. Frames are sent in the middle of a
// tick, at most two per port and tick. Node V loses path B while A lives and gets it back, U
// loses A while B lives, Y falls silent on both paths at once, Z is seen on A only, and X
// stays alive throughout.
class test_nt_aging extends tb_test;
  localparam int PATH_FORGET = 4;
  localparam int NODE_FORGET = 12;

  int seq = 0;

  function bit [47:0] node(int k);
    return NODE_BASE + 48'h300 + k;
  endfunction

  task send(int port, int k);
    env.send_ring(port, ring_frame(node(k), 16'(seq++), OTHER_DA));
  endtask

  task run();
    bit [47:0] macs[$];
    localparam int X = 0;
    localparam int V = 1;
    localparam int U = 2;
    localparam int Y = 3;
    localparam int Z = 4;
    for (int k = 0; k < 5; k++) macs.push_back(node(k));
    env.reset_all();
    env.configure(MODE_DANH);
    env.wait_reboot();
    short_tick(env, 1024, 0, PATH_FORGET, NODE_FORGET);
    for (int t = 0; t < 34; t++) begin
      mid_tick(env);
      if (t % 2 == 0) begin
        send(PORT_A, V);
        send(PORT_A, X);
        if (t <= 4 || t >= 20) send(PORT_B, V);
        send(PORT_B, X);
      end else begin
        if (t <= 5) send(PORT_A, Y);
        if (t <= 3) send(PORT_A, Z);
        if (t >= 5 && t <= 7) send(PORT_A, U);
        if (t <= 5) send(PORT_B, Y);
        if (t >= 5 && t <= 9) send(PORT_B, U);
      end
      if (t inside {11, 15, 17, 23, 33}) begin
        env.wait_sent();
        nt_check_all(env, macs);
        env.check_irq_node();
      end
    end
    env.drain(200);
    env.check_counters(0);
    env.check_irq_node();
  endtask
endclass

// ---------------------------------------------------------------------------
// OWN SUPERVISION FRAMES
// ---------------------------------------------------------------------------
// Rounds every LIFE_CHECK ticks on a 1,024-cycle tick, with proxy entries in the RedBox modes
// and ring traffic through the node meanwhile. SUP_EN is set and cleared in the middle of a
// tick, between rounds.
class test_sup_send extends tb_test;
  localparam int LIFE_CHECK = 6;
  localparam int ROUNDS = 4;

  int mode;

  function new(int mode);
    this.mode = mode;
  endfunction

  task run();
    int seq = 0;
    int proxies = mode == MODE_HSR_SAN || mode == MODE_HSR_PRP ? 5 : 0;
    env.reset_all();
    env.configure(mode, SPEED_1000, SPEED_1000, 0, 1);
    env.wait_reboot();

    // Sources behind the interlink, one of them with a trailer in HSR-PRP
    for (int k = 0; k < proxies; k++) begin
      tb_frame frame;
      if (mode == MODE_HSR_PRP && k == 0) frame = prp_frame(LOCAL_SA + k, 16'(500 + k), 4'hA, BROADCAST);
      else frame = plain_frame(LOCAL_SA + k, BROADCAST, 70);
      env.send_c(frame);
    end
    env.drain(200);

    short_tick(env, 1024, LIFE_CHECK, 6000, 60000);
    mid_tick(env);
    env.reg_write(REG_SUP_CTRL, 1);
    for (int r = 0; r < ROUNDS; r++) begin
      // A remote node's supervision frame and some data cross the node between rounds
      mid_tick(env, 1);
      env.send_ring(PORT_A, sup_frame(REMOTE_SA, REMOTE_SA, mode == MODE_DANP ? 8'd20 : 8'd23, 6,
                                      0, 0, 0, mode == MODE_DANP ? ENCAP_RCT : ENCAP_HSR, 16'(seq++)));
      env.send_ring(PORT_B, node_frame(mode, REMOTE_SA + 1, 16'(seq++), PORT_B, BROADCAST));
      mid_tick(env, LIFE_CHECK - 3);
    end
    env.reg_write(REG_SUP_CTRL, 0);

    // Long enough for the window of every frame of the last round to close
    env.delay_ns(60_000);
    env.drain(200);
    env.check_counters(0);
  endtask
endclass
