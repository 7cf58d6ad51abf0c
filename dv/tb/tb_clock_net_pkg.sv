`timescale 1ps / 1ps

package tb_clock_net_pkg;

  import tb_pkg::*;
  import tb_env_pkg::*;
  import tb_clock_pkg::*;
  import tb_clock_gm_pkg::*;

  // Specification, Targets: time error of a locked slave, with the uncorrected error of the
  // path ahead of the first node added by each test
  localparam real TIME_ERROR_NS = 30.0;
  localparam real CYCLE_NS = CORE_PERIOD_PS / 1000.0;

  // ---------------------------------------------------------------------------
  // NODE SETUP
  // ---------------------------------------------------------------------------
  // MAC, filter, limits and mode of one node of a multi-node top, then the wait for the end of
  // the mode transition and of the reboot hold. A zero tick, forget time or limit keeps the
  // reset value.
  task automatic configure_node(tb_axil axil, tb_scoreboard scoreboard, int n, bit [47:0] mac,
                                int mode, bit [2:0] net_id, bit [31:0] filter, int dup_tick,
                                int dup_forget, int queue_limit, int cell_limit);
    bit [31:0] status;
    int polls = 0;
    axil.write(REG_MAC_LO, mac[31:0]);
    axil.write(REG_MAC_HI, {16'h0, mac[47:32]});
    axil.write(REG_FILTER_CTRL, filter);
    axil.write(REG_PORT_CTRL, 32'h7);
    if (dup_tick != 0) axil.write(REG_DUP_TICK, dup_tick);
    if (dup_forget != 0) axil.write(REG_DUP_FORGET, dup_forget);
    if (queue_limit != 0) axil.write(REG_QUEUE_FRAME_LIMIT, queue_limit);
    if (cell_limit != 0) axil.write(REG_PORT_CELL_LIMIT, cell_limit);
    axil.write(REG_MODE, {25'h0, net_id, 2'b0, 2'(mode)});
    do begin
      axil.read(REG_MODE_STATUS, status);
      polls++;
    end while (!(status[1] && !status[0]) && polls < 2000);
    if (polls >= 2000) scoreboard.error($sformatf("node %0d: mode never done", n));
    polls = 0;
    do begin
      axil.read(REG_PORT_STATUS, status);
      polls++;
      repeat (20) @(posedge axil.vif.clk);
    end while (status[4] && polls < 5000);
  endtask

  // PTP registers of a node that follows a grandmaster: clock identity, BMCA ports, both
  // pulses and the servo
  task automatic clock_setup(tb_axil axil, bit [63:0] identity, bit [31:0] bmca_ctrl,
                             int sample_period_ns, tb_servo_config servo);
    axil.write(ADDR_CLOCK_ID_HI, identity[63:32]);
    axil.write(ADDR_CLOCK_ID_LO, identity[31:0]);
    axil.write(ADDR_BMCA_CTRL, bmca_ctrl);
    axil.write(ADDR_SAMPLE_PERIOD_NS, sample_period_ns);
    axil.write(ADDR_SAMPLE_PERIOD_FRAC, 32'h0);
    axil.write(ADDR_PULSE_CTRL, PULSE_PPS_EN | PULSE_SAMPLE_EN);
    servo.write(axil);
  endtask

  // Polls LOCK of the given nodes until each has it or the limit passes. A node that never
  // locks keeps -1.
  task automatic wait_lock(tb_axil axil[$], longint limit_ps, longint poll_ps,
                           ref longint lock_ps[$]);
    bit [31:0] status;
    int left;
    lock_ps.delete();
    foreach (axil[n]) lock_ps.push_back(-1);
    left = axil.size();
    while (left != 0 && $time < limit_ps) begin
      foreach (axil[n]) begin
        if (lock_ps[n] >= 0) continue;
        clock_status(axil[n], status);
        if (status[17]) begin
          lock_ps[n] = $time;
          left--;
        end
      end
      #(poll_ps);
    end
  endtask

  // Grandmaster time whose second boundary falls at the given simulation time
  function automatic tb_tod_t second_at(longint sec, longint boundary_ps, longint ppb);
    tb_gm_time probe = new();
    tb_tod_t base;
    probe.ppb = ppb;
    probe.base = tod_make(sec, 0);
    base = tod_add(tod_make(sec, 0), -tod_diff(probe.at(boundary_ps), probe.base));
    return base;
  endfunction

  // ---------------------------------------------------------------------------
  // LAN
  // ---------------------------------------------------------------------------
  // A store-and-forward switch without PTP support. Every good frame that a node sends leaves
  // on every other port, and grandmaster models put their frames straight into the port
  // queues.
  class tb_lan;
    string name;
    tb_phy phy[$];
    int forwarded = 0;

    function new(string name);
      this.name = name;
    endfunction

    function tb_phy add_port(virtual tb_gmii_if vif, int port, tb_scoreboard scoreboard,
                             string prefix);
      tb_phy p = new(vif, port, scoreboard, prefix);
      p.model_port = -1;
      phy.push_back(p);
      return p;
    endfunction

    function void start();
      foreach (phy[n]) phy[n].start();
      fork
        forward();
      join_none
    endfunction

    task automatic forward();
      int done[$];
      foreach (phy[n]) done.push_back(0);
      forever begin
        #(100_000);
        foreach (phy[n]) begin
          while (done[n] < phy[n].out_log.size()) begin
            if (!phy[n].bad_log[done[n]]) begin
              foreach (phy[m]) begin
                tb_frame frame;
                if (m == n) continue;
                frame = new(phy[n].out_log[done[n]]);
                frame.to_model = 0;
                void'(phy[m].tx_queue.try_put(frame));
              end
              forwarded++;
            end
            done[n]++;
          end
        end
      end
    endtask

    function void close();
      foreach (phy[n]) begin
        phy[n].pcap_in.close();
        phy[n].pcap_out.close();
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // TIME ERROR OF A NODE
  // ---------------------------------------------------------------------------
  typedef struct {
    int  count;
    real worst;  // largest magnitude
    real mean;
    real deviation;  // standard deviation
    real spread;  // peak to peak
  } tb_error_stats_t;

  function automatic tb_error_stats_t error_stats(real values[$]);
    tb_error_stats_t s;
    real low;
    real high;
    real sum = 0.0;
    real squares = 0.0;
    s.count = values.size();
    s.worst = 0.0;
    s.mean = 0.0;
    s.deviation = 0.0;
    s.spread = 0.0;
    if (s.count == 0) return s;
    low = values[0];
    high = values[0];
    foreach (values[n]) begin
      sum += values[n];
      if (values[n] < low) low = values[n];
      if (values[n] > high) high = values[n];
    end
    s.mean = sum / s.count;
    foreach (values[n]) squares += (values[n] - s.mean) * (values[n] - s.mean);
    s.deviation = $sqrt(squares / s.count);
    s.worst = -low > high ? -low : high;
    s.spread = high - low;
    return s;
  endfunction

  // Node time of day minus the true time of the grandmaster it follows, taken at a core clock
  // edge every EVERY_CYCLES cycles, and the miss of every rise of 1PPS and of the sampling pulse
  // against the grandmaster's instants. The followed grandmaster can be changed in mid-run.
  class tb_time_error;
    localparam int EVERY_CYCLES = 96;
    string name;
    virtual tb_clock_if vif;
    tb_gm_time clock;
    longint sample_period;  // 2^-32 ns
    longint at_ps[$];
    real error_ns[$];
    longint pps_ps[$];
    real pps_ns[$];
    longint pulse_ps[$];
    real pulse_ns[$];

    function new(string name, virtual tb_clock_if vif, tb_gm_time clock, longint sample_period_ns);
      this.name = name;
      this.vif = vif;
      this.clock = clock;
      this.sample_period = sample_period_ns * SUB_PER_NS;
    endfunction

    // Grandmaster time at a rise less the nearest instant, in ns
    static function real miss_ns(tb_tod_t g, longint period);
      longint k = (g.sub + period / 2) / period;
      return real'(g.sub - k * period) / 4294967296.0;
    endfunction

    function void start();
      fork
        forever begin
          #(longint'(EVERY_CYCLES * CORE_PERIOD_PS));
          @(negedge vif.clk);
          if (vif.rst_n === 1'b1) begin
            tb_tod_t now;
            now.sec = longint'(vif.tod_sec);
            now.sub = longint'(vif.tod_ns[29:0]) * SUB_PER_NS + longint'(vif.tod_frac) * LSB;
            at_ps.push_back(vif.edge_ps);
            error_ns.push_back(tod_diff_ns(now, clock.at(vif.edge_ps)));
          end
        end
        forever begin
          @(posedge vif.pps);
          pps_ps.push_back($time);
          pps_ns.push_back(miss_ns(clock.at($time), SUB_PER_SEC));
        end
        forever begin
          @(posedge vif.sample_pulse);
          pulse_ps.push_back($time);
          pulse_ns.push_back(miss_ns(clock.at($time), sample_period));
        end
      join_none
    endfunction

    function void window(longint from_ps, longint to_ps, ref real errors[$], ref real pps[$],
                         ref real pulses[$]);
      errors.delete();
      pps.delete();
      pulses.delete();
      foreach (at_ps[n]) if (at_ps[n] >= from_ps && at_ps[n] < to_ps) errors.push_back(error_ns[n]);
      foreach (pps_ps[n]) if (pps_ps[n] >= from_ps && pps_ps[n] < to_ps) pps.push_back(pps_ns[n]);
      foreach (pulse_ps[n])
        if (pulse_ps[n] >= from_ps && pulse_ps[n] < to_ps) pulses.push_back(pulse_ns[n]);
    endfunction

    // Checks the window against the bound, the pulses against the bound plus one core cycle,
    // and prints one line. Returns the statistics of the time error.
    function tb_error_stats_t check(string top, longint from_ps, longint to_ps, real bound_ns,
                                    bit need_pps, tb_scoreboard scoreboard);
      real errors[$];
      real pps[$];
      real pulses[$];
      tb_error_stats_t s;
      tb_error_stats_t p;
      tb_error_stats_t q;
      window(from_ps, to_ps, errors, pps, pulses);
      s = error_stats(errors);
      p = error_stats(pps);
      q = error_stats(pulses);
      $display("CLOCK %s %s: time error over %.1f us, %0d samples, max %.3f ns, mean %.3f ns, std %.3f ns, p-p %.3f ns; 1PPS %0d, max %.3f ns; sampling pulse %0d, max %.3f ns; bound %.1f ns",
               top, name, real'(to_ps - from_ps) / 1.0e6, s.count, s.worst, s.mean, s.deviation,
               s.spread, p.count, p.worst, q.count, q.worst, bound_ns);
      if (s.count == 0) scoreboard.error($sformatf("%s: no time error sample", name));
      if (s.worst > bound_ns)
        scoreboard.error($sformatf("%s: time error %.3f ns, bound %.1f ns", name, s.worst,
                                   bound_ns));
      if (p.worst > bound_ns + CYCLE_NS)
        scoreboard.error($sformatf("%s: 1PPS misses the second by %.3f ns", name, p.worst));
      if (q.worst > bound_ns + CYCLE_NS)
        scoreboard.error($sformatf("%s: sampling pulse misses its instant by %.3f ns", name,
                                   q.worst));
      if (need_pps && p.count == 0) scoreboard.error($sformatf("%s: no 1PPS in the window", name));
      if (q.count == 0) scoreboard.error($sformatf("%s: no sampling pulse in the window", name));
      return s;
    endfunction
  endclass

endpackage
