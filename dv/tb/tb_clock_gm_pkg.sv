`timescale 1ps / 1ps

package tb_clock_gm_pkg;

  import tb_pkg::*;
  import tb_env_pkg::*;
  import tb_ptp_pkg::*;
  import tb_clock_pkg::*;

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  localparam int ADDR_PTP_CTRL = 'h0E0;
  localparam int ADDR_CLOCK_ID_LO = 'h0E4;
  localparam int ADDR_CLOCK_ID_HI = 'h0E8;
  localparam int ADDR_PDELAY_INTERVAL = 'h0F8;
  localparam int ADDR_PDELAY_STATUS = 'h10C;
  localparam int ADDR_A_LINK_DELAY = 'h110;
  localparam int ADDR_B_LINK_DELAY = 'h114;
  localparam int ADDR_IRQ_STATUS = 'h100;
  localparam int ADDR_BMCA_CTRL = 'h120;
  localparam int ADDR_DATASET_0 = 'h124;
  localparam int ADDR_DATASET_1 = 'h128;
  localparam int ADDR_SYNC_INTERVAL = 'h130;
  localparam int ADDR_ANNOUNCE_INTERVAL = 'h134;
  localparam int ADDR_SERVO_CTRL = 'h140;
  localparam int ADDR_SERVO_KP = 'h144;
  localparam int ADDR_SERVO_KI = 'h148;
  localparam int ADDR_STEP_THRESHOLD = 'h14C;
  localparam int ADDR_COMBINE_WINDOW = 'h150;
  localparam int ADDR_HOLDOVER_TIME = 'h154;
  localparam int ADDR_PTP_STATUS = 'h160;
  localparam int ADDR_GM_ID_LO = 'h164;
  localparam int ADDR_GM_ID_HI = 'h168;
  localparam int ADDR_PARENT_ID_LO = 'h16C;
  localparam int ADDR_PARENT_ID_HI = 'h170;
  localparam int ADDR_PARENT_PORT = 'h174;
  localparam int ADDR_PTP_COUNTER = 'h2D0;

  localparam int COUNT_SYNC_SENT = 18;
  localparam int COUNT_ANNOUNCE_SENT = 19;
  localparam int COUNT_ANNOUNCE_TIMEOUT = 20;
  localparam int COUNT_STATE_CHANGE = 21;
  localparam int COUNT_GM_CHANGE = 22;
  localparam int COUNT_SERVO_SAMPLE = 23;
  localparam int COUNT_SERVO_STEP = 24;
  localparam int COUNT_HOLDOVER = 26;

  localparam int STATE_DISABLED = 0;
  localparam int STATE_LISTENING = 1;
  localparam int STATE_MASTER = 2;
  localparam int STATE_PASSIVE = 3;
  localparam int STATE_SLAVE = 4;
  localparam int STATE_PASSIVE_SLAVE = 5;

  localparam bit [63:0] NODE_ID = 64'h0200_00FF_FEAA_0001;
  localparam bit [15:0] FLAG_TWO_STEP = 16'h0200;
  localparam bit [15:0] FLAG_TIMESCALE = 16'h0008;
  localparam bit [15:0] FLAG_UTC_VALID = 16'h0004;

  // ---------------------------------------------------------------------------
  // MESSAGES
  // ---------------------------------------------------------------------------
  class tb_clock_dataset;
    bit [7:0] priority1 = 128;
    bit [7:0] clock_class = 248;
    bit [7:0] accuracy = 8'hFE;
    bit [15:0] variance = 16'hFFFF;
    bit [7:0] priority2 = 128;
    bit [63:0] identity;
    bit [15:0] steps = 0;
    bit [7:0] time_source = 8'hA0;
    bit [15:0] utc_offset = 37;
  endclass

  class tb_clock_msg;
    int msg = MSG_SYNC;
    bit [7:0] domain = 0;
    bit [15:0] flags = 0;
    longint cf = 0;  // 2^-16 ns
    bit [79:0] src;
    bit [15:0] seq;
    bit [7:0] log_interval = 8'hFB;
    bit [47:0] ts_sec;
    bit [31:0] ts_ns;
    tb_clock_dataset dataset;
    bit [47:0] sa;
    bit hsr = 0;
    bit [15:0] hsr_seq;
  endclass

  // Untagged, or HSR-tagged on path A, padded to 60 bytes
  function automatic bytes_t build_clock_msg(tb_clock_msg m);
    bytes_t data;
    int length = m.msg == MSG_ANNOUNCE ? 64 : 44;
    int start;
    push_mac(data, PTP_MCAST);
    push_mac(data, m.sa);
    if (m.hsr) begin
      push16(data, 16'h892F);
      push16(data, 16'h0);
      push16(data, m.hsr_seq);
    end
    push16(data, 16'h88F7);
    start = data.size();
    data.push_back(8'(m.msg));
    data.push_back(8'h02);
    push16(data, 16'(length));
    data.push_back(m.domain);
    data.push_back(8'h00);
    push16(data, m.flags);
    for (int i = 7; i >= 0; i--) data.push_back(m.cf[8*i+:8]);
    for (int i = 0; i < 4; i++) data.push_back(8'h00);
    for (int i = 9; i >= 0; i--) data.push_back(m.src[8*i+:8]);
    push16(data, m.seq);
    data.push_back(m.msg == MSG_SYNC ? 8'h00 : (m.msg == MSG_FOLLOW_UP ? 8'h02 : 8'h05));
    data.push_back(m.log_interval);
    for (int i = 5; i >= 0; i--) data.push_back(m.ts_sec[8*i+:8]);
    for (int i = 3; i >= 0; i--) data.push_back(m.ts_ns[8*i+:8]);
    if (m.msg == MSG_ANNOUNCE) begin
      push16(data, m.dataset.utc_offset);
      data.push_back(8'h00);
      data.push_back(m.dataset.priority1);
      data.push_back(m.dataset.clock_class);
      data.push_back(m.dataset.accuracy);
      push16(data, m.dataset.variance);
      data.push_back(m.dataset.priority2);
      for (int i = 7; i >= 0; i--) data.push_back(m.dataset.identity[8*i+:8]);
      push16(data, m.dataset.steps);
      data.push_back(m.dataset.time_source);
    end
    while (data.size() < 60) data.push_back(8'h00);
    if (m.hsr) put16(data, 14, {4'h0, 12'(data.size() - 14)});
    return data;
  endfunction

  // ---------------------------------------------------------------------------
  // TIME OF DAY AT AN INSTANT
  // ---------------------------------------------------------------------------
  // Keeps the outputs of the last cycles of one node, so that the time of day at a pin instant
  // can be read back once the instant is known
  class tb_clock_history;
    localparam int DEPTH = 4096;
    virtual tb_clock_if vif;
    longint edge_ps[DEPTH];
    longint sec[DEPTH];
    longint sub[DEPTH];
    longint count = 0;

    function new(virtual tb_clock_if vif);
      this.vif = vif;
    endfunction

    function void start();
      fork
        forever begin
          @(negedge vif.clk);
          edge_ps[count % DEPTH] = vif.edge_ps;
          sec[count % DEPTH] = longint'(vif.tod_sec);
          sub[count % DEPTH] = longint'(vif.tod_ns[29:0]) * SUB_PER_NS +
              longint'(vif.tod_frac) * LSB;
          count++;
        end
      join_none
    endfunction

    // The outputs of the cycle that starts at or before the instant, advanced at the nominal rate
    // to the instant. Returns 0 when the instant is no longer kept.
    function bit at(longint instant_ps, output tb_tod_t tod, output longint cycle_edge_ps);
      for (longint n = count - 1; n >= 0 && n > count - DEPTH; n--) begin
        if (edge_ps[n%DEPTH] <= instant_ps) begin
          tod.sec = sec[n%DEPTH];
          tod.sub = sub[n%DEPTH];
          tod = tod_add(tod, (instant_ps - edge_ps[n%DEPTH]) * NOMINAL_ADDEND * 384 / 1_000_000);
          cycle_edge_ps = edge_ps[n%DEPTH];
          return 1;
        end
      end
      return 0;
    endfunction

    // The outputs of the cycle that starts at the given edge
    function tb_tod_t at_edge(longint edge_ps);
      tb_tod_t tod;
      longint unused;
      void'(at(edge_ps, tod, unused));
      return tod;
    endfunction

    // The outputs of `cycles` cycles from the one that starts at the given edge, as increments in
    // 2^-16 ns; empty when they are no longer kept
    function void span(longint edge_ps, int cycles, ref tb_wide_t steps[$]);
      longint first = -1;
      steps.delete();
      for (longint n = count - 1; n >= 0 && n > count - DEPTH; n--)
        if (this.edge_ps[n%DEPTH] == edge_ps) first = n;
      if (first < 0 || first + cycles > count) return;
      for (longint n = first + 1; n <= first + cycles; n++) begin
        tb_tod_t now;
        tb_tod_t prior;
        now.sec = sec[n%DEPTH];
        now.sub = sub[n%DEPTH];
        prior.sec = sec[(n-1)%DEPTH];
        prior.sub = sub[(n-1)%DEPTH];
        steps.push_back(tod_diff16_wide(now, prior));
      end
    endfunction

    // The first interlink beat presented between two instants
    function longint interlink_start(longint from_ps, longint to_ps);
      for (int n = vif.s_start_ps.size() - 1; n >= 0; n--)
        if (vif.s_start_ps[n] >= from_ps && vif.s_start_ps[n] < to_ps) return vif.s_start_ps[n];
      return -1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // GRANDMASTER TIME
  // ---------------------------------------------------------------------------
  class tb_gm_time;
    tb_tod_t base;  // grandmaster time at simulation time 0
    longint ppb = 0;  // rate against simulation time

    function tb_tod_t at(longint t_ps);
      longint elapsed_ps = t_ps + t_ps / 1000 * ppb / 1_000_000;
      return tod_add(tod_add(base, (elapsed_ps / 1000) * SUB_PER_NS),
                     (elapsed_ps % 1000) * SUB_PER_NS / 1000);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // GRANDMASTER
  // ---------------------------------------------------------------------------
  // One Sync path from the grandmaster to a node port. The delay models the network ahead of the
  // port: the Follow_Up reports it in its cf, together with an uncorrected error drawn per Sync.
  class tb_gm_path;
    string name;
    int port;  // node port: 0 A, 1 B, 2 C
    mailbox #(tb_frame) frames;
    bit interlink = 0;
    bit hsr = 0;
    tb_clock_history history;
    int delay_ns = 500;
    int jitter_ns = 0;  // spread of the delay, corrected in cf
    int noise_ps = 0;  // spread of the uncorrected error
    bit up = 1;
    int sent = 0;
    bit keyed = 0;  // draws follow the Sync's place in a phase instead of the shared generator
    bit [31:0] key_seed;
    bit [15:0] key_base;  // sequenceId of the first Sync of the phase

    // From the Sync with sequenceId first on, the path repeats the variation that the same seed
    // gave in an earlier phase
    function void replay(bit [31:0] seed, bit [15:0] first);
      keyed = 1;
      key_seed = seed;
      key_base = first;
    endfunction

    function int unsigned draw(bit [15:0] seq, int which, int unsigned low, int unsigned high);
      bit [63:0] mixed;
      if (!keyed) return tb_rand::range(low, high);
      if (high <= low) return low;
      mixed = {key_seed, 16'(seq - key_base), 16'(which)} + 64'h9E37_79B9_7F4A_7C15;
      mixed = (mixed ^ (mixed >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      mixed = (mixed ^ (mixed >> 27)) * 64'h94D0_49BB_1331_11EB;
      mixed = mixed ^ (mixed >> 31);
      return low + mixed[47:16] % (high - low + 1);
    endfunction
  endclass

  // What the node's servo is given for one Sync, computed from the grandmaster's own times
  class tb_gm_record;
    int path;
    bit [15:0] seq;
    longint in_ps;  // pin instant
    longint in_edge_ps;  // core edge at or before it
    tb_tod_t node_tod;  // node time of day at the pin instant
    tb_tod_t gm_tod;  // grandmaster time at the same instant
    tb_wide_t truth;  // node time minus grandmaster time, 2^-16 ns
    tb_wide_t seen;  // offset from the node's ingress time of day, 2^-16 ns
    bit sampled;  // the node gave a servo sample for the Sync
    bit parent;  // and it came from the parent through a SLAVE or PASSIVE_SLAVE port
    tb_tod_t edge_tod;  // node time of day in the cycle of in_edge_ps
    tb_wide_t steps[$];  // time of day increments of the cycles after it, 2^-16 ns
  endclass

  class tb_gm;
    localparam int TRACE_CYCLES = 700;
    string name;
    tb_gm_time clock;
    tb_clock_dataset dataset;
    tb_gm_path paths[$];
    tb_gm_record records[$];
    bit [47:0] sa;
    bit [63:0] sender = 0;  // clockIdentity of sourcePortIdentity, the grandmaster's when 0
    bit [7:0] domain = 0;
    int sync_ns = 64_000;
    int announce_ns = 128_000;
    bit [7:0] announce_log = 8'hF8;  // 2^-8 s, the shortest the BMCA takes
    bit [7:0] sync_log = 8'hF2;  // 2^-14 s, about the 64 us used here
    bit running = 0;
    bit announcing = 1;
    bit trace = 1;  // keep the cycles after each Sync and its servo sample for write_records
    bit [15:0] sync_seq = 0;
    bit [15:0] announce_seq = 0;
    bit [15:0] hsr_seq = 0;
    int lost = 0;  // Syncs whose pin instant was not found
    int unsampled = 0;  // Syncs that gave the servo no sample

    function new(string name, bit [63:0] identity, bit [47:0] sa);
      this.name = name;
      this.sa = sa;
      clock = new();
      dataset = new();
      dataset.identity = identity;
    endfunction

    function tb_gm_path add_path(string name, int port, mailbox #(tb_frame) frames,
                                 tb_clock_history history, bit interlink, bit hsr);
      tb_gm_path p = new();
      p.name = name;
      p.port = port;
      p.frames = frames;
      p.history = history;
      p.interlink = interlink;
      p.hsr = hsr;
      paths.push_back(p);
      return p;
    endfunction

    function tb_clock_msg message(int kind);
      tb_clock_msg m = new();
      m.msg = kind;
      m.domain = domain;
      m.src = {sender != 0 ? sender : dataset.identity, 16'h0001};
      m.sa = sa;
      m.dataset = dataset;
      return m;
    endfunction

    function void put(tb_gm_path p, tb_clock_msg m, output tb_frame frame);
      m.hsr = p.hsr;
      m.hsr_seq = hsr_seq++;
      frame = new(build_clock_msg(m));
      frame.to_model = 0;
      void'(p.frames.try_put(frame));
    endfunction

    function void announce();
      foreach (paths[n]) begin
        tb_clock_msg m = message(MSG_ANNOUNCE);
        tb_frame frame;
        if (!paths[n].up) continue;
        m.seq = announce_seq;
        m.flags = FLAG_TIMESCALE | FLAG_UTC_VALID;
        m.log_interval = announce_log;
        put(paths[n], m, frame);
      end
      announce_seq++;
    endfunction

    // A two-step Sync: its Follow_Up is built once the Sync's pin instant is known
    task automatic sync_on(int n, bit [15:0] seq);
      tb_gm_path p = paths[n];
      tb_clock_msg m = message(MSG_SYNC);
      tb_clock_msg follow = message(MSG_FOLLOW_UP);
      tb_frame frame;
      tb_gm_record r = new();
      tb_tod_t origin;
      tb_tod_t sent_origin;
      longint delay_ps;
      longint error_ps;
      longint corr;
      m.seq = seq;
      m.flags = FLAG_TWO_STEP | FLAG_TIMESCALE;
      m.log_interval = sync_log;
      put(p, m, frame);
      while (!frame.sent) #(2_000);
      r.path = n;
      r.seq = seq;
      r.in_ps = p.interlink ? p.history.interlink_start(frame.sfd_in_ps, frame.first_fire_ps) :
          frame.sfd_in_ps;
      // A history that was never started gives the pin instant alone, and the record then
      // holds no node time of day
      if (r.in_ps < 0) begin
        lost++;
        return;
      end
      if (p.history.count == 0) begin
        r.in_edge_ps = r.in_ps;
      end else if (!p.history.at(r.in_ps, r.node_tod, r.in_edge_ps)) begin
        lost++;
        return;
      end
      r.gm_tod = clock.at(p.interlink ? r.in_edge_ps : r.in_ps);
      delay_ps = longint'(p.delay_ns) * 1000 +
          longint'(p.draw(seq, 0, 0, 2 * p.jitter_ns * 1000)) - longint'(p.jitter_ns) * 1000;
      error_ps = p.noise_ps == 0 ? 0 :
          longint'(p.draw(seq, 1, 0, 2 * p.noise_ps)) - longint'(p.noise_ps);
      origin = clock.at((p.interlink ? r.in_edge_ps : r.in_ps) - delay_ps);
      corr = tod_diff(r.gm_tod, origin) / LSB + (origin.sub % SUB_PER_NS) / LSB +
          error_ps * 65536 / 1000;
      follow.seq = seq;
      follow.flags = FLAG_TIMESCALE;
      follow.log_interval = sync_log;
      follow.ts_sec = origin.sec[47:0];
      follow.ts_ns = 32'(origin.sub / SUB_PER_NS);
      follow.cf = corr;
      // The servo sees node time - (origin + corr) = truth - error, plus the node's timestamp
      // error
      r.truth = tod_diff16_wide(r.node_tod, r.gm_tod);
      r.edge_tod = p.history.at_edge(r.in_edge_ps);
      records.push_back(r);
      put(p, follow, frame);
      p.sent++;
      if (!trace) return;
      // The cycles after the Sync show when the servo's update of it reached the time of day
      repeat (TRACE_CYCLES + 2) @(negedge p.history.vif.clk);
      p.history.span(r.in_edge_ps, TRACE_CYCLES, r.steps);
      // The servo's offset is taken from the node's own ingress time of day, which carries the
      // timestamp error of a ring port
      sent_origin = tod_make(origin.sec, origin.sub / SUB_PER_NS);
      for (int k = p.history.vif.samples.size() - 1; k >= 0 && !r.sampled; k--) begin
        tb_tod_t ingress;
        if (p.history.vif.samples[k].port != p.port || p.history.vif.samples[k].seq != seq)
          continue;
        ingress.sec = p.history.vif.samples[k].sec;
        ingress.sub = p.history.vif.samples[k].sub;
        r.sampled = 1;
        r.parent = p.history.vif.samples[k].parent;
        r.seen = tod_diff16_wide(ingress, sent_origin) - tb_wide_t'(corr);
      end
      if (!r.sampled) unsampled++;
    endtask

    task automatic run();
      longint next_announce = 0;
      running = 1;
      while (running) begin
        if (announcing && $time >= next_announce) begin
          announce();
          next_announce = $time + longint'(announce_ns) * 1000;
        end
        foreach (paths[n]) begin
          automatic int k = n;
          automatic bit [15:0] seq = sync_seq;
          if (paths[k].up)
            fork
              sync_on(k, seq);
            join_none
        end
        sync_seq++;
        #(longint'(sync_ns) * 1000);
      end
    endtask

    function void start();
      fork
        run();
      join_none
    endfunction

    // One line per Sync whose sample the node took from its parent: pin instant, time of day
    // there, the offset the servo saw and the true one, and the time of day of the cycles that
    // follow. The parent is the BMCA's choice, which the BMCA tests check. Only Syncs from the
    // parent reach the servo loop, so the others are left out.
    function void write_records(int fd, string node, longint from_ps = 0,
                                longint to_ps = 64'h7FFF_FFFF_FFFF_FFFF);
      foreach (records[n]) begin
        tb_gm_record r = records[n];
        string line;
        if (r.in_ps < from_ps || r.in_ps >= to_ps || !r.parent) continue;
        line = $sformatf("sample,%s,%s,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d", node,
                         paths[r.path].name, paths[r.path].port, r.seq, r.in_ps, r.node_tod.sec,
                         r.node_tod.sub, r.seen, r.truth, r.gm_tod.sec, r.in_edge_ps,
                         r.edge_tod.sec, r.edge_tod.sub);
        foreach (r.steps[k]) line = {line, $sformatf(",%0d", r.steps[k])};
        $fdisplay(fd, "%s", line);
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // SERVO CONFIGURATION
  // ---------------------------------------------------------------------------
  class tb_servo_config;
    bit [31:0] kp = 32'hC000_0000;  // 0.28 of an offset removed per 64 us Sync
    bit [31:0] ki = 32'h1400_0000;  // 0.03 per Sync into the frequency
    bit [31:0] step_threshold = 20_000;
    bit [31:0] combine_window_us = 4;
    bit [31:0] holdover_us = 200;

    task automatic write(tb_axil axil);
      axil.write(ADDR_SERVO_KP, kp);
      axil.write(ADDR_SERVO_KI, ki);
      axil.write(ADDR_STEP_THRESHOLD, step_threshold);
      axil.write(ADDR_COMBINE_WINDOW, combine_window_us);
      axil.write(ADDR_HOLDOVER_TIME, holdover_us);
      axil.write(ADDR_SERVO_CTRL, 32'h1);
    endtask

    function void write_line(int fd, string node);
      $fdisplay(fd, "config,%s,%0d,%0d,%0d,%0d,%0d,%0d", node, kp, ki, step_threshold,
                combine_window_us, holdover_us, NOMINAL_ADDEND);
    endfunction
  endclass

  // Reads PTP_STATUS: the state of a port and the LOCK and HOLDOVER bits
  task automatic clock_status(tb_axil axil, output bit [31:0] status);
    axil.read(ADDR_PTP_STATUS, status);
  endtask

  function automatic int port_state(bit [31:0] status, int port);
    return int'(status[4*port+:3]);
  endfunction

  function automatic string state_name(int state);
    case (state)
      STATE_DISABLED: return "DISABLED";
      STATE_LISTENING: return "LISTENING";
      STATE_MASTER: return "MASTER";
      STATE_PASSIVE: return "PASSIVE";
      STATE_SLAVE: return "SLAVE";
      STATE_PASSIVE_SLAVE: return "PASSIVE_SLAVE";
      default: return $sformatf("state %0d", state);
    endcase
  endfunction

endpackage
