module tb_sup;

  import bnt_pkg::*;
  import bnt_ptp_pkg::*;

  localparam longint WATCHDOG_CYCLES = 600_000;
  localparam int TICK_CYCLES = 1024;
  localparam int BODY_BYTES = BODY_W / 8;
  localparam int START_LATENCY = 2;  // tick to request valid
  localparam int RESTART_LIMIT = 4;  // last take of a round to the own request of a waiting one
  localparam logic [MAC_W-1:0] OWN_MAC = 48'h02_00_5E_10_00_01;
  localparam logic [MAC_W-1:0] SUP_DA = 48'h01_15_4E_00_01_00;

  typedef logic [7:0] byte_t;
  typedef logic [BODY_BYTES-1:0][7:0] body_bytes_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                          clk;
  logic                          rst_n;
  logic                          sup_en;
  logic      [NODE_FORGET_W-1:0] life_check;
  mode_e                         mode;
  logic      [        MAC_W-1:0] own_mac;
  logic                          tick;
  logic                          gen_valid;
  logic                          gen_ready;
  gen_req_t                      gen_req;
  logic                          gen_open;
  logic      [     NUM_RING-1:0] egress_held;
  speed_e    [     NUM_RING-1:0] speed;
  logic      [PROXY_INDEX_W-1:0] proxy_index;
  logic                          proxy_valid;
  logic      [        MAC_W-1:0] proxy_mac;
  rx_word_t  [     NUM_RING-1:0] word;
  logic      [     NUM_RING-1:0] word_fire;
  hdr_rec_t  [     NUM_RING-1:0] hdr;
  logic      [     NUM_RING-1:0] hdr_valid;
  nt_note_t  [     NUM_RING-1:0] note;
  logic      [     NUM_RING-1:0] note_valid;
  nt_learn_t [     NUM_RING-1:0] learn;
  logic      [     NUM_RING-1:0] learn_valid;
  logic                          sup_sent;
  logic                          sup_rx;

  bnt_sup u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_sup_en     (sup_en),
      .i_life_check (life_check),
      .i_mode       (mode),
      .i_own_mac    (own_mac),
      .i_tick       (tick),
      .o_gen_valid  (gen_valid),
      .i_gen_ready  (gen_ready),
      .o_gen_req    (gen_req),
      .i_gen_open   (gen_open),
      .i_egress_held(egress_held),
      .i_speed      (speed),
      .o_proxy_index(proxy_index),
      .i_proxy_valid(proxy_valid),
      .i_proxy_mac  (proxy_mac),
      .i_word       (word),
      .i_word_fire  (word_fire),
      .i_hdr        (hdr),
      .i_hdr_valid  (hdr_valid),
      .i_note       (note),
      .i_note_valid (note_valid),
      .o_learn      (learn),
      .o_learn_valid(learn_valid),
      .o_sup_sent   (sup_sent),
      .o_sup_rx     (sup_rx)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  int     errors;
  longint cycle;

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  task automatic step(input int n = 1);
    repeat (n) @(posedge clk);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // ---------------------------------------------------------------------------
  // NODE TICK
  // ---------------------------------------------------------------------------
  bit     tick_on;
  int     tick_count;
  longint tick_q     [$];

  always @(posedge clk) begin
    if (!rst_n || !tick_on) begin
      tick       <= 1'b0;
      tick_count <= 0;
    end else begin
      tick       <= tick_count == TICK_CYCLES - 1;
      tick_count <= (tick_count == TICK_CYCLES - 1) ? 0 : tick_count + 1;
      if (tick) begin
        tick_q.push_back(cycle);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PROXY TABLE
  // ---------------------------------------------------------------------------
  // Registered read: the answer belongs to the index of the previous cycle.
  bit               table_valid[PROXY_ENTRIES];
  logic [MAC_W-1:0] table_mac  [PROXY_ENTRIES];

  always @(posedge clk) begin
    proxy_valid <= table_valid[proxy_index];
    proxy_mac   <= table_mac[proxy_index];
  end

  function automatic void fill_table(input int count, input bit edges);
    int placed;
    for (int e = 0; e < PROXY_ENTRIES; e++) begin
      table_valid[e] = 1'b0;
      table_mac[e]   = {8'h0A, 8'(e), $urandom()};
    end
    placed = 0;
    if (edges && count >= 4) begin
      foreach (table_valid[e]) begin
        if (e inside {0, 1, PROXY_ENTRIES - 1}) begin
          table_valid[e] = 1'b1;
          placed++;
        end
      end
    end
    while (placed < count) begin
      int e = $urandom_range(PROXY_ENTRIES - 1);
      if (!table_valid[e]) begin
        table_valid[e] = 1'b1;
        placed++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // GENERATOR
  // ---------------------------------------------------------------------------
  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_SLOW
  } ready_mode_e;

  typedef struct {
    longint   cycle;
    gen_req_t req;
  } take_t;

  typedef struct {
    longint start;  // first cycle the own request is valid
    mode_e  mode;
    int     first;  // index of its first take
  } round_t;

  ready_mode_e ready_mode;
  int          ready_percent;
  int          slow_gap;
  longint      last_take;
  take_t       take_q                                              [$];
  round_t      round_q                                             [$];
  int          sent_count;
  int          reset_take;  // first take since the last core reset
  bit          held_r;
  gen_req_t    held_req_r;

  function automatic logic [MAC_W-1:0] mac_a_of(input gen_req_t req);
    return req.body[BODY_W-1-6*8-:MAC_W];
  endfunction

  always @(posedge clk) begin
    if (sup_sent) begin
      sent_count++;
    end
    if (!rst_n) begin
      gen_ready <= 1'b0;
      held_r    <= 1'b0;
      last_take <= 0;
    end else begin
      if (held_r) begin
        check(gen_valid && gen_req == held_req_r, "held supervision request changed or left");
      end
      if (gen_valid && !held_r && mac_a_of(gen_req) == own_mac) begin
        round_q.push_back('{start: cycle, mode: mode, first: take_q.size()});
      end
      if (gen_valid && gen_ready) begin
        take_q.push_back('{cycle: cycle, req: gen_req});
        last_take <= cycle;
      end
      held_r     <= gen_valid && !gen_ready;
      held_req_r <= gen_req;
      unique case (ready_mode)
        READY_ALWAYS: gen_ready <= 1'b1;
        READY_RANDOM: gen_ready <= $urandom_range(99) < ready_percent;
        default: gen_ready <= cycle - last_take >= slow_gap && !(gen_valid && gen_ready);
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // PACING HOLDS
  // ---------------------------------------------------------------------------
  // As in the node, the generator's hold rises in the cycle after a take and stays for a
  // random time. Short random holds of A and B stand for copies still queued, and a
  // port can be held for good.
  bit                pace_on;
  bit [NUM_RING-1:0] stuck;
  bit                random_holds;
  int                open_left;
  bit                open_prev_r;  // generator hold in the previous cycle
  bit                valid_prev_r;
  int                paced_loads;

  always @(posedge clk) begin
    if (!rst_n || !pace_on) begin
      gen_open    <= 1'b0;
      egress_held <= stuck;
      open_left   <= 0;
    end else begin
      if (gen_valid && gen_ready) begin
        gen_open  <= 1'b1;
        open_left <= $urandom_range(200, 1);
      end else if (open_left > 1) begin
        open_left <= open_left - 1;
      end else begin
        gen_open  <= 1'b0;
        open_left <= 0;
      end
      for (int p = 0; p < NUM_RING; p++) begin
        egress_held[p] <= stuck[p] || (random_holds && ($urandom_range(99) < 30));
      end
    end
  end

  // A request after the first of a round is loaded only in a cycle without the hold.
  always @(posedge clk) begin
    if (rst_n && gen_valid && !valid_prev_r && mac_a_of(gen_req) != own_mac) begin
      check(!open_prev_r, "supervision request loaded while the generator held the last one");
      paced_loads++;
    end
    open_prev_r  <= gen_open;
    valid_prev_r <= gen_valid;
  end

  // ---------------------------------------------------------------------------
  // EXPECTED SENDING
  // ---------------------------------------------------------------------------
  function automatic body_bytes_t expected_body(input mode_e m, input logic [MAC_W-1:0] mac,
                                                input logic [SEQ_W-1:0] seq);
    body_bytes_t b;
    bit          redbox;
    redbox = m inside {MODE_HSR_SAN, MODE_HSR_PRP};
    b[19]  = 8'h00;
    b[18]  = 8'h01;
    b[17]  = seq[15:8];
    b[16]  = seq[7:0];
    b[15]  = (m == MODE_DANP) ? 8'd20 : 8'd23;
    b[14]  = 8'd6;
    for (int k = 0; k < 6; k++) begin
      b[13-k] = mac[47-8*k-:8];
      b[5-k]  = redbox ? OWN_MAC[47-8*k-:8] : 8'h00;
    end
    b[7] = redbox ? 8'd30 : 8'd0;
    b[6] = redbox ? 8'd6 : 8'd0;
    return b;
  endfunction

  // Takes [first, last) against a round of mode m; partial allows a round cut short
  function automatic void check_round(input int r, input int last, input bit partial);
    logic        [MAC_W-1:0] want  [$];
    body_bytes_t             body;
    round_t                  round;
    round = round_q[r];
    want.push_back(OWN_MAC);
    if (round.mode inside {MODE_HSR_SAN, MODE_HSR_PRP}) begin
      for (int e = 0; e < PROXY_ENTRIES; e++) begin
        if (table_valid[e]) begin
          want.push_back(table_mac[e]);
        end
      end
    end
    check(partial ? last - round.first <= want.size() : last - round.first == want.size(),
          $sformatf(
          "round %0d (mode %s) sent %0d frames, expected %0d",
          r,
          round.mode.name(),
          last - round.first,
          want.size()
          ));
    for (int t = round.first; t < last && t - round.first < want.size(); t++) begin
      gen_req_t req = take_q[t].req;
      body = expected_body(round.mode, want[t-round.first], SEQ_W'(t - reset_take));
      check(req.kind == GEN_SUPERVISION && req.egress == 3'b011, $sformatf(
            "take %0d: kind %s egress %03b", t, req.kind.name(), req.egress));
      check(req.body == body, $sformatf("take %0d: body %h, expected %h", t, req.body, body));
    end
  endfunction

  // Start cycles against the ticks, one round every l ticks from the first tick after from
  function automatic void check_starts(input int first_round, input int rounds, input longint from,
                                       input int l);
    int k = 0;
    int r = first_round;
    foreach (tick_q[i]) begin
      if (tick_q[i] > from) begin
        if (k % l == 0 && r < first_round + rounds) begin
          check(r < round_q.size() && round_q[r].start - tick_q[i] == START_LATENCY, $sformatf(
                "round %0d started at %0d, tick at %0d",
                r,
                r < round_q.size() ? round_q[r].start : -1,
                tick_q[i]
                ));
          r++;
        end
        k++;
      end
    end
    check(r == first_round + rounds && round_q.size() == first_round + rounds, $sformatf(
          "%0d rounds due and %0d sent, %0d expected",
          r - first_round,
          round_q.size() - first_round,
          rounds
          ));
  endfunction

  // On from a random point for the first due tick and two more rounds, then off
  task automatic run_window(input int l, output longint enabled);
    int ticks;
    step($urandom_range(TICK_CYCLES));
    life_check = NODE_FORGET_W'(l);
    sup_en     = 1'b1;
    enabled    = cycle;
    ticks      = tick_q.size();
    while (tick_q.size() == ticks) step();
    step(2 * l * TICK_CYCLES + TICK_CYCLES / 2);
    sup_en = 1'b0;
    wait_idle(50);
  endtask

  task automatic wait_idle(input int quiet);
    int idle = 0;
    while (idle < quiet) begin
      @(posedge clk);
      idle = (gen_valid || u_dut.u_tx.running_r) ? 0 : idle + 1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // SENDING TESTS
  // ---------------------------------------------------------------------------
  task automatic test_rounds();
    mode_e  modes   [4] = '{MODE_DANH, MODE_DANP, MODE_HSR_SAN, MODE_HSR_PRP};
    longint enabled;
    int     first;
    for (int i = 0; i < 4; i++) begin
      mode          = modes[i];
      ready_mode    = READY_RANDOM;
      ready_percent = 30 + 20 * i;
      fill_table(5 + 4 * i, i[0]);
      first = round_q.size();
      run_window(i + 1, enabled);
      check_starts(first, 3, enabled, i + 1);
      for (int r = first; r < round_q.size(); r++) begin
        check_round(r, (r + 1 < round_q.size()) ? round_q[r+1].first : take_q.size(), 1'b0);
      end
    end
  endtask

  // A full table behind a slow generator makes a round outlast several ticks. The round
  // due meanwhile starts when the running one ends.
  task automatic test_late_rounds();
    int first;
    mode       = MODE_HSR_PRP;
    life_check = 1;
    ready_mode = READY_SLOW;
    slow_gap   = 70;
    fill_table(PROXY_ENTRIES, 1'b1);
    first  = round_q.size();
    sup_en = 1'b1;
    while (round_q.size() < first + 3) step();
    step(10);
    sup_en = 1'b0;
    wait_idle(50);
    for (int r = first; r < round_q.size(); r++) begin
      check_round(r, (r + 1 < round_q.size()) ? round_q[r+1].first : take_q.size(),
                  r + 1 == round_q.size());
      if (r > first) begin
        check(round_q[r].start - take_q[round_q[r].first-1].cycle <= RESTART_LIMIT, $sformatf(
              "waiting round %0d started %0d cycles after the last take",
              r,
              round_q[r].start - take_q[round_q[r].first-1].cycle
              ));
      end
    end
  endtask

  // The mode at the start of a round decides the whole round
  task automatic test_mode_change();
    int first;
    mode       = MODE_HSR_SAN;
    life_check = 3;
    ready_mode = READY_SLOW;
    slow_gap   = 40;
    fill_table(20, 1'b1);
    first  = round_q.size();
    sup_en = 1'b1;
    while (take_q.size() < round_q[$].first + 6 || round_q.size() == first) step();
    mode = MODE_DANH;
    while (round_q.size() < first + 2) step();
    mode = MODE_DANP;
    while (round_q.size() < first + 3) step();
    step(5);
    sup_en = 1'b0;
    wait_idle(50);
    check(round_q[first].mode == MODE_HSR_SAN && round_q[first+1].mode == MODE_DANH, $sformatf(
          "rounds saw modes %s and %s", round_q[first].mode.name(), round_q[first+1].mode.name()));
    for (int r = first; r < round_q.size(); r++) begin
      check_round(r, (r + 1 < round_q.size()) ? round_q[r+1].first : take_q.size(), 1'b0);
    end
  endtask

  // SUP_EN cleared with a request held: that request goes, and nothing after it
  task automatic test_disable();
    int     first;
    int     taken;
    longint enabled;
    mode       = MODE_HSR_SAN;
    life_check = 2;
    ready_mode = READY_SLOW;
    slow_gap   = 60;
    fill_table(30, 1'b0);
    first  = round_q.size();
    sup_en = 1'b1;
    while (round_q.size() == first || take_q.size() < round_q[first].first + 4) step();
    while (!(gen_valid && !gen_ready)) step();
    sup_en = 1'b0;
    taken  = take_q.size();
    wait_idle(50);
    check(
        take_q.size() == taken + 1, $sformatf(
        "%0d requests taken after SUP_EN was cleared, expected the held one", take_q.size() - taken
        ));
    check_round(first, take_q.size(), 1'b1);
    step(3 * TICK_CYCLES);
    check(take_q.size() == taken + 1, "request after SUP_EN was cleared");

    // again on, and LIFE_CHECK 0 holds the rounds back
    life_check = 0;
    sup_en     = 1'b1;
    step(3 * TICK_CYCLES);
    check(round_q.size() == first + 1, "round sent with LIFE_CHECK 0");
    sup_en     = 1'b0;
    first      = round_q.size();
    ready_mode = READY_ALWAYS;
    run_window(2, enabled);
    check_starts(first, 3, enabled, 2);
    for (int r = first; r < round_q.size(); r++) begin
      check_round(r, (r + 1 < round_q.size()) ? round_q[r+1].first : take_q.size(), 1'b0);
    end
  endtask

  // A port held for good is waited for once, then left out until it lets go, while the
  // other port gets every frame.
  task automatic test_stuck_port();
    int     first;
    int     count;
    longint from;
    mode       = MODE_HSR_SAN;
    life_check = 1000;
    ready_mode = READY_ALWAYS;
    speed      = {SPEED_1000, SPEED_1000};
    fill_table(4, 1'b0);
    stuck        = 2'b01;
    random_holds = 1'b0;
    pace_on      = 1'b1;
    first        = take_q.size();
    from         = cycle;
    sup_en       = 1'b1;
    while (take_q.size() < first + 5) step();
    sup_en = 1'b0;
    wait_idle(50);
    check(take_q[first].req.egress == 3'b011, $sformatf(
          "own frame of the round to %03b", take_q[first].req.egress));
    check(take_q[first+1].cycle - take_q[first].cycle >= 65_536, $sformatf(
          "first frame past a stuck port after %0d cycles",
          take_q[first+1].cycle - take_q[first].cycle
          ));
    for (int t = first + 1; t < first + 5; t++) begin
      check(take_q[t].req.egress == 3'b010, $sformatf(
            "take %0d with A stuck went to %03b", t, take_q[t].req.egress));
    end
    check(
        take_q[first+4].cycle - take_q[first+1].cycle < 4 * 1_000, $sformatf(
        "frames to B alone waited on A (%0d cycles)", take_q[first+4].cycle - take_q[first+1].cycle
        ));

    // A lets go: the next round goes to both
    stuck  = 2'b00;
    count  = take_q.size();
    sup_en = 1'b1;
    while (take_q.size() < count + 5) step();
    sup_en = 1'b0;
    wait_idle(50);
    pace_on      = 1'b0;
    random_holds = 1'b1;
    for (int t = count; t < count + 5; t++) begin
      check(take_q[t].req.egress == 3'b011, $sformatf(
            "take %0d after A let go went to %03b", t, take_q[t].req.egress));
    end
  endtask

  // Paced rounds of a full table still send every entry once, in order
  task automatic test_pacing();
    int first;
    mode          = MODE_HSR_SAN;
    life_check    = 1;
    ready_mode    = READY_RANDOM;
    ready_percent = 60;
    fill_table(PROXY_ENTRIES, 1'b1);
    pace_on     = 1'b1;
    paced_loads = 0;
    first       = round_q.size();
    sup_en      = 1'b1;
    while (round_q.size() < first + 2) step();
    sup_en = 1'b0;
    wait_idle(50);
    pace_on = 1'b0;
    for (int r = first; r < round_q.size(); r++) begin
      check_round(r, (r + 1 < round_q.size()) ? round_q[r+1].first : take_q.size(),
                  r + 1 == round_q.size());
    end
    check(paced_loads >= PROXY_ENTRIES, $sformatf("%0d paced loads", paced_loads));
  endtask

  // An empty table in HSR-SAN sends the own frame only
  task automatic test_empty_table();
    int first;
    mode       = MODE_HSR_SAN;
    life_check = 1;
    ready_mode = READY_ALWAYS;
    fill_table(0, 1'b0);
    first  = round_q.size();
    sup_en = 1'b1;
    while (round_q.size() < first + 3) step();
    sup_en = 1'b0;
    wait_idle(50);
    for (int r = first; r < round_q.size(); r++) begin
      check_round(r, (r + 1 < round_q.size()) ? round_q[r+1].first : take_q.size(), 1'b0);
    end
  endtask

  // A core reset with SUP_EN held: SupSequenceNumber starts again at 0 and the first round
  // waits for the first tick after the reset
  task automatic test_reset();
    int     first;
    longint released;
    longint tick_at;
    mode       = MODE_HSR_SAN;
    life_check = 1;
    ready_mode = READY_SLOW;
    slow_gap   = 30;
    fill_table(10, 1'b1);
    first  = round_q.size();
    sup_en = 1'b1;
    while (round_q.size() == first || take_q.size() < round_q[first].first + 3) step();
    rst_n <= 1'b0;
    step(5);
    check_round(first, take_q.size(), 1'b1);
    reset_take = take_q.size();
    first      = round_q.size();
    rst_n <= 1'b1;
    released = cycle;
    while (round_q.size() < first + 2) step();
    step(10);
    sup_en = 1'b0;
    wait_idle(50);
    tick_at = -1;
    foreach (tick_q[i]) begin
      if (tick_at < 0 && tick_q[i] > released) tick_at = tick_q[i];
    end
    check(tick_at > 0 && round_q[first].start - tick_at == START_LATENCY, $sformatf(
          "first round after reset at %0d, first tick at %0d", round_q[first].start, tick_at));
    check(take_q[reset_take].cycle > tick_at, "request taken before the first tick after reset");
    for (int r = first; r < round_q.size(); r++) begin
      check_round(r, (r + 1 < round_q.size()) ? round_q[r+1].first : take_q.size(),
                  r + 1 == round_q.size());
    end
  endtask

  // ---------------------------------------------------------------------------
  // RECEIVE FRAMES
  // ---------------------------------------------------------------------------
  typedef struct {
    byte_t            bytes[$];
    bit               vlan;
    bit               hsr;
    logic [MAC_W-1:0] sa;
    nt_note_t         note;
    bit               taken;     // the forwarding engine notes it
    bit               learn;
    nt_learn_t        want;
  } frame_t;

  typedef enum int {
    RX_SUP_VALID,
    RX_SUP_BAD_TYPE,
    RX_SUP_BAD_LEN,
    RX_SUP_OWN,
    RX_PLAIN,
    RX_PLAIN_OWN
  } rx_kind_e;

  nt_learn_t learn_q   [NUM_RING] [$];
  int        sup_want;
  int        sup_seen;
  int        learn_seen[NUM_RING];

  function automatic void push_mac(ref byte_t q[$], input logic [MAC_W-1:0] mac);
    for (int k = 0; k < 6; k++) q.push_back(mac[47-8*k-:8]);
  endfunction

  function automatic frame_t make_frame(input rx_kind_e kind, input bit vlan, input bit hsr,
                                        input bit prp);
    frame_t             f;
    logic   [MAC_W-1:0] mac_a;
    logic   [MAC_W-1:0] redbox;
    byte_t              tlv1_type;
    byte_t              tlv1_len;
    byte_t              tlv2_type;
    byte_t              tlv2_len;
    bit                 sup;
    int                 len;
    int                 tlv2_pick;
    byte_t              bad_types [5] = '{8'd0, 8'd19, 8'd22, 8'd24, 8'd30};

    sup       = kind inside {RX_SUP_VALID, RX_SUP_BAD_TYPE, RX_SUP_BAD_LEN, RX_SUP_OWN};
    f.vlan    = vlan;
    f.hsr     = hsr;
    f.sa      = {8'h0C, 8'($urandom_range(255)), $urandom()};
    mac_a     = {8'h0E, 8'($urandom_range(255)), $urandom()};
    redbox    = {8'h0F, 8'($urandom_range(255)), $urandom()};
    tlv1_type = prp ? 8'($urandom_range(20, 21)) : 8'd23;
    tlv1_len  = 8'd6;
    tlv2_pick = $urandom_range(3);
    tlv2_type = 8'd0;
    tlv2_len  = 8'd0;
    unique case (tlv2_pick)
      0: ;
      1: begin
        tlv2_type = 8'd30;
        tlv2_len  = 8'd6;
        redbox    = mac_a;
      end
      2: begin
        tlv2_type = 8'd30;
        tlv2_len  = 8'd6;
      end
      default: begin
        tlv2_type = 8'd30;
        tlv2_len  = 8'($urandom_range(7, 8));
      end
    endcase
    if (kind == RX_SUP_BAD_TYPE) tlv1_type = bad_types[$urandom_range(4)];
    if (kind == RX_SUP_BAD_LEN) tlv1_len = 8'($urandom_range(1, 5));
    if (kind == RX_SUP_OWN) mac_a = OWN_MAC;
    if (kind == RX_PLAIN_OWN) f.sa = OWN_MAC;

    push_mac(f.bytes, sup ? SUP_DA | 48'($urandom_range(255)) : {8'h02, 40'($urandom())});
    push_mac(f.bytes, f.sa);
    if (vlan) begin
      f.bytes.push_back(8'h81);
      f.bytes.push_back(8'h00);
      f.bytes.push_back(8'($urandom_range(255)));
      f.bytes.push_back(8'($urandom_range(255)));
    end
    if (hsr) begin
      f.bytes.push_back(8'h89);
      f.bytes.push_back(8'h2F);
      f.bytes.push_back(8'($urandom_range(1)) << 4);
      f.bytes.push_back(8'h00);
      f.bytes.push_back(8'($urandom_range(255)));
      f.bytes.push_back(8'($urandom_range(255)));
    end
    f.bytes.push_back(sup ? 8'h88 : 8'h08);
    f.bytes.push_back(sup ? 8'hFB : 8'h00);
    if (sup) begin
      f.bytes.push_back(8'h00);
      f.bytes.push_back(8'h01);
      f.bytes.push_back(8'($urandom_range(255)));
      f.bytes.push_back(8'($urandom_range(255)));
      f.bytes.push_back(tlv1_type);
      f.bytes.push_back(tlv1_len);
      push_mac(f.bytes, mac_a);
      f.bytes.push_back(tlv2_type);
      f.bytes.push_back(tlv2_len);
      push_mac(f.bytes, redbox);
    end
    len = $urandom_range(2) == 0 ? $urandom_range(61, 300) : 60;
    while (f.bytes.size() < len - (prp ? RCT_BYTES : 0)) f.bytes.push_back(8'($urandom_range(255)));
    if (prp) begin
      f.bytes.push_back(8'($urandom_range(255)));
      f.bytes.push_back(8'($urandom_range(255)));
      f.bytes.push_back(8'hA0);
      f.bytes.push_back(8'h00);
      f.bytes.push_back(8'h88);
      f.bytes.push_back(8'hFB);
    end

    f.note.sa  = f.sa;
    f.note.prp = prp;
    f.note.sup = sup;
    f.taken    = $urandom_range(9) != 0;

    // Expected learn from the node table rules
    if (sup && tlv1_type inside {8'd20, 8'd21, 8'd23} && tlv1_len == 8'd6) begin
      f.want.mac = mac_a;
      f.want.sup = 1'b1;
      if (tlv2_type == 8'd30 && tlv2_len == 8'd6) begin
        f.want.node_type = (redbox == mac_a) ? NODE_REDBOX : NODE_VDAN;
      end else begin
        f.want.node_type = (tlv1_type == 8'd23) ? NODE_DANH : NODE_DANP;
      end
    end else begin
      f.want.mac       = f.sa;
      f.want.sup       = 1'b0;
      f.want.node_type = prp ? NODE_DANP : NODE_DANH;
    end
    f.learn = f.taken && f.want.mac != OWN_MAC;
    return f;
  endfunction

  // Header record in the gap after the word that completes the tags, or later; the
  // fields that decide the body offset may come after the body words have passed.
  task automatic drive_frame(input int p, input frame_t f, input int gap, input int note_delay,
                             input bit late_header);
    int words = (f.bytes.size() + WORD_BYTES - 1) / WORD_BYTES;
    int hdr_word = (f.vlan || f.hsr) ? 2 : 1;
    if (late_header) hdr_word = words - 2;
    for (int w = 0; w < words; w++) begin
      rx_word_t value = '0;
      for (int k = 0; k < WORD_BYTES; k++) begin
        if (w * WORD_BYTES + k < f.bytes.size()) begin
          value.data[8*k+:8] = f.bytes[w*WORD_BYTES+k];
        end
      end
      value.sof    = w == 0;
      value.eof    = w == words - 1;
      value.nbytes = (w == words - 1) ? NBYTES_W'(f.bytes.size() - w * WORD_BYTES) : 4'd8;
      word[p]      <= value;
      word_fire[p] <= 1'b1;
      @(posedge clk);
      word_fire[p] <= 1'b0;
      word[p]      <= '0;
      if (w == hdr_word) begin
        hdr_rec_t record = '0;
        record.port = port_e'(p);
        record.sa   = f.sa;
        record.vlan = f.vlan;
        record.hsr  = f.hsr;
        record.cls  = f.note.sup ? CLASS_SUPERVISION : CLASS_PLAIN;
        hdr[p]       <= record;
        hdr_valid[p] <= 1'b1;
        @(posedge clk);
        hdr_valid[p] <= 1'b0;
        step(gap - 2);
      end else if (w != words - 1) begin
        step(gap - 1);
      end
    end
    if (f.taken) begin
      fork
        begin
          step(note_delay - 1);
          note[p]       <= f.note;
          note_valid[p] <= 1'b1;
          if (f.learn) begin
            learn_q[p].push_back(f.want);
            sup_want += f.want.sup;
          end
          @(posedge clk);
          note_valid[p] <= 1'b0;
        end
      join_none
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_RING; p++) begin
        if (learn_valid[p]) begin
          learn_seen[p]++;
          if (learn_q[p].size() == 0) begin
            check(1'b0, $sformatf("port %0d learned %h without a note", p, learn[p].mac));
          end else begin
            nt_learn_t want;
            want = learn_q[p].pop_front();
            check(learn[p] == want, $sformatf(
                  "port %0d learned mac %h type %s sup %0b, expected %h %s %0b",
                  p,
                  learn[p].mac,
                  learn[p].node_type.name(),
                  learn[p].sup,
                  want.mac,
                  want.node_type.name(),
                  want.sup
                  ));
          end
        end
      end
      if (sup_rx) begin
        sup_seen++;
      end
    end
  end

  function automatic rx_kind_e pick_kind();
    int roll = $urandom_range(99);
    if (roll < 40) return RX_SUP_VALID;
    if (roll < 52) return RX_SUP_BAD_TYPE;
    if (roll < 62) return RX_SUP_BAD_LEN;
    if (roll < 68) return RX_SUP_OWN;
    if (roll < 94) return RX_PLAIN;
    return RX_PLAIN_OWN;
  endfunction

  // Every tag combination on one port with random timing
  task automatic run_port(input int p, input int frames);
    for (int i = 0; i < frames; i++) begin
      bit     vlan = i[0];
      bit     hsr = i[1];
      frame_t f = make_frame(pick_kind(), vlan, hsr, !hsr && $urandom_range(1));
      drive_frame(p, f, $urandom_range(4, 9), $urandom_range(2, 20), $urandom_range(3) == 0);
      step($urandom_range(1, 12));
    end
  endtask

  task automatic test_receive();
    fork
      run_port(0, 120);
      run_port(1, 120);
    join
    step(40);
    for (int p = 0; p < NUM_RING; p++) begin
      check(learn_q[p].size() == 0, $sformatf("port %0d: %0d learns missing", p, learn_q[p].size()
            ));
    end
    check(sup_seen == sup_want, $sformatf("SUP_RX counted %0d, expected %0d", sup_seen, sup_want));
  endtask

  // Both ports in lockstep: learns and SUP_RX strobes in the same cycles
  task automatic test_receive_lockstep();
    for (int i = 0; i < 24; i++) begin
      bit     vlan = i[1];
      bit     hsr = i[2];
      frame_t f           [NUM_RING];
      for (int p = 0; p < NUM_RING; p++) begin
        f[p] = make_frame(i[0] ? RX_SUP_VALID : pick_kind(), vlan, hsr, 1'b0);
        f[p].taken = 1'b1;
        f[p].learn = f[p].want.mac != OWN_MAC;
      end
      while (f[1].bytes.size() < f[0].bytes.size()) f[1].bytes.push_back(8'h00);
      while (f[0].bytes.size() < f[1].bytes.size()) f[0].bytes.push_back(8'h00);
      fork
        drive_frame(0, f[0], 4, 5, 1'b0);
        drive_frame(1, f[1], 4, 5, 1'b0);
      join
      step(6);
    end
    step(40);
    for (int p = 0; p < NUM_RING; p++) begin
      check(learn_q[p].size() == 0, $sformatf("port %0d: %0d learns missing", p, learn_q[p].size()
            ));
    end
    check(sup_seen == sup_want, $sformatf("SUP_RX counted %0d, expected %0d", sup_seen, sup_want));
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  string test;

  initial begin
    errors        = 0;
    rst_n         = 1'b0;
    sup_en        = 1'b0;
    life_check    = '0;
    mode          = MODE_DANH;
    own_mac       = OWN_MAC;
    tick_on       = 1'b0;
    ready_mode    = READY_ALWAYS;
    ready_percent = 100;
    slow_gap      = 0;
    word          = '0;
    word_fire     = '0;
    hdr           = '0;
    hdr_valid     = '0;
    note          = '0;
    note_valid    = '0;
    sent_count    = 0;
    reset_take    = 0;
    cycle         = 0;
    sup_want      = 0;
    sup_seen      = 0;
    speed         = {SPEED_1000, SPEED_1000};
    stuck         = '0;
    random_holds  = 1'b1;
    fill_table(0, 1'b0);
    if (!$value$plusargs("TEST=%s", test)) test = "all";
    step(5);
    rst_n = 1'b1;
    step(5);
    tick_on = 1'b1;

    if (test inside {"all", "send"}) begin
      test_rounds();
      test_late_rounds();
      test_mode_change();
      test_disable();
      test_empty_table();
      test_pacing();
      test_stuck_port();
      test_reset();
      check(sent_count == take_q.size(), $sformatf(
            "SUP_SENT counted %0d, %0d taken", sent_count, take_q.size()));
      $display("sending: %0d rounds, %0d frames", round_q.size(), take_q.size());
    end
    if (test inside {"all", "receive"}) begin
      test_receive();
      test_receive_lockstep();
      $display("receiving: %0d and %0d learns, %0d SUP_RX", learn_seen[0], learn_seen[1], sup_seen);
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
