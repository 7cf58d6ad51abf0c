module tb_servo;

  timeunit 1ps; timeprecision 1ps;

  import bnt_pkg::*;
  import bnt_ptp_pkg::*;
  import bnt_cfg_pkg::*;

  localparam real CORE_PS = 1.0e6 / 384.0;
  localparam longint SUB_PER_NS = 64'd1 << 32;
  localparam longint SUB_PER_SEC = 64'd1_000_000_000 * SUB_PER_NS;
  localparam longint START_SEC = 100;
  localparam logic [35:0] NOMINAL = {4'd2, 32'h9AAA_AAAB};
  localparam int STEP_SHOW_CYCLES = 5;  // servo step strobe to the stepped time
  localparam int APPROACH_CYCLES = 16;  // run before a Sync
  localparam int SETTLE_CYCLES = 700;  // run after a Sync's last sample
  localparam int HOLD_US = 40;  // HOLDOVER_TIME, counted in simulated cycles only
  localparam longint SKIP_CHUNK = 64'd1 << 26;
  localparam logic [79:0] PARENT = 80'h0200_00FF_FE00_0A01_0001;
  localparam int MAX_PATHS = 3;
  localparam real DELAY_NS[MAX_PATHS] = '{600.0, 850.0, 1100.0};

  // Gain sets: the reset values, the largest and the smallest run
  localparam int GAIN_SETS = 3;
  localparam logic [31:0] KP_SET[GAIN_SETS] = '{32'h8000_0000, 32'hFFFF_FFFF, 32'h2000_0000};
  localparam logic [31:0] KI_SET[GAIN_SETS] = '{32'h1000_0000, 32'hFFFF_FFFF, 32'h0200_0000};
  localparam string GAIN_NAME[GAIN_SETS] = '{"reset", "largest", "smallest"};
  localparam int LOCK_SYNCS[GAIN_SETS] = '{120, 120, 400};
  localparam int HOLD_SYNCS = 12;  // Syncs missed in holdover
  localparam int AFTER_SYNCS = 24;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                              clk;
  logic                              rst_n;
  cfg_t                              cfg;
  tstamp_t                           now;  // time base model
  tstamp_t                           dut_now;
  tstamp_t                           rtl_now;  // time base RTL
  tstamp_t                           rtl_next;
  logic        [ADDEND_INT_W-1:0]     rtl_addend_int;
  logic        [ADDEND_FRAC_W-1:0]    rtl_addend_frac;
  bit                                use_rtl;  // the servo runs on the time base RTL
  logic                              sample_valid;
  sync_sample_t                      sample;
  bmca_sel_t                         sel;
  servo_tb_t                         tb;
  logic        [NUM_EGRESS-1:0][31:0] path_offset;
  logic                              lock;
  logic                              holdover;
  servo_ev_t                         ev;

  bnt_servo u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (cfg),
      .i_now         (dut_now),
      .i_sample_valid(sample_valid),
      .i_sample      (sample),
      .i_sel         (sel),
      .o_tb          (tb),
      .o_path_offset (path_offset),
      .o_lock        (lock),
      .o_holdover    (holdover),
      .o_ev          (ev)
  );

  // The time base RTL runs beside the model. With +TIME_BASE it drives the servo, and no
  // cycle is skipped.
  bnt_time_base u_time_base (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_servo      (tb),
      .o_now        (rtl_now),
      .o_next       (rtl_next),
      .o_addend_int (rtl_addend_int),
      .o_addend_frac(rtl_addend_frac)
  );

  assign dut_now = use_rtl ? rtl_now : now;

  // ---------------------------------------------------------------------------
  // TIME BASE MODEL
  // ---------------------------------------------------------------------------
  // Time of day and residence counter in 2^-32 ns, advanced by the addend in force. The
  // addend the servo shows before an edge is in force from that edge on, and the time of day
  // at an edge adds the addend in force before it.
  longint cycle;
  longint tod_sec;
  longint tod_sub;  // below one second
  longint res_ns;
  longint res_sub;  // below one ns
  logic [35:0] force_addend;
  logic [EPOCH_W-1:0] epoch;
  int step_due;  // cycles until a servo step shows, 0 for none
  longint step_sec;
  longint step_ns;

  // Grandmaster and core clock
  real node_ppm;
  real gm_ppm;
  real period_ps;  // true core period
  real gm_zero_ns;  // grandmaster time at cycle 0, less START_SEC
  longint interval_ns;
  int noise_ns;
  int fd;
  int updates;
  longint since_sample;  // core cycles the servo saw since the last sample

  function automatic void show_now();
    now.rtime     = {res_ns[47:0], res_sub[31:16]};
    now.tod.sec   = tod_sec[SEC_W-1:0];
    now.tod.ns    = NS_W'(tod_sub / SUB_PER_NS);
    now.tod.subns = SUBNS_W'((tod_sub % SUB_PER_NS) >> 16);
    now.epoch     = epoch;
  endfunction

  function automatic void advance(longint cycles, logic [35:0] addend);
    longint total;
    total   = tod_sub + cycles * longint'(addend);
    tod_sec = tod_sec + total / SUB_PER_SEC;
    tod_sub = total % SUB_PER_SEC;
    total   = res_sub + cycles * longint'(addend);
    res_ns  = res_ns + total / SUB_PER_NS;
    res_sub = total % SUB_PER_NS;
    cycle   = cycle + cycles;
  endfunction

  // One core cycle: the DUT's outputs before the edge drive the model across it
  task automatic tick();
    logic [35:0] shown;
    shown = tb.en ? {tb.addend_int, tb.addend_frac} : NOMINAL;
    if (ev.sample) $fdisplay(fd, "update,%0d", cycle + 1);
    if (ev.holdover) $fdisplay(fd, "holdover,%0d", cycle + 2);
    updates = updates + int'(ev.sample);

    // The hold count takes 1 us ticks from the last sample, so holdover cannot come sooner
    // than HOLDOVER_TIME - 1 us after it.
    if (ev.holdover && since_sample < (longint'(cfg.holdover_us) - 1) * 384)
      $error("SERVO holdover %0d cycles after a sample, HOLDOVER_TIME %0d us", since_sample,
             cfg.holdover_us);
    since_sample = sample_valid ? 0 : since_sample + 1;
    if (tb.step) begin
      if (step_due != 0) $error("servo step while one is on its way");
      step_due = STEP_SHOW_CYCLES;
      step_sec = longint'(tb.adjust_sec);
      step_ns  = longint'(tb.adjust_ns);
    end
    if (tb.slew) $error("servo slew");
    #(1302ps);
    clk = 1'b1;
    advance(1, force_addend);
    if (shown != force_addend) $fdisplay(fd, "addend,%0d,%0d", cycle, shown);
    force_addend = shown;
    if (step_due != 0) begin
      step_due = step_due - 1;
      if (step_due == 0) begin
        tod_sub = tod_sub + step_ns * SUB_PER_NS;
        tod_sec = (tod_sec + step_sec + tod_sub / SUB_PER_SEC) % (64'd1 << SEC_W);
        tod_sub = tod_sub % SUB_PER_SEC;
        epoch   = epoch + 1'b1;
        $fdisplay(fd, "step,%0d", cycle);
      end
    end
    show_now();
    #(1302ps);
    clk = 1'b0;
  endtask

  // Closed form over cycles in which nothing in the servo changes. The clock stops, so the
  // servo's own microsecond counters do not see these cycles.
  task automatic skip(longint cycles);
    if (use_rtl) begin
      repeat (cycles) tick();
      return;
    end
    if (step_due != 0 || force_addend != (tb.en ? {tb.addend_int, tb.addend_frac} : NOMINAL))
      $fatal(1, "skip with a change on its way");
    while (cycles > 0) begin
      advance((cycles > SKIP_CHUNK) ? SKIP_CHUNK : cycles, force_addend);
      cycles = cycles - SKIP_CHUNK;
    end
    show_now();
    $fdisplay(fd, "skip,%0d", cycle);
  endtask

  function automatic real gm_ns_at(longint at_cycle);
    return gm_zero_ns + real'(at_cycle) * period_ps / 1000.0 * (1.0 + gm_ppm * 1.0e-6);
  endfunction

  // ---------------------------------------------------------------------------
  // SYNCS
  // ---------------------------------------------------------------------------
  int unsigned seed;
  int paths;
  logic [SEQ_W-1:0] seq;

  // Cycle at which the grandmaster's Sync n arrives through a path of the given delay
  function automatic longint arrival(longint n, real delay_ns);
    real origin_rel;
    real true_ps;
    origin_rel = real'(n * interval_ns);
    true_ps = ((origin_rel - gm_zero_ns) / (1.0 + gm_ppm * 1.0e-6) + delay_ns) * 1000.0;
    return longint'($ceil(true_ps / period_ps));
  endfunction

  // Sync n through every path. The origin is whole ns; origin + corr is the grandmaster's
  // time at the ingress cycle plus a seeded error of up to noise_ns.
  task automatic send_sync(longint n, bit drop);
    longint at[MAX_PATHS];
    longint origin;
    real seen;
    real error_ns;
    for (int p = 0; p < paths; p++) at[p] = arrival(n, DELAY_NS[p]);
    if (at[0] - APPROACH_CYCLES > cycle) skip(at[0] - APPROACH_CYCLES - cycle);
    origin = START_SEC * 1_000_000_000 + n * interval_ns;
    for (int p = 0; p < paths; p++) begin
      while (cycle < at[p]) tick();
      error_ns = real'(int'($urandom(seed) % (2 * noise_ns * 1000 + 1)) - noise_ns * 1000) / 1000.0;
      seed = $urandom(seed);
      seen = gm_ns_at(cycle) + error_ns;
      if (!drop) begin
        sample_valid         = 1'b1;
        sample               = '0;
        sample.in_port       = port_e'(p);
        sample.domain        = 8'd0;
        sample.src_port_id   = PARENT;
        sample.seq_id        = seq;
        sample.in_tod        = dut_now.tod;
        sample.in_epoch      = dut_now.epoch;
        sample.origin.sec    = SEC_W'(origin / 1_000_000_000);
        sample.origin.ns     = 32'(origin % 1_000_000_000);
        sample.corr          = CF_W'(longint'($floor((seen - real'(origin - START_SEC * 1_000_000_000))
                                                  * 65536.0 + 0.5)));
        $fdisplay(fd, "sample,%0d,%0d,%0d,%0d,%0d,%.6f,%.6f", n, p, cycle, dut_now.tod.sec,
                  longint'(dut_now.tod.ns) * SUB_PER_NS + (longint'(dut_now.tod.subns) << 16),
                  gm_ns_at(cycle), error_ns);
      end
      tick();
      sample_valid = 1'b0;
    end
    seq = seq + 1'b1;
    repeat (SETTLE_CYCLES) tick();
    $fdisplay(fd, "status,%0d,%0d,%0d", n, lock, holdover);
  endtask

  // ---------------------------------------------------------------------------
  // COMBINATION WINDOW
  // ---------------------------------------------------------------------------
  // A sample of the present time of day, so its offset is 0
  task automatic present(int port);
    sample_valid       = 1'b1;
    sample             = '0;
    sample.in_port     = port_e'(port);
    sample.src_port_id = PARENT;
    sample.seq_id      = seq;
    sample.in_tod      = dut_now.tod;
    sample.in_epoch    = dut_now.epoch;
    sample.origin.sec  = dut_now.tod.sec;
    sample.origin.ns   = 32'(dut_now.tod.ns);
    sample.corr        = CF_W'(dut_now.tod.subns);
    tick();
    sample_valid = 1'b0;
  endtask

  // One Sync through ports A and B, the second sample gap cycles after the first
  task automatic window_pair(longint gap, int want, string what);
    int first;
    first = updates;
    present(0);
    repeat (gap - 1) tick();
    present(1);
    repeat ((cfg.combine_window_us + 2) * 384) tick();
    seq = seq + 1'b1;
    if (updates - first != want)
      $error("SERVO window: %0d updates for two samples %0s, want %0d", updates - first, what,
             want);
  endtask

  // The window lasts at most COMBINE_WINDOW us and two cycles. The first pair joins in one
  // window. The second pair is 8 cycles further apart than that, so it makes two windows.
  // The run is repeated half a tick later, so the tick phase cannot hide a late close.
  task automatic check_window(int phase);
    longint window_cycles;
    cfg.combine_window_us = 24'd2;
    window_cycles = longint'(cfg.combine_window_us) * 384;
    reset_all(0);
    repeat (phase) tick();
    present(0);
    repeat ((cfg.combine_window_us + 2) * 384) tick();
    seq = seq + 1'b1;
    window_pair(100, 1, "100 cycles apart");
    window_pair(window_cycles + 8, 2, "a window and 8 cycles apart");
  endtask

  // ---------------------------------------------------------------------------
  // RUN
  // ---------------------------------------------------------------------------
  task automatic reset_all(int set);
    rst_n = 1'b0;
    cfg.servo_en = 1'b0;
    repeat (4) tick();
    rst_n = 1'b1;
    repeat (4) tick();
    cfg.tb_step = 1'b1;
    tick();
    cfg.tb_step = 1'b0;
    repeat (8) tick();
    cfg.servo_kp = KP_SET[set];
    cfg.servo_ki = KI_SET[set];
    $fdisplay(fd, "config,%s,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%.9f,%.9f,%.6f,%0d,%0d", GAIN_NAME[set],
              cfg.servo_kp, cfg.servo_ki, cfg.step_threshold_ns, cfg.combine_window_us,
              cfg.holdover_us, NOMINAL, interval_ns, node_ppm, gm_ppm, gm_zero_ns, cycle, paths);
    cfg.servo_en = 1'b1;
    tick();
  endtask

  task automatic run_set(int set, int lock_syncs, int hold_syncs, int after_syncs);
    longint first;
    longint lock_at;
    reset_all(set);
    first = 0;
    while (arrival(first, 600.0) < cycle + 2 * APPROACH_CYCLES) first++;
    lock_at = -1;
    for (longint n = first; n < first + lock_syncs; n++) begin
      send_sync(n, 1'b0);
      if (lock && lock_at < 0) lock_at = n - first;
    end
    if (lock_at < 0) $display("SERVO %s: no LOCK in %0d Syncs", GAIN_NAME[set], lock_syncs);
    else $display("SERVO %s: LOCK after %0d Syncs", GAIN_NAME[set], lock_at + 1);

    // holdover: the servo's timer runs on simulated cycles
    for (longint c = 0; c < (longint'(cfg.holdover_us) + 4) * 384 && !holdover; c++) tick();
    if (!holdover) $error("SERVO %s: no holdover after %0d us", GAIN_NAME[set], cfg.holdover_us);
    repeat (8) tick();
    for (longint n = first + lock_syncs; n < first + lock_syncs + hold_syncs; n++)
      send_sync(n, 1'b1);
    for (longint n = first + lock_syncs + hold_syncs;
         n < first + lock_syncs + hold_syncs + after_syncs; n++)
      send_sync(n, 1'b0);
    $fdisplay(fd, "end,%0d", cycle);
  endtask

  initial begin
    string path;
    int log_interval;
    int first_set;
    int sets;
    int syncs;
    clk = 1'b0;
    rst_n = 1'b0;
    cfg = '0;
    cfg.addend_int = NOMINAL[35:32];
    cfg.addend_frac = NOMINAL[31:0];
    cfg.step_threshold_ns = 32'd20_000;
    cfg.combine_window_us = 24'd100;
    cfg.holdover_us = 24'(HOLD_US);
    cfg.tb_set.sec = SEC_W'(START_SEC);
    sel = '0;
    sel.gm_valid = 1'b1;
    sel.parent_port_id = PARENT;
    sel.state[0] = PS_SLAVE;
    sel.state[1] = PS_PASSIVE_SLAVE;
    if (!$value$plusargs("PATHS=%d", paths)) paths = 2;
    sel.state[2] = (paths == 3) ? PS_PASSIVE_SLAVE : PS_MASTER;
    sample_valid = 1'b0;
    sample = '0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("NOISE_NS=%d", noise_ns)) noise_ns = 4;
    if (!$value$plusargs("SET=%d", first_set)) first_set = 0;
    if (!$value$plusargs("SETS=%d", sets)) sets = GAIN_SETS - first_set;
    if (!$value$plusargs("SYNCS=%d", syncs)) syncs = 0;
    use_rtl = $test$plusargs("TIME_BASE");
    if (!$value$plusargs("LOG=%d", log_interval)) log_interval = -7;
    interval_ns = (log_interval >= 0) ? 64'd1_000_000_000 << log_interval
        : 64'd1_000_000_000 >> (-log_interval);

    // Without skips the holdover timer sees every cycle, so it must outlast a Sync interval
    if (use_rtl) cfg.holdover_us = 24'(2 * interval_ns / 1000);
    if (!$value$plusargs("out_dir=%s", path)) path = ".";
    node_ppm = -31.0;
    gm_ppm = 17.5;
    period_ps = CORE_PS / (1.0 + node_ppm * 1.0e-6);
    updates = 0;
    since_sample = 0;

    // The window run writes no servo trace, so the model comparison is not made for it
    if ($test$plusargs("WINDOW")) begin
      fd = $fopen({path, "/window.log"}, "w");
      cycle = 0;
      tod_sec = START_SEC;
      tod_sub = 0;
      res_ns = 64'd1_000_000;
      res_sub = 0;
      force_addend = NOMINAL;
      epoch = '0;
      step_due = 0;
      seq = 16'd100;
      gm_zero_ns = 3_700_000.0;
      show_now();
      check_window(0);
      check_window(192);
      $fclose(fd);
      $display("SERVO window run done, %0d updates", updates);
      $finish;
    end

    fd = $fopen({path, "/servo_unit.csv"}, "w");
    for (int set = first_set; set < first_set + sets; set++) begin
      cycle = 0;
      tod_sec = START_SEC;
      tod_sub = 0;
      res_ns = 64'd1_000_000;
      res_sub = 0;
      force_addend = NOMINAL;
      epoch = '0;
      step_due = 0;
      seq = 16'd100;
      gm_zero_ns = 3_700_000.0 + 1234.5 * real'(set);
      show_now();
      if (syncs > 0) run_set(set, syncs, 4, 4);
      else run_set(set, LOCK_SYNCS[set], HOLD_SYNCS, AFTER_SYNCS);
    end
    $fclose(fd);
    $display("SERVO unit run done, interval %0d ns", interval_ns);
    $finish;
  end

endmodule
