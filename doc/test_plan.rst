==========================
Bitternut-HSR test plan
==========================

We verify the node against one C reference model, written from the
Bitternut-HSR specification and the Bitternut-HSR interface specification
by an engineer who has not read the RTL. Where the model and the RTL
disagree, the specification decides which one is fixed. Expected values come
from the model or from an independent implementation, never from the design.

Tests that exist carry the names they have in the test list and in their
testbenches. A test marked planned does not exist yet.

Strategy
========

Reference model
---------------

The model is a transaction-level C program called over DPI. For every
stimulus it predicts each egress frame byte for byte and whether it ends
good or bad, the ingress port and class that ``m_tuser_t`` carries with
every interlink delivery, and every counter at each checkpoint. Where the
specification lets an outcome go either way (its "order free" cases), the
test marks the frame and the model accepts each allowed outcome.

The PTP part of the model predicts each outgoing correctionField, the
folded two-step Syncs, the Follow_Ups of two-step egress ports, the node's
own Pdelay messages and link delay, the departure window of every
forwarded PTP frame and the ingress time fields of ``m_tuser_t``. It does
not predict IRQ_STATUS, and tests that need it read the value themselves.

Testbench tops
--------------

``tb_node``
  One node with a GMII/MII PHY model on each ring port (link cut, stopped
  clock, clock offset in ppm, ``rx_er`` and odd-nibble injection),
  AXI4-Stream models on both interlink directions with random
  backpressure and gaps, an AXI4-Lite model, and a scoreboard fed by the
  reference model. A test is chosen with ``+TEST``.

  A test phase ends with a drain. It waits until every predicted frame has
  left and the egress ports have been quiet for a settle time (5 us unless
  the test gives another), where a frame still on a ring port's wire
  counts as activity. Only then are the lossy predictions still waiting
  taken as tail drops. A drain that would end inside a frame is an error.

  Every test ends with one more drain, so a frame that leaves after the
  test's own last drain is still checked. The testbench first gives the
  egress ports up to 500 us to be quiet for 50 us, where a frame on a ring
  port's wire or on ``m_axis`` counts as activity. A frame with a
  prediction is then matched as usual, and a frame without one is an
  error, as is a frame still open on ``m_axis``.

``tb_ring``
  A ring of four DANH nodes and, beside it, a pair of DANP nodes joined by
  PRP LANs A and B, with a monitor on every link. Grandmaster models can
  sit behind the interlinks of nodes 0 and 4. HSR-PRP RedBoxes joining the
  ring to the LANs are planned.

``tb_clock_lan``
  The PRP pair alone, built from the same node wrapper, with each LAN a
  store-and-forward switch model that has no transparent clock. Grandmaster
  models send straight into the switch ports towards each node, so a
  grandmaster can sit on one LAN or on both. It is the small top for clock
  tests that need many milliseconds, such as the Announce receipt timeout.

``tb_quad``
  Two HSR rings of four nodes joined by two QuadBoxes. Each ring holds one
  half of each QuadBox and two DANH nodes. A QuadBox half is a node in
  HSR-PRP mode, and the two halves of one QuadBox have their interlinks
  joined back to back through a link model with a delay drawn per frame,
  random ``tready`` on the sending side and a hold input. Each direction
  of every ring link has a seeded delay of its own, so the two QuadBoxes
  inject with a skew of either sign. The halves on one ring share the NetId
  of that ring and differ in LAN_B. A monitor on every ring port keeps
  whether each frame ended good or bad. After each test the top checks
  that no {SA, sequence number} leaves a ring port twice as a good frame,
  that every good ring frame is a whole DANH frame with the sequence number
  its source gave it, that no node sends on a copy of its own injection
  that came back on its other port, that each joined interlink carries
  every DANH frame of its ring once with an RCT of the sender's LAN and the
  same sequence number, and that every DANH frame reaches each other DANH
  node exactly once. A test is chosen with ``+TEST``.

``tb_dup`` and ``tb_bqm``
  Unit testbenches of ``bnt_dup`` and ``bnt_bqm``, the two hardest units.
  Each keeps its own reference table or queue model. Everything else is
  tested at the top.

``tb_servo``
  ``bnt_servo`` alone, with the loop closed through a model of the time
  base and a drifting grandmaster, at the Sync intervals of a substation
  (see `Servo unit`_).

The testbenches use plain classes, mailboxes and tasks. Payloads are sized
and filled with ``$urandom`` from a seeded generator rather than with
``randomize()``. Every line of the test list names a test, its testbench, a
fixed seed and its plusargs, and runs in the simulator with assertions on.
Lines with ``+RANDOM_STATE`` start the design from a random two-state value
before reset. Traffic on every port is written as pcap and decoded by
tshark's HSR, PRP and PTP dissectors, which must report no malformed frame
and a consistent HSR LSDU size, except for frames the test corrupted on
purpose. A chosen set of the same tests also runs in Verilator, for
coverage (see Coverage).

Assertions
----------

Every unit carries concurrent assertions on its handshakes (stability,
valid held until fire), FIFOs (no overflow, no underflow) and invariants.
``tb_node`` adds these:

- AXI4-Stream stability on both interlink directions (``a_m_axis_hold``,
  ``a_s_axis_hold``), with ``tuser`` part of the held payload.
- ``o_s_axis_tready``, ``o_m_axis_tvalid`` and the AXI4-Lite ready signals
  low in every cycle that follows a cycle of core reset, and ``o_x_tx_en``
  low likewise after each cycle of transmit reset.
- ``o_m_axis_tvalid`` known out of reset.

Every node of ``tb_ring`` and ``tb_quad`` carries the two stability
assertions and the two core reset assertions of the interlink, and the
joined interlink model of ``tb_quad`` asserts stability on the side it
drives (``a_s_hold``).

The ``m_axis`` monitor checks SOF on first beats only, ``tuser`` 0 on later
beats, no ABORT and the ``tkeep`` rules, and the joined interlink model
checks the same on the beats it takes. ``tb_dup`` carries the first
duplicate invariant as ``a_one_win_per_window``. ``tb_ring`` and
``tb_quad`` check in their scoreboards that no HSR frame leaves a ring port
twice for one source and sequence number, and ``tb_quad`` also checks the
second invariant (no node forwards its own frame). AXI4-Lite rules on all
five channels are planned.

The properties of the formal proofs also run in simulation, as checkers
bound in from ``dv/formal/bind``. The file lists of ``tb_node`` (and so
``tb_ring`` and ``tb_quad``), ``tb_bqm``, ``tb_dup`` and ``tb_tc`` take them
in.

.. list-table::
   :header-rows: 1

   * - Checker
     - Bound into
     - Assertions
     - Runs in
   * - ``bnt_fwd_own_check``
     - ``bnt_fwd``
     - ``a_own_not_to_ring``: no reservation for A or B carries the handle
       of a frame from A or B whose SA was the own MAC, or in HSR-SAN an
       entry of the proxy node table, at its header decision
     - node tops
   * - ``bnt_fifo_order_check``
     - every ``bnt_fifo``
     - ``a_count_matches``, ``a_flags_match``, ``a_head_in_order``
       against a reference queue
     - node tops, ``tb_bqm``
   * - ``bnt_dup_once_check``
     - ``bnt_dup``
     - ``a_win_once``: a followed key wins each bit at most once until a
       clear of that bit, an age tick, a change of the forget time, a flush
       or an eviction
     - node tops, ``tb_dup``
   * - ``bnt_tc_ctx_check``
     - ``bnt_tc_ctx``
     - ``a_named_owned``, ``a_release_unkept``, ``a_take_unnamed`` and the
       proof's lemmas, with the proof's assumptions on the neighbours
       (``a_bind_own_port``, ``a_bind_handle_new``, ``a_hold_starts_owned``,
       ``a_owed_starts_owned``, ``a_wait_from_report``, ``a_view_waiting``,
       ``a_wait_while_read``)
     - node tops, ``tb_tc``

The duplicate checker follows one key at a time and lets it go at any
event that can end an entry without a clear, so it never flags an allowed
second win, and it can miss a wrong one that falls after such an event.

Sequences do not use ``or``, ``within`` or ``[->N]``, which Verilator does
not check.

Murphi models
-------------

Two small models were checked before the ``bnt_dup`` RTL was written. They
run with ``make model`` outside CI. Their contents, sizes and run times are
given in Duplicate-discard models.

``hsr_rules``
  The HSR and PRP forwarding rules for one duplicate key on a ring of three
  nodes: an HSR-PRP RedBox pair on LAN A and LAN B and an HSR node that
  injects with its own sequence number. A ring link can be cut, a RedBox
  can die in mid-frame or a LAN can lose its copy, one failure per run. A
  message that a state does not expect is an error. It checks that no good
  copy leaves a port twice, that every live destination gets the frame
  once, that no node forwards its own frame, and that the model never
  deadlocks. It leaves out other keys, aging, eviction and frame contents.
  It found the frame loss of the first bad-copy rule, which led to the hold
  rule.

``dup_pipeline``
  The ``bnt_dup`` request pipeline as built, one rule firing per core
  cycle, with alternating read and write slots, the bypass and the scrub.
  It is cut down to two skewed ways of two sets, three keys, the ``fwd_a``
  and ``deliv`` bits and a 2-bit age stamp with a forget time of two
  ticks, and the age clock ticks every four to six cycles. The flush runs
  once, after reset. A sequential table with the same allocation rule,
  updated at acceptance, predicts every response. It checks that every
  response matches, that a key lives in at most one way, that the scrub
  debt never overflows, and that the pipeline never deadlocks. A flush or
  reset in mid-traffic is left to ``dup_flush`` and ``dup_reset``.

Idle fields are undefined in both models to keep the state space small. A
model that runs past five minutes is cut down, and Duplicate-discard models
then says what it leaves out. Each counterexample becomes a directed test.

Formal proofs
-------------

SymbiYosys runs every proof and cover task with ``make formal``, outside
CI. A task passes only on a pass status, so a failed or undecided proof,
an unreached cover point or a tool error fails the target, which reports
each task's time and the wall time of the whole run. The harnesses are in
``dv/formal``, and each ``.sby`` file states the assumptions of its harness
in its comments. The front end takes immediate assertions and assumptions
only, so every property is written that way, and its concurrent form runs
in simulation (see Assertions).

.. list-table::
   :header-rows: 1

   * - Harness
     - Unit and size
     - Property
     - Proof
   * - ``fv_own_frame``
     - ``bnt_fwd`` whole, as built
     - no frame of the node's own or of a proxied source is reserved for
       a ring port, and no cut-through claim of a ring port takes a key
       that its slot, an own tail entry or its clear register holds (task
       ``cut_key``)
     - unbounded, k-induction of depth 2, each property in its own task
   * - ``fv_fifo``
     - ``bnt_fifo``, four entries of two bits, both head options
     - every accepted word leaves once and in order, and the count and
       flags follow the words held
     - unbounded, PDR
   * - ``fv_dup_once``
     - ``bnt_dup``, four sets per way, full-width keys
     - a key wins a bit at most once inside the table window without a
       clear between, and every response comes four cycles after its
       request with its tag
     - bounded at 22 cycles, six requests (unbounded proof undecided)
   * - ``fv_cell_alloc``
     - ``bnt_cell_alloc``, 16 cells, four writers
     - no cell is given to two frames, every frame is freed once after its
       last reference and gives back every cell it took, reference counts
       stay in range, and no cell leaks
     - bounded at 36 cycles (unbounded proof undecided)
   * - ``fv_node_table``
     - ``bnt_node_table`` at full size, one watched set
     - no set holds one MAC in two valid ways, and a learn or a lookup by
       MAC hits one way at most
     - unbounded, k-induction of depth 12
   * - ``fv_tc_ctx``
     - ``bnt_tc_ctx`` with its fill and read stages (``bnt_tc_ctx_fill``,
       ``bnt_tc_ctx_read``) and its store at full size (32 entries), RAM
       data free
     - no entry is handed out while it is owned or while a hold, a report,
       an owed report or a Follow_Up request can still name it, and a frame
       free hits one entry at most
     - unbounded, k-induction of depth 2

Every harness also has a cover task that reaches the case the property is
about, so no proof passes because its assumptions left nothing to check.

The duplicate table proof stays bounded (see ``fv_dup_once``).

``fv_own_frame``
  The engine runs with the reboot hold cut to two cycles and every other
  parameter as built. A frame is own when its SA equals ``OWN_MAC`` or, in
  HSR-SAN, is held by the proxy node table at its header decision. The
  harness marks each frame of A and B in the top bit of its handle and
  assumes that the mark equals that condition at the decision, so the mark
  travels with every copy. It asserts that no reservation for A or B
  carries a marked handle. An enqueue needs a reservation, so no own frame
  is enqueued to a ring port either. The assumptions are these:

  - Reset is held in the first cycle only.
  - Each ingress port takes write starts, header records and end records
    in frame order, with at most four frames open and each record naming
    its own port (the contract of the engine's own assertions).
  - Frames of C and of the generator carry no mark. Handles are otherwise
    free.
  - The queue manager answers each reservation in the next cycle, with any
    result.
  - The duplicate table answers with any bits, in request order, with at
    most eight requests in flight. Its flush busy flag is free.
  - The clock holds one parked Sync at a time and gives back the work item
    it took, whole or with every copy cleared.
  - No cut-through end is reported for C. Configuration, link state and
    every other input are free, and mode changes may come at any time.

  Lemmas in the harness tie every place a copy can wait in (the contexts,
  the cut-through and end registers of each port, the park register, the
  clock model, the issue and reservation stages and the hold slots) to the
  marks, and the pointers and counts of the ports and the result queue to
  one another. Each lemma is proved with the property. The cover task
  reaches a forwarded reservation from A and from B, an own frame decided
  on A, a proxied frame decided on B in HSR-SAN and a commit. With the
  proxy term taken out of the own-frame rule, a bounded run of the harness
  fails at cycle 13.

  The task ``cut_key`` proves under the same assumptions that a ring port's
  cut-through claim never takes a key still owed there. Its lemmas follow
  the cut-through copy from the header decision through the issue and
  reservation stages to its claim, and replace the mark lemmas, which
  together with them took the induction from under a minute to about four.
  The cover task also reaches a claim on each ring port and a header
  decision of A that meets an owed key. On the forwarding engine before
  the key check at the decision, a bounded run of the task fails at cycle
  12.

``fv_fifo``
  One word, pushed at a free moment with a free value, is followed to the
  head. The users keep to the FIFO's contract of no push into a full FIFO
  without a pop and no pop from an empty one. A clear may come at any time.

``fv_dup_once``
  ``bnt_dup`` runs alone. Reset is held in the first cycle only, and no
  flush follows the one after it. The requests use at most four keys,
  chosen freely in the first cycle, and the age clock is stopped with a
  forget time that is free but never zero, so no entry ages and none is
  evicted. For one key and one bit, both chosen freely, a test-and-set
  finds the bit clear at most once unless a test-and-clear of that bit was
  answered in between. The harness follows its requests in a delay line,
  so it also asserts that every response comes four cycles after its
  request and carries its tag. The cover task reaches a copy that finds
  the bit set at cycle 13 and a second win after a clear at cycle 15. In
  simulation the property runs as ``a_win_once`` of
  ``bnt_dup_once_check``, and the latency and tag as the unit's own
  ``a_response_latency``.

  The proof is bounded at 22 cycles. The flush after reset ends at cycle
  6, and requests are accepted from cycle 7 on, one every other cycle, so
  the bound holds six requests with their responses. We take that to be
  enough for these reasons:

  - Nothing leaves the table, because nothing ages, nothing is evicted
    and no second flush comes. Any table the harness can reach is
    therefore built again by at most four requests, one allocation per
    key in the order of the first, each with the final bits as its mask.
  - A request reads its ways one cycle after acceptance and writes them
    four cycles after, so it overlaps only the request just before it,
    which the bypass covers. A fault there lets a request miss the update
    of that one request.
  - A missed update harms the watched key only when it is the key's own
    win or allocation. If the request that misses it is on the watched key,
    it wins again at once, after at most four requests that build the
    table and the win. If it is on another key and takes the new entry's
    way, the next request on the watched key wins again, after at most
    three requests for the other keys. Both need six requests, and idle
    cycles change nothing while the age clock is stopped.

  On the shared machine, ``make formal-dup_once`` passed in 116 to 148
  seconds and ``make formal-dup_cover`` in 14 to 18. The same task at 24
  cycles (seven requests) was still on its last cycle after six minutes,
  which is why we keep the shorter bound. With the bypass taken out of a
  copy of the unit, the bounded task fails at cycle 13.

  We also tried an unbounded proof. The harness was given lemmas that tie
  the table (every entry at its own set, no key in two ways, a won bit
  set), the pipeline stages, the words read and decided on and the delay
  line to one another, with the RAM wrapper replaced by the flat stand-in
  of ``fv_cell_alloc`` so that every entry could be read. With them,
  k-induction of depth 3 was still undecided after 9 minutes with
  Bitwuzla and 5 with Yices, and ABC PDR had not closed after 11 minutes.
  With the table lemmas alone, k-induction of depth 8 was undecided after
  13 minutes, and PDR left the property and three lemmas open after 6
  minutes. These runs shared the machine with other jobs, and none of
  them is kept.

``fv_node_table``
  The RAM wrapper is replaced by a model that keeps one set, chosen freely in
  the first cycle and held, and returns free data for every other set. The
  pipeline merges and forwards only between operations on one set, so
  nothing the watched set holds can come from another. Reset is held in the
  first cycle only, and a port strobes a learn only once its previous learn
  has been taken (the unit's ``a_learn_spacing``). MACs, node types,
  commands, the tick period and both forget times are free. The RAM holds
  stale data after a reset until the clear has passed the watched set, so
  the properties hold from then on. They are checked on the stored set, on
  every write of it and at every decision on it, with lemmas on the sets in
  the hold stages. The cover task reaches a learn that hits in a set with
  two valid ways, after the clear, at cycle 76. With the hit taken out of
  the choice of the learned way, or the match of one way cut, the induction
  fails. Its concurrent form in simulation is the unit's own
  ``a_set_unique`` and ``a_one_hit``.

``fv_tc_ctx``
  The context table runs with its store at full size (32 entries). The RAM
  wrapper is replaced by a model whose read data is free, because no control
  state of the table depends on the data. The harness asserts in immediate
  form that a refill picks an unallocated entry, that a take picks an
  allocated entry that is not owned and that nothing names, and that a
  release picks an owned entry that no hold, two-step report, owed report
  or waiting Follow_Up request names. It also asserts that each of these,
  and every one-step report, names an owned entry, that no Follow_Up
  answer meets the release of its entry, and that the fill and frame end
  writes waiting for the store name owned entries. So no entry is handed
  out while a report or a Follow_Up against it can still arrive. A one-step
  report needs nothing of its entry after its own cycle, so the entry may
  be released in that cycle. The harness also checks the table's
  ``a_view_once`` and ``a_fold_write_together``.

  The proof is unbounded, by k-induction of depth 2, with lemmas that the
  offered entries are spare and distinct, that bound entries and the
  entries of the current frames, the fill stage and the generator write
  are owned, and that the read pipeline of a Follow_Up request carries the
  entry that was granted. The assumptions are these:

  - Reset is held in the first cycle only, with the neighbours idle in it.
  - A bind names an entry that its own port took and has neither bound nor
    given back, and the generator takes only an offered entry.
  - A path starts a hold or an owed report only on an owned entry, and a
    report names an entry its path held a cycle before.
  - A Follow_Up wait starts with a two-step report of its port and keeps
    that entry, a read is asked for the waiting entry only, and the wait
    stays while its read is in flight.
  - A fold names an owned entry, one fold per port at a time.
  - A fill, frame end or generator write is taken by the store before the
    next one of its writer comes (the table's ``a_fill_write_free``,
    ``a_end_write_free`` and ``a_gen_write_free``). This is not proved, and
    it does not always hold (see below).
  - Every other input is free.

  Every assumption on the neighbours also runs in simulation, in
  ``bnt_tc_ctx_check`` or as the table's own assertions. The cover task
  reaches entry 0 taken by A, held by the path of B, released and taken
  again by B at step 7. With the hold taken out of the release condition
  (a deliberate fault in a copy of the unit), the induction fails, and a
  bounded run of the same harness releases an entry held by the path of B
  at step 3.

  A frame free hits one entry at most. This is checked for one handle of
  free choice, which stands for every handle, under the assumption that an
  admitted frame takes a handle that no stored frame holds. A lemma over all
  pairs of entries instead left the induction step undecided after four
  minutes.

  The task ``spacing`` (``make formal-ctx_spacing``) drops the write
  timing assumption and checks it from the spacing of the records instead:
  over 100 cycles between records of A and B, 12 cycles between PTP records
  of C and 4 between its header or end records (an event frame that ends
  just after its decision word is four beats long), and 8 cycles between
  generator takes. It is a bounded run of 12 cycles. With C served after
  the ring ports it failed at cycle 10: frames ended on B and C in one
  cycle, the end write of C waited behind the generator take and the end
  writes of B and A, and a four-beat event frame on C ended while the fold
  write had the port, so its end write replaced the one still waiting. C
  now goes ahead of the ring ports, and the task passes (92 s). The
  ownership proof still takes the assumption, which this bounded task
  checks only over its 12 cycles.

  The table's assertions on the order of writes and reads (``a_fold_alone``,
  ``a_fold_after_fill``, ``a_patch_current``, ``a_view_current``) are not
  part of the proof and run in simulation only. ``a_fold_alone`` closed as
  well, with two lemmas on the read slots, but it made the proof about four
  times slower, so it was left out.

  The proof took 39 s to 112 s and the cover task 31 s to 51 s on one core
  of a shared machine (``make formal-ctx_owner``, ``make formal-ctx_cover``).

``fv_cell_alloc``
  The allocator runs with its size parameter at 16 cells and the slots
  turning in order from reset. The harness keeps the same shadow of every
  cell as the unit's CELL OWNERSHIP checker and asserts its properties in
  immediate form: a popped cell is not in use, a taken cell is a spare and
  in no frame, a frame is picked only while held at reference count zero, a
  splice returns exactly the cells of its frame, every count stays within
  the writer plus one copy per egress port, and the cells held by frames
  and spares match the unit's counts. The RAM wrapper is replaced by a flop
  model of the same timing. The writers keep to the unit's word order and
  frame size. The writer's reference of a frame is released once, after the
  frame has ended, an increment names a held frame that still has a
  reference, and every decrement matches an earlier increment, one a cycle.

  The proof is bounded at 36 cycles. A cell goes round the whole loop
  (popped into a spare, taken by a one-word frame, released, picked, read,
  spliced and popped again) in 32 cycles from reset, which is where the
  cover task reaches a cell of a spliced frame popped while another frame
  is open, so the bound covers the first reuse of a cell. A frame of two
  cells needs 17 words, one per turn of the eight slots, so 136 cycles,
  and no bounded run reaches it. The links between the cells of a frame
  and the splice of a longer frame are therefore not proved.

  For an unbounded proof the harness also holds lemmas that give every
  free cell its place in the free list and every owned cell its place in
  its frame, and tie the writers, the free process and the frame records
  to them (task ``prove``, k-induction of depth 1). Its base case passes,
  but the induction step was still undecided after 19 minutes with Yices
  and 15 with Bitwuzla, and PDR had not finished after 20 minutes, so the
  task is not in ``make formal``.

  With the fresh pointer held on a pop (a deliberate fault in a copy of
  the unit), the bounded run fails at cycle 16 on a cell popped twice. The
  concurrent form in simulation is the unit's own CELL OWNERSHIP
  assertions (``a_pop_unused``, ``a_take_spare``,
  ``a_free_after_last_ref``, ``a_splice_whole_frame``, ``a_no_leak``) with
  ``a_ref_underflow`` and ``a_ref_overflow``.

Coverage
--------

Line and branch coverage is measured in Verilator. Every RTL file must
reach 90% of its lines and 90% of its branches on its own, and every cover
bin must be hit. A line or a bin that no stimulus can reach is excluded by a
row of ``dv/coverage/exclusions.tsv`` with its reason. A bin or a file
figure that a test could reach but no run of the set reaches yet is listed
in ``dv/coverage/open.tsv`` with its reason, and it stays among the known
issues of the README until a run reaches it.

``make coverage`` builds every testbench top that the tests of
``dv/coverage/runs.list`` need, with line and user coverage, runs those
tests with their seeds and plusargs, merges the data and prints lines and
branches per RTL file and in total, then every cover property and covergroup
bin as hit, excluded, open or missed. It keeps to ``JOBS`` processes at a
time. The node is built first and takes every job, because Verilator splits
its C++ into as many compile units as it is given jobs. Each node test starts
as soon as the node is built, and each unit testbench is built just ahead of
its first test. The target fails when a build or a run fails, when a file
with an ``always`` block has no coverage point, when a file is under 90% of
its lines or branches or a bin is missed and neither is listed, or when a row
of either file matches nothing. Known tests are not run.

A ``+RANDOM_STATE`` line is built a second time with ``--x-initial unique``
and run with ``+verilator+rand+reset+2`` and its seed. Every variable
without an initializer then starts from a value drawn from the seed, in the
testbench as well as in the design, where the simulator draws the design's
state alone. Such a line is listed only when its testbench sets its own
state before use.

A line counts as hit when every block that contains it was entered, so a
line shared by a taken and an untaken block counts as missed. Each arm of
an ``if``, ``case`` or ``?:`` is one branch. Points of the same source are
merged across instances and testbenches. An exclusion row names a file
pattern, a match and the reason. The match is ``ifndef SYNTHESIS``,
``function NAME``, ``line REGEX``, ``not instantiated`` or ``bin PATTERN``,
where the pattern is matched against a bin's ``group.point.bin`` name or a
cover property's ``module.label``. A row of ``open.tsv`` matches ``bin
PATTERN``, ``lines`` or ``branches``. The annotated sources are written to
``build/coverage/annotate``.

Verilator keeps the first of two non-blocking writes to one variable in one
time step when they come from different statements of a suspended process,
where the simulator keeps the last. A driver that clears a strobe and sets
it again in the next call therefore writes it from one statement.

Values that two processes draw from the shared generator (``tb_rand``) in
one time step also come in each simulator's own order. Forked grandmasters
and a step loop that resumes on the edge where the interlink sink draws its
``tready`` gave ``tc_step_inflight`` other stimulus in Verilator than in the
simulator from its first Sync on. A process that runs beside others and
whose values shape the stimulus therefore takes a numbered stream of its own
(``tb_rand_stream``), seeded from the test seed. The grandmaster and peer
classes take one where a test gives it. So far only ``tc_step_inflight``
does, and the other tests still draw from the shared generator. Verilator
also read the unsized literal of the peer's clock offset (five seconds) as
another value, so a two-step peer sent other requestReceiptTimestamp and
responseOriginTimestamp values there. Such literals are sized (``64'd``).
With both changes, ``tc_step_inflight`` writes the same pcap files and log in
both simulators.

The ring, QuadBox and LAN tops are not in the set. Each of them is a build of
the whole node of its own, and the node build with coverage compiles 46 MB of
C++ in about 21 CPU minutes, so three more would take the target well past 15
minutes on eight cores. The cover checkers add 0.65 MB of that C++.

The last ``make coverage`` ran with ``JOBS=3`` on a machine that other
jobs kept at a load average of 30 to 45, and it was stopped after 50 minutes,
before its report. The node build with the cover checkers took 989 s there.
Built alone with three jobs, it took 1,207 s and 1,247 CPU seconds with a
peak of 1.2 GB. Each unit testbench took 2 to 8 minutes to build.
``irq_pins`` ran into the limit of 1,200 s for one run, so it is not in the
set. The first version of ``pdelay_resp_drop`` failed in that run. The
version in the list passes ``make test-pdelay_resp_drop`` in the simulator,
but its coverage run has not been made, so ``c_resp_drop`` is not measured
yet. The wall time of the whole target on eight free cores has not been
measured, and ``dv/coverage/open.tsv`` holds no rows so far.

The 56 runs that finished, which are the set without ``pdelay_resp_drop``
and the failing ``dup_unit_s7``, were merged with ``coverage.py
--report-only``. They give 3,225 of 3,298 lines (97.8%) and 1,889 of 1,976
branches (95.6%) in total, and 401 of 595 cover points hit, 23 excluded and
171 missed. These files are under 90%:

.. list-table:: Files under 90% over the 56 runs (``coverage.py --report-only``)
   :header-rows: 1
   :widths: 46 27 27

   * - File
     - Lines
     - Branches
   * - ``bnt_bmca_cmp.sv``
     - 6/20
     - 0/2
   * - ``bnt_bmca_decide.sv``
     - 58/69
     - 14/22
   * - ``bnt_bmca_port.sv``
     - 65/65
     - 27/32
   * - ``bnt_pdelay_calc.sv``
     - 56/58
     - 10/12
   * - ``bnt_servo_loop.sv``
     - 145/157
     - 80/96
   * - ``bnt_tc.sv``
     - 32/32
     - 3/4
   * - ``bnt_stats.sv``
     - 22/28
     - 6/6
   * - ``bnt_axis_rx.sv``
     - 69/72
     - 40/48
   * - ``bnt_fwd.sv``
     - 46/47
     - 39/44

The runs that finished are given below in Verilator's CPU time, which the
load changes far less than their wall time.

.. list-table:: CPU time of the coverage runs that finished (``make coverage``)
   :header-rows: 1
   :widths: 40 30 30

   * - Run
     - CPU s
     - Simulated
   * - ``reset_cover``
     - 311
     - 3 ms
   * - ``backpressure``
     - 114
     - 1 ms
   * - ``classes_10``
     - 61
     - 823 us
   * - ``resets``
     - 72
     - 768 us
   * - ``classes_1000``
     - 72
     - 728 us
   * - ``corner``
     - 67
     - 678 us
   * - ``classes_100``
     - 65
     - 735 us
   * - ``node_stall``
     - 186
     - 2 ms
   * - ``bmca_master``
     - 311
     - 3 ms
   * - ``bmca_redbox``
     - 170
     - 2 ms
   * - ``pdelay_speeds_1000``
     - 67
     - 568 us
   * - ``tc_two_step_fold``
     - 73
     - 717 us
   * - ``tc_fu_timeout``
     - 11
     - 121 us
   * - ``ptp_fu_per_port``
     - 62
     - 589 us
   * - ``ptp_tuser_time``
     - 118
     - 1 ms
   * - ``time_step``
     - 3
     - 22 us
   * - ``time_slew``
     - 25
     - 209 us
   * - ``time_pulses``
     - 156
     - 1 ms
   * - ``basic_danh``
     - 58
     - 519 us
   * - ``rx_errors``
     - 48
     - 466 us
   * - ``node_tail_drop``
     - 36
     - 316 us
   * - ``danp``
     - 39
     - 357 us
   * - ``node_proxy_filter``
     - 26
     - 242 us
   * - ``node_seq_wrap``
     - 18
     - 176 us
   * - ``twin_hold``
     - 16
     - 148 us
   * - ``mode_change``
     - 28
     - 253 us
   * - ``runts``
     - 9
     - 86 us
   * - ``node_c_link_local``
     - 11
     - 99 us
   * - ``hsr_modes``
     - 11
     - 109 us
   * - ``filter``
     - 8
     - 68 us
   * - ``interlink_hsr``
     - 7
     - 63 us
   * - ``interlink``
     - 7
     - 58 us
   * - ``regs``
     - 2
     - 21 us
   * - ``nt_full``
     - 6
     - 48 us
   * - ``nt_aging``
     - 12
     - 117 us
   * - ``sup_send_danh``
     - 16
     - 156 us
   * - ``sup_send_danp``
     - 16
     - 156 us
   * - ``sup_send_san``
     - 18
     - 161 us
   * - ``sup_send_prp``
     - 17
     - 161 us
   * - ``bqm_unit``
     - 147
     - 1 us
   * - ``dup_unit``
     - 1
     - 185ns
   * - ``tc_unit``
     - 0
     - 11ns
   * - ``tx_path_unit``
     - 3
     - 543 us
   * - ``tx_path_two_step``
     - 2
     - 539 us
   * - ``tx_path_toggle``
     - 1
     - 369 us
   * - ``tx_path_mii``
     - 3
     - 1 ms
   * - ``sup_unit``
     - 0
     - 302ns
   * - ``sup_unit_s7``
     - 0
     - 303ns
   * - ``node_table_unit``
     - 0
     - 246ns
   * - ``node_table_unit_s7``
     - 0
     - 253ns
   * - ``regs_unit``
     - 0
     - 4ns
   * - ``servo_time_base_l7``
     - 127
     - 153 ms
   * - ``servo_unit_l0``
     - 2
     - 2 ms
   * - ``servo_unit_l4``
     - 2
     - 2 ms
   * - ``servo_unit_l7``
     - 2
     - 2 ms
   * - ``dup_unit_rand``
     - 1
     - 185ns

``rx_reset_before_word`` joined the set later. Run alone through the same
script, it took 95 CPU seconds for 3 ms simulated, and it passed with every
line and branch of ``bnt_rx_mac.sv`` hit.

The PTP runs joined the set later as well: ``bmca_compare``,
``bmca_timeout``, ``ptp_routes``, ``tc_ctx_full``, ``servo_model_short``,
the short peer delay runs at 100 and 10 Mb/s, ``pdelay_resp_drop_100``,
``pdelay_resp_drop_10`` and ``tc_residence_100_s51``. We ran them through
the same script with ``--chosen``, together with ``bmca_master``,
``pdelay_speeds_1000``, ``pdelay_resp_drop``, the three ``servo_unit``
lines and ``tc_unit`` of the set, and merged these 17 runs alone with
``--report-only``. Every bin of the BMCA comparison, BMCA state, servo,
peer delay and PTP route groups, ``c_announce_timeout``,
``c_own_gm_again``, ``c_ctx_full`` and ``c_report_cancel`` is then hit or
excluded, and the files below reach these figures. ``bnt_tc.sv`` stays at
three of four branches, also with the other transparent clock runs and
``tc_unit_rand`` added. The full set has not been run again since.

.. list-table:: PTP files over the 17 runs (``coverage.py --report-only``)
   :header-rows: 1
   :widths: 46 27 27

   * - File
     - Lines
     - Branches
   * - ``bnt_bmca_cmp.sv``
     - 20/20
     - 2/2
   * - ``bnt_bmca_decide.sv``
     - 69/69
     - 22/22
   * - ``bnt_bmca_port.sv``
     - 65/65
     - 30/32
   * - ``bnt_pdelay_calc.sv``
     - 58/58
     - 11/12
   * - ``bnt_servo_loop.sv``
     - 158/158
     - 89/98
   * - ``bnt_tc.sv``
     - 32/32
     - 3/4

.. list-table:: CPU time of the PTP runs added to the set
   :header-rows: 1
   :widths: 40 30 30

   * - Run
     - CPU s
     - Simulated
   * - ``bmca_timeout``
     - 218
     - 8 ms
   * - ``pdelay_speeds_10_short``
     - 174
     - 6 ms
   * - ``pdelay_resp_drop_10``
     - 163
     - 6 ms
   * - ``tc_ctx_full``
     - 113
     - 3 ms
   * - ``servo_model_short``
     - 106
     - 3 ms
   * - ``tc_residence_100_s51``
     - 73
     - 2 ms
   * - ``pdelay_resp_drop_100``
     - 53
     - 1 ms
   * - ``pdelay_speeds_100_short``
     - 42
     - 1 ms
   * - ``ptp_routes``
     - 20
     - 391 us
   * - ``bmca_compare``
     - 7
     - 202 us

No run of the set reached the node cover points of the frame class per
mode, the copies per class and egress, the register orders, the mode
writes, the interrupts from the pins and the supervision rounds on one
port. We added ``mode_pairs``, ``classes_modes_long``, ``lre_kinds_live``,
``sup_held_san``, ``sup_held_prp``, ``nt_emptied``, ``interlink_beats``
and seven ``irq_pins_`` parts for them, and put ``sup_rx`` into the set. A
bin of ``cg_irq`` counts only when its own event raises ``o_irq``. The
checks of ``reg_map`` and ``irq_pins`` enable a bit only after its event,
so no run had reached one, and the part tests enable the bit of each event
alone before it. With ``+AXIL_ORDER=mixed`` the register driver of
``tb_node`` presents AW ahead of W, W ahead of AW and a read beside a
write.

We ran the 41 node runs of the set and the new runs with ``coverage.py``
and merged them with ``--report-only``. The unit testbenches were not run,
so a file that a unit testbench also covers shows less than in the whole
set.

.. list-table:: Node runs of the set, without and with the new runs (``coverage.py --report-only``)
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - 41 node runs
     - 56 runs
   * - cover points hit
     - 404 of 595
     - 481 of 595
   * - open
     - 168
     - 84
   * - excluded
     - 23
     - 30
   * - ``bnt_fwd.sv`` branches
     - 39/44
     - 39/44
   * - ``bnt_axis_rx.sv`` branches
     - 40/48
     - 41/48
   * - ``bnt_stats.sv`` lines
     - 22/28
     - 22/28

Seven bins are excluded with reasons from the specification: link-local
copies to A and B, PDELAY copies to C, and rounds on one port alone in DANH
and DANP. Of the 81 node and supervision bins that were open, 8 stay open:
the admission drops and TS_MISMATCH (in ``cg_adm_drop``, ``cg_irq`` and
``cg_rx_error``). The grandmaster part also reaches eight servo and BMCA
points that were open (``c_servo_sample``, ``c_servo_step``,
``c_servo_lock``, ``c_servo_unlock``, ``c_servo_holdover``,
``c_servo_holdover_left``, ``c_announce_timeout`` and ``c_own_gm_again``). The missed
branches of ``bnt_fwd.sv`` and ``bnt_axis_rx.sv`` and the missed lines of
``bnt_stats.sv`` were not traced to a stimulus.

``classes_modes`` failed on the design and was listed known. It sends a
60-byte interlink frame with an RCT in HSR-PRP, which left A and B without
the padding that the RCT removal adds before the tag (specification, Egress
frame content). The transmit edit stage now pads before it inserts the tag,
and ``classes_modes`` passes. ``classes_modes_long`` runs the same test
without that frame, and ``lre_kinds_live`` runs ``lre_kinds`` without its
two copies of one key under DUP_FORGET 0, so that their other bins are in
the set.

``lre_kinds`` first failed as well, with one LRE_UNIQUE count missing on B.
The cause was in the reference model, not in the duplicate table. The node
counts a frame's copy with the request at the frame's end (specification,
Redundancy statistics), and the model counted it with the frame's first
test. Under DUP_FORGET 0 each test allocates an entry of its own, so the
model took the copy as gone while the node still held it in the entry of
the end request. The model then reported no entry held, and the testbench
left out the MODE write that flushes the table before the counters are
read. The model now moves the copy to the entry of the frame's last test,
and ``lre_kinds`` passes. ``dup_leave`` checks the table's counts of expired
entries on their own.

``basic_danh_rand`` joined the set as its first ``+RANDOM_STATE`` node
run. Its build ``tb_node_rand`` took 418 s with two jobs and the run 35 s,
and with it the branches of ``bnt_pdelay_calc.sv`` reach 11 of 12 and one
more dataset comparison bin is hit (482 of 595 over the 57 runs).

The ring, QuadBox and LAN tops are still not in the set. Each of them is a
Verilator build of the whole node of its own. The ``tb_ring`` build with
the cover checkers was stopped after 16 minutes with two jobs at a load
average of about 30, while it still compiled its two class files (9 of
about 700 objects done), and the QuadBox and LAN tops were not built. At
the same load the node build took 278 to 433 s. ``irq_pins_grandmaster``,
the longest new run, took 765 s in Verilator at a load average of 40 to 50
and 384 s when the load had fallen.

Mutants
-------

Thirty one-line faults are drawn once with ``shuf`` over the lines of the
shipped RTL units, half of them in control logic. A script picks the fault
of each line from a fixed list of operators: swap ``==`` and ``!=``, swap
``&&`` and ``||``, turn a comparison strict or non-strict, swap ``+ 1`` and
``- 1``, swap ``1'b0`` and ``1'b1``, or drop a ``!`` or ``~``.

The rows are kept in one table, with the file, the line, the old text, the
new text and the test that must catch the fault. The table is committed
before any mutant is run. A row leaves it only if the mutant does not build
or its line is gone, and later draws only add rows. Each mutant is applied
to a copy of the RTL and run against its test. A survivor gets a new test or
is proved equivalent with eqy or mcy. At most two survivors are waived, each
with a reason. Every row runs before a release, and CI runs the rows whose
RTL file changed since the last full run (see `CI targets`_).

The first draw covers the receive, buffer, duplicate, forwarding, transmit,
register and crossing units (M01 to M30). A second draw adds two rows to
each of the transparent clock, peer delay, frame generator, transmit patch,
servo, BMCA, time base and pulse generator (M31 to M46). A third draw adds
about two rows to every RTL file that had none (M55 to M104), 27 files in
all. A row whose test is a listed known issue is planted but not run, and it
is reported as pending until the test passes.

The last run of every row was ``make mutants`` on commit 8d10c2f of this
release. It gave the tally below. The rows counted equivalent were not
proved again in that run (see `Release runs`_).

.. list-table::
   :header-rows: 1

   * - Verdict
     - Rows
   * - killed
     - 84
   * - equivalent (``make equiv``)
     - 18 (M17, M22, M30, M33, M36, M42, M44, M49, M54, M56, M65, M67, M71,
       M73, M77, M95, M97, M102)
   * - waived
     - 2 (M27, M69)
   * - survived, stale, nobuild, norun, time-out, pending
     - 0

The reasons of the equivalence proofs and of the waivers are in
``dv/mutants/exempt.tsv``.

CI targets
----------

CI runs ``make ci``, which must stay within 30 minutes on 8 cores and leave
a 2-core machine well inside the 120 minutes that CI allows. Every line of
the test list still runs before a release, in ``make regress``.

.. list-table::
   :header-rows: 1
   :widths: 16 16 68

   * - Target
     - Where
     - Contents
   * - lint
     - CI, release
     - Verilator ``-Wall`` and slang on the node and on the two unit
       builds
   * - elab
     - CI, release
     - synthesis reads the whole design and finds no latch, loop,
       undriven or multiply driven net
   * - ci
     - CI
     - lint and elab, then the tests named in ``dv/tests/ci.list``, every
       formal task and the mutant rows whose RTL file changed since the
       last full mutant run, in one parallel make
   * - test
     - release
     - every line of the test list at full length
   * - seeds
     - release
     - the lines of ``dv/tests/seeds.list`` at 20 more seeds each
   * - formal
     - CI, release
     - ``fv_own_frame``, ``fv_fifo``, ``fv_dup_once``, ``fv_node_table``,
       ``fv_cell_alloc`` and ``fv_tc_ctx``, with their cover tasks
   * - mutants
     - release (CI for the rows of changed files)
     - the mutant table against its tests; equivalent and waived survivors
       from ``dv/mutants/exempt.tsv``
   * - coverage
     - release
     - line and branch coverage of every RTL file in Verilator, and every
       cover point, against the exclusions and the open gaps
   * - model
     - outside both
     - the two Murphi models
   * - equiv
     - outside both
     - the eqy proofs of the 18 equivalent survivors (the first nine took
       about 40 minutes on 8 cores)

The CI tests are:

- every line of the unit testbenches (buffer, duplicate table, node table,
  registers, servo, transparent clock, transmit path and supervision);
- a short run of each multi-node top: ``ring_short`` (20 frames per ring
  node instead of 100), ``quad_skew_short`` (6 frames instead of 30) and
  ``lan_clock_jitter_short`` (200 Syncs per phase instead of 500);
- one residence run at each speed, ``tc_residence_1000_s41`` and
  ``tc_residence_100_s48``, whose union must cover the six port pairs at
  both speeds, keep every error within 6 ns and the mean within 1 ns, and
  reach the runs' own MIN_CHECKS, since only the union of all eleven runs
  reaches 10,000 messages;
- ``ingress_ts_1000`` with 1,000 frames per port, ``ingress_ts_100``
  and ``ingress_ts_10`` with 400 and 40, and ``ingress_ts_interlink`` with
  100 Syncs from the interlink, whose mean limit is widened to four
  standard errors by the same rule as at 1,000 frames;
- the node tests of every area that run in under about a minute, and
  ``ptp_gm_interlink``, ``cut_both_ways``, ``tc_one_step_cut``,
  ``node_stall``, ``pdelay_resp_drop``, ``bmca_timeout``,
  ``cut_second_disable`` and ``cut_second_tx_reset`` from the longer ones.

The mutant rows are picked by ``dv/mutants/pick.py`` from the commit that
the README names for the last full mutant run. When that commit is missing
or the mutant table changed since, every row runs.

Release runs
------------

A release also passes the targets below, outside CI. ``make regress`` runs
lint, elab, test, seeds, formal, mutants and coverage one after another, and
the others run on their own. The table gives the last run of each and what
was not run.

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - Target
     - Contents
     - Last run
   * - ``make regress``
     - every target of CI in full, the seed sweep and coverage
     - not yet run in one call; its parts ran on their own as below
   * - ``make test``
     - every line of the test list at full length, with the long runs of
       the ring, QuadBox and LAN tops, all eleven residence runs, and the
       1,000-frame ingress timestamp runs at 100 and 10 Mb/s and from the
       interlink (``ingress_ts_100_long``, ``ingress_ts_10_long``,
       ``ingress_ts_interlink_long``)
     - the 195 lines on commit 0a85bc3 of the previous release, all
       passed. The figures of the README come from this run, among them the
       1,000-frame ingress timestamp runs. On this release's RTL the whole
       list was not run in one call. Besides the CI list, 31 more lines
       passed: all nine residence runs outside it (so the union of all
       eleven is the same as before, 13,118 event messages, max 2.570 ns,
       mean 0.009 ns), ``ring_clock_lock``, ``lan_clock_jitter``,
       ``lan_clock_failover``, the BMCA, transmit reset and cut-through
       lines outside it, the short peer delay lines, ``ring``,
       ``ring_mode_change``, ``ring_reboot_seq``, ``ring_node_table``,
       ``quad_backpressure``, ``quad_reset_mid_frame`` and ``quad_skew``.
       The three 1,000-frame ingress timestamp runs, the other ring lines,
       ``reset_cover``, ``time_reaim``, ``sup_send_prp``,
       ``servo_model_short`` and the random-start seed lines were not run.
       These 31 lines ran before the flush hold. On its RTL (commit e5fb799
       and later) ``cut_tx_reset``, ``reset_cover``, ``cut_underrun``,
       ``reset_ptp_busy`` and ``cut_b_busy`` passed besides the CI list. On commit e7cf3d5, whose flush still
       lasted until the whole queue was dropped, 59 lines of the transmit
       reset, cut-through, held egress, supervision, interrupt and unit
       groups passed. Of those outside the CI list, ``quad_reset_mid_frame``
       was not run again on the final RTL
   * - ``make seeds``
     - seeds 1001 to 1020 of the eight transmit path lines, ``tc_unit``,
       ``tc_unit_rand``, and the node tests ``basic_danh_rand``,
       ``reg_map_rand``, ``backpressure``, ``danp``, ``mode_change`` and
       ``resets``
     - the transmit path and transparent clock lines on this release:
       194 runs passed, and the six seeds that have their own lines
       passed alone. The node lines ran on their own on commit f9af4cc,
       through the same recipe: 108 of the 120 runs passed. The 12 others
       are seeds 1003, 1004, 1005, 1006, 1014 and 1018 of
       ``basic_danh_rand`` and ``reg_map_rand``, which start from the same
       random state at one seed and fail on the assertion
       ``a_no_take_in_reset`` of ``bnt_axis_tx`` at the first core clock
       edge. They have their own lines, and each failed the same way when
       run alone. The assertion read its own past value of the reset at
       the first edge. It now starts one edge after reset, and the 12 lines
       pass
   * - ``make mutants``
     - every row of the mutant table
     - see `Mutants`_
   * - ``make synth``
     - the whole node at the slow corner, 384 MHz
     - met on commit 8d10c2f, worst +63.6 ps on ``core_clk`` from the
       one-second wrap value of B's receive timestamp compensation through
       the carry chain of its slew sum (397,111 cells, 116,334 um2)
   * - ``make pnr``
     - the whole node laid out from one config and the node's SDC, checked
       at both corners, at the GMII transmit pins and for the shift of the
       timestamp crossings, and the routed netlist proved equal to its RTL
     - passed on commit 8d10c2f: worst setup +59.6 ps at WC, worst hold
       +10.1 ps at BC, crossing shifts -57.9 to +91.4 ps, 0 router DRC, and
       the routed netlist proved equal to its RTL in 153 s. The first
       layout of this RTL, before the setup margin of the repairs, missed
       setup at WC by 63.9 ps. ``make pnr-units`` was not run on this RTL
   * - ``make gate`` run ``danh_x``
     - the synthesized netlist from unknown registers through
       ``basic_danh`` with 2 random frames, every control output known in
       every cycle after reset (``dv/gate/bnt_gate_known.sv``)
     - passed on commit 8d10c2f in 303 s, beside the mutant run
   * - ``make gate`` run ``danh``
     - the synthesized netlist from a random two-state start through
       ``basic_danh``, the same self-checks
     - passed on commit f9af4cc in 2,579 s. The simulator runs a
       two-state start at plain pace, about 50 times slower than the run
       from unknown registers. An earlier run ended on its time-out of
       4,000 s
   * - ``make equiv``
     - every equivalence proof of the mutant table from scratch in its own
       build folder
     - not run in full on this release's RTL. Of the proofs whose file
       this release changed, M73 (27 s) passed again on commit 8467dd4, and
       M65 on commit c38ed08, with ``make equiv EQUIV_MUTANTS=...``. M56,
       whose file the verdict of cut-through copies changed again, passed
       again on commit 3d3426d in 21 s. M17 had not finished after 75 minutes on
       8467dd4, before the flush hold changed its file, and M22 was not
       run. M22 passes on
       commit 659f0d3 and failed on the previous release's RTL in 21 of
       381 partitions, which the README lists
   * - ``make model``
     - the two Murphi models
     - not run since the RTL changes of this release

Tests
=====

"Top" is the testbench a test runs in. The design review table and the
known-issues list use the same names.

Duplicate table unit
--------------------

``tb_dup`` picks one test with ``+TEST`` or runs them all in this order with
``+TEST=all``, which is how the test list runs it (``dup_unit`` and further
seeds). Every response is checked against the reference table.

The reference applies each request at its response. When DUP_FORGET is
raised without a flush, an entry that had expired under the old forget time
may already be gone, so the reference takes either a hit with its bits or a
miss from it and then follows the answer. An allocation whose way depends
on such an entry keeps the ways it may sit in. ``+TEST=all`` meets this
when ``dup_wrap`` raises the forget time left by ``dup_age``.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Test
     - Top
     - Checks
   * - ``dup_basic``
     - tb_dup
     - test-and-set of each bit and of all three, hit and miss, old bits,
       a miss with an empty mask
   * - ``dup_bypass``
     - tb_dup
     - back-to-back requests with valid held high, on one key and on two
       keys sharing a set, sets and clears mixed
   * - ``dup_clear``
     - tb_dup
     - a twin decided after a cut-through win finds the bit set, a
       test-and-clear, then a later test-and-set wins, and a test-and-clear
       that misses allocates nothing
   * - ``dup_age``
     - tb_dup
     - probes around the end of random forget times, DUP_FORGET 0, the age
       clock stopped with DUP_TICK 0 and started again
   * - ``dup_wrap``
     - tb_dup
     - sequence wrap against aged entries, probes after a whole age-stamp
       period with random traffic, a short forget time probed one stamp
       period later
   * - ``dup_evict``
     - tb_dup
     - seven keys that share a set in every way, invalid and aged entries
       taken first, then the oldest evicted
   * - ``dup_flush``
     - tb_dup
     - a request offered with a flush waits for it, none accepted during
       the flush, busy for no more than 4,096 cycles
   * - ``dup_reset``
     - tb_dup
     - reset with requests in flight, then an empty table
   * - ``dup_random``
     - tb_dup
     - random keys, masks and operations, with new tick and forget times
       and a flush every 1,500 requests
   * - ``dup_leave``
     - tb_dup
     - entries that leave after they expired, counted against values
       written out by hand: one key from A and then from B under DUP_FORGET
       0, each copy with an uncounted header test and a counted end request,
       and under DUP_FORGET 2, with the age clock stopped after the entries
       expired, one entry taken by a copy of its own key and the others by
       the flush

Buffer and queue unit
---------------------

``tb_bqm`` runs one sequence of phases on every seed (``bqm_unit`` and
further seeds). A queue model checks every copy for order within its queue,
strict priority between queues, its descriptor, its words and whether it
ends good or bad, and the supervision queue ahead of priority 7. A copy
with a context entry that is refused, given back or flushed must give
exactly one lost strobe on its port and entry (``o_ctx_lost``), at its
cycle, and a copy read out gives none. The run fails when one of the six
causes (PTP share, PTP_CTX_COPIES, flushing port, cancel, commit into a
flush, flush drop) is never reached. A writer
starts a frame only after its previous frame has been released, as the
forwarding engine allows. After each phase the traffic drains, and every
cell must be free again and the kept cells and PTP shares empty.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Phase
     - Top
     - Checks
   * - random
     - tb_bqm
     - mixed multi-copy traffic from all four writers, cut-through and
       store-and-forward, random reader backpressure
   * - small limits
     - tb_bqm
     - queue frame limit and port cell limit, tail drops, limits lowered
       below the occupancy drop nothing already queued
   * - supervision queue
     - tb_bqm
     - priority-7 copies at full port limits behind a stalled reader, two
       supervision copies taken by their share, a third and one of 128
       bytes refused, and both taken ahead of the waiting priority-7 copies
   * - congested, reset limits; congested, largest limits
     - tb_bqm
     - readers of all three egress ports stopped until the kept cells have
       refused 20 frames, at QUEUE_FRAME_LIMIT and PORT_CELL_LIMIT of 64 and
       192, then of 1,023 and 1,023. No frame dropped at admission, the kept
       cells and the PTP share against the testbench's own per-frame count,
       and every refusal explained by a limit, a share or the kept cells
   * - frames in flight
     - tb_bqm
     - the forwarding side decides nothing while the writers go on, until
       20 frames are dropped at admission, each with less than one maximum
       frame beyond the open reservations
   * - flush
     - tb_bqm
     - egress flush under traffic drops every queued copy
   * - PTP copies lost to a flush
     - tb_bqm
     - four copies with a context queued on a stopped port C and flushed,
       three dropped and one refused during the flush, then a commit held
       back into a flush of port B
   * - stall, stall 100M
     - tb_bqm
     - writer stalls under cut-through readers at 1 Gb/s and 100 Mb/s, each
       waiting copy ended bad by the stall timeout
   * - reset in traffic
     - tb_bqm
     - reset in mid-traffic, every cell free after it, then traffic again
   * - PTP local turn
     - tb_bqm
     - nine transit and three local PTP copies behind a stalled reader, the
       local half gets a copy after every four transit copies, and no copy
       of priority 0 to 6 goes ahead of a waiting PTP copy
   * - ``bqm_tdm`` (planned)
     - tb_bqm
     - one access per client every eight cycles with all clients at full
       rate

Transmit path unit
------------------

``tb_tx_path`` sends random frames through one transmit path and its MAC
against a byte model of the edit, the correctionField patch and the FCS. It
fails on any underrun of a ring port, and when a run never makes a word
wait for its entry or for its egress time on either path. On MII the entry
delay and the gaps between frames are ten times longer, so that the ring
path drains now and then and a copy meets an entry that is not ready.

About a third of the ring copies are cut-through. For each of them the
testbench requires one end report when its last word leaves the path, in
order, bad whenever it is closed, and one tail report for every open end,
in order and after its end. The final verdict (a bad end or a bad tail)
must be good exactly when the copy left the wire whole with a good FCS and
no ``tx_er``, and no end may be open when the run ends.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Checks
   * - ``tx_path_unit``, ``tx_path_rand``
     - 400 frames at 1 Gb/s, and 200 from a random start state
   * - ``tx_path_two_step``
     - two-step egress, reports and Follow_Up requests
   * - ``tx_path_toggle``
     - the port enable dropped and raised between frames
   * - ``tx_path_mii``
     - MII at 100 Mb/s, two-step, with the enable toggled
   * - ``tx_path_short_disable``, ``tx_path_short_disable_mii``
     - the enable dropped for the one core cycle in which the MAC takes a
       word in mid-frame, at 1 Gb/s and on MII
   * - ``tx_path_tx_reset``
     - the transmit clock domain reset for 1 to 20 edges now and then, so
       that the MAC's crossings go down under copies that still owe their
       report, and resets of one or two edges aimed just after the MAC takes
       a first word, while the edit stage still holds a long copy, and just
       before a first word reaches the MAC. The driver ends the copy it is
       giving in a flush with an empty bad last word, as the buffer reader
       does. Every copy must count once in TX_FRAMES or TX_TAIL_DROP, and no
       copy that the MAC takes in a flush may reach the wire
   * - ``tx_path_cut_late``
     - transmit resets aimed at cut-through copies from 60 byte times before
       their last FCS byte to 4 after it, and the enable dropped at random
       points of cut-through copies and in the cycle in which the MAC takes
       the first word of one while an older one still owes its tail report.
       The run fails if it never reaches either case
   * - ``tx_path_mii_disable``
     - MII, two-step, with the enable toggled and also dropped for one core
       cycle at random times, mostly while the patch holds a word back
   * - ``tx_path_mii_s1004``, ``tx_path_mii_s1008``, ``tx_path_mii_s1010``
     - further seeds of ``tx_path_mii``
   * - ``tx_path_mii_disable_s1004``, ``tx_path_mii_disable_s1008``,
       ``tx_path_mii_disable_s1015``
     - further seeds of ``tx_path_mii_disable``

Node
----

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Test
     - Top
     - Checks
   * - ``basic_danh``
     - tb_node
     - DANH frames each way, directed and then a random mix of lengths,
       addresses, VLAN tags and priorities, with every egress idle at each
       decision. The test list also runs it with clock offsets of plus and
       minus 100 ppm and from a random initial state
   * - ``danp``
     - tb_node
     - DANP twins one after the other and side by side, first copy
       delivered with the RCT removed, wrong LAN, no RCT, own SA, not
       addressed, interlink frames with the RCT appended to both LANs
   * - ``hsr_modes``
     - tb_node
     - HSR-SAN proxy learning, proxied SA dropped, proxied DA not
       forwarded. HSR-PRP injection keeping the RCT number, the twin from
       the ring neither forwarded nor delivered, an injection after its
       twin sent only to the port whose bit is clear, delivery with an RCT
       of the own LAN, own NetId, LAN B
   * - ``filter``
     - tb_node
     - MCAST entries and VALID, ALL_MULTI, PROMISC, own and other unicast,
       ``wstrb`` on MAC_LO
   * - ``classes_1000``, ``classes_100``, ``classes_10``
     - tb_node
     - every frame class on ring and interlink ingress at one speed, with
       and without VLAN, untagged ring frames, lengths from 60 to 2,044
       bytes on the ring and up to 2,038 on the interlink (fewer at the
       lower speeds), tag edits and padding
   * - ``rx_errors``
     - tb_node
     - FCS, ``rx_er``, runt, oversize and LSDU mismatch at 1 Gb/s in DANH,
       each followed by a good frame, interlink ABORT, runt, oversize and
       ``tkeep``, odd nibble, FCS and ``rx_er`` at 100 Mb/s, IRQ RX_ERROR
   * - ``rx_er_preamble``
     - tb_node
     - ``rx_er`` high for one receive clock of the preamble or SFD of a
       70-byte HSR-tagged frame with a good FCS, to the own MAC or
       broadcast, on A and on B: every preamble byte and the SFD at
       1 Gb/s, every preamble and SFD nibble at 100 Mb/s, and four of them
       at 10 Mb/s. Each such frame counts RX_ERR and not RX_GOOD, is not
       delivered and leaves the other ring port only as a bad cut-through
       copy. A good frame follows each and must pass
   * - ``latency``
     - tb_node
     - SFD in to SFD out at 1 Gb/s with an idle egress, lengths 60 to 75
       and up to 2,044 bytes, plain, supervision, PTP event and PTP
       general frames, with and without VLAN, each under 600 ns
   * - ``backpressure``
     - tb_node
     - random ``m_axis`` backpressure with nothing lost, a stalled
       interlink against QUEUE_FRAME_LIMIT (tail drops), and until the kept
       cells refuse copies to C, with no admission drop and every missing
       frame explained by the counters
   * - ``resets``
     - tb_node
     - core, A rx, A tx, B rx and B tx reset alone in mid-traffic, a
       register read in the first cycle after the core reset with an
       interlink frame already waiting, copies arriving for a port during
       its transmit reset, then a burst checked strictly
   * - ``rx_reset_before_word``
     - tb_node
     - a one-cycle receive reset of A, then of B, at 1 Gb/s at every
       receive clock from 0 to 23 after the SFD, and of A at 100 Mb/s
       from 0 to 35, with frames on both ports before and after each cut.
       The sweep runs from before the SFD event enters its synchronizer to
       past the arrival of the first word in the core. The model gets the
       cut frame as truncated unless the reset took effect before the SFD
       event left, and RX_TRUNC of the port must rise by what the model
       predicts for every cut. Every counter is checked against the model
       after each cut, so RX_TS_MISMATCH must stay 0
   * - ``corner``
     - tb_node
     - link cut in mid-forward (the copy on B leaves bad), stopped receive
       clock in mid-forward, sequence wrap against aged entries at a short
       forget time, 100 Mb/s into 1 Gb/s store-and-forward with a bad frame
       left behind
   * - ``interlink``
     - tb_node
     - reboot hold from the first cycle after reset with REBOOT_HOLD, a
       stray beat without SOF, SOF inside an open frame, ABORT, bad
       ``tkeep``, C_EN low
   * - ``interlink_beats``
     - tb_node
     - the receive framing rules beat by beat, without the model: last
       beats of one to four bytes and an empty last beat, last-beat
       ``tkeep`` 0x5, 0x2 and 0xE and an empty beat inside a frame, ABORT on
       the first and on a middle beat, a one-beat frame with and without
       ABORT, beats without SOF, SOF inside an open frame, and C_EN falling
       inside a frame with the rest of it sent after C_EN rises. RX_GOOD,
       RX_TRUNC and RX_RUNT of C must match the rules of the interface
       specification (Interlink framing)
   * - ``mode_change``
     - tb_node
     - DANH to DANP, DANP to DANH and DANH to HSR-PRP under ring traffic,
       then strict traffic in the new mode
   * - ``mode_status_poll``
     - tb_node
     - MODE written on an idle node, then MODE_STATUS read back to back
       (one read per 5 core cycles with the register driver), starting at
       every cycle offset within the read spacing, twice, over changes of
       mode, NET_ID and LAN_B and a repeated value. Every read must show
       BUSY with the old ACTIVE_MODE or DONE with the new one, never both
       clear, and the reads must together sample every cycle from the
       earliest last BUSY to the latest first DONE. IRQ_STATUS.MODE_DONE
       must be clear before DONE and set after it, also with IRQ_STATUS
       read between the MODE_STATUS reads
   * - ``twin_hold``
     - tb_node
     - hold rule in HSR-PRP: the ring copy of a twin RedBox is cut through
       from A to B while the LAN copy of the same key arrives on C. With a
       bad fragment on the ring and the LAN copy ending during the
       fragment, during its tail on B or after it, B sends the fragment
       bad and then one good copy. With a complete ring copy B sends it
       once and the injection is dropped. A gets exactly one copy in every
       case, and the counters match the model
   * - ``node_counters`` (planned)
     - tb_node
     - a counter wrapping at 32 bits, and B and R backpressure on the
       register bus (the other register checks are in ``reg_map`` and
       ``regs_unit``)
   * - ``node_inject`` (planned)
     - tb_node
     - own sequence numbers (start, use, wrap), three bits set by an
       injection, its copy returning from the ring neither forwarded nor
       delivered
   * - ``node_lsdu`` (planned)
     - tb_node
     - LSDU mismatch in DANP and HSR-PRP, store-and-forward and
       cut-through, and on the interlink
   * - ``node_stall``
     - tb_node
     - receive clock of A stopped in mid-frame for several stall times at
       100 Mb/s (20 us) and 10 Mb/s (100 us). With an idle B at the same
       speed the copy is cut through and must leave once, bad, counted once
       in TX_BAD or TX_UNDERRUN. With B at a faster speed, or busy with a
       long interlink frame, the copy is store-and-forward and must not
       leave at all. The frame counts RX_FCS_ERR when ``rx_dv`` falls, is
       never delivered, and strict traffic in every direction follows each
       case. Listed as a known failure: the underrun copy counts both
       TX_UNDERRUN and TX_BAD
   * - ``node_tail_drop``
     - tb_node
     - a store-and-forward copy refused by a limit sets no bit, so its twin
       still passes: a delivery refused by QUEUE_FRAME_LIMIT 2 and then by
       PORT_CELL_LIMIT 6 behind a stalled ``m_axis``, with the twin
       delivered once from B, and in HSR-PRP a forward copy refused on a
       busy 100 Mb/s B, with the LAN twin from C leaving B once. The test
       also checks that the first copy really was dropped
   * - ``node_seq_wrap``
     - tb_node
     - DUP_TICK 100 and DUP_FORGET 40 (a window of 10.4 us): sequence
       numbers 65534 to 1 sent, repeated inside the window and discarded,
       then sent again after 30 us and forwarded and delivered again, each
       with its twins discarded. One repeat lands near the forget time,
       DUP_FORGET 0 turns discard off, and DUP_TICK 0 stops aging. The
       model predicts every outcome from the frame times. It takes each
       duplicate request to lie between the SFD of its frame and 1 us after
       the frame end, counts an entry as live when at most DUP_FORGET - 1
       ticks can have passed since its allocation, as expired when at least
       DUP_FORGET ticks must have passed, and accepts either outcome in
       between, which covers the one tick of the table window
   * - ``node_proxy_filter``
     - tb_node
     - PROMISC low. In HSR-SAN a unicast frame for a source learned from
       the interlink is delivered and not forwarded, and with 65 sources the
       first one learned is replaced by the last. In HSR-PRP sources with
       and without a trailer are learned, their unicast frames are delivered
       and still forwarded, and a proxied SA from the ring is not an own
       frame. DANH learns nothing
   * - ``node_c_link_local``
     - tb_node
     - in every mode, link-local frames and Pdelay_Req, Pdelay_Resp and
       Pdelay_Resp_Follow_Up from the interlink, with and without VLAN, are
       counted RX_GOOD and never reach the ring. The frame after each one
       carries the next own sequence number, and in HSR-SAN and HSR-PRP
       their sources are not learned
   * - ``node_prio`` (planned)
     - tb_node
     - strict priority, transit before local, DEFAULT_PCP, PTP and
       supervision at 7
   * - ``node_port_enable`` (planned)
     - tb_node
     - disabled and down ports get no copies, disable and link loss in
       mid-frame, enable in mid-frame, speed change while disabled
   * - ``node_line_rate``
     - tb_node
     - minimum frames at line rate (8 bytes of preamble and SFD and 12 of
       gap) on both ring ports in DANH, each {SA, sequence number} once on
       A and eight frame times later on B, with link A cut 30 bytes into
       frame 100 of 300 and restored 20 us later. Every frame must reach
       the interlink exactly once, and the test prints the frames offered,
       delivered once, lost and duplicated. Then distinct 60-byte and
       1,518-byte frames at line rate on both ports, all delivered. Each
       phase prints the interlink throughput with ``tready`` always high
       and the time from frame end to the first beat on ``m_axis``
   * - ``node_ts_pairing``
     - tb_node
     - receive reset of A, core reset, and a stopped receive clock of A
       past the stall time (alone at 1 Gb/s and 100 Mb/s, and with a
       receive reset held across the restart), each in mid-frame. Six
       frames on A and B follow each case, and the ingress time in
       ``m_tuser_t`` of every delivery must be the time of day at the
       SFD-in instant of its own frame within 5 ns (half a core period of
       synchronizer error, one core period for the reading of
       ``o_tod_ns``, 1 ns of truncation). Only the first following frame
       of the disturbed port may carry time 0, and then RX_TS_MISMATCH
       must have counted it. At most one mismatch per case
   * - ``sfd_min_gap``
     - tb_node
     - A and B at 1 Gb/s for 100 us, each with back-to-back bursts of one
       preamble byte, the SFD and 1 to 8 bytes, and now and then (6 %) a
       good HSR-tagged frame of 60 to 200 bytes with 1 to 7 preamble
       bytes, all with ``rx_dv`` low for exactly four byte times between
       them. The start of the same streams runs again at 100 and 10 Mb/s.
       No assertion may fire, the counters must match the model (RX_RUNT
       for every burst), RX_TS_MISMATCH must stay 0, and every good frame
       must be delivered and forwarded as the model predicts, with an
       ingress time error within the ring port limits for ``m_tuser_t``
       (specification, Ingress timestamp error)
   * - ``runt_flood``
     - tb_node
     - A and B at 1 Gb/s in DANH for 80 us, each with back-to-back bursts
       of one preamble byte, the SFD and 1, 2 or 4 bytes, with ``rx_dv``
       low for exactly four byte times between them, no good frame among
       them and a random start of 1 to 8 byte times on each port. Eight
       good HSR-tagged frames of 60 to 200 bytes follow on each port. The
       flood runs again for 80 us at 100 Mb/s. No assertion may fire,
       RX_RUNT must equal the number of bursts sent on each port,
       RX_TS_MISMATCH must stay 0, the counters must match the model, and
       the good frames must be delivered and forwarded as the model
       predicts, with an ingress time error within the ring port limits
       for ``m_tuser_t`` (specification, Ingress timestamp error)
   * - ``cut_underrun``
     - tb_node
     - the receive clock of A paused in mid-frame for a swept time at each
       speed, so a cut-through copy to an idle B runs dry while its frame
       ends good, then a second copy of the same key, which must leave B
       good (the copy's forwarded bit is cleared by the underrun)
   * - ``cut_tx_reset``
     - tb_node
     - B's transmit reset swept across the header decision of a frame cut
       through from A, then, once B's wire is idle, a frame that must cut
       through at once, and a second copy of the first frame, which must
       leave B good exactly once
   * - ``cut_both_ways``
     - tb_node
     - a frame into A and one into B in each round at 1 Gb/s, the B frame
       starting from 12 byte times before to 11 after the A frame, so that
       the two header decisions meet in either order and in one cycle. Both
       egress ports are idle, and every copy must leave within the 600 ns
       cut-through latency
   * - ``cut_b_busy``
     - tb_node
     - bursts of six short frames into A for the node, for all nodes and
       for a remote node, and twenty link-local frames from C, whose frame
       ends keep the commit busy while A's egress stays idle. In each round
       a frame into B for a remote node starts at a point swept over two A
       frame times, with the receive clocks of A and B at +60 and -60 ppm.
       Every B copy must leave A within the 600 ns cut-through latency
   * - ``cut_buffer_full``
     - tb_node
     - frames from B for the node held behind a stalled interlink until the
       kept cells refuse them, each refusal decided by the model, then a
       frame from A admitted and cut through to the idle B, forwarded and
       counted once
   * - ``cut_reservation``
     - tb_node
     - a copy refused because B is in transmit reset for the whole frame.
       The crossing is inactive at the header decision, so the copy is
       store-and-forward and is refused at the frame end. The frame is
       delivered and counted for LRE from its end test
   * - ``cut_tx_reset_header``
     - tb_node
     - B's transmit reset held over the header decision of twelve frames of
       600 to 1,480 bytes from A to the idle B, and released 700 to 1,250 ns
       after each SFD. Each copy must leave B store-and-forward as the model
       predicts, with no TX_TAIL_DROP
   * - ``tx_reset_one_edge``
     - tb_node
     - a transmit reset of A of exactly one edge swept from 95 to 130 core
       cycles after the SFD of a frame from B to the idle A, in steps of one
       cycle, and at four points with the copy on A's wire, for 60, 156 and
       300 bytes and one drawn length, with A's transmit clock 100 ppm fast
       so that the edges meet every phase. A must send the whole copy, a
       copy cut by the reset on the wire, or nothing, with TX_FRAMES or
       TX_TAIL_DROP counting it once and TX_BAD unchanged, and C gets the
       copy the model predicts. At least one copy must be dropped 109 to 122
       cycles after the SFD, where the buffer reader has just taken it, and
       at least one must be cut on the wire
   * - ``tx_reset_short_burst``
     - tb_node
     - 60 bursts of 60 to 300-byte broadcast frames from B at line rate and
       from C, and transmit resets of A of one or two edges 37 to 80 core
       cycles after most frame ends on A, with some resets of up to 40
       edges at random times. Every whole frame on A must be a predicted
       copy with a good FCS, TX_FRAMES and TX_TAIL_DROP of A must add up to
       its copies, TX_BAD must stay 0, and B and C must deliver every frame
       once. Short resets must drop queued copies and cut frames in their
       preamble at least once each
   * - ``cut_disable_clear``
     - tb_node
     - a broadcast frame of 400 to 799 bytes cut through from B to the idle
       A, with A disabled through PORT_CTRL at a byte of the copy drawn from
       byte 32 to 9 byte times before its end and enabled again 30 core
       cycles later. The copy must leave A bad and count TX_BAD once. 800
       core cycles later a frame of 60 to 159 bytes with the same SA and
       sequence number comes into B and must leave A exactly once, good,
       with no DUP_FWD_DISCARD (the bad copy cleared its forwarded bit).
       40 rounds on A and 10 mirrored from A to B
   * - ``cut_tx_reset_tail``
     - tb_node
     - a transmit reset of two edges, the first 3 to 50 byte times before
       the last FCS byte of a 200 to 399-byte broadcast copy cut through from
       B to the idle A, one round per byte time at 1 Gb/s, and eight rounds
       each from A to B at 1 Gb/s and from B to A at 100 Mb/s. The copy must
       be cut on the wire, and a second frame of the same key 800 core cycles
       later must leave the reset port good exactly once. Over each round
       TX_FRAMES and TX_TAIL_DROP of that port must each rise by 1, with no
       DUP_FWD_DISCARD
   * - ``cut_second_disable``
     - tb_node
     - a 346-byte broadcast frame cut through from one ring port to the idle
       other ring port, and 4 or 12 byte times behind it on the same ingress
       a 100 to 159-byte frame with the same SA and sequence number. The
       egress is disabled through PORT_CTRL for 4 core cycles at an instant
       swept from 30 to 160 core cycles after the second SFD at 1 Gb/s
       (about -700 to 850 at 100 Mb/s, three instants at 10 Mb/s), on both
       ring egresses, 230 rounds. When the first copy leaves bad, TX_BAD
       counts 1 and the second frame must leave exactly once, good, with no
       DUP_FWD_DISCARD. When it leaves good (the disable came too late or
       fell between two reads of the sender), the second frame must not
       leave and DUP_FWD_DISCARD counts 1. Every group of the sweep must see both
       outcomes
   * - ``cut_second_tx_reset``
     - tb_node
     - the same two frames (the first 300 to 399 bytes), with a transmit
       reset of two edges of the egress in place of the disable, first
       sampled from 20 byte times (8 at 100 Mb/s) before the end of the
       first copy to 2 edges after it, after the second frame's header
       decision where the timing allows, on both ring egresses at 1 Gb/s
       and 100 Mb/s with both gaps, 152 rounds. When the reset cuts the
       first copy, TX_TAIL_DROP counts 1 and the second frame must leave
       exactly once, good, with no DUP_FWD_DISCARD. When the copy left
       whole, the second frame must not leave and DUP_FWD_DISCARD counts 1
   * - ``ingress_ts_1000``, ``ingress_ts_100``, ``ingress_ts_10``
     - tb_node
     - mean, spread and range of the ``m_tuser`` ingress time error per
       ring port against the model's exact SFD times, with port clocks a few
       ppm apart so that the SFD phases spread, over 1,000 frames per port
       at 1 Gb/s, 400 at 100 Mb/s and 40 at 10 Mb/s. The mean limit is the
       specification's (Ingress timestamp error), widened to four standard
       errors where fewer than 1,000 frames run
   * - ``ingress_ts_interlink``, ``ingress_ts_interlink_long``
     - tb_node
     - the interlink's ingress timestamp, which ``m_tuser_t`` does not
       carry, read back through C_OFFSET. A grandmaster behind C is the
       parent of a slave-only node whose BMCA takes part on C alone, and
       SERVO_EN stays low, so the time base runs at its nominal rate. Each
       one-step Sync carries an origin within 200 us of the node's time and
       a cf with a random fraction, and C_OFFSET is read 2 us after its last
       beat. The error of each reading is C_OFFSET less the offset taken
       from the time of day of the cycle in which the Sync's first beat was
       first presented. It lies in (-1, 0] ns, and its mean, spread and
       range are checked against the interlink row of the specification's
       limits over 100 and 1,000 Syncs. A short interlink frame goes just
       ahead of every fourth Sync, and the run crosses a second boundary.
       At least one first beat must wait for ``tready``, so that a time
       taken at the acceptance instead of the first presentation falls
       outside the range
   * - ``tc_runt_reuse``
     - tb_node
     - cut-through runts of 3 to 5 words that hold a context, decided up to
       124 byte times before an earlier frame ends on the egress, each
       followed by event messages from every port, at 100 Mb/s with B
       two-step and ring load from the other port. A runt that reaches its
       decision word leaves bad when it was cut through and not at all
       otherwise. The reference model predicts its copy (twoStepFlag set on
       B, cf kept) and its counts (RX_RUNT and TX_BAD, no RX_LSDU_ERR, no
       TX_TAIL_DROP). CTX_FULL stays 0 and every later event message is
       corrected
   * - ``reset_cover``
     - tb_node
     - each of the core, A and B receive and A and B transmit resets in
       mid-frame, between frames and with a transfer in the first cycle
       after it, with a held Sync and an open Pdelay exchange at the
       mid-frame reset of every domain. After each reset the node is checked
       strictly and a two-step Sync must be folded with its Follow_Up
   * - ``reset_ptp_busy``
     - tb_node
     - each of the core, A and B receive and A and B transmit resets in a
       frame, with A and B two-step, a two-step Sync from A held, a
       two-step Sync from C folded while a 2,000-byte frame from C occupies
       both ring egress ports (its egress reports owed), and a Pdelay_Req
       waiting for a response that never comes. Each busy state is
       confirmed from the PTP counters and the transmit pins, and
       SYNC_HELD, FU_MATCHED and FU_TIMEOUT must not move over a reset
       outside the core. The folded Sync must leave every ring port that
       was not reset as a two-step Sync with its own Follow_Up.
       REPORT_CANCEL must count once for the transmit reset of a port whose
       copy was dropped with its report owed, and not at all for the other
       resets outside the core. After each reset the node is checked as in
       ``reset_cover``
   * - ``irq_pins``, ``irq_underrun``
     - tb_node
     - interrupt bits 4, 6 to 13 and 21 raised from the pins, each with
       its write-one-to-clear and ``o_irq`` checks. With ``reg_map`` every
       bit is raised from the pins except ADM_DROP (bit 3) and TS_MISMATCH
       (bit 5). Maximum frames into a held interlink are refused by the kept
       cells (C.TX_TAIL_DROP) with RX_ADM_DROP 0 and bit 3 clear, because no
       traffic within the allowance for frames in flight reaches an
       admission drop. The buffer testbench drops frames at admission and
       raises ``o_adm_drop``. Receive resets of A swept over the SFD of a
       frame must each count RX_TRUNC from the first cut after the SFD event
       has entered its synchronizer, and must raise RX_ERROR and leave
       RX_TS_MISMATCH and TS_MISMATCH at 0. We found no stimulus within the
       specification that still pairs an SFD event of a ring port wrongly,
       so no test raises TS_MISMATCH from the pins. Right after the resets
       ten two-step Syncs without Follow_Ups go to A, then ten to B, and each
       port must count exactly 8 SYNC_HELD, 8 FU_TIMEOUT, 2 HELD_FULL and no
       CTX_FULL. ``irq_underrun`` raises UNDERRUN from the pins at 100 Mb/s,
       with a frame cut through from A to an idle B whose receive clock
       stops for just under the stall timeout, and checks TX_UNDERRUN and
       the bad end of the copy on B
   * - ``irq_pins_node``, ``_rx``, ``_held``, ``_grandmaster``,
       ``_state_change``, ``_servo_step``, ``_underrun``
     - tb_node
     - the interrupt sources from the pins in seven shorter runs, each after
       the same start in DANH: the node sources that ``reg_map`` raises
       (bits 0 to 2, 6, 14 to 20, 22 and 23), the receive resets swept over
       an SFD with the admission case before them, the held Syncs of A and
       B with PDELAY_LOST, the grandmaster with GM_CHANGE, HOLDOVER and
       ANNOUNCE_TIMEOUT, the same grandmaster up to STATE_CHANGE or up to
       SERVO_STEP, and UNDERRUN. Before each event IRQ_STATUS is cleared and
       only the event's bit enabled, so that the event itself raises
       ``o_irq``. Each part then makes the same checks as ``reg_map`` and
       ``irq_pins``
   * - ``mode_pairs``
     - tb_node
     - MODE written for each of the sixteen ordered pairs of active and new
       mode, the four self-writes included, with a frame from A, B and C
       checked against the model after each transition. Two MODE writes in
       a row must find BUSY set at the second, and only the second value
       takes effect. The register driver runs with ``+AXIL_ORDER=mixed``
   * - ``classes_modes``
     - tb_node
     - each of the six frame classes into A, B and C in DANH, DANP, HSR-SAN
       and HSR-PRP (NET_ID 1), with the mode's HSR tag or RCT, every other
       frame with a VLAN tag, and untagged ring frames, all against the
       model
   * - ``rct_pad``
     - tb_node
     - frames of 60 to 66 bytes, with and without VLAN, padded after the
       removal of their RCT or HSR tag: DANP delivery, HSR-PRP injection
       (NET_ID 1) with the tag inserted after the padding, and HSR-PRP
       delivery with the RCT appended after it, all against the model
   * - ``lre_kinds``
     - tb_node
     - keys with one, two and three copies from A and B in DANH and from C
       with A and B in HSR-PRP, and one key twice from C, so that every port
       counts LRE_UNIQUE, LRE_DUPLICATE and LRE_MULTI against the model.
       Own frames return on A and B, and a bad frame cut through from A to
       B clears its forwarded bit with DUP_FORGET 400 and with DUP_FORGET 0
   * - ``pdelay_tx_reset``
     - tb_node
     - a Pdelay_Req into two-step B with B's transmit reset swept against
       the owed response. The response is optional, GEN_FRAMES and the Pdelay
       counters lie in a range, a cut copy counts TX_TAIL_DROP and not
       TX_FRAMES, and later exchanges are all answered
   * - ``ptp_sup_load``
     - tb_node
     - HSR-SAN with A and B at 100 Mb/s and A two-step, 64 proxied nodes so
       that full rounds of 65 supervision frames run, PCP 7 transit from B
       to A at 30 % and PCP 7 bursts from C, and grandmasters behind C and on
       B with Syncs placed around each round start. Every Sync leaves A and
       B once and A sends one Follow_Up per Sync (design review DR-21)
   * - ``adm_ptp_reserve``, ``adm_ptp_reserve_max``
     - tb_node
     - all three egress ports held while best-effort frames fill them, A up
       to PORT_CELL_LIMIT and then every port until the kept cells refuse
       each further copy, at the reset limits and at 1,023 for both limits.
       Supervision frames from A, B and C arrive before and after the fill,
       then one-step and two-step Syncs with Follow_Ups on every port and a
       Pdelay_Req on A and B, with A in two-step egress. After the ports are
       released every PTP message and supervision frame must leave, every
       forwarded event message's correctionField must match the model, and
       RX_ADM_DROP and TX_TAIL_DROP of every port must equal the model's
       counts exactly, with no decision left undecided. The same messages
       run through idle ports first. A line-rate phase follows, with
       best-effort frames back to back into A, B and C, the interlink read at
       about 490 Mb/s, and Syncs, Pdelay_Reqs and neighbour supervision
       frames every 20 us. Every supervision frame must leave both of its
       egress ports, every PTP message must leave, and the tail drops must
       equal the model's
   * - ``nt_resume``
     - tb_node
     - a node learned from a frame that a reset may have cut leaves its node
       table set open, and the set is checked again once its nodes aged out
   * - ``node_random`` (planned)
     - tb_node
     - long random traffic in every mode with errors, backpressure and
       register writes

Time base
---------

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Test
     - Top
     - Checks
   * - ``time_addend`` (planned)
     - tb_node
     - residence counter and time of day rate, ns wrap into seconds, addend
       change
   * - ``time_step``
     - tb_node
     - exact stepped value within 4 cycles of the write, time of day against
       a cycle model of the addend at every cycle, 48-bit seconds, ns wrap,
       addend change, epoch and its wrap after 16 steps, snapshot of the
       write cycle, residence counter not stepped, STEP with SNAPSHOT and
       with SLEW, step in a running slew
   * - ``time_slew``
     - tb_node
     - positive and negative slews at rates 0, 0x0AB1, 0x3000, 0x8000,
       0x10000 and 0x1FFFF, the remainder in the last cycle, a slew across a
       second, slew replaced, slew ended by a step, STEP with SLEW, epoch per
       slew
   * - ``time_pulses``
     - tb_node
     - 1PPS and sampling pulses across seconds with the default period, the
       last samples of a second, a step inside a high 1PPS jumping over a
       second, a 10,000.5 ns period with a 3,000 ns width, each enable alone
       and both low, every cycle against the pulse model
   * - ``time_step_inflight`` (planned)
     - tb_node
     - step and slew while frames are in flight, with ``m_tuser`` times
       following the epoch rule
   * - ``time_reaim``
     - tb_node
     - sampling instants 38, 61 and 69 cycles after a step, second boundaries
       38 and 100 cycles after a step, a second step 20 cycles after a
       first, and slews of +600 and -400 ns started during high pulses and
       40 cycles before an instant, which must neither end a pulse nor
       re-aim the sampling pulse

Ring
----

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Test
     - Top
     - Checks
   * - ``ring``
     - tb_ring
     - minimum frames injected on every ring node at line rate per link
       (one frame per 2,880 ns from each ring node and per 720 ns from each
       DANP node), ring link 1 cut in mid-run, and the DANP pair with LAN A
       cut: every frame reaches each other interlink exactly once, no HSR
       frame leaves a ring link twice, and every capture decodes cleanly.
       The run prints the load of each ring link before the cut, counted as
       preamble, frame, FCS and a 12-byte gap per frame over the time from
       the first preamble to the last gap
   * - ``ring_wrap`` (planned)
     - tb_ring
     - sequence wrap against aged entries at a short forget time
   * - ``ring_redbox_fragment``
     - tb_quad
     - the ring 1 halves of the two QuadBoxes serve as an HSR-PRP RedBox
       pair. A 1,000-byte frame from ring 2 reaches the first RedBox while
       the interlink of the second is held. The first dies (every reset
       held) 300 bytes into its injection, and the second cuts the fragment
       through. The copy of the second RedBox completes on its interlink
       during the fragment, or 10 us after the death, and the test checks
       from the capture times that each case was reached. In both cases,
       and with a healthy twin, the second RedBox sends exactly one good
       copy on each ring port, and each DANH node delivers the frame once
   * - ``ring_reboot_seq``
     - tb_ring
     - every node runs DUP_TICK 64 and DUP_FORGET 160 (10,240 core cycles,
       below the REBOOT_CYCLES of 12,000 in ``tb_ring``). Node 0 injects
       sequence numbers 0 to 13 within the forget time, falls quiet and
       takes a four-cycle core reset while the other nodes inject.
       REBOOT_HOLD reads high after the reset, no interlink frame is taken
       for REBOOT_CYCLES, and every frame of node 0, before and after the
       reset, reaches every other node exactly once. A key may leave a ring
       link again only after the forget time. With DUP_FORGET raised to
       400 (``+FORGET=400``) the run fails, because the new frames meet
       live entries
   * - ``ring_san_proxy_full``
     - tb_ring
     - node 0 in HSR-SAN with PROMISC, two bursts of one 60-byte frame from
       each of 80 sources behind its interlink. Learning runs ahead of the
       ring, so the first sources of a burst are replaced in the proxy
       table before their copies return. No frame of these sources is
       delivered back to the interlink, every frame reaches every other
       node exactly once, nothing leaves a ring link twice, and the run
       requires that some copies came back with their source missing from
       the table (counted from RX_OWN_DROP)
   * - ``ring_mode_change``
     - tb_ring
     - the four ring nodes change mode one at a time under traffic, between
       DANH, HSR-SAN and HSR-PRP, with sources that use the node MACs. For
       every frame and receiving node the allowed number of deliveries
       follows from when its copies reached the node: a copy decided during
       a transition may be dropped, and copies decided on both sides of the
       flush may both be delivered (the known limit of Mode transition).
       Every other pair is delivered exactly once, nothing leaves a ring
       link twice, and every frame reaches every other node unless its
       source was itself in a transition
   * - ``quad_skew``
     - tb_quad
     - seeded ring delays of up to 200 clocks per direction, and interlink
       delays drawn per frame over a spread of 2,000 to 3,000 core cycles
       (up to 4,000), so that from frame to frame either QuadBox injects
       first or both inject together, with 30 frames of 60 to 240 bytes
       from each DANH node. Every check of the top holds strictly, and at
       least 15 frames must have been injected into one ring by both
       QuadBoxes
   * - ``quad_backpressure``
     - tb_quad
     - as ``quad_skew``, with ``tready`` high in 10 to 70% of the cycles on
       each joined interlink and stalls of up to 4 us. Nothing is lost or
       duplicated, and AXI4-Stream stability holds on both sides of every
       joined interlink (``a_m_axis_hold``, ``a_s_axis_hold``, ``a_s_hold``)
   * - ``quad_reset_mid_frame``
     - tb_quad
     - each of the four QuadBox halves in turn takes a three-cycle core
       reset while a frame of 300 to 1,500 bytes is open on one of its
       joined interlinks, twice on the receiving side and twice on the
       sending side, with ``tready`` high in 40% of the cycles. No joined or
       split frame leaves any ring port with a good FCS (every good ring
       frame is a whole DANH frame with its own sequence number), and every
       DANH frame still reaches each other DANH node exactly once. Copies
       that a half handled before its reset may be handled again after it,
       because the reset empties its duplicate table

PTP
---

The PTP tests run in ``tb_node`` against the PTP part of the reference model
and a residence checker that taps the pins of all six port directions. The
checker takes every ingress and egress instant from the pins (the SFD-in and
SFD-out edges of the Bitternut-HSR interface specification, and on the
interlink the first cycle a first beat is presented), and the residence
counter rate from the TB_ADDEND value the test wrote. For every forwarded or
delivered Sync and Delay_Req it predicts the outgoing correctionField as the
incoming one plus the residence between the two instants, the PHY latencies,
the ingress link delay and the asymmetry, and fails an error beyond 6 ns.
The main model compares every other byte, so a patched frame may differ from
its ingress frame only in correctionField, twoStepFlag and originTimestamp,
and its FCS must be good. The checker also predicts:

- a folded two-step Sync: one-step, with the preciseOriginTimestamp of its
  Follow_Up and both corrections summed,
- a Sync leaving a two-step port: twoStepFlag set, cf and origin unchanged,
  and one generated Follow_Up on that port alone with the full correction,
- the node's Pdelay_Req, its one-step and two-step Pdelay_Resp and
  Pdelay_Resp_Follow_Up, byte for byte except a correctionField that
  depends on the egress time, and the link delay it must measure, filtered
  from the exact pin instants of each complete exchange within the timeout
  and the step epoch, with the sample rules of the specification. The node
  stamps t1 in the cycle that schedules the SFD-out, some byte times before
  the SFD leaves, and t4 in the capture cycle after the SFD-in, while the
  model knows a step instant only to a few core cycles. A sample with a
  step or slew that near t1 or t4 is therefore left open. It stays out of
  the model's filter and may or may not count SAMPLE,
- the ingress time in the ``m_tuser_t`` of every delivery, against the time
  of day at the SFD-in instant, within 6 ns,
- the departure window of every forwarded PTP frame.

The earliest departure is the end of the decision word at the ingress pins
for a copy that may be cut through, the end of the ingress frame for any
other copy, and the end of the Follow_Up for a held Sync. The latest is
600 ns after the later of the instant the copy was ready (its SFD-in when
the egress was idle at the decision, else the end of its ingress frame or
Follow_Up) and the end of the frame before it on the egress. The
specification gives the 600 ns for 1 Gb/s only, so for a copy with a 100
or 10 Mb/s ingress or egress the testbench scales it by the slower byte time
(6 us and 60 us).

The residence target is split over the ``tc_residence_*`` runs. Each prints
its count, largest error and mean per port pair, and fails outside the
target. ``dv/scripts/ptp_residence.py`` sums the union of the runs and fails
when it holds fewer than 10,000 checked event messages, misses one of the
six port pairs at 1000 or 100 Mb/s, or leaves the target.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Test
     - Top
     - Checks
   * - ``tc_residence_*``
     - tb_node
     - residence error and mean of every event message on A->B, B->A,
       A->C, B->C, C->A and C->B with 90% background load on both ring
       links and 20% from the interlink, at 1000 and 100 Mb/s, one-step and
       two-step ingress and egress, several seeds
   * - ``tc_two_step_fold``
     - tb_node
     - two-step grandmasters on A and B and behind C, Follow_Up 0, 0.3 and
       5 us after its Sync: every Sync leaves one-step with the folded cf and
       origin, never before its Follow_Up, and no Follow_Up leaves
   * - ``tc_one_step_cut``
     - tb_node
     - one-step Syncs and Delay_Reqs cut through an idle egress at 1000 and
       100 Mb/s, with and without VLAN, short and long frames, at least one
       copy leaving before its ingress frame ends at each speed
   * - ``tc_step_inflight``
     - tb_node
     - steps and slews every 3 to 9 us while two-step Syncs are held, Syncs
       are in flight and Pdelay exchanges run on both ports: cf within
       target, link delay within 2 ns of the model, spanning samples dropped
   * - ``tc_interlink_backpressure``
     - tb_node
     - ``m_axis`` ready 30% of cycles and ``s_axis`` gaps 40%: residence of
       C->A, C->B, A->C and B->C against the first presentation cycles
   * - ``tc_fu_lost``
     - tb_node
     - Follow_Up lost on one path with the other path's present: the held
       Sync times out and sets no bit, the other path's Sync is forwarded
       and delivered (also when it arrives after the timeout), FU_TIMEOUT
       counts and its interrupt is set
   * - ``tc_fu_timeout``
     - tb_node
     - late, missing, stray and wrong-port Follow_Ups, nine Syncs of three
       sources on A, B and C for the eight held slots (the ninth counts
       HELD_FULL and is freed without copies), the PTP counters
   * - ``tc_ts_pairing``
     - tb_node
     - receive reset and stopped receive clock of A in mid-frame, then the
       following event messages corrected right and the ``m_tuser_t``
       ingress times right
   * - ``ptp_fu_per_port``
     - tb_node
     - two-step egress on A and B with the Sync leaving B about 12 us late,
       then on C as well: each port gets its own Follow_Up with its own
       correction (to A and B with an own sequence number that no other
       frame carries), and ports without a two-step Sync get none
   * - ``pdelay_speeds_*``
     - tb_node
     - Pdelay at 1000, 100 and 10 Mb/s against a one-step neighbor on A and
       a two-step neighbor on B, with path asymmetry, lost responses and
       Follow_Ups, A_ASYM and B_ASYM: link delay within 2 ns of the model
       and the model's within 5 ns of the neighbor's mean path delay,
       one-step and two-step responses of the node, counters and
       PDELAY_LOST
   * - ``tc_tx_reset_report``
     - tb_node
     - transmit reset of a two-step port B with Syncs queued and a Pdelay
       exchange owed: nothing hangs, and the following Syncs, Follow_Ups
       and Pdelay exchanges are right. A Follow_Up owed on B at the reset
       may be written and then dropped. It still takes an own sequence
       number, which the model finds as a gap in the numbers of the next
       injections, and GEN_FRAMES is not compared while such a Follow_Up
       is unsettled
   * - ``ptp_tuser_time``
     - tb_node
     - ``m_tuser_t`` ingress time of every delivery against the time of day
       at its SFD-in instant, with background load at 1000 and 100 Mb/s and
       with PHY latencies set
   * - ``ptp_latency``
     - tb_node
     - ring-to-ring latency of one-step Syncs and Delay_Reqs with the
       rewrite, idle egress at 1 Gb/s, within 600 ns
   * - ``pdelay_speeds_100_short``, ``pdelay_speeds_10_short``
     - tb_node
     - the same at 100 and 10 Mb/s with six and three exchanges and 40% of
       the node's requests left unanswered by each neighbor, short enough
       for a coverage run
   * - ``pdelay_resp_drop``, ``pdelay_resp_drop_100``, ``pdelay_resp_drop_10``
     - tb_node
     - bursts of Pdelay_Req into two-step A and B, eight at 1 Gb/s with
       ring load from the other port and sixteen at 100 and 10 Mb/s
       without it: every request is answered or counts PDELAY_DROP, and at
       least one is dropped on each port
   * - ``ptp_routes``
     - tb_node
     - one-step and two-step Syncs, Delay_Req, Delay_Resp and Announce from
       A, B and C, first to one-step and then to two-step egress ports, and
       one-step and two-step Pdelay_Resp and a Pdelay_Resp_Follow_Up that
       match no request into every port and a Pdelay_Req into C, all of
       them consumed: residence, folded Syncs, generated Follow_Ups and
       every frame against the model
   * - ``tc_ctx_full``
     - tb_node
     - at 1 Gb/s with A and B held by their stopped transmit clocks and C by
       ``tready`` low, eight two-step Syncs from A are parked in the held
       slots. Then sixteen Delay_Reqs go to each held port in turn: from B to
       A, from A to B (unicast to another node) and from A to C (to the own
       MAC). Each held port admits eight copies with an entry, so the Syncs and
       the three ports would keep 32 entries, where 28 are left beside the four
       pre-allocated ones, and the table fills. The reference model does not
       predict CTX_FULL, so the test reads it after each burst. CTX_FULL must
       stay 0 in the burst to A and count in a later one, and every Delay_Req
       must either leave its own port once after the release, or count
       CTX_FULL, or count TX_TAIL_DROP of that port. A must keep between 8 and
       11, B at most 11 and C at most 10. Released, the Syncs are folded with
       their Follow_Ups and leave B, four more Delay_Reqs on each path all
       leave, and TX_FRAMES, RX_GOOD, FU_MATCHED and the other PTP counters
       must add up, with every residence checked
   * - ``held_interlink``, ``held_ring_egress``
     - tb_node
     - MASTER on A, B and C with Syncs every 8 us, then one egress port
       held: C by ``tready`` low (with C_EN cleared for 48 us and set
       again) or B by its stopped transmit clock. Then 45 one-step Syncs of
       another clock arrive on A. While the port is still held, the other
       MASTER ports must have had an own Sync in every interval (counted
       per step, one more or less for the timer phase, and no gap over
       10 us), all 45 Syncs must have left the port that is not held with
       their correction, CTX_FULL must read 0 and only the held port may
       count TX_TAIL_DROP. Released, the held port sends what it kept, and
       its TX_TAIL_DROP must match the model, which leaves open every copy
       that its context count may refuse
   * - ``held_refused_sync``
     - tb_node
     - as ``held_interlink`` with A at 100 Mb/s, Syncs every 16 us and C held
       just after an own Sync, then 34 one-step Syncs of another clock from B
       to a node behind A, which fill the context count of A so that A refuses
       its copy of the next own Sync. While C is still held, A must send an
       own Sync at least every 42 us once its queue has drained, as B does
       throughout, each Sync of the burst must leave A at most once, and
       TX_TAIL_DROP of A must count the copies it refused
   * - ``held_tx_reset_sync``
     - tb_node
     - MASTER on A at 100 Mb/s, B at 1 Gb/s and C, with Syncs every 16 us.
       In each of eight rounds ``tready`` goes low after an own Sync on C, a
       1,500-byte frame from B keeps A's copy of the next Sync in A's queue,
       and a transmit reset of A meets that copy queued, in the transmit
       path or on the wire, as judged from A's pins. While ``tready`` is
       still low, own Syncs must leave A again within 40 us of the reset and
       B must keep its interval
   * - ``held_link_drop_sync``
     - tb_node
     - MASTER on A, B and C at 1 Gb/s with Syncs every 16 us. Ten writes of
       SYNC_INTERVAL, 100 ns apart in phase, give the lag from the request of
       an own Sync to its SFD on B, since the timer ticks each microsecond
       whatever the write. In each of 27 rounds ``tready`` goes low after an
       own Sync on C, and the link of A drops for 1.5 us at 300 ns before to
       1,000 ns after the predicted request of the next Sync, in steps of
       50 ns. ANNOUNCE_INTERVAL is 4 us until A is MASTER again. A Sync that
       leaves B and not A, with the link dropped at or after its request, had
       no copy made for A, and at least one round must meet this. While
       ``tready`` is still low, an own Sync must leave A within 33 us of A
       showing MASTER again, and B must keep its interval. C must keep the
       round's Sync
   * - ``pdelay_basic`` (planned)
     - tb_ring
     - link delay per port, filter, value held while responses are missing

Supervision, node table and registers
-------------------------------------

The supervision part of the reference model predicts the node's own
supervision frames byte for byte on A and B, SupSequenceNumber included,
each within a departure window, and keeps a model of the node table: the set of each MAC,
the lowest free way, the node types from the TLVs, the per-path counts and
the aging with PATH_FORGET and NODE_FORGET. Every ``tb_node`` test compares
the LRE counters, the node counters, NODE_COUNT and PROXY_COUNT with the
model at its end. Where two copies of one frame race into the duplicate
table, or a lossy frame may be dropped at admission before its test, the
model accepts a range for LRE_UNIQUE, LRE_DUPLICATE and LRE_MULTI. A ring
frame that a reset may cut may be truncated and then not learned, so a node
that only such a frame would add is optional in the model, which accepts a
range for NODE_ADDED and NODE_COUNT. Any later frame of the same set, or such
a frame for a node already known, turns the node table checks off for the
rest of the test, because the ways and counts of that set are then open.
The model paces a round as the node does. It requests the first frame at
the round's start and every later one once the copies of the frame before
have left A and B. A round that falls due while another runs starts right
after that round's last request, and a third round due meanwhile merges
into the waiting one. A port that still holds a copy after the wait of its
speed (2^16, 2^19 or 2^22 core cycles) is left out until it lets go.
SUP_SENT counts every request, and GEN_FRAMES counts the supervision frames
beside the generated PTP messages.

The model sees a copy only when it leaves the pins, while the node lets go
of it once it has been read, so some predictions are ranges:

- A frame's window opens 128 byte times before the copy ahead of it left. It
  closes 30 us plus the wire time of a maximum frame and four supervision
  frames after the request, later by the wire time of one PTP message that
  leaves the port while the copy waits. Priority-7 frames do not move it,
  because the supervision queue goes ahead of them.
- A port that lets go within a frame time of the end of its wait, or that
  was left out, may or may not get the next copy, which is then optional.
  An optional copy does not hold up the model's next request.
- SUP_SENT and GEN_FRAMES may read one more while the model waits for a copy
  to leave. The frame requested when SUP_EN or LIFE_CHECK is cleared is
  optional, and it counts and takes a SupSequenceNumber only once a copy of
  it leaves.
- PTP copies are counted against their share of 32 copies and 32 cells
  only, and other copies against QUEUE_FRAME_LIMIT, PORT_CELL_LIMIT and the
  kept cells, each frame counted once. The node's own supervision copies
  are in none of these. The model does not hold generated PTP messages in
  its port queues, so it counts the PTP share short by those, and by a PTP
  frame whose copy to the port has left while another of its copies waits.
  A copy that may pass a limit is lossy, and its absence counts
  TX_TAIL_DROP.
- While a test holds all three egress ports (transmit clocks of A and B
  stopped, ``m_axis`` not ready), no frame is freed and each port reads at
  most the first cell of its head copy. The model then decides every limit
  itself from the copies it still expects: a refused copy counts
  TX_TAIL_DROP at once and one that fits must leave. Where the length with
  or without the FCS, the head cell or a generated PTP message could change
  a decision, the model counts it as undecided, and such a test fails on
  any undecided decision.

``ptp_sup_load`` runs paced rounds of 65 frames on 100 Mb/s ring ports in
HSR-SAN, with A in two-step egress, PCP 7 transit load from B to A and PCP 7
bursts from the interlink. Its supervision frames go ahead of that load in
the supervision queue, and SUP_SENT read 129 at the end of its run on the
RTL with that queue.

The ring and QuadBox tops have no model per node, so each of their tests ends with
checks that need none: LRE_ERRORS equals the sum of the six ordered error
counters, the frames counted by their duplicate test are at most the frames
received, and NODE_COUNT equals NODE_ADDED less NODE_REMOVED.

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - Test
     - Top
     - Checks
   * - ``sup_unit``, ``_s7``, ``_rand``
     - tb_sup
     - supervision rounds in every mode with a proxy table model, body
       bytes, SupSequenceNumber, generator backpressure, a core reset in a
       round, TLV extraction from untagged, VLAN, HSR and VLAN with HSR
       frames with valid and invalid TLVs on both ports at once
   * - ``node_table_unit``, ``_s7``, ``_rand``
     - tb_node_table
     - learning on both paths, a full set, aging with path lost and node
       removed, READ_INDEX and READ_MAC against a model of the table, a
       command while BUSY, learns during the reset clear, ages past 2^16
       ticks, random traffic against the model
   * - ``sup_rx``
     - tb_node
     - received supervision frames in each mode with valid and invalid
       TLVs and VDAN and RedBox types, entries read by index and by MAC
   * - ``nt_full``
     - tb_node
     - one set filled by MACs of the same hash, NODE_TABLE_FULL and its
       interrupt, a live node never evicted
   * - ``nt_aging``
     - tb_node
     - NODE_TICK 1,024, path lost on one path, node removed, the events and
       interrupts
   * - ``sup_send_danh``, ``_danp``, ``_san``, ``_prp``
     - tb_node
     - the node's own supervision rounds in each mode, with proxy entries in
       HSR-SAN and HSR-PRP
   * - ``sup_held_san``, ``sup_held_prp``
     - tb_node
     - rounds of three frames at a LifeCheck interval of 150 ticks of 1,024
       cycles, while the transmit clock of B and later of A stands still
       behind a long forwarded frame. The frames after the first of a round
       must go to the other port alone once the wait has passed, and every
       frame and counter must match the model
   * - ``nt_emptied``
     - tb_node
     - NODE_TICK 1,024 with NODE_FORGET 4. One node and later two nodes age
       out, and NODE_COUNT must read 0 after each
   * - ``ptp_sup_load``
     - tb_node
     - paced rounds with 64 proxy entries under PCP 7 load at 100 Mb/s,
       every Sync, Follow_Up and forwarded event
       message delivered on A and B, TX_TAIL_DROP, SUP_SENT and GEN_FRAMES
   * - ``sup_turn_pcp7``
     - tb_node
     - HSR-SAN at 1 Gb/s with 64 proxied nodes, PCP 7 frames of 200 to
       1,500 bytes from the proxied sources on C at the ring line rate, and
       three rounds of 65 frames at a LifeCheck interval of 450 ticks of
       1,024 cycles (1.2 ms). The frame of the node and of every proxied
       node must leave A and B once in each interval, which is what a
       neighbour's node table needs to keep every entry
   * - ``ring_node_table``
     - tb_ring
     - every node's table holds the others with both paths alive, a cut of
       ring link 1 loses exactly the paths that crossed it (A_PATH_LOST,
       B_PATH_LOST and IRQ_STATUS.PATH_LOST), nodes that stop sending are
       removed after NODE_FORGET, and every supervision frame decodes clean
   * - ``regs_unit``
     - tb_regs
     - the register file alone: every counter address, the exact-cycle races
       of counter read, CLEAR_COUNTERS, W1C and IRQ_STATUS read, the
       ``o_irq`` timing and the node table command rules
   * - ``reg_map``, ``reg_map_rand``
     - tb_node
     - every register of the interface specification: reset value (also
       from a random start), access type with every field mask and strobe,
       reserved bits, unmapped addresses, an access in the first cycle after
       a core reset, the races of "Requests that meet" swept cycle by cycle
       around their events, and ``o_irq`` for every interrupt bit that the
       pins can raise (bits 0 to 2, 6 and 14 to 23)

Servo and BMCA
--------------

The time base tests check the outputs ``o_tod_*``, ``o_pps`` and
``o_sample_pulse`` at every cycle. A probe bound into every testbench node
records them, together with the cycle in which each register write commits
on the AXI4-Lite pins. A cycle model of the time base places each STEP,
SLEW and addend write in the first cycle of its window where the outputs
take it and predicts every later cycle, within one unit of 2^-16 ns for the
hidden low bits. The pulse model derives every instant from the second
boundaries and the sampling period.

The servo tests use grandmaster models on the node ports. Each sends
Announces and two-step Syncs, and builds each Follow_Up once the Sync's
SFD-in instant (or first interlink beat) is known. Its origin and cf place
the grandmaster's true time at that instant, less a seeded error that no
transparent clock would correct. The testbench therefore knows the true
offset of the node's time of day at every Sync without reading the design.

Every servo test writes, for each Sync that the servo takes, the offset the
servo saw, the time of day at the Sync and the time of day of the 700
cycles that follow. The offset is formed from the node's own ingress time
of day of the Sync, read from the sample of ``bnt_tc``, and the origin and
cf that the grandmaster model sent, so a ring offset carries the node's
ingress timestamp error just as the servo's does. A Sync is written when its
sample came from the BMCA's parent through a SLAVE or PASSIVE_SLAVE port.
The BMCA tests check that choice on their own. Offsets of a grandmaster
seconds away are written as exact integers. The script
``dv/scripts/servo_compare.py`` runs the double-precision NumPy model
``dv/model/servo_model.py`` on the same offsets after the run, with the
windows, combined offsets, PI update, steps and holdover of the Servo
section. It places each update at the cycle where the trace shows it, and
compares the predicted time of day with the outputs from the first Sync to
the last. Far steps are taken out in integers before the comparison turns
to doubles. The figure must stay within 2 ns. A run without records, or
with a line the script cannot parse, fails.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Test
     - Top
     - Checks
   * - ``servo_model``
     - tb_node
     - grandmaster behind the interlink running 2 ppm fast: far offset
       stepped, lock, noise of plus or minus 4 ns, grandmaster time steps of
       5 us and 50 us, holdover entered and left, counters STEP and HOLDOVER,
       and the time of day within 2 ns of the model
   * - ``servo_model_short``
     - tb_node
     - the same with Syncs every 16 us instead of 64 us, short enough for a
       coverage run
   * - ``ptp_gm_interlink``
     - tb_node
     - grandmaster behind the interlink (DR-18): C is SLAVE, LOCK, and every
       1PPS and sampling pulse after lock lands within the LOCK bound of
       100 ns plus two cycles of the grandmaster's instant, and the time of
       day within 2 ns of the model
   * - ``bmca_failover``
     - tb_node
     - DANP with one grandmaster per LAN, the better one on LAN A stops:
       failover to LAN B within ANNOUNCE_TIMEOUT intervals plus two age
       ticks, LOCK before and after, and the time of day within 2 ns of the
       model
   * - ``bmca_change``
     - tb_node
     - a better master appears on B, then its Announces turn worse: parent,
       port state, GM_CHANGE count and interrupt, and LOCK after each change
   * - ``bmca_same_sender``
     - tb_node
     - DANP with the Announces and Syncs of one grandmaster from one sender
       on both LANs, at equal steps: A is SLAVE and B PASSIVE_SLAVE, with
       the grandmaster as parent on port 1
   * - ``bmca_steps``
     - tb_node
     - DANP with the grandmaster itself on LAN A and a relay with the same
       grandmaster two steps further on LAN B: A is SLAVE with the
       grandmaster as parent, and B is MASTER, because a difference of more
       than one step makes the A record better but not better by topology
   * - ``bmca_compare``
     - tb_node
     - DANP with foreign masters on A, B and C, a new domainNumber for each
       of about thirty phases so that the tables start empty: each field of
       the grandmaster vector decides in both entry orders, the own dataset
       wins by quality and by identity, relays of one grandmaster two steps
       and one step apart with sender identities above and below the own
       clockIdentity, one sender on two and three ports, clockClass below
       128, SLAVE_ONLY, Announces that must be ignored (own sender, own
       grandmaster, stepsRemoved 255, another domain), a fifth sender on a
       full table, a repeated and a new sequenceId, a CLOCK_ID change and
       ports disabled and enabled. The port states, GM_VALID, the
       grandmaster and the parent are checked against the dataset
       comparison and state decision of the BMCA section, worked out by the
       test
   * - ``bmca_timeout``
     - tb_node
     - the only foreign master, behind C, falls silent: C stays SLAVE until
       two age ticks before ANNOUNCE_TIMEOUT (2) intervals and is MASTER of
       the own dataset by two ticks after, with ANNOUNCE_TIMEOUT counted
       once and its interrupt set. The ring ports run at 10 Mb/s
   * - ``bmca_master``
     - tb_node
     - no foreign master: every port MASTER, one-step Syncs on A whose
       origin and cf match the time of day at SFD out within 1.5 ns,
       two-step Syncs on B each followed by its Follow_Up, Announces of the
       own dataset, the sourcePortIdentity and logMessageInterval of each,
       STATE_CHANGE counted and then standing still while the states hold,
       and tshark decoding of every message
   * - ``bmca_domain``
     - tb_node
     - no foreign master, B two-step and both Pdelay requesters on: each
       own Sync, Follow_Up, Announce and Pdelay_Req on A, B and C carries
       PTP_CTRL.DOMAIN (0x5A) and its sourcePortIdentity, the copies of a
       Sync carry one domain, and each Follow_Up carries the domainNumber
       and logMessageInterval of its Sync. DOMAIN then changes to 0xA7,
       aimed between the request of a Sync on B and that of its Follow_Up,
       and the test checks that it landed there. Every message other than a
       Follow_Up carries 0xA7 from 2.5 us after the write response, the
       ports stay MASTER and STATE_CHANGE stands still. Each domain needs at
       least 12 Syncs and 6 Announces per port, 12 Follow_Ups on B and 6
       Pdelay_Req on A and on B
   * - ``bmca_redbox``
     - tb_node
     - HSR-SAN, then HSR-PRP, with the grandmaster behind the interlink and
       every frame from A sent back into B and the other way round: the
       returning Announces are ignored, C is SLAVE and A and B are MASTER
   * - ``ring_clock_lock``
     - tb_ring
     - grandmaster models behind the interlinks of nodes 0 and 4, with a
       seeded delay corrected in cf and an uncorrected error of plus or
       minus 2 ns, Syncs every 8 us, background frames: every node locks,
       and from 32 Syncs after the last LOCK the time of day, 1PPS and
       sampling pulse of all six nodes stay within the bound of the Targets
       against the true time of their grandmaster
   * - ``lan_clock_failover``
     - tb_clock_lan
     - one grandmaster per LAN, the better one on LAN A stops: both nodes
       follow LAN B's within ANNOUNCE_TIMEOUT intervals plus two age ticks,
       hold over meanwhile, lock again, and stay within the bound against
       the grandmaster they follow throughout
   * - ``lan_clock_jitter``
     - tb_clock_lan
     - one grandmaster on both LANs with an uncorrected error of plus or
       minus 20 ns drawn per path and Sync. The same variation runs with
       both paths and then with LAN B's paths stopped. The standard
       deviation of the time error against the grandmaster must be smaller
       with both paths, and both figures are printed on ``CLOCK jitter``
       lines

Servo unit
----------

The top-level clock tests compress Sync intervals to microseconds, and a
second of core cycles is far too long to simulate cycle by cycle. The
servo unit testbench therefore drives ``bnt_servo`` from a cycle-exact
model of the time base: the time of day and the residence counter in
2^-32 ns, advanced by the addend in force, which is the servo's addend
registered once. A servo step shows 5 cycles after its strobe, with a new
epoch. Between Syncs, once an update is in force, the testbench stops the
clock and advances the model in closed form to 16 cycles before the next
Sync. A skip with a step or addend change on its way stops the run. The
servo times the Sync interval and the end of its proportional term by the
residence counter, so it sees the skipped time, but its microsecond
counters (COMBINE_WINDOW and HOLDOVER_TIME) count simulated cycles only.
HOLDOVER_TIME is therefore 40 us, and after the last Sync before holdover
the testbench runs cycle by cycle until holdover is entered.

The grandmaster runs 17.5 ppm fast and the core clock 31 ppm slow, and
it starts 3.7 ms ahead, so the first window steps. Each Sync reaches the
node through a SLAVE path and a PASSIVE_SLAVE path (600 and 850 ns, both
corrected in corr) with a seeded error of up to 4 ns each. With
``+PATHS=3`` a second PASSIVE_SLAVE path of 1,100 ns joins, so the window
combines three offsets. Each gain set
runs from SERVO_EN through lock, holdover over 12 missed Syncs and 24 Syncs
after it.

The script ``dv/scripts/servo_compare.py`` closes the loop of the NumPy
model ``dv/model/servo_model.py`` over the same grandmaster Syncs and
errors. It takes only the cycle of each update, step and holdover from the
run, and its own offsets, windows, intervals, steps and addends for the
rest. It checks the time of day at every Sync against the model within
2 ns, the Sync at which LOCK is set within 2 Syncs of the model's, the rms
error over the last 16 Syncs before holdover (leaving out the first 4 of
the run) within 1 ns of the model's, and
the drift over holdover against the bound of the specification's Holdover
drift section.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Test
     - Top
     - Checks
   * - ``servo_unit_l7``, ``servo_unit_l4``, ``servo_unit_l0``
     - tb_servo
     - logSyncInterval -7, -4 (three paths) and 0, each with the reset gains
       (KP 2^31, KI 2^28), the largest (2^32 - 1 for both) and the smallest
       run (KP 2^29, KI 2^25), through the time base model
   * - ``servo_window``
     - tb_servo
     - COMBINE_WINDOW of 2 us: two samples of one Sync 100 cycles apart
       give one update, and 2 us and 8 cycles apart give two, at two tick
       phases
   * - ``servo_time_base_l7``
     - tb_servo
     - logSyncInterval -7 with the largest gains through the time base RTL
       cycle by cycle, 12 Syncs to lock, holdover over 4 missed Syncs and
       4 Syncs after it, with the same checks. HOLDOVER_TIME is two
       intervals here, so the proportional term of the last update ends by
       the residence counter before holdover

On the servo of the main branch before the gains were applied per Sync,
``servo_unit_l7`` locks with none of the three gain sets and steps where
the model updates.

Cover points
============

The cover points are covergroups with explicit bins and plain crosses, and
cover properties, in checkers that ``dv/cover/node.f`` binds into every
``bnt_node`` of ``tb_node``, ``tb_ring``, ``tb_quad`` and ``tb_clock_lan``.
They sample top-level ports, the counter and interrupt event strobes of
``bnt_node`` (``stat_ev``, ``irq_ev``) and unit outputs. Only the dataset
comparison is sampled inside a unit, in each ``bnt_bmca_cmp``, because no
output shows which rule decided. A covergroup is sampled from a clocked
block, and the comparison, which has no clock, whenever its decision changes.
The same files compile in the simulator for ``make test``, and they check
nothing, so they cannot change a test result.

Verilator does not honour ``binsof`` and its ``get_coverage()`` returns 0,
so no cross leaves out a bin, and ``make coverage`` reads the bins from the
coverage data. A bin that the design cannot reach shows as missed until a
row of ``dv/coverage/exclusions.tsv`` gives its reason. Instances of one
checker are merged, so a bin is hit when any node of any run hits it. The
cover properties of the RTL are reported the same way, except that
Verilator names a parameterized module once per parameter set, so the
properties of ``bnt_pdelay`` are counted for A and for B apart.

``pdelay_resp_drop`` was written for ``c_resp_drop`` and the ``resp_drop``
bins. The ring ports run at 1 Gb/s and answer in two-step form. Frames
forwarded from the other ring port at 90% of the line rate keep the egress
busy, and the neighbor sends three bursts of eight Pdelay_Req back to back
on each port in turn. Every
Pdelay_Resp that leaves is checked against the model as in the other PTP
tests. A request that is never answered must be counted by that port's
PDELAY_DROP, each port must have left at least one request unanswered,
and the other PTP counters must match the model.

The test runs at seed 119 and at seed 5. At seed 5 the last forwarded copy
on B waits about 2.6 us for the end of its frame on A and then takes
10.7 us on the wire. The drain used to end after 5 us of quiet,
inside that frame, and the model counted the copy as a tail drop that the
node, rightly, did not count. The capture shows every forwarded frame
leaving its egress port whole and in order.

.. list-table::
   :header-rows: 1
   :widths: 24 18 58

   * - Cover point
     - Checker, group
     - Bins
   * - class x ingress x mode
     - node, ``cg_frame_in``
     - the six classes other than runt, ingress A, B and C, the four modes,
       sampled at the header record
   * - speed
     - node, ``cg_ring_speed``, ``cg_speed_pair``
     - 1000, 100 and 10 Mb/s per ring port at the header record, and the
       four pairs of 1000 and 100 Mb/s on A and B for ring-to-ring copies
   * - length, tags, two errors
     - node, ``cg_frame_end``
     - 60, 61 to 63, 64, 65 to 1,500, 1,501 to 2,037, 2,038 and 2,044 bytes
       without FCS, runt, oversize, the six tag sets, one and two or more
       status errors in one frame
   * - receive error kind
     - node, ``cg_rx_error``
     - each of the eleven receive error counters of the plan, per port
   * - class x egress, copy kind
     - node, ``cg_copy``
     - every class reserved for A, B and C, and cut-through, store and
       forward on a busy egress, store and forward on a speed mismatch,
       interlink and local copies
   * - egress ends and drops
     - node, ``cg_egress_event``, ``cg_adm_drop``
     - good and bad cut-through end, good and bad verdict of the MAC after
       an open end, underrun, tail drop and bad copy per egress, admission
       drop per ingress including the generator
   * - duplicate outcome
     - node, ``cg_dup``, ``cg_lre``
     - test-and-set and test-and-clear, each hit and miss, and unique,
       duplicate and multi per port
   * - mode transition
     - node, ``cg_mode_write``, ``c_mode_drop``
     - every ordered pair of modes (the diagonal is a write without change),
       a write during BUSY, a frame dropped with MODE_DROP
   * - reset in mid-traffic
     - node, cover properties
     - receive reset of A and B in a frame and between frames, transmit
       reset of A and B in a frame, core reset in traffic, an access in the
       first cycle after the core reset
   * - interlink flow
     - node, cover properties
     - ``tready`` low and ``tvalid`` gap in a frame on ``s_axis``,
       ``tready`` low in a frame on ``m_axis``, a frame offered during the
       reboot hold and with C_EN low
   * - register order
     - node, cover properties
     - AW with W, AW before W, W before AW, read and write in one cycle
   * - interrupts
     - node, ``cg_irq``
     - each of the 24 sources in the cycle ``o_irq`` rises, or the cycle
       before
   * - PTP messages in
     - PTP, ``cg_ptp_in``, ``cg_ptp_step_in``
     - the eight message types x ingress A, B, C and the generator, and
       Sync and Pdelay_Resp x ingress x one-step and two-step
   * - PTP messages out
     - PTP, ``cg_ptp_out``, ``cg_sync_step``, ``cg_report``
     - Sync, Delay_Req, Follow_Up, Delay_Resp and Announce x ingress x
       egress, forwarded Sync x egress x step mode in x step mode out, and
       egress reports per port and step mode
   * - transparent clock
     - PTP, cover properties
     - Sync held, Follow_Up matched, unmatched and timed out, held slots
       full, context table full, report cancelled
   * - peer delay
     - PTP, ``cg_pdelay``
     - request sent, response sent, sample taken, request lost and
       response dropped, per ring port and speed, and the first valid link
       delay of A and B
   * - BMCA
     - PTP, ``cg_bmca_state``, cover properties
     - each of the six port states on A, B and C, grandmaster change,
       foreign grandmaster taken and left, Announce timeout, own Announce
       and Sync sent
   * - dataset comparison
     - comparison, ``cg_bmca_compare``
     - invalid record, grandmaster, steps removed beyond one, steps removed
       within one by quality and by topology, sender and receiving port,
       each won by A and by B, and equal records
   * - servo
     - PTP, cover properties
     - sample, step, slew, lock, unlock, holdover entered and left
   * - time base
     - PTP, cover properties
     - step, slew up, slew down, a slew replaced, a step during a slew,
       epoch wrap, second rollover
   * - supervision
     - supervision, ``cg_sup_round``
     - rounds per mode on A and B, on A only and on B only, frames sent and
       taken in
   * - node table
     - supervision, ``cg_node_learn``, cover properties
     - learn per port from data and supervision frames, each node type,
       node added, aged out, path lost on A and B, set full, table emptied,
       node tick, reads by index and by MAC
   * - proxy table
     - supervision, ``c_proxy_full``
     - the proxy table full, after which entries are replaced round-robin

These points of the plan have no cover point yet, because nothing at the
top level tells them apart and we did not add unit probes for them:
truncation cause, stall timeout and LSDU mismatch as cut-through ends, the
hold rules, the duplicate table's aged and evicted entries and the own
sequence wrap, register races of a counter read or clear in its event cycle,
and the requirement corners and review cases, which the tests named in the
design review table check directly.
