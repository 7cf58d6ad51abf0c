// Pulse instants inside the re-aim window of a step, and slews that start during a pulse
class test_time_reaim extends tb_time_test;
  localparam int REAIM_CYCLES = 65;
  localparam longint WIDTH_NS = 1000;
  localparam longint PERIOD_NS = 10_000;

  longint step_cycles[$];  // commits of the steps, in order
  longint from_cycle;

  task automatic wait_tod(longint sec, longint ns);
    tb_tod_t target = tod_make(sec, ns);
    while (tod_before(trace.now(), target)) @(posedge vif.clk);
  endtask

  task automatic write_step(longint sec, longint ns, string name);
    longint commit;
    tb_clock_event e;
    clock_write(env, vif, ADDR_TB_CTRL, CTRL_STEP, commit);
    e = model.add(EV_STEP, commit, name);
    e.set = tod_make(sec, ns);
    e.latest = SEARCH_CYCLES;
    step_cycles.push_back(commit);
  endtask

  task automatic step_to(longint sec, longint ns, string name, int wait_cycles);
    clock_set_time(env, sec, ns);
    write_step(sec, ns, name);
    repeat (wait_cycles) @(posedge vif.clk);
  endtask

  task automatic slew_now(longint ns, longint rate, string name);
    longint commit;
    tb_clock_event e;
    clock_write(env, vif, ADDR_TB_CTRL, CTRL_SLEW, commit);
    e = model.add(EV_SLEW, commit, name);
    e.slew_ns = ns;
    e.slew_rate = rate;
    e.latest = SEARCH_CYCLES;
  endtask

  function longint cycles_of_ns(longint ns);
    return ns * 384 / 1000 + 1;
  endfunction

  // Both outputs from the first step on. A step re-aims both models, and the sampling output
  // stays low through the re-aim, taking no instant first reached there. A slew changes
  // nothing but the time of day that the models compare against.
  function int check_outputs();
    tb_pulse_model pps = new("o_pps", 0, 0, WIDTH_NS);
    tb_pulse_model sample = new("o_sample_pulse", PERIOD_NS, 0, WIDTH_NS);
    int steps[$];
    int errors = 0;
    int first;
    int last = trace.size();
    int reaim_end = -1;
    int blind_instants = 0;
    foreach (model.events[m])
      if (model.events[m].kind == EV_STEP) begin
        if (model.events[m].shown < 0) begin
          env.scoreboard.error($sformatf("%s: not found on the outputs", model.events[m].name));
          return 1;
        end
        steps.push_back(trace.index(model.events[m].shown));
      end
    first = steps[0];
    for (int i = first; i < last; i++) begin
      tb_tod_t low = trace.at(i);
      bit is_step = 0;
      foreach (steps[n]) if (steps[n] == i) is_step = 1;
      if (is_step) begin
        if (trace.pps[i] || trace.sample[i]) begin
          env.scoreboard.error($sformatf("step cycle %0d: o_pps %0d o_sample_pulse %0d, both must be low",
                                         trace.first_cycle + i, trace.pps[i], trace.sample[i]));
          errors++;
        end
        pps.aim(low);
        sample.aim(low);
        reaim_end = i + REAIM_CYCLES;
        continue;
      end
      if (!pps.cycle(low, trace.pps[i], trace.first_cycle + i)) begin
        if (errors++ < 8) env.scoreboard.error(pps.failure);
        pps.high = trace.pps[i];
      end
      if (i < reaim_end) begin
        while (!tod_before(low, sample.next)) begin
          sample.following();
          blind_instants++;
        end
        sample.high = 0;
        if (trace.sample[i]) begin
          if (errors++ < 8)
            env.scoreboard.error($sformatf("o_sample_pulse high in cycle %0d, %0d cycles into a re-aim",
                                           trace.first_cycle + i, i - (reaim_end - REAIM_CYCLES)));
        end
      end else if (!sample.cycle(low, trace.sample[i], trace.first_cycle + i)) begin
        if (errors++ < 8) env.scoreboard.error(sample.failure);
        sample.high = trace.sample[i];
      end
    end
    $display("PULSES %0d cycles, %0d 1PPS and %0d sampling pulses, %0d instants inside a re-aim",
             last - first, pps.rises, sample.rises, blind_instants);
    if (blind_instants < 4)
      env.scoreboard.error($sformatf("only %0d instants fell inside a re-aim, at least 4 expected",
                                     blind_instants));
    return errors;
  endfunction

  task run();
    int errors;

    env.reset_all();
    open_trace();
    repeat (50) @(posedge vif.clk);
    env.reg_write(ADDR_PULSE_WIDTH, WIDTH_NS);
    env.reg_write(ADDR_SAMPLE_PERIOD_NS, PERIOD_NS);
    env.reg_write(ADDR_SAMPLE_PERIOD_FRAC, 0);
    env.reg_write(ADDR_PULSE_CTRL, PULSE_PPS_EN | PULSE_SAMPLE_EN);
    settle();

    // STEPS WITH AN INSTANT INSIDE OR JUST AFTER THE RE-AIM
    // A sampling instant about 38 cycles after the step gives no pulse
    step_to(60, 9_900, "sample 38 cycles after a step", cycles_of_ns(25_000));
    // About 61 cycles after the step, still inside
    step_to(61, 9_840, "sample 61 cycles after a step", cycles_of_ns(25_000));
    // About 69 cycles after the step rises on time
    step_to(62, 9_820, "sample 69 cycles after a step", cycles_of_ns(25_000));
    // A second boundary about 38 cycles after the step: 1PPS on time, no sampling pulse
    step_to(62, 999_999_900, "second 38 cycles after a step", cycles_of_ns(25_000));
    // A second boundary about 100 cycles after the step: both on time
    step_to(63, 999_999_740, "second 100 cycles after a step", cycles_of_ns(25_000));

    // A FURTHER STEP RESTARTS THE RE-AIM
    // The instant lies about 58 cycles after the second step, which comes more than 7 cycles
    // after the first (a write and 12 cycles), so only a restarted re-aim hides it.
    clock_set_time(env, 64, 5_000);
    write_step(64, 5_000, "first of two steps");
    env.reg_write(ADDR_TB_SET_NS, 9_850);
    repeat (12) @(posedge vif.clk);
    write_step(64, 9_850, "second of two steps");
    repeat (cycles_of_ns(25_000)) @(posedge vif.clk);

    // SLEWS DURING A HIGH PULSE AND JUST BEFORE AN INSTANT
    env.reg_write(ADDR_TB_SLEW_RATE, 'h10000);
    env.reg_write(ADDR_TB_SLEW_NS, 600);
    step_to(65, 999_990_000, "before a boundary", 0);
    wait_tod(66, 300);
    slew_now(600, 'h10000, "slew +600 ns in a high pulse");
    repeat (cycles_of_ns(25_000)) @(posedge vif.clk);

    env.reg_write(ADDR_TB_SLEW_RATE, 'h8000);
    env.reg_write(ADDR_TB_SLEW_NS, -400);
    wait_tod(66, 30_400);
    slew_now(-400, 'h8000, "slew -400 ns in a high pulse");
    repeat (cycles_of_ns(15_000)) @(posedge vif.clk);

    // The slew shows about 60 cycles before the instant, inside what a re-aim would take
    env.reg_write(ADDR_TB_SLEW_RATE, 'h10000);
    env.reg_write(ADDR_TB_SLEW_NS, 100);
    wait_tod(66, 59_870);
    slew_now(100, 'h10000, "slew just before an instant");
    repeat (cycles_of_ns(25_000)) @(posedge vif.clk);
    trace.stop();

    check_model();
    errors = check_outputs();
    if (errors != 0) env.scoreboard.error($sformatf("%0d pulse cycles off the model", errors));
  endtask
endclass
