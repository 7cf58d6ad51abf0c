const
  WAYS: 2;
  SETS: 2;
  KEYS: 3;
  BITS: 2;
  AGE_PERIOD: 4;         -- two-bit age stamp
  AGE_HALF: 2;
  SCRUB_PER_TICK: 2;     -- scrub visits owed per tick
  SCRUB_STEAL: 3;        -- debt at which the scrub takes the request slot
  DEBT_MAX: 6;
  TICK_MIN: 4;           -- cycles between ticks, at least 2 x SCRUB_PER_TICK
  TICK_MAX: 6;
  FIFO_DEPTH: 3;
  FORGET: 2;             -- forget time in ticks, also run with 1 and 3

type
  way_t: 0..WAYS-1;
  set_t: 0..SETS-1;
  key_t: 0..KEYS-1;
  bit_t: 0..BITS-1;
  stamp_t: 0..AGE_PERIOD-1;
  req_e: enum { NONE, SET_A, SET_D, CLEAR_A };  -- fwd_a and deliv stand for the bits
  bits_t: array [bit_t] of boolean;
  op_e: enum { OP_SET, OP_CLEAR };
  kind_e: enum { REQ, SCRUB };

  entry_t: record
    valid: boolean;
    key: key_t;
    bits: bits_t;
    stamp: stamp_t;
  end;

  ref_entry_t: record
    valid: boolean;
    key: key_t;
    bits: bits_t;
    age: 0..AGE_HALF-1;
  end;

  op_t: record
    valid: boolean;
    kind: kind_e;
    key: key_t;
    op: op_e;
    mask: bits_t;
    now: stamp_t;
    index: array [way_t] of set_t;
  end;

  rsp_t: record
    hit: boolean;
    bits: bits_t;
  end;

var
  ram: array [way_t] of array [set_t] of entry_t;
  table: array [way_t] of array [set_t] of ref_entry_t;  -- sequential table
  now: stamp_t;
  tick_gap: 0..TICK_MAX-1;
  phase: boolean;             -- true in the cycle of the ram read
  s1: op_t;                   -- read slot
  s2: op_t;                   -- compare
  s2_data: array [way_t] of entry_t;
  s3: op_t;                   -- decide
  s3_data: array [way_t] of entry_t;
  s4_we: array [way_t] of boolean;  -- write slot
  s4_index: array [way_t] of set_t;
  s4_data: entry_t;
  rsp_valid: boolean;
  rsp: rsp_t;
  expect: array [0..FIFO_DEPTH-1] of rsp_t;
  expect_used: 0..FIFO_DEPTH;
  scrub_ptr: set_t;
  debt: 0..DEBT_MAX;
  flush_busy: boolean;
  flush_ptr: set_t;

-- HASH
-- Keys 0 and 2 meet in way 0, keys 1 and 2 in way 1.

function hash(w: way_t; k: key_t): set_t;
begin
  if w = 0 then
    return k % 2;
  else
    if k = 0 then return 0; else return 1; end;
  end;
end;

function limit(): stamp_t;
begin
  if FORGET < AGE_HALF then return FORGET; else return AGE_HALF; end;
end;

function age_of(n: stamp_t; s: stamp_t): stamp_t;
begin
  return (n + AGE_PERIOD - s) % AGE_PERIOD;
end;

function live(e: entry_t; n: stamp_t): boolean;
begin
  return e.valid & age_of(n, e.stamp) < limit();
end;

procedure clear_entry(var e: entry_t);
begin
  e.valid := false;
  undefine e.key;
  undefine e.bits;
  undefine e.stamp;
end;

procedure clear_op(var o: op_t);
begin
  o.valid := false;
  undefine o.kind;
  undefine o.key;
  undefine o.op;
  undefine o.mask;
  undefine o.now;
  undefine o.index;
end;

-- SEQUENTIAL TABLE

procedure table_tick();
begin
  for w: way_t do
    for s: set_t do
      if table[w][s].valid then
        if table[w][s].age + 1 >= limit() then
          table[w][s].valid := false;
          undefine table[w][s].key;
          undefine table[w][s].bits;
          undefine table[w][s].age;
        else
          table[w][s].age := table[w][s].age + 1;
        end;
      end;
    end;
  end;
end;

procedure table_clear();
begin
  for w: way_t do
    for s: set_t do
      table[w][s].valid := false;
      undefine table[w][s].key;
      undefine table[w][s].bits;
      undefine table[w][s].age;
    end;
  end;
end;

procedure table_access(k: key_t; op: op_e; mask: bits_t);
var hit: boolean;
var hw: way_t;
var victim: way_t;
var found_free: boolean;
var r: rsp_t;
begin
  hit := false;
  for w: way_t do
    if table[w][hash(w, k)].valid then
      if table[w][hash(w, k)].key = k then
        if hit then
          error "sequential table holds a key twice";
        end;
        hit := true;
        hw := w;
      end;
    end;
  end;
  r.hit := hit;
  for b: bit_t do
    r.bits[b] := hit & table[hw][hash(hw, k)].bits[b];
  end;
  if hit then
    for b: bit_t do
      if mask[b] then
        table[hw][hash(hw, k)].bits[b] := op = OP_SET;
      end;
    end;
  elsif op = OP_SET then
    -- first free way, else the oldest, lowest way on a tie
    found_free := false;
    victim := 0;
    for w: way_t do
      if !found_free & !table[w][hash(w, k)].valid then
        found_free := true;
        victim := w;
      end;
    end;
    if !found_free then
      for w: way_t do
        if table[w][hash(w, k)].age > table[victim][hash(victim, k)].age then
          victim := w;
        end;
      end;
    end;
    table[victim][hash(victim, k)].valid := true;
    table[victim][hash(victim, k)].key := k;
    table[victim][hash(victim, k)].bits := mask;
    table[victim][hash(victim, k)].age := 0;
  end;
  if expect_used = FIFO_DEPTH then
    error "expected response queue overflow";
  end;
  expect[expect_used] := r;
  expect_used := expect_used + 1;
end;

-- PIPELINE STAGES

procedure decide();
var hit: boolean;
var hw: way_t;
var victim: way_t;
var found_free: boolean;
var entry: entry_t;
begin
  for w: way_t do
    s4_we[w] := false;
    if s3.valid then
      s4_index[w] := s3.index[w];
    end;
  end;
  clear_entry(s4_data);
  rsp_valid := false;
  undefine rsp;
  if s3.valid & s3.kind = SCRUB then
    for w: way_t do
      s4_we[w] := s3_data[w].valid & !live(s3_data[w], s3.now);
    end;
  elsif s3.valid then
    hit := false;
    for w: way_t do
      if live(s3_data[w], s3.now) then
        if s3_data[w].key = s3.key then
          if hit then
            error "key held in two ways";
          end;
          hit := true;
          hw := w;
        end;
      end;
    end;
    rsp_valid := true;
    rsp.hit := hit;
    for b: bit_t do
      rsp.bits[b] := hit & s3_data[hw].bits[b];
    end;
    if hit then
      entry := s3_data[hw];
      for b: bit_t do
        if s3.mask[b] then
          entry.bits[b] := s3.op = OP_SET;
        end;
      end;
      s4_we[hw] := true;
      s4_data := entry;
    elsif s3.op = OP_SET then
      found_free := false;
      victim := 0;
      for w: way_t do
        if !found_free & !live(s3_data[w], s3.now) then
          found_free := true;
          victim := w;
        end;
      end;
      if !found_free then
        for w: way_t do
          if age_of(s3.now, s3_data[w].stamp) > age_of(s3.now, s3_data[victim].stamp) then
            victim := w;
          end;
        end;
      end;
      s4_we[victim] := true;
      s4_data.valid := true;
      s4_data.key := s3.key;
      s4_data.bits := s3.mask;
      s4_data.stamp := s3.now;
    end;
  end;
  for w: way_t do
    if !s4_we[w] then
      undefine s4_index[w];
    end;
  end;
end;

procedure compare(we: array [way_t] of boolean; index: array [way_t] of set_t; data: entry_t);
begin
  s3 := s2;
  for w: way_t do
    s3_data[w] := s2_data[w];
    -- same-set bypass from the write in this cycle
    if s2.valid & we[w] then
      if index[w] = s2.index[w] then
        s3_data[w] := data;
      end;
    end;
    if !s2.valid then
      clear_entry(s3_data[w]);
    end;
  end;
end;

procedure read_ram();
begin
  s2 := s1;
  for w: way_t do
    if s1.valid then
      s2_data[w] := ram[w][s1.index[w]];
    else
      clear_entry(s2_data[w]);
    end;
  end;
end;

procedure write_ram();
begin
  for w: way_t do
    if s4_we[w] then
      if s4_data.valid then
        ram[w][s4_index[w]] := s4_data;
      else
        clear_entry(ram[w][s4_index[w]]);
      end;
    end;
  end;
end;

function pipe_empty(): boolean;
begin
  return !s1.valid & !s2.valid & !s3.valid
         & forall w: way_t do !s4_we[w] end & !rsp_valid;
end;

procedure reset_pipe();
begin
  phase := false;
  clear_op(s1);
  clear_op(s2);
  clear_op(s3);
  for w: way_t do
    clear_entry(s2_data[w]);
    clear_entry(s3_data[w]);
    s4_we[w] := false;
    undefine s4_index[w];
  end;
  clear_entry(s4_data);
  rsp_valid := false;
  undefine rsp;
  for i: 0..FIFO_DEPTH-1 do
    undefine expect[i];
  end;
  expect_used := 0;
  now := 0;
  tick_gap := 0;
  scrub_ptr := 0;
  debt := 0;
  flush_busy := true;
  flush_ptr := 0;
  table_clear();
end;

-- CLOCK

ruleset r: req_e; k: key_t; tick: boolean do
  rule "clock"
    (r != NONE | k = 0)
    & (tick -> tick_gap >= TICK_MIN - 1)
    & (!tick -> tick_gap < TICK_MAX - 1)
  ==>
  var take: boolean;
  var op: op_e;
  var ready: boolean;
  var scrub: boolean;
  var mask: bits_t;
  var we: array [way_t] of boolean;
  var index: array [way_t] of set_t;
  var data: entry_t;
  begin
    take := r != NONE;
    mask[0] := r = SET_A | r = CLEAR_A;
    mask[1] := r = SET_D;
    if r = CLEAR_A then op := OP_CLEAR; else op := OP_SET; end;

    -- response check
    if rsp_valid then
      if expect_used = 0 then
        error "response without a request";
      end;
      if rsp.hit != expect[0].hit then
        error "hit differs from the sequential table";
      end;
      for b: bit_t do
        if rsp.bits[b] != expect[0].bits[b] then
          error "old bits differ from the sequential table";
        end;
      end;
      for i: 0..FIFO_DEPTH-2 do
        if i + 1 < expect_used then
          expect[i] := expect[i + 1];
        end;
      end;
      expect_used := expect_used - 1;
      undefine expect[expect_used];
    end;

    -- slot owner
    ready := !phase & !flush_busy & debt < SCRUB_STEAL;
    scrub := !phase & !flush_busy & !(ready & take) & debt > 0;
    if s1.valid & exists w: way_t do s4_we[w] end then
      error "ram read and write in one cycle";
    end;

    -- ram, then stages back to front
    write_ram();
    we := s4_we;
    index := s4_index;
    data := s4_data;
    if flush_busy & pipe_empty() then
      for w: way_t do
        clear_entry(ram[w][flush_ptr]);
      end;
      if flush_ptr = SETS - 1 then
        flush_busy := false;
        flush_ptr := 0;
      else
        flush_ptr := flush_ptr + 1;
      end;
    end;
    decide();
    compare(we, index, data);
    read_ram();
    clear_op(s1);
    if ready & take then
      table_access(k, op, mask);
      s1.valid := true;
      s1.kind := REQ;
      s1.key := k;
      s1.op := op;
      s1.mask := mask;
      s1.now := now;
      for w: way_t do
        s1.index[w] := hash(w, k);
      end;
    elsif scrub then
      s1.valid := true;
      s1.kind := SCRUB;
      s1.now := now;
      for w: way_t do
        s1.index[w] := scrub_ptr;
      end;
      scrub_ptr := (scrub_ptr + 1) % SETS;
      debt := debt - 1;
    end;
    phase := !phase;

    -- age tick
    if tick then
      now := (now + 1) % AGE_PERIOD;
      tick_gap := 0;
      if debt + SCRUB_PER_TICK > DEBT_MAX then
        error "scrub debt overflow";
      end;
      if !flush_busy then
        debt := debt + SCRUB_PER_TICK;
      end;
      table_tick();
    else
      tick_gap := tick_gap + 1;
    end;
  end;
end;

startstate
begin
  for w: way_t do
    for s: set_t do
      clear_entry(ram[w][s]);
    end;
  end;
  reset_pipe();
end;

-- PROPERTIES

invariant "one key in at most one live way"
  forall k: key_t do
    !(live(ram[0][hash(0, k)], now) & live(ram[1][hash(1, k)], now)
      & ram[0][hash(0, k)].key = k & ram[1][hash(1, k)].key = k)
  end;

invariant "requests in flight match expected responses"
  expect_used = (s1.valid & s1.kind = REQ ? 1 : 0)
                + (s2.valid & s2.kind = REQ ? 1 : 0)
                + (s3.valid & s3.kind = REQ ? 1 : 0)
                + (rsp_valid ? 1 : 0);
