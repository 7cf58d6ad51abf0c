module tb_node_table;

  import bnt_pkg::*;

  localparam int ENTRIES = NODE_SETS * NODE_WAYS;
  localparam longint AGE_CAP = 65536;
  localparam int SHORT_TICK = 1024;
  localparam int SCAN_WINDOW = 600;  // cycles after a tick in which the scan and its events settle
  localparam int TICK_GUARD = 80;  // cycles before a tick kept free of commands
  localparam int LEARN_GUARD = 16;  // cycles before a tick kept free of learns
  localparam int LEARN_SPACING = 64;  // cycles between learns of one port
  localparam int SETTLE = 16;  // cycles from a learn strobe to the table
  localparam int CMD_LIMIT = 32;
  localparam longint WATCHDOG_CYCLES = 4_000_000;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                           clk;
  logic                           rst_n;
  logic       [             23:0] tick_cycles;
  logic       [NODE_FORGET_W-1:0] node_forget;
  logic       [NODE_FORGET_W-1:0] path_forget;
  nt_learn_t  [     NUM_RING-1:0] learn;
  logic       [     NUM_RING-1:0] learn_valid;
  nt_cmd_t                        cmd;
  logic                           busy;
  nt_result_t                     result;
  logic       [ NODE_COUNT_W-1:0] node_count;
  logic                           tick;
  node_ev_t                       ev;

  bnt_node_table u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_tick_cycles(tick_cycles),
      .i_node_forget(node_forget),
      .i_path_forget(path_forget),
      .i_learn      (learn),
      .i_learn_valid(learn_valid),
      .i_cmd        (cmd),
      .o_busy       (busy),
      .o_result     (result),
      .o_node_count (node_count),
      .o_tick       (tick),
      .o_ev         (ev)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // REFERENCE TABLE
  // ---------------------------------------------------------------------------
  // Ticks are counted from reset without wrapping, so reference ages are exact.
  typedef struct {
    bit                        valid;
    logic [MAC_W-1:0]          mac;
    logic [1:0]                node_type;
    bit [NUM_RING-1:0]         seen;
    bit [NUM_RING-1:0]         alive;
    logic [NUM_RING-1:0][31:0] count;
    longint                    last[NUM_RING];
  } ref_entry_t;

  typedef struct {
    int added;
    int removed;
    int full;
    int lost[NUM_RING];
  } ev_count_t;

  ref_entry_t table_ref                                                           [ ENTRIES];
  ev_count_t  want;
  ev_count_t  got;
  int         errors;
  int         reads;
  longint     cycle;
  longint     now_ticks;
  longint     last_tick_cycle;  // -1 before the first tick of the present setting
  longint     tick_set_cycle;
  longint     last_learn_cycle                                                    [NUM_RING];
  bit         clear_phase;

  function automatic logic [NODE_SET_W-1:0] fold(logic [MAC_W-1:0] mac);
    logic [NODE_SET_W-1:0] set;
    set = '0;
    for (int g = 0; g < 8; g++) set ^= mac[g*6+:6];
    return set;
  endfunction

  function automatic void ref_clear();
    for (int i = 0; i < ENTRIES; i++) table_ref[i].valid = 1'b0;
  endfunction

  function automatic void ref_new(int index);
    table_ref[index].valid = 1'b0;
    table_ref[index].node_type = '0;
    table_ref[index].seen = '0;
    table_ref[index].alive = '0;
    table_ref[index].count = '0;
    table_ref[index].last[0] = 0;
    table_ref[index].last[1] = 0;
  endfunction

  function automatic bit ev_same(ev_count_t a, ev_count_t b);
    return a.added == b.added && a.removed == b.removed && a.full == b.full
        && a.lost[0] == b.lost[0] && a.lost[1] == b.lost[1];
  endfunction

  function automatic void ev_zero(ref ev_count_t e);
    e.added = 0;
    e.removed = 0;
    e.full = 0;
    e.lost[0] = 0;
    e.lost[1] = 0;
  endfunction

  function automatic int ref_find(logic [MAC_W-1:0] mac);
    int set;
    set = fold(mac);
    for (int w = 0; w < NODE_WAYS; w++) begin
      if (table_ref[set*4+w].valid && table_ref[set*4+w].mac == mac) return set * 4 + w;
    end
    return -1;
  endfunction

  function automatic longint ref_age(int index, int p);
    return now_ticks - table_ref[index].last[p];
  endfunction

  function automatic void ref_learn(int p, nt_learn_t l);
    int index;
    int set;
    index = ref_find(l.mac);
    if (index < 0) begin
      set = fold(l.mac);
      for (int w = NODE_WAYS - 1; w >= 0; w--) begin
        if (!table_ref[set*4+w].valid) index = set * 4 + w;
      end
      if (index < 0) begin
        want.full++;
        return;
      end
      ref_new(index);
      table_ref[index].valid = 1'b1;
      table_ref[index].mac = l.mac;
      table_ref[index].node_type = l.node_type;
      want.added++;
    end else if (l.sup) begin
      table_ref[index].node_type = l.node_type;
    end
    table_ref[index].seen[p]  = 1'b1;
    table_ref[index].alive[p] = 1'b1;
    table_ref[index].count[p]++;
    table_ref[index].last[p] = now_ticks;
  endfunction

  function automatic void ref_scan();
    bit [NUM_RING-1:0] node_old;
    bit [NUM_RING-1:0] path_old;
    bit [NUM_RING-1:0] alive;
    for (int i = 0; i < ENTRIES; i++) begin
      if (!table_ref[i].valid) continue;
      for (int p = 0; p < NUM_RING; p++) begin
        node_old[p] = ref_age(i, p) > longint'(node_forget);
        path_old[p] = ref_age(i, p) > longint'(path_forget);
      end
      if ((!table_ref[i].seen[0] || node_old[0]) && (!table_ref[i].seen[1] || node_old[1])) begin
        table_ref[i].valid = 1'b0;
        want.removed++;
        continue;
      end
      alive = table_ref[i].alive;
      for (int p = 0; p < NUM_RING; p++) begin
        if (alive[p] && path_old[p]) begin
          table_ref[i].alive[p] = 1'b0;
          if (alive[1-p] && !path_old[1-p]) want.lost[p]++;
        end
      end
    end
  endfunction

  // A learn of this MAC commutes with the scan of the present tick
  function automatic bit ref_safe(logic [MAC_W-1:0] mac);
    int index;
    index = ref_find(mac);
    if (index < 0) return 1'b0;
    for (int p = 0; p < NUM_RING; p++) begin
      if (table_ref[index].seen[p] && (ref_age(
              index, p
          ) > longint'(node_forget) || ref_age(
              index, p
          ) > longint'(path_forget))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic int ref_count();
    int n;
    n = 0;
    for (int i = 0; i < ENTRIES; i++) n += int'(table_ref[i].valid);
    return n;
  endfunction

  function automatic nt_result_t ref_read(bit by_mac, int index, logic [MAC_W-1:0] mac);
    nt_result_t r;
    longint age;
    r = '0;
    if (by_mac) begin
      index = ref_find(mac);
      if (index < 0) begin
        r.index = {fold(mac), 2'b00};
        return r;
      end
    end else if (!table_ref[index].valid) begin
      return r;
    end
    r.found     = 1'b1;
    r.index     = NODE_INDEX_W'(index);
    r.node_type = node_type_e'(table_ref[index].node_type);
    r.alive     = table_ref[index].alive;
    r.seen      = table_ref[index].seen;
    r.mac       = table_ref[index].mac;
    for (int p = 0; p < NUM_RING; p++) begin
      if (table_ref[index].seen[p]) begin
        age        = ref_age(index, p);
        r.count[p] = table_ref[index].count[p];
        r.age[p]   = NODE_TICK_W'(age > AGE_CAP ? AGE_CAP : age);
      end
    end
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // MONITOR
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      ref_clear();
      now_ticks       = 0;
      last_tick_cycle = -1;
      tick_set_cycle  = cycle;
      clear_phase     = 1'b1;
    end else begin
      if (clear_phase && !busy) clear_phase = 1'b0;
      if (ev.added) got.added++;
      if (ev.removed) got.removed++;
      if (ev.full) got.full++;
      for (int p = 0; p < NUM_RING; p++) if (ev.path_lost[p]) got.lost[p]++;
      for (int p = 0; p < NUM_RING; p++) begin
        if (learn_valid[p] && !clear_phase) ref_learn(p, learn[p]);
      end
      if (tick) begin
        if (last_tick_cycle >= 0 && cycle - last_tick_cycle != longint'(tick_cycles)) begin
          $error("tick period %0d cycles, expected %0d", cycle - last_tick_cycle, tick_cycles);
          errors++;
        end
        if (tick_cycles == '0 && cycle - tick_set_cycle > 3) begin
          $error("tick while NODE_TICK is 0");
          errors++;
        end
        last_tick_cycle = cycle;
        now_ticks++;
        ref_scan();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DRIVER
  // ---------------------------------------------------------------------------
  function automatic longint since_tick();
    return (last_tick_cycle < 0) ? cycle - tick_set_cycle : cycle - last_tick_cycle;
  endfunction

  function automatic longint to_tick();
    if (tick_cycles == '0) return 1 << 30;
    return longint'(tick_cycles) - since_tick();
  endfunction

  task automatic reset_dut(int cycles);
    rst_n       <= 1'b0;
    learn_valid <= '0;
    cmd         <= '0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_clear();
    int waited;
    waited = 0;
    while (clear_phase) begin
      @(posedge clk);
      waited++;
      if (waited > 200) begin
        $error("reset clear busy for %0d cycles", waited);
        errors++;
        break;
      end
    end
  endtask

  // The tick counter restarts only from NODE_TICK 0, so the value passes
  // through 0 even when it does not change. Without that, the first tick
  // after a reset comes from the release, not from this call.
  task automatic set_tick(int cycles);
    @(posedge clk);
    tick_cycles <= '0;
    tick_set_cycle = cycle;
    repeat (2) @(posedge clk);
    tick_cycles <= 24'(cycles);
    @(posedge clk);
    last_tick_cycle = -1;
    tick_set_cycle  = cycle;
  endtask

  // Wait until the scan of the last tick has settled and the next one is far
  task automatic wait_quiet();
    while (since_tick() < SCAN_WINDOW || to_tick() < TICK_GUARD
           || cycle - last_learn_cycle[0] < SETTLE || cycle - last_learn_cycle[1] < SETTLE) begin
      @(posedge clk);
    end
  endtask

  // Learn strobes on the ports set in mask, in one cycle. Away from the scan
  // window only, unless every MAC is safe against the scan.
  task automatic learn_now(bit [NUM_RING-1:0] mask, nt_learn_t l[NUM_RING]);
    bit ok;
    do begin
      ok = (to_tick() >= LEARN_GUARD) && (since_tick() >= 4);
      for (int p = 0; p < NUM_RING; p++) begin
        if (!mask[p]) continue;
        ok &= (cycle - last_learn_cycle[p] >= LEARN_SPACING);
        ok &= (since_tick() >= SCAN_WINDOW) || (tick_cycles == '0) || ref_safe(l[p].mac);
      end
      if (!ok) @(posedge clk);
    end while (!ok);
    for (int p = 0; p < NUM_RING; p++) begin
      learn[p] <= l[p];
      if (mask[p]) last_learn_cycle[p] = cycle;
    end

    // The strobe is set and cleared from one statement. Verilator's timing mode
    // keeps the first of two writes from different statements in one time step,
    // and the clear of one learn meets the set of the next when learns are
    // issued from a loop.
    for (int step = 0; step < 2; step++) begin
      learn_valid <= (step == 0) ? mask : '0;
      if (step == 0) @(posedge clk);
    end
  endtask

  task automatic learn_one(int p, logic [MAC_W-1:0] mac, node_type_e node_type, bit sup);
    nt_learn_t l[NUM_RING];
    l[0] = '0;
    l[1] = '0;
    l[p] = '{mac: mac, node_type: node_type, sup: sup};
    learn_now(2'b01 << p, l);
  endtask

  task automatic learn_both(logic [MAC_W-1:0] mac_a, logic [MAC_W-1:0] mac_b);
    nt_learn_t l[NUM_RING];
    l[0] = '{mac: mac_a, node_type: NODE_DANH, sup: 1'b0};
    l[1] = '{mac: mac_b, node_type: NODE_DANH, sup: 1'b0};
    learn_now(2'b11, l);
  endtask

  // One command, its result checked against the reference table of the
  // strobe cycle
  task automatic command(bit by_mac, int index, logic [MAC_W-1:0] mac, bit quiet = 1'b1);
    nt_result_t want_result;
    nt_result_t old_result;
    int waited;
    if (quiet) wait_quiet();
    old_result = result;
    cmd.read_index <= !by_mac;
    cmd.read_mac   <= by_mac;
    cmd.index      <= NODE_INDEX_W'(index);
    cmd.mac        <= mac;
    @(posedge clk);
    cmd.read_index <= 1'b0;
    cmd.read_mac   <= 1'b0;
    want_result = ref_read(by_mac, index, mac);
    if (!busy) begin
      $error("BUSY low in the command cycle");
      errors++;
    end
    waited = 0;
    while (busy) begin
      if (result != old_result) begin
        $error("result changed while BUSY");
        errors++;
      end
      @(posedge clk);
      waited++;
      if (waited > CMD_LIMIT) begin
        $error("command busy for %0d cycles", waited);
        errors++;
        break;
      end
    end
    reads++;
    if (result !== want_result) begin
      $error(
          "%s %0d %012h: got found %0b index %0d type %0d alive %02b seen %02b mac %012h count %0d/%0d age %0d/%0d",
          by_mac ? "READ_MAC" : "READ_INDEX", index, mac, result.found, result.index,
          result.node_type, result.alive, result.seen, result.mac, result.count[0],
          result.count[1], result.age[0], result.age[1]);
      $error(
          "  expected found %0b index %0d type %0d alive %02b seen %02b mac %012h count %0d/%0d age %0d/%0d",
          want_result.found, want_result.index, want_result.node_type, want_result.alive,
          want_result.seen, want_result.mac, want_result.count[0], want_result.count[1],
          want_result.age[0], want_result.age[1]);
      errors++;
    end
  endtask

  task automatic read_all();
    for (int i = 0; i < ENTRIES; i++) command(1'b0, i, '0);
  endtask

  task automatic check_counts(string where);
    wait_quiet();
    if (!ev_same(got, want)) begin
      $error("%s: events added %0d removed %0d full %0d lost %0d/%0d, expected %0d %0d %0d %0d/%0d",
             where, got.added, got.removed, got.full, got.lost[0], got.lost[1], want.added,
             want.removed, want.full, want.lost[0], want.lost[1]);
      errors++;
      got = want;
    end
    if (int'(node_count) != ref_count()) begin
      $error("%s: NODE_COUNT %0d, expected %0d", where, node_count, ref_count());
      errors++;
    end
  endtask

  // MAC with a unique tag in its upper octets that folds to the given set
  function automatic logic [MAC_W-1:0] mac_in_set(int set, int tag);
    logic [MAC_W-1:0] mac;
    mac      = {8'h02, 8'(tag >> 16), 16'(tag), 10'($urandom), 6'h0};
    mac[5:0] = 6'(set) ^ fold(mac);
    return mac;
  endfunction

  function automatic logic [MAC_W-1:0] random_mac();
    return {8'h02, 8'($urandom), 32'($urandom)};
  endfunction

  function automatic node_type_e random_type();
    return node_type_e'($urandom_range(3));
  endfunction

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_ticks(int ticks);
    repeat (ticks) @(posedge tick);
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  int tag;

  // Reset, so a test counts its own events in an empty table
  task automatic fresh_start();
    reset_dut(2);
    ev_zero(got);
    ev_zero(want);
    wait_clear();
    last_learn_cycle[0] = cycle - LEARN_SPACING;
    last_learn_cycle[1] = cycle - LEARN_SPACING;
  endtask

  // Learns on both paths with the tick stopped, then every entry read back
  task automatic test_learn();
    logic [MAC_W-1:0] macs[$];
    fresh_start();
    set_tick(0);
    for (int i = 0; i < 60; i++) macs.push_back(mac_in_set($urandom_range(15), tag++));
    for (int i = 0; i < 60; i++) begin
      learn_one($urandom_range(1), macs[i], bit'($urandom_range(1)) ? NODE_DANH : NODE_DANP, 1'b0);
    end
    for (int i = 0; i < 40; i++) begin
      learn_one($urandom_range(1), macs[$urandom_range(59)], random_type(), bit'($urandom_range(1
                )));
    end
    for (int i = 0; i < 20; i++) begin
      learn_both(macs[i], macs[59-i]);
    end
    check_counts("learn");
    read_all();
    foreach (macs[i]) command(1'b1, 0, macs[i]);
    for (int i = 0; i < 20; i++) command(1'b1, 0, random_mac());
  endtask

  // Five nodes of one set: the fifth is not learned and counts NODE_TABLE_FULL
  task automatic test_full();
    logic [MAC_W-1:0] macs[5];
    int set;
    fresh_start();
    set_tick(0);
    set = $urandom_range(NODE_SETS - 1);
    foreach (macs[i]) macs[i] = mac_in_set(set, tag++);
    foreach (macs[i]) learn_one(i % 2, macs[i], NODE_DANH, 1'b0);
    learn_one(1, macs[4], NODE_DANP, 1'b1);
    learn_one(0, macs[2], NODE_REDBOX, 1'b1);
    check_counts("full");
    if (want.full < 2) begin
      $error("full set not exercised");
      errors++;
    end
    foreach (macs[i]) command(1'b1, 0, macs[i]);
    for (int w = 0; w < NODE_WAYS; w++) command(1'b0, set * 4 + w, '0);

    // The last free way goes to the older of two learns a cycle apart, with
    // the second strobe in either slot phase
    for (int phase = 0; phase < 2; phase++) begin
      set = (set + 1) % NODE_SETS;
      foreach (macs[i]) macs[i] = mac_in_set(set, tag++);
      for (int i = 0; i < 3; i++) learn_one(i % 2, macs[i], NODE_DANH, 1'b0);
      while (cycle - last_learn_cycle[0] < LEARN_SPACING || cycle - last_learn_cycle[1] < LEARN_SPACING)
      @(posedge clk);
      repeat (phase) @(posedge clk);
      learn[1]       <= '{mac: macs[3], node_type: NODE_DANP, sup: 1'b0};
      learn_valid[1] <= 1'b1;
      last_learn_cycle[1] = cycle;
      @(posedge clk);
      learn_valid[1] <= 1'b0;
      learn[0]       <= '{mac: macs[4], node_type: NODE_DANH, sup: 1'b0};
      learn_valid[0] <= 1'b1;
      last_learn_cycle[0] = cycle;
      @(posedge clk);
      learn_valid[0] <= 1'b0;
      command(1'b1, 0, macs[3]);
      command(1'b1, 0, macs[4]);
    end
  endtask

  // Short tick: nodes refreshed on both paths, on A only, and not at all
  task automatic test_aging();
    logic [MAC_W-1:0] both  [4];
    logic [MAC_W-1:0] a_only[4];
    logic [MAC_W-1:0] silent[4];
    node_forget <= 16'd10;
    path_forget <= 16'd4;
    fresh_start();
    set_tick(SHORT_TICK);
    foreach (both[i]) both[i] = mac_in_set(i, tag++);
    foreach (a_only[i]) a_only[i] = mac_in_set(i, tag++);
    foreach (silent[i]) silent[i] = mac_in_set(i, tag++);
    for (int i = 0; i < 4; i++) begin
      learn_both(both[i], both[i]);
      learn_both(a_only[i], a_only[i]);
      learn_both(silent[i], silent[i]);
    end
    for (int t = 0; t < 12; t++) begin
      wait_ticks(1);
      for (int i = 0; i < 4; i++) begin
        learn_both(both[i], both[i]);
        learn_one(0, a_only[i], NODE_DANH, 1'b0);
      end
      if (t % 3 == 2) begin
        check_counts("aging");
        for (int i = 0; i < 4; i++) begin
          command(1'b1, 0, both[i]);
          command(1'b1, 0, a_only[i]);
          command(1'b1, 0, silent[i]);
        end
      end
    end
    if (want.lost[1] < 4 || want.removed < 4 || want.lost[0] != 0) begin
      $error("aging not exercised: lost %0d/%0d removed %0d", want.lost[0], want.lost[1],
             want.removed);
      errors++;
    end
    // Both paths of a node silent together lose no path
    wait_ticks(12);
    check_counts("aging end");
    if (ref_count() != 0 || want.lost[0] != 0) begin
      $error("after aging: %0d nodes left, %0d A paths lost", ref_count(), want.lost[0]);
      errors++;
    end
  endtask

  // A second command while BUSY is ignored, and a read right behind a learn
  // of its own entry sees the learn
  task automatic test_busy();
    logic [MAC_W-1:0] mac;
    logic [MAC_W-1:0] other;
    logic [MAC_W-1:0] neighbour;
    nt_result_t want_result;
    int busy_cycles;
    fresh_start();
    set_tick(0);
    mac   = mac_in_set(9, tag++);
    other = mac_in_set(9, tag++);
    learn_one(0, mac, NODE_DANH, 1'b0);
    learn_one(1, other, NODE_VDAN, 1'b1);
    wait_quiet();
    want_result = ref_read(1'b0, ref_find(mac), '0);
    cmd.read_index <= 1'b1;
    cmd.index      <= NODE_INDEX_W'(ref_find(mac));
    @(posedge clk);
    cmd.read_index <= 1'b0;
    cmd.read_mac   <= 1'b1;
    cmd.mac        <= other;
    @(posedge clk);
    cmd.read_mac <= 1'b0;
    busy_cycles = 0;
    while (busy && busy_cycles <= CMD_LIMIT) begin
      @(posedge clk);
      busy_cycles++;
    end
    if (result !== want_result) begin
      $error("command while BUSY changed the result");
      errors++;
    end
    repeat (40) begin
      @(posedge clk);
      if (busy) begin
        $error("second BUSY period from an ignored command");
        errors++;
        break;
      end
    end
    // Reads right behind learns of the same set (forward from stage 5) and
    // behind a learn of another set (merge from stage 6)
    neighbour = mac_in_set(10, tag++);
    for (int i = 0; i < 8; i++) begin
      learn_one(i % 2, mac, random_type(), bit'(i % 3 == 0));
      command(1'b1, 0, mac, 1'b0);
      learn_both(mac, other);
      command(1'b0, ref_find(other), '0, 1'b0);
      learn_both(mac, neighbour);
      command(1'b1, 0, mac, 1'b0);
      learn_both(neighbour, other);
      command(1'b0, ref_find(other), '0, 1'b0);
    end
  endtask

  // Learns strobed during the reset clear are dropped
  task automatic test_clear();
    int busy_cycles;
    set_tick(0);
    for (int i = 0; i < 10; i++) learn_one(i % 2, random_mac(), NODE_DANH, 1'b0);
    check_counts("before clear");
    reset_dut(1);
    ev_zero(got);
    ev_zero(want);
    busy_cycles = 0;
    while (busy) begin
      learn_valid <= 2'b11;
      learn[0]    <= '{mac: random_mac(), node_type: NODE_DANH, sup: 1'b0};
      learn[1]    <= '{mac: random_mac(), node_type: NODE_DANP, sup: 1'b0};
      @(posedge clk);
      busy_cycles++;
      if (busy_cycles > 200) break;
    end
    learn_valid <= '0;
    if (busy_cycles < NODE_SETS - 2 || busy_cycles > NODE_SETS + 4) begin
      $error("reset clear busy for %0d cycles", busy_cycles);
      errors++;
    end
    last_learn_cycle[0] = cycle;
    last_learn_cycle[1] = cycle;
    check_counts("after clear");
    if (ref_count() > NUM_RING) begin
      $error("%0d nodes learned during the reset clear", ref_count());
      errors++;
    end
    read_all();
    learn_one(0, random_mac(), NODE_DANH, 1'b0);
    check_counts("learn after clear");
  endtask

  logic [NODE_TICK_W-1:0] cap_now;

  // Ages beyond 2^16 ticks: the tick count is moved forward three times by force,
  // with a scan between, while path A stays alive and path B is silent
  task automatic test_cap();
    logic [MAC_W-1:0] mac;
    node_forget <= 16'd65535;
    path_forget <= 16'd65535;
    fresh_start();
    set_tick(SHORT_TICK);
    mac = mac_in_set(33, tag++);
    learn_both(mac, mac);
    for (int jump = 0; jump < 3; jump++) begin
      wait_ticks(1);
      wait_quiet();
      @(posedge clk);
      cap_now = u_dut.now_r + 17'd65000;
      force u_dut.now_r = cap_now;
      @(posedge clk);
      release u_dut.now_r;
      now_ticks += 65000;
      learn_one(0, mac, NODE_DANH, 1'b0);
      wait_ticks(2);
      command(1'b1, 0, mac);
    end
    path_forget <= 16'd2;
    node_forget <= 16'd3;
    wait_ticks(6);
    check_counts("cap");
    command(1'b1, 0, mac);
    if (want.removed == 0 || want.lost[1] == 0) begin
      $error("cap not exercised");
      errors++;
    end
  endtask

  // Random learns, ticks and reads against the reference table
  task automatic test_random();
    logic [MAC_W-1:0] pool[$];
    int count;
    int choice;
    if (!$value$plusargs("COUNT=%d", count)) count = 600;
    node_forget <= 16'(4 + $urandom_range(6));
    path_forget <= 16'(1 + $urandom_range(3));
    fresh_start();
    set_tick(SHORT_TICK);
    for (int i = 0; i < 48; i++) pool.push_back(mac_in_set($urandom_range(7), tag++));
    for (int i = 0; i < 16; i++) pool.push_back(random_mac());
    for (int n = 0; n < count; n++) begin
      choice = $urandom_range(99);
      if (choice < 55) begin
        learn_one($urandom_range(1), pool[$urandom_range(pool.size()-1)], random_type(),
                  bit'($urandom_range(1)));
      end else if (choice < 75) begin
        learn_both(pool[$urandom_range(pool.size()-1)], pool[$urandom_range(pool.size()-1)]);
      end else if (choice < 88) begin
        command(1'b1, 0, pool[$urandom_range(pool.size()-1)]);
      end else if (choice < 98) begin
        command(1'b0, $urandom_range(ENTRIES - 1), '0);
      end else begin
        idle($urandom_range(2000));
      end
    end
    check_counts("random");
    if (want.removed == 0 || want.full == 0 || want.lost[0] + want.lost[1] == 0) begin
      $warning("random run without removal, full set or lost path: %0d %0d %0d", want.removed,
               want.full, want.lost[0] + want.lost[1]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    string test;
    errors = 0;
    reads  = 0;
    cycle  = 0;
    tag    = 1;
    ev_zero(got);
    ev_zero(want);
    last_learn_cycle[0] = -LEARN_SPACING;
    last_learn_cycle[1] = -LEARN_SPACING;
    learn               = '0;
    learn_valid         = '0;
    cmd                 = '0;
    tick_cycles         = '0;
    node_forget         = 16'd60000;
    path_forget         = 16'd6000;
    rst_n               = 1'b0;
    if (!$value$plusargs("TEST=%s", test)) test = "all";
    reset_dut(4);
    wait_clear();

    if (test == "all" || test == "nt_learn") test_learn();
    if (test == "all" || test == "nt_full") test_full();
    if (test == "all" || test == "nt_busy") test_busy();
    if (test == "all" || test == "nt_aging") test_aging();
    if (test == "all" || test == "nt_clear") test_clear();
    if (test == "all" || test == "nt_cap") test_cap();
    if (test == "all" || test == "nt_random") test_random();

    check_counts("end");
    $display(
        "tb_node_table %s: %0d reads, %0d added, %0d removed, %0d full, %0d/%0d lost, %0d cycles",
        test, reads, want.added, want.removed, want.full, want.lost[0], want.lost[1], cycle);
    if (reads == 0) begin
      $error("no read checked");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb_node_table failed");
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
