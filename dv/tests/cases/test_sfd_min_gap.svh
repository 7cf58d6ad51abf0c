// Runts back to back on both ring ports with rx_dv low for exactly four byte times between
// bursts, the shortest gap the receive MAC takes, and now and then a good frame with the same
// gap. The next SFD event can then reach the core before the first word of a runt.
class test_sfd_min_gap extends tb_test;
  localparam int GAP_BYTES = 4;
  localparam int GOOD_PERCENT = 6;
  localparam longint STREAM_PS_1000 = 100_000_000;
  localparam real EACH_LOW_NS = -2.302;  // ring port, m_tuser_t
  localparam real EACH_HIGH_NS = 1.302;

  int seq[2] = '{0, 0};
  int good_sent[2];
  int runts_sent[2];
  int bursts[2];  // per port at 1 Gb/s
  string speed_names[3] = '{"1000", "100", "10"};

  // One port's bursts, drawn from a random stream of its own that restarts at every speed, so
  // that a lower speed repeats the start of the 1 Gb/s bursts. With a count of 0 the stream
  // runs for STREAM_PS_1000.
  task stream(int port, int count);
    tb_rand_stream rng = new(port);
    tb_phy phy = env.phy[port];
    tb_frame frame;
    bytes_t data;
    bit [47:0] da;
    int length;
    longint stop_ps = $time + STREAM_PS_1000;
    int n = 0;
    phy.wait_idle();
    phy.gap_bytes = GAP_BYTES;
    while (count > 0 ? n < count : $time < stop_ps) begin
      if (rng.chance(GOOD_PERCENT)) begin
        da = rng.chance(50) ? BROADCAST : env.own_mac;
        length = rng.range(60, 200);
        frame = ring_frame(REMOTE_SA + port, 16'(seq[port]), da, length);
        seq[port]++;
        phy.preamble_bytes = rng.range(1, 7);
        phy.send(frame);
        good_sent[port]++;
      end else begin
        data.delete();
        repeat (rng.range(1, 8)) data.push_back(8'(rng.next()));
        phy.preamble_bytes = 1;
        phy.send_burst(data);
        runts_sent[port]++;
      end
      n++;
    end
    phy.gap_bytes = 12;
    phy.preamble_bytes = 7;
    if (count == 0) bursts[port] = n;
  endtask

  task speed_run(int speed);
    bit [31:0] value;
    longint count;
    real low;
    real high;
    string name;

    bnt_ptp_reset_stats();
    for (int port = 0; port < 2; port++) begin
      good_sent[port]  = 0;
      runts_sent[port] = 0;
    end
    // A tenth of the 1 Gb/s bursts at 100 Mb/s and a twentieth at 10 Mb/s, so that the run
    // stays short
    fork
      stream(PORT_A, speed == SPEED_1000 ? 0 : bursts[PORT_A] / (speed == SPEED_100 ? 10 : 20));
      stream(PORT_B, speed == SPEED_1000 ? 0 : bursts[PORT_B] / (speed == SPEED_100 ? 10 : 20));
    join
    env.drain(speed == SPEED_10 ? 2000 : 500);

    for (int port = 0; port < 2; port++) begin
      name  = $sformatf("%s at %s Mb/s", port_name(port), speed_names[speed]);
      count = bnt_ptp_stat(STAT_TUSER_PORT_COUNT, port, 0);
      low   = bnt_ptp_stat(STAT_TUSER_PORT_MIN, port, 0) / 1000.0;
      high  = bnt_ptp_stat(STAT_TUSER_PORT_MAX, port, 0) / 1000.0;
      $display(
          "SFD_MIN_GAP %s: %0d runts and %0d good frames, %0d ingress times, errors %0.3f to %0.3f ns",
          name, runts_sent[port], good_sent[port], count, low, high);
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
    env.set_speeds(SPEED_10, SPEED_10);
    speed_run(SPEED_10);
  endtask
endclass
