// Both ring ports flooded with the shortest runts at the shortest gap: one preamble byte, the SFD
// and 1, 2 or 4 bytes, with rx_dv low for exactly four byte times between bursts and no good
// frame among them. A few good frames follow each flood and must be received with their own
// ingress times.
class test_runt_flood extends tb_test;
  localparam int GAP_BYTES = 4;
  localparam int GOOD_FRAMES = 8;  // per port after each flood
  localparam longint FLOOD_PS = 80_000_000;
  localparam real EACH_LOW_NS = -2.302;  // ring port, m_tuser_t
  localparam real EACH_HIGH_NS = 1.302;

  int seq[2] = '{0, 0};
  int bursts[2];
  int good_sent[2];
  string speed_names[3] = '{"1000", "100", "10"};

  // Each port starts after an idle phase of its own, so the bursts of A and B do not line up
  task flood(int port, int speed);
    tb_rand_stream rng = new(2 * speed + port);
    tb_phy phy = env.phy[port];
    int sizes[3] = '{1, 2, 4};
    bytes_t data;
    bit [47:0] da;
    longint stop_ps;
    phy.wait_idle();
    phy.idle(rng.range(1, 8));
    phy.gap_bytes = GAP_BYTES;
    phy.preamble_bytes = 1;
    stop_ps = $time + FLOOD_PS;
    bursts[port] = 0;
    while ($time < stop_ps) begin
      data.delete();
      repeat (sizes[rng.range(0, 2)]) data.push_back(8'(rng.next()));
      phy.send_burst(data);
      bursts[port]++;
    end
    phy.gap_bytes = 12;
    phy.preamble_bytes = 7;

    // Good frames right behind the flood
    good_sent[port] = 0;
    for (int i = 0; i < GOOD_FRAMES; i++) begin
      da = i % 2 ? BROADCAST : env.own_mac;
      phy.send(ring_frame(REMOTE_SA + port, 16'(seq[port]), da, rng.range(60, 200)));
      seq[port]++;
      good_sent[port]++;
    end
  endtask

  // The counters are cleared on the idle node first, so each speed is counted on its own
  task speed_run(int speed);
    bit [31:0] runts;
    bit [31:0] value;
    longint count;
    real low;
    real high;
    string name;

    env.reg_write(REG_CTRL, 32'h1);
    bnt_ptp_reset_stats();
    $display("%t RUNT_FLOOD flood at %s Mb/s starts", $time, speed_names[speed]);
    fork
      flood(PORT_A, speed);
      flood(PORT_B, speed);
    join
    env.drain(500);

    for (int port = 0; port < 2; port++) begin
      name = $sformatf("%s at %s Mb/s", port_name(port), speed_names[speed]);
      env.reg_read(port_counter(port, CNT_RX_RUNT), runts);
      count = bnt_ptp_stat(STAT_TUSER_PORT_COUNT, port, 0);
      low   = bnt_ptp_stat(STAT_TUSER_PORT_MIN, port, 0) / 1000.0;
      high  = bnt_ptp_stat(STAT_TUSER_PORT_MAX, port, 0) / 1000.0;
      $display(
          "RUNT_FLOOD %s: %0d bursts, RX_RUNT %0d, %0d good frames, %0d ingress times, errors %0.3f to %0.3f ns",
          name, bursts[port], runts, good_sent[port], count, low, high);
      if (runts != bursts[port])
        env.scoreboard.error($sformatf("%s: RX_RUNT %0d, %0d bursts", name, runts, bursts[port]));
      if (count != good_sent[port])
        env.scoreboard.error(
            $sformatf("%s: %0d good frames, %0d ingress times", name, good_sent[port], count));
      if (count != 0 && (low < EACH_LOW_NS || high > EACH_HIGH_NS))
        env.scoreboard.error($sformatf(
                             "%s: ingress time errors %0.3f to %0.3f ns, outside %0.3f to %0.3f ns",
                             name,
                             low,
                             high,
                             EACH_LOW_NS,
                             EACH_HIGH_NS
                             ));
      env.reg_read(port_counter(port, CNT_RX_TS_MISMATCH), value);
      if (value != 0) env.scoreboard.error($sformatf("%s: RX_TS_MISMATCH %0d", name, value));
    end
    env.check_counters(0);
  endtask

  task run();
    tb_ptp_checker ptp_pins;
    env.reset_all();
    env.configure(MODE_DANH);
    env.wait_reboot();
    ptp_pins = new(env);
    ptp_pins.start();

    speed_run(SPEED_1000);
    env.set_speeds(SPEED_100, SPEED_100);
    speed_run(SPEED_100);
  endtask
endclass
