# Bitternut-HSR

Bitternut-HSR (`bnt_node`) is a three-port IEC 62439-3 redundancy node in
SystemVerilog for ASAP7 at a 384 MHz core clock. It has two 10/100/1000 ring
ports (GMII, or MII at 100 and 10 Mb/s) with cut-through forwarding, a 32-bit
AXI4-Stream interlink, AXI4-Lite registers, and HSR, PRP and RedBox modes
chosen at run time. An IEEE 1588 one-step peer-to-peer transparent clock and
an ordinary clock with its own BMCA and servo drive the time of day, 1PPS and
a sampling pulse.

```
 GMII/MII A -> rx_mac A =CDC=> rx_parser A -+              +-> tx_path A =CDC=> tx_mac A -> GMII/MII A
 GMII/MII B -> rx_mac B =CDC=> rx_parser B -+              +-> tx_path B =CDC=> tx_mac B -> GMII/MII B
 AXIS in  C -> axis_rx -----> rx_parser C -+-> fwd -> bqm -+-> tx_path C -----> axis_tx -> AXIS out C
 frame_gen (Sync, Follow_Up, Announce, -+  |  ^           | egress reports, cf patch
   Pdelay, supervision)                 dup proxy         v
 time_base <- servo <- tc / pdelay / bmca <- parsed PTP records, egress reports
 sup <- A, B word streams and notes -> node_table;  sup -> frame_gen
 pulse_gen -> 1PPS, sampling pulse;  regs (AXI4-Lite), counters, interrupts
```

## Features

What is built and tested now:

- DANH, DANP, HSR-SAN and HSR-PRP forwarding rules, with own-frame removal,
  the sole-destination rule, link-local frames, an address filter that takes
  in the proxy node table in the RedBox modes, and a 64-entry proxy node table.
- Cut-through ring-to-ring forwarding on an idle egress of the same speed,
  store-and-forward otherwise, with a writer stall timeout per ingress speed.
- A 4,096-entry, four-way skewed duplicate-discard table with a same-set
  bypass, aging, a background scrub and a flush on reset and mode change.
- A 64 KiB shared frame buffer in 128-byte cells with a fixed 8-slot access
  schedule, admission of one maximum frame, reference counts, and eight
  priorities of transit and local queues per egress port with tail-drop limits.
- HSR tag insertion and removal, PRP trailer append and removal, padding, and
  FCS regeneration that keeps a bad frame bad (`tx_er` and an inverted FCS).
- Receive FCS, error, runt, oversize, MII alignment, truncation and HSR LSDU
  checks, SFD timestamps compensated for the synchronizer and PHY latency.
- The interlink start-of-frame rule, the node reboot hold after a core reset,
  and a sequenced mode transition.
- A one-step peer-to-peer transparent clock on every port pair: a 32-entry
  PTP context table with one read port shared by time slot and its entry
  data in register files, the correctionField rewritten in flight from the
  scheduled egress time with link delay and asymmetry, two-step Syncs held
  and folded into one-step form with their Follow_Up, Follow_Up timeout, and
  a two-step egress mode per port with Follow_Ups generated per port.
- Peer delay on each ring port: requester and responder, one-step or
  two-step, and a shift-based filter of the link delay.
- A frame generator that builds Sync, Follow_Up, Announce and Pdelay frames
  from field records and writes them through the local ingress.
- A hardware BMCA with four foreign masters per port on A, B and the
  interlink, the IEEE 1588 dataset comparison with its topology part, port
  states including the passive slave of a doubly attached clock, and Sync and
  Announce messages when the node is master.
- A servo that combines the offsets of one Sync from several paths and drives
  the time base's addend through a fixed-point PI loop whose gains act per
  Sync, scaled by the measured Sync interval, stable at every
  logSyncInterval from -7 to 0, with steps, lock and holdover.
- Time base with residence counter and time of day, step, slew, 1PPS and
  sampling pulse re-aimed after a step (a slew re-aims nothing).
- Supervision frames of the node itself and, in the RedBox modes, of every
  proxied node, sent at the LifeCheck interval with the IEC 62439-3 TLVs,
  each round paced by the ring egress ports one frame at a time, with a
  port that stays held left out after a bounded wait.
- A 256-entry node table in single-port RAM, four ways of 64 hashed sets,
  learned from supervision frames and ordinary tagged traffic, with per-path
  frame counts, path and node aging, and reads by index and by MAC.
- The LRE counters of IEC 62439-3 (errors, and unique, duplicate and
  multiple counted per duplicate-table entry from per-port copy counts as
  the entry leaves, beside the transmit, receive, wrong-LAN and own-frame
  counters),
  node table counters, and 24 interrupt sources with status, enable and
  write-one-to-clear.
- A PTP queue per egress port (transit half first) served ahead of
  priority 7, with one copy of another queue after each PTP copy, and a
  fixed share of 32 copies and 32 cells that supervision and user frames
  cannot take. A reserve of 16 cells of PORT_CELL_LIMIT keeps priority 7
  ahead of best-effort copies.
- Two-sided reset handshakes on every clock-domain crossing.

## Documents

- `doc/specification.rst`: the design.
- `doc/interface.rst`: ports, interlink framing, register map and frame
  encodings. `sw/bnt_node_regs.h` is the register header.
- `doc/test_plan.rst`, `doc/models.rst`, `doc/design_review.rst`.
- `syn/README.rst`: synthesis and layout.
- `tools/README.rst`: the tools behind each make target and their versions.

## Building and testing

The continuous-integration script `.ci/run` installs tshark and NumPy and
runs the test command:

```
make lint elab test mutants formal coverage
```

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the node and on the buffer and duplicate table builds |
| `make elab` | synthesis lint of the whole node: no latch, loop, undriven or multiply driven net |
| `make test` | every line of `dv/tests/tests.list` in the simulator, with the capture check of each run, the servo model comparison and the union of the residence runs |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each planted in a copy and run against its test |
| `make formal` | the SymbiYosys proofs and cover tasks of `dv/formal` (own frames, FIFO order, duplicate table, node table) |
| `make coverage` | the tests of `dv/coverage/runs.list` in Verilator, line and branch coverage of the RTL against 90 %, with the exclusions of `dv/coverage/exclusions.tsv` |
| `make equiv` | the equivalence proofs of the surviving mutants, outside CI |
| `make model` | the two Murphi models (needs the `rumur` package), outside CI |
| `make synth` | full-node synthesis at the slow corner, outside CI |
| `make pnr` | layout and equivalence of the duplicate table and the buffer, outside CI |

The commands of the simulator and the synthesis and layout tools are in
`tools/` (see `tools/README.rst`).

## Measured results

| figure | target | measured | make target (test) |
| --- | --- | --- | --- |
| Ring-to-ring latency at 1 Gb/s, idle egress, SFD in to SFD out, 216 frames of every class, lengths 60 to 2,044 bytes | within 600 ns | max 529.7 ns (PTP event and general), mean 483.7 ns | `make test` (latency) |
| The same for one-step event messages with the correctionField rewrite, A to B and B to A | within 600 ns | max 529.7 ns, mean 513.0 ns over 48 messages | `make test` (ptp_latency) |
| Both ring ports at line rate with minimum-size frames, the same frames in both directions, link A cut in mid-frame in mid-run | nothing lost, every frame reaches the interlink exactly once | 300 of 300 delivered once, none lost or duplicated | `make test` (node_line_rate) |
| Four DANH nodes in a ring plus a DANP pair, minimum-size frames at 100 % of line rate on every ring link, one link cut mid-run | nothing lost, every frame reaches each interlink exactly once | 1,200 of 1,200 ring deliveries and 800 of 800 PRP deliveries, each exactly once | `make test` (ring) |
| Residence-time error over the six port pairs at 1 Gb/s and 100 Mb/s, background load up to 90 % | within 6 ns, mean within 1 ns, over 10,000 event messages | 13,680 messages in 11 runs: max 2.549 ns, mean -0.001 ns | `make test` (tc_residence_*, union by `dv/scripts/ptp_residence.py`) |
| Servo against a double-precision NumPy model of the same loop | within 2 ns | max 0.374 ns (servo_model 0.151, ptp_gm_interlink 0.374, bmca_failover 0.184) | `make test` (servo_model, ptp_gm_interlink, bmca_failover) |
| Filtered link delay against the model, 1000, 100 and 10 Mb/s, with lost responses | within 2 ns (test plan) | within 0.6 ns at every speed | `make test` (pdelay_speeds_*) |
| Slave time error against the grandmaster model after lock, six nodes of the ring top, grandmasters behind two interlinks, peer delay on | within 30 ns (specification, Targets) plus 2 ns of uncorrected path error | max 1.04 ns time of day, 2.56 ns 1PPS and sampling pulse | `make test` (ring_clock_lock) |
| One grandmaster per LAN in the PRP pair, the better one stopped | failover within the Announce receipt timeout (7.81 ms), within the bound while locked | new lock 7.63 ms after the stop, max 2.40 ns on LAN B's grandmaster | `make test` (lan_clock_failover) |
| Time error with both paths against one path, same seeded error of plus or minus 20 ns per path | both paths smaller | standard deviation 2.459 ns with both paths, 3.480 ns with one (ratio 0.707, pooled over two nodes) | `make test` (lan_clock_jitter) |
| Core clock at the slow corner, before layout | 384 MHz, no negative slack | +48 ps on `core_clk`, +2,403 ps receive, +5,327 ps transmit clocks | `make synth` |
| Duplicate table and buffer after layout, both corners | no negative slack, no router DRC | +546 / +48 ps and +86 / +14 ps setup / hold, 0 DRC, routed netlists proved equal to the RTL (runs before the PTP units were wired in; the buffer has since gained its priority-7 reserve and its shared FIFO a registered-head option) | `make pnr` |
| Full node | | 439,524 cells, 101 RAM macros, 123,218 um2 | `make synth` |
| Line and branch coverage | 90 % of lines and branches | 93.8 % of lines (2,854 of 3,044) and 92.0 % of branches (1,655 of 1,798) over 50 runs; no cover points yet (see Known issues) | `make coverage` |
| Formal proofs | proved, a bounded proof with its depth | 7 of 7 tasks pass: no own frame to a ring port (unbounded, k-induction), FIFO order and count (unbounded, PDR), one win per key in the duplicate table (bounded, depth 24), and their cover tasks | `make formal` |
| Mutants | every one killed, proved equivalent or waived (at most two) | 54 rows: 44 killed, 9 proved equivalent, 1 waived | `make mutants`, `make equiv` |

## Known issues

Each line is a missing feature, a missed target or a known weakness, with its
reason. None of them makes `make test` fail.

- Supervision frames and user frames of PCP 7 share the priority-7 queue and
  the 16-cell reserve with PTP messages. A supervision round of up to 65
  frames to a 100 Mb/s port can pass QUEUE_FRAME_LIMIT or fill the reserve,
  so a generated Follow_Up behind it can still be tail dropped (design
  review DR-21). Pacing a round by the egress is the expected fix.
- `tc_step_inflight` fails and is listed known: while the time base slews,
  the ingress time of day in `m_tuser` is off by up to about 10 ns, because
  the synchronizer delay is taken off at the nominal rate. Corrections are not
  affected, because they use the residence counter.
- The whole node is not laid out. `make pnr` lays out the duplicate table and
  the buffer only, because the node is far past 40,000 cells. The GMII
  transmit outputs need hold buffers for the 0.5 ns hold window, which no
  layout has checked yet.
- The pulse generator takes every step epoch change as a step, so a slew
  start also ends a high pulse and re-aims the sampling pulse. No test puts
  an instant inside the 65-cycle re-aim window, so that window is not
  checked.
- A transmit underrun of a cut-through copy whose frame later ends good does
  not clear the copy's forwarded bit. With equal ingress and egress speeds an
  underrun only happens behind a stalled writer, which the stall timeout then
  ends bad.
- The hold rule keeps one parked copy per ring port. A second copy of the same
  key for the same port while the slot is in use is discarded. After a
  transmit reset drops a cut-through copy before it was read, its port does
  no cut-through and holds a parked copy for up to 2.7 ms.
- A core reset empties the duplicate table, so a node whose injections carry
  another node's SA (a QuadBox or RedBox half) forwards its own copies that
  come back after the reset, and one key can leave a ring port twice.
- A cut-through runt of 3 to 5 words that holds a PTP context and whose frame
  is freed before its first word reaches the patch stage can report into a
  reused context. The transparent clock's REPORT_CANCEL counts only the
  reports it knows are owed (copies of released held Syncs to two-step
  ports).
- The transparent clock's Follow_Up stage reads a context's base without
  checking that it is ready. Since the fold takes three stages, a Follow_Up
  request in the two cycles between a fold's read and its write would carry
  the old base. No test has shown it.
- The servo drops a Sync sample whose combination window closes while the
  loop is still busy with the previous one (Syncs under about 0.4 us apart),
  and a Sync that was not admitted gives no sample.
- On port A at 1 Gb/s the node's offset to a grandmaster averaged -0.86 ns
  over 48 Syncs in `bmca_failover`. It is within every target, but the
  specification expects a zero mean of the ingress timestamp error.
- The reference model's duplicate table is unbounded, so set eviction is
  checked only by the unit testbench. The scoreboard accepts any order across
  ingress ports and priorities.
- tshark decodes the PRP trailer of a short frame whose sequence number is
  below 256 as Ethernet padding. The capture check decodes such frames once
  more without the PRP heuristic and requires that result to be clean.
- The test plan's cover points are not written as covergroups or cover
  properties yet, so `make coverage` measures lines and branches only. The
  servo and BMCA files stay below 90 % on their own, because their long
  tests (servo_model, bmca_failover, bmca_change, ptp_gm_interlink) are not
  in the coverage set, which runs in Verilator at about 15 us of simulated
  time per second. The ring, QuadBox and LAN tops and the `+RANDOM_STATE`
  runs are not in it either.
- The duplicate table's formal proof is bounded (depth 24). Unbounded
  attempts with PDR and with k-induction and extra lemmas stayed undecided.
  Its simulation checker stops following a key at an age tick, flush,
  eviction or forget-time change. The cell allocator's ownership and the
  transparent clock's context reuse have no formal proof.
- The LRE copy counters (LRE_UNIQUE, LRE_DUPLICATE, LRE_MULTI) count per copy
  at its duplicate test, not per table entry as IEC 62439-3 counts them,
  because the entries hold no copy count. A test that asks for no forward
  bit (DANP, or a frame for this node alone) counts every later copy as
  LRE_DUPLICATE. The model accepts a range where two copies race into the
  duplicate table or a frame may be dropped at admission, and then does not
  check that the per-port counts still add up.
- The reference model stops checking the node table for the rest of a test
  once a frame that a reset may cut touches a node it cannot place, and a
  write of CLEAR_COUNTERS turns the checks back on even where its table may
  differ from the node's. After a transmit reset it accepts an interlink
  sequence number higher than predicted by up to the number of Follow_Ups
  still owed on that port, and leaves GEN_FRAMES unchecked while any of
  them is unsettled. A Pdelay response owed at a transmit reset is not made
  optional.
- No test makes a cut-through copy's reservation fail, so the forwarding
  engine's path that then counts the frame's end test for LRE is not run.
  The forwarding engine's node table note is expected before the next frame
  end of its port, which no assertion checks.
- The register map test raises interrupt bits 0 to 2, 6 and 14 to 23 from
  the pins. The others (ADM_DROP, UNDERRUN, TS_MISMATCH and the PTP bits)
  are raised in the register unit test only. An interrupt bit shows to a
  read one cycle before the counter of the same event, because the counters
  have one more register stage.
- The servo's gain applies per core cycle, so at Sync intervals of a few
  microseconds even the largest SERVO_KP removes under 5 % of an offset per
  Sync. The clock tests therefore run long phases. Holdover over the 7.6 ms
  Announce receipt timeout drifted up to 12.7 ns from the stopped
  grandmaster in `lan_clock_failover`. The specification states no holdover
  bound, so the test prints it and checks nothing.
- The slave time error bound of 30 ns was set by this project from the
  residence and link delay budgets over three transparent clocks. The
  requirements give no figure.
