// Ingress timestamp error of each ring port: the m_tuser_t ingress time of every delivery
// against the exact SFD-in instant less the RX latency
class test_ingress_ts extends tb_test;
  localparam real EACH_LOW_NS = -2.302;
  localparam real EACH_HIGH_NS = 1.302;
  localparam real MEAN_NS = -0.5;
  localparam real MEAN_LIMIT_NS = 0.1;
  localparam real SIGMA_NS = 0.805;
  localparam real SIGMA_LOW_NS = 0.7;
  localparam real SIGMA_HIGH_NS = 0.9;
  string speed_names[3] = '{"1000", "100", "10"};
  int speed;

  function new(int speed);
    this.speed = speed;
  endfunction

  task run();
    tb_ptp_checker ptp_pins;
    tb_frame frame;
    int frames = 1000;
    int min_frames;
    longint count;
    real mean;
    real sigma;
    real low;
    real high;
    real mean_limit;
    string name;
    void'($value$plusargs("FRAMES=%d", frames));
    min_frames = frames < 1000 ? frames : 1000;
    env.reset_all();
    // Port clocks off nominal, so the SFD instants drift over the core period
    env.gmii[0].rx_ppm = 37;
    env.gmii[1].rx_ppm = -23;
    env.configure(MODE_DANH, speed, speed);
    env.wait_reboot();
    env.reg_write(REG_A_RX_LAT, 32'(41 * 65536 + 12345));
    env.reg_write(REG_B_RX_LAT, 32'(17 * 65536 + 999));
    ptp_pins = new(env);
    ptp_pins.start();

    // Frames to this node only, with random gaps
    for (int n = 0; n < frames; n++)
      for (int port = 0; port < 2; port++) begin
        frame = ring_frame(REMOTE_SA + port, 16'(n), env.own_mac, tb_rand::range(60, 100));
        frame.gap = tb_rand::range(0, 24);
        env.send_ring(port, frame);
      end
    env.drain(speed == SPEED_10 ? 4000 : 1000);

    for (int port = 0; port < 2; port++) begin
      name = $sformatf("%s at %s Mb/s", port_name(port), speed_names[speed]);
      count = bnt_ptp_stat(STAT_TUSER_PORT_COUNT, port, 0);
      if (count == 0) begin
        env.scoreboard.error($sformatf("%s: no delivery measured", name));
        continue;
      end
      mean = bnt_ptp_stat(STAT_TUSER_PORT_SUM, port, 0) / 1000.0 / count;
      sigma = bnt_ptp_stat(STAT_TUSER_PORT_SQUARES, port, 0) / 1.0e6 / count - mean * mean;
      sigma = sigma > 0.0 ? $sqrt(sigma) : 0.0;
      low = bnt_ptp_stat(STAT_TUSER_PORT_MIN, port, 0) / 1000.0;
      high = bnt_ptp_stat(STAT_TUSER_PORT_MAX, port, 0) / 1000.0;
      $display("INGRESS_TS %s: %0d frames, mean %0.3f ns, standard deviation %0.3f ns, errors %0.3f to %0.3f ns",
               name, count, mean, sigma, low, high);
      if (count < 1000)
        $display("INGRESS_TS %s: fewer than 1,000 frames, so the mean limit is widened to four standard errors",
                 name);
      if (count < min_frames)
        env.scoreboard.error($sformatf("%s: %0d frames measured, %0d sent", name, count, frames));
      if (low < EACH_LOW_NS || high > EACH_HIGH_NS)
        env.scoreboard.error($sformatf("%s: errors %0.3f to %0.3f ns, outside %0.3f to %0.3f ns",
                                       name, low, high, EACH_LOW_NS, EACH_HIGH_NS));
      // The mean limit is four standard errors, 0.1 ns at 1,000 frames. Runs with fewer frames
      // widen it by the same rule, because a slow port cannot send 1,000 frames in a short run.
      mean_limit = 4.0 * SIGMA_NS / $sqrt(real'(count));
      if (mean_limit < MEAN_LIMIT_NS) mean_limit = MEAN_LIMIT_NS;
      if (mean < MEAN_NS - mean_limit || mean > MEAN_NS + mean_limit)
        env.scoreboard.error($sformatf("%s: mean %0.3f ns, outside %0.3f to %0.3f ns", name, mean,
                                       MEAN_NS - mean_limit, MEAN_NS + mean_limit));
      if (sigma < SIGMA_LOW_NS || sigma > SIGMA_HIGH_NS)
        env.scoreboard.error($sformatf(
                             "%s: standard deviation %0.3f ns, outside %0.1f to %0.1f ns",
                             name,
                             sigma,
                             SIGMA_LOW_NS,
                             SIGMA_HIGH_NS
                             ));
    end
    env.check_counters(0);
  endtask
endclass
