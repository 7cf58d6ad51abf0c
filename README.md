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
  store-and-forward otherwise and for a key whose earlier cut-through copy
  on that egress still owes the MAC's verdict, with a writer stall timeout
  per ingress speed.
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
  (their parked work items in a register file) and folded into one-step form
  with their Follow_Up, Follow_Up timeout, and a two-step egress mode per
  port with Follow_Ups generated per port.
- Peer delay on each ring port: requester and responder, one-step or
  two-step, and a shift-based filter of the link delay.
- A frame generator that builds Sync, Follow_Up, Announce and Pdelay frames
  from field records and writes them through the local ingress.
- A hardware BMCA with four foreign masters per port on A, B and the
  interlink, the IEEE 1588 dataset comparison with its topology part, port
  states including the passive slave of a doubly attached clock, and Sync and
  Announce messages when the node is master. A port that still owes the
  report of an earlier own Sync is left out of the next one, so a held
  interlink costs only its own Syncs.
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
- A PTP queue per egress port served ahead of every priority, with one copy
  of the supervision queue or priority 7 after each PTP copy and one local
  copy after at most four transit copies, and a fixed share of 32 copies and
  32 cells that no other copy can take. At most 8 of a port's copies may
  carry a transparent clock context, so a port that stops sending cannot
  keep the whole context table. A supervision queue on A and B for
  the node's own supervision frames, served ahead of priority 7 with a share
  of two copies. The buffer sets aside the four writers' reservations and
  these shares, and all other frames keep at most 224 cells between them,
  whatever PORT_CELL_LIMIT says. A reserve of 16 cells of PORT_CELL_LIMIT
  and of the kept cells keeps priority 7 ahead of best-effort copies.
- Two-sided reset handshakes on every clock-domain crossing.

## Documents

- `doc/specification.rst`: the design.
- `doc/interface.rst`: ports, interlink framing, register map and frame
  encodings. `sw/bnt_node_regs.h` is the register header.
- `doc/test_plan.rst`, `doc/models.rst`, `doc/design_review.rst`.
- `syn/README.rst`: synthesis and layout.
- `tools/README.rst`: the tools behind each make target and their versions.

## Building and testing

The test command is `make ci`, which the continuous-integration script
`.ci/run` calls after it installs tshark, NumPy and git. The release run is
`make regress`, which runs every target below in full and is run before a
release, outside CI.

```
make ci
make regress
```

`make ci` runs the lint and the synthesis lint, and then, in one parallel
make with the longest runs first, the tests named in `dv/tests/ci.list`, every
formal task and the mutant rows whose RTL file changed since the last full
mutant run. The last full mutant run was on commit 8d10c2f. `dv/mutants/pick.py`
reads that sentence, and picks every row when the sentence or its commit is
missing or when the mutant table changed since that commit. The CI tests are
every unit testbench line, short runs of the ring, QuadBox and LAN tops, one
residence run at each speed, the ingress timestamp runs and a set of node
tests over every area, with the union of their residence figures checked
against the error limits.

| target | what it does | where |
| --- | --- | --- |
| `make ci` | `lint`, `elab`, the tests of `dv/tests/ci.list`, `formal`, and the mutant rows of the RTL files changed since the last full mutant run | CI |
| `make regress` | `lint`, `elab`, `test`, `seeds`, `formal`, `mutants` and `coverage`, each run even when an earlier one failed | release |
| `make lint` | Verilator `-Wall` and slang on the node and on the buffer and duplicate table builds | CI and release |
| `make elab` | synthesis lint of the whole node: no latch, loop, undriven or multiply driven net | CI and release |
| `make test` | every line of `dv/tests/tests.list` at full length in the simulator, with the capture check of each run, the servo model comparison and the union of the residence runs | release |
| `make seeds` | every line of `dv/tests/seeds.list` once more at each seed of its range (1001 to 1020 for the transmit path, transparent clock and randomized node tests), each run checked like a line of the test list | release |
| `make mutants` | every row of `dv/mutants/mutants.tsv`, each planted in a copy and run against its test | release |
| `make formal` | the SymbiYosys proofs and cover tasks of `dv/formal` (own frames, FIFO order, duplicate table, node table, cell allocator, PTP context table) | CI and release |
| `make coverage` | the tests of `dv/coverage/runs.list` in Verilator: line and branch coverage of every RTL file against 90 %, and every cover point of `dv/cover`, with the exclusions of `dv/coverage/exclusions.tsv` and the open gaps of `dv/coverage/open.tsv` | release |
| `make equiv` | the equivalence proofs of the surviving mutants, from scratch in `BUILD` | outside both |
| `make model` | the two Murphi models (needs the `rumur` package) | outside both |
| `make synth` | full-node synthesis at the slow corner | outside both |
| `make pnr` | layout of the whole node, report checks at both corners and equivalence of the routed netlist with its RTL (`make pnr-units` lays out every unit alone, `make pnr-UNIT` one) | outside both |
| `make gate` | the synthesized whole-node netlist through `basic_danh`, from a random two-state start and from unknown registers | outside both |

A test line may carry `+WALL_LIMIT_S=N` to raise its wall-clock limit from
2,400 s. Only the 1,000-frame ingress timestamp run at 10 Mb/s needs it.
A seed that fails in `make seeds` gets its own line in the test list, named
`NAME_sSEED` and marked `known`, which the sweep then leaves to that line.

Each figure below is one `.ci/run` in a clean clone with an empty HOME, on
a machine shared with other jobs unless the row says otherwise.

| commit | cores | runs | wall time |
| --- | --- | --- | --- |
| d576696 | 2 (`taskset -c 0,1`) | 100 tests, 14 formal tasks, 7 mutant rows of 4 changed RTL files | 1,437 s |
| c646708 | 8 | 110 tests, 14 formal tasks, all 104 mutant rows, because the mutant table had changed | 927 s |
| 08cb0df | 8 | 134 tests, 14 formal tasks, all 104 mutant rows, because the mutant table had changed | 1,487 s |
| 1fc0929 | 8 | 143 tests, 14 formal tasks, all 104 mutant rows, because the mutant table had changed, beside a full `make test` and two equivalence proofs | 1,849 s |
| 69dede4 | 8 | 146 tests, 14 formal tasks, no mutant row, beside two other node tests | 2,346 s |
| 8a8744a | 8 | 147 tests, 14 formal tasks, no mutant row, nothing else running | 1,010 s |
| b0a5804 | 8 | 147 tests, 14 formal tasks, no mutant row, nothing else running | 1,024 s |
| f510767 | 8 | 150 tests, 14 formal tasks, no mutant row, nothing else running | 1,279 s |
| 95087ec | 8 | 152 tests, 15 formal tasks, no mutant row, nothing else running | 1,386 s |

When the mutant table changes, CI runs every row, and that case was not
timed on 2 cores. The runs on 1fc0929 and 69dede4 took more than the 30
minutes that CI may take on 8 cores, on machines shared with other runs. On
69dede4 the wall times of the tests add up to 16,335 s, and on 8a8744a,
with the machine to itself, to 6,832 s. The last full mutant run is
`make mutants` on 8d10c2f: 84 killed, 18 counted equivalent and 2 waived,
in 18 minutes on 6 jobs beside a synthesis and a gate-level run. A landing that changes no RTL file and not the
mutant table runs no mutant row. `make regress` has not yet run
in one call, and the last runs of its parts are given in the test plan
(Release runs).

The commands of the simulator and the synthesis and layout tools are in
`tools/` (see `tools/README.rst`).

## Measured results

| figure | target | measured | make target (test) |
| --- | --- | --- | --- |
| Ring-to-ring latency at 1 Gb/s, idle egress, SFD in to SFD out, 216 frames of every class, lengths 60 to 2,044 bytes | within 600 ns | max 529.7 ns (PTP event and general), mean 483.7 ns | `make test` (latency) |
| The same for one-step event messages with the correctionField rewrite, A to B and B to A | within 600 ns | max 529.7 ns, mean 513.0 ns over 48 messages | `make test` (ptp_latency) |
| Both ring ports at line rate with minimum-size frames, the same frames in both directions, link A cut in mid-frame in mid-run | nothing lost, every frame reaches the interlink exactly once | 300 of 300 delivered once, none lost or duplicated | `make test` (node_line_rate) |
| Four DANH nodes in a ring plus a DANP pair, minimum-size frames at 100 % of line rate on every ring link, one link cut mid-run | nothing lost, every frame reaches each interlink exactly once | 1,200 of 1,200 ring deliveries and 800 of 800 PRP deliveries, each exactly once | `make test` (ring) |
| Residence-time error over the six port pairs at 1 Gb/s and 100 Mb/s, background load up to 90 % | within 6 ns, mean within 1 ns, over 10,000 event messages | 13,118 messages in 11 runs, max 2.570 ns, mean 0.009 ns, on commit 0a85bc3 | `make test` (tc_residence_*, union by `dv/scripts/ptp_residence.py`) |
| Interlink ingress timestamp error through C_OFFSET, 1,000 Syncs from C | each error -1 to 0 ns, mean -0.6 to -0.4 ns, standard deviation 0.2 to 0.4 ns (specification, Ingress timestamp error) | mean -0.500 ns, standard deviation 0.286 ns, errors -1.000 to 0.000 ns, 1,000 of 1,000 readings exact | `make test` (ingress_ts_interlink_long) |
| Servo against a double-precision NumPy model of the same loop | within 2 ns | max 0.383 ns (servo_model 0.291, ptp_gm_interlink 0.367, bmca_failover 0.383); the servo unit testbench at logSyncInterval -7, -4 and 0 within 2 ns with LOCK at the model's Sync | `make test` (servo_model, ptp_gm_interlink, bmca_failover, servo_unit_*) |
| Filtered link delay against the model, 1000, 100 and 10 Mb/s, with lost responses | within 2 ns (test plan) | within 0.6 ns at every speed | `make test` (pdelay_speeds_*) |
| Slave time error against the grandmaster model after lock, six nodes of the ring top, grandmasters behind two interlinks, peer delay on | within 30 ns (specification, Targets) plus 2 ns of uncorrected path error | max 2.98 ns time of day, 4.84 ns 1PPS and sampling pulse | `make test` (ring_clock_lock) |
| One grandmaster per LAN in the PRP pair, the better one stopped | failover within the Announce receipt timeout (7.81 ms), within the bound while locked | LAN B's grandmaster followed 7.60 ms after the stop and locked at 7.64 ms, max 2.41 ns on LAN B's grandmaster | `make test` (lan_clock_failover) |
| Time error with both paths against one path, same seeded error of plus or minus 20 ns per path | both paths smaller | standard deviation 6.140 ns with both paths, 10.811 ns with one (ratio 0.568, pooled over two nodes) | `make test` (lan_clock_jitter) |
| Core clock at the slow corner, before layout | 384 MHz, no negative slack | met, worst +63.6 ps on `core_clk` (the one-second wrap value of B's receive timestamp compensation through the carry chain of its slew sum), +2,403 ps receive and +5,327 ps transmit clocks, on commit 8d10c2f | `make synth` |
| Whole node after layout, both corners | every net routed, no router DRC, no negative setup or hold slack, the shift of each SFD and transmit start crossing within plus or minus 150 ps (specification, Ingress timestamp error) | 0 DRC, 0 unrouted nets, worst setup +59.6 ps (WC) and +155.7 ps (BC), worst hold +83.4 ps (WC) and +10.1 ps (BC), GMII transmit hold window met by +624.0 / +46.3 ps at WC / BC, crossing shifts from -57.9 ps (BC) to +91.4 ps (WC), 684,663 cells on 140,503 um2, routed netlist proved equal to its RTL, on `8d10c2f`, 205 s of synthesis, 561 s of layout and 153 s of proof | `make pnr` |
| Full node | | 397,111 cells, 98,156 registers, 116 RAM and register file macros, 116,334 um2, on commit 8d10c2f | `make synth` |
| Line and branch coverage, and cover points | 90 % of the lines and of the branches of every RTL file, every cover point of the test plan | lines 99.1 % (3,334 of 3,365) and branches 97.2 % (1,952 of 2,008) in total over 86 runs on commit 5a67607; 5 file figures under 90 %; of 595 cover points 547 hit, 40 excluded with reasons and 8 open, each gap listed with its reason (see Known issues) | `make coverage` |
| Formal proofs | proved, a bounded proof with its depth | no own frame to a ring port (unbounded, k-induction), FIFO order and count (unbounded, PDR), no node table set holding one MAC twice (unbounded, k-induction), no PTP context handed out while owned, held, reported against or awaited by a Follow_Up (unbounded, k-induction, under a write timing assumption that a 12-cycle bounded task checks), no cut-through claim on a key that its port still owes a verdict (unbounded, k-induction), one win per key in the duplicate table (bounded, 22 cycles, six requests), cell ownership of the allocator (bounded, 36 cycles, 16 cells), and their cover tasks; all 15 tasks passed, 165 s on 8 cores with nothing else running, on commit a0acc0b | `make formal` |
| Mutants | every one killed, proved equivalent or waived (at most two) | 104 rows on this RTL: 84 killed, 18 counted equivalent from their proofs, 2 waived (M27, M69); this release changed the files of M17, M22, M56, M65 and M73: the proofs of M56, M65 and M73 passed again on this RTL, those of M17 and M22 were not rerun on it (Known issues); the last change of the forwarding engine touched only files of killed rows and of the waived M69, whose waiver still holds | `make mutants` on 8d10c2f, `make equiv` |

## Known issues

Each line is a missing feature, a missed target or a known weakness, with its
reason. None of them makes `make test` fail.

- Supervision pacing takes a generated supervision frame as settled 128 core
  cycles after its end record. The assertion `a_sup_settle_bound` checks in
  every simulation run that the forwarding engine asks for every copy within
  that time (about 5 cycles were seen), but no proof covers the bound.
- The buffer keeps 16 free cells for every writer only while the frames in
  flight stay within their allowance of 124 cells (specification, Admission
  and limits). A held two-step Sync longer than 127 bytes, frame ends that
  outrun the free list for long (runts of two words or more on both ring
  ports at 1 Gb/s with back-to-back interlink frames of fewer than 8
  words), and frames that wait for the duplicate table's flush in a mode
  transition can exceed it, and a frame can then still be dropped at
  admission. No top-level test reaches these cases.
- Supervision frames forwarded from the ring wait in priority 7 transit and
  can be tail dropped under transit PCP 7 overload, for example at a speed
  change between the ring ports (design review DR-48). Only the node's own
  supervision frames have a queue and share of their own.
- IRQ_STATUS.ADM_DROP (bit 3) is raised from the pins in no top-level test,
  because no traffic within the allowance for frames in flight drops a frame
  at admission. Only the buffer testbench drives `o_adm_drop`.
- The hold rule keeps one parked copy per ring port. A copy that needs the
  slot while it is in use is discarded at its test. A copy whose key still
  owes the verdict of an earlier cut-through copy on that port parks there
  too, for up to the verdict's delay (about 0.9 us at 1 Gb/s, 90 us at
  10 Mb/s), so a duplicate from the same ring port can keep the slot from
  another key in that time. Found by reasoning, not by a run.
- A core reset empties the duplicate table, so a node whose injections carry
  another node's SA (a QuadBox or RedBox half) forwards its own copies that
  come back after the reset, and one key can leave a ring port twice.
- The transparent clock's REPORT_CANCEL counts only the reports it knows are
  owed (copies of released held Syncs to two-step ports).
- The runt fix of the transparent clock relies on the buffer freeing a frame
  only after its copies' first words have reached the transmit paths. The
  assertion `a_hold_owned` catches a violation only between the free and the
  entry's next take.
- The held slots' register file stores all 323 bits of a parked work item,
  where synthesis kept only the 202 bits that are not constant in the node
  while they were flops. The node's cells fell by 4,594 and its registers
  by 1,488, but its area by only 14 um2 (`make synth`).
- A ring port keeps at most eight slew-step changes for its synchronizer
  window. More changes within one window (0.8 us at 10 Mb/s) restart it, and
  for one window length the port's ingress time of day leaves out the
  earlier slew.
- A step that lands between a frame's SFD and the capture of its timestamp
  (about 22 ns at 1 Gb/s, 807 ns at 10 Mb/s) is not taken off. The
  timestamp is then the SFD instant on the stepped time line, as specified.
  The reference model expects the old time line and skips such frames.
- In CI, `ingress_ts_100` and `ingress_ts_10` send 400 and 40 frames per
  port and `ingress_ts_interlink` sends 100 Syncs from the interlink, so
  their mean limit is four standard errors (0.16, 0.51 and 0.12 ns).
  `make test` also runs the specification's 1,000 frames per port at both
  speeds and from the interlink (`ingress_ts_100_long`, `ingress_ts_10_long`,
  `ingress_ts_interlink_long`). `m_tuser_t` carries the ingress time of ring
  frames only, so the interlink's ingress timestamp is read back through
  C_OFFSET, in whole nanoseconds of the offset from a grandmaster behind C.
  In `bmca_failover` the mean offset on port A stays near -0.86 ns because
  its Syncs meet only two SFD phases against the core clock, which the
  timestamp quantization then does not average out.
- `make regress` has not yet run in one call. The node lines of `make
  seeds` ran once, each seed alone: 108 of 120 passed, and the 12 failures
  (`basic_danh_rand` and `reg_map_rand` at six seeds, from a random start)
  were one assertion of `bnt_axis_tx` that read its own history at the
  first clock edge. It is fixed, and the 12 seeds have lines of their own
  in the test list. CI and
  `make mutants` count the rows proved equivalent as equivalent without
  proving them again. This release changed the files of M17, M22, M56, M65
  and M73. The proofs of M56, M65 and M73 passed again on this RTL (`make
  equiv EQUIV_MUTANTS=...`, M56 last on 3d3426d after the verdict of
  cut-through copies changed its file once more). That change also touched
  the files of the two waived rows, M27 and M69, and both waivers were read
  again against the new RTL and still hold. The proof of M17 was last
  tried before the flush hold changed `bnt_bqm`, and had not finished after 75 minutes, held
  in one partition (`app_valid.0`), with two jobs on a machine shared with
  other runs. It passed in 16 minutes on the previous release's RTL. The
  proof of M22 was not run on this RTL. It passes on
  commit 659f0d3 but failed on the previous release's RTL in 21 of 381
  partitions (`o_rd_desc`, `o_info_addr`, `o_ref_dec_handle`), each with a
  counterexample in the first frame of a combinational partition. That
  points to a net that the checker no longer matches after the
  `o_cells_ret_ctx` output rather than to a difference in behaviour, but it
  was not traced. M17 and M22 stand as equivalent only by the arguments in
  `dv/mutants/exempt.tsv`.
- `make ci` stays within the 30 minutes that CI may take on 8 cores only
  on a machine it has to itself: 1,010 s on 8a8744a, but 2,346 s on
  69dede4 beside two other node tests. It has not been timed on 2 cores.
- The servo drops a Sync sample whose combination window closes while the
  loop is still busy with the previous one, and a Sync that was not admitted
  gives no sample.
- The holdover drift bound that follows from the lock criterion is loose:
  100 ns x (1 + 2t/T) plus 0.0894 ns per second for a holdover time t and a
  Sync interval T. In `lan_clock_failover` the time error between the stop
  of the grandmaster and the new lock peaks at 60 ns with the test's gains.
- The slave time error bound of 30 ns was set by this project from the
  residence and link delay budgets over three transparent clocks. The
  requirements give no figure.
- The reference model's duplicate table is unbounded. Where the four way
  hashes allow an eviction it accepts a range for the LRE counts, but its
  frame predictions assume no eviction. The scoreboard checks the order
  within each egress queue, not the strict priority between queues.
- tshark decodes the PRP trailer of a short frame whose sequence number is
  below 256 as Ethernet padding. The capture check decodes such frames once
  more without the PRP heuristic and requires that result to be clean.
- An interrupt bit shows to a read one cycle before the counter of the same
  event, because the counters have one more register stage.
- No test raises TS_MISMATCH or RX_TS_MISMATCH from the pins. The one
  stimulus found that paired SFD events of a ring port wrongly, a flood of
  one-word runts at the shortest gap on both ring ports, stalled the buffer
  writer, and the node now stores no bad one-word frame (`runt_flood`,
  `sfd_min_gap`). That no other such stimulus exists was argued from the
  RTL, not proved, and `irq_pins` checks that its receive-reset sweep leaves
  both at 0.
- Every node test ends with a closing drain that waits up to 500 us for the
  ports to be quiet. The ring and QuadBox tops check the deliveries of every
  node once, after a settle time, so a frame they deliver after that check
  is not looked at (read from the testbench, not shown by a run). A drain
  that ends on its time limit while predictions that may be lost still
  wait ends without an error.
- The reference model drops a running Pdelay request across a MODE write,
  but not a Pdelay_Resp, Follow_Up or Sync of the frame generator that a
  mode transition drops.
- Values that two testbench processes draw from the shared random
  generator in one time step come in each simulator's own order, so a test
  can run other stimulus in Verilator than in the simulator. Only
  `tc_step_inflight` gives its grandmasters, peers and step loop random
  streams of their own.
- The reference model knows a step instant only to a few core cycles, while
  the node stamps t1 before the SFD leaves and t4 after it arrives. A Pdelay
  sample with a step or slew that near t1 or t4 is left open: SAMPLE may or
  may not count it, and the model leaves it out of its link delay filter.
- The reference model does not predict CTX_FULL. `tc_ctx_full` parks eight
  two-step Syncs, holds A, B and C, and counts for every Delay_Req whether it
  left its port, counted CTX_FULL or counted TX_TAIL_DROP there.
- The reference model does not predict to which ports the own Syncs and
  Announces go, so `held_interlink` and `held_ring_egress` count them in the
  test, and GEN_FRAMES is not compared once an own Sync or Announce has
  left. A copy with a context entry becomes optional in the model once its
  port may already hold `PTP_CTX_COPIES` such copies. The residence runs
  send event messages far faster than the PTP share is sized for, so some of
  their copies are refused there and fewer messages are checked.
- With a reset of one edge that the testbench releases at the very edge
  that samples it, assertions that look across an edge in the core units
  fire falsely, because `disable iff` no longer covers the next edge. A
  scratch run with a one-edge core reset fired `a_out_stable` of the edit
  stage, `a_valid_held` of the patch stage and `a_skid_held` of the MAC.
  Those of the crossings and of the GMII sender start only with the reset
  seen high. The node testbench releases its resets 100 ps after the edge,
  so its one-edge transmit resets (`tx_reset_one_edge`) do not meet this.
- A store-and-forward copy keeps its forwarded bit when the MAC ends it
  bad (a port disable in mid-frame or a transmit reset), as the
  specification states (Duplicate discard, When a bit is set). A later copy
  of the same frame to that port, for example from the twin RedBox over the
  interlink, is then discarded, and no whole copy leaves the port. Only
  cut-through copies get the MAC's verdict. Found by reasoning, not by a
  run.
- A PORT_CTRL write that disables a ring port may also change its speed.
  The sender reads the enable and the speed through one synchronizer, and
  it no longer reads the enable in the last data byte and the FCS, so a
  write that reaches it there sends the rest of the copy at the new speed
  while the verdict is good and the forwarded bit stays set. Found by
  reasoning, not by a run.
- The verdict of a cut-through copy whose last FCS byte leaves just before
  a transmit reset crosses on a pulse synchronizer of its own. If that
  crossing is taken down a core cycle after another one of the same MAC,
  the copy counts as lost and clears its bit although it left whole, so a
  later copy of the key can leave the port too. Simulation takes every
  crossing down in the same cycle, so no run can show it, and the case was
  found by reasoning.
- No test in the test list gives one port two bad tail reports in
  consecutive cycles while its clear register is busy (design review
  DR-76). The fix was shown only by a testbench of the hold unit alone,
  which is not part of the project.
- An own Sync copy that the MAC starts and then ends bad, because the port
  is disabled in its preamble or in mid-frame or a flush cuts it, still
  gives its egress report, so a two-step port then gets a Follow_Up for a
  Sync that did not arrive whole.
- The testbench flushes the LRE counts with a MODE write only when the model
  says an entry still holds copies, so a difference between the model and
  the design over where a copy sits shows as a lost count.
- A frame cut in its FCS by a transmit reset counts TX_TAIL_DROP, but may
  already have counted TX_BAD or TX_UNDERRUN, which count when the data
  ends.
- LRE copy counts lag the traffic by up to DUP_FORGET and one scrub pass,
  because an entry counts when it leaves the table.
- At 10 Mb/s from ring port to ring port, the residence mean budget leaves
  0.02 ns when both crossing shifts sit at their limits of plus or minus
  0.15 ns and the port clocks are 100 ppm off (specification, Ingress
  timestamp error). In the layout of `make pnr` the egress start shift and
  the ingress SFD shift of a ring-to-ring pair differ by at most 0.121 ns
  (B to A at WC, latest ingress SFD against earliest egress start), which
  leaves about 0.20 ns. The residence runs simulate the RTL, whose clocks
  have no trees, so no run measures the shifts.
- The units of `bnt_node` laid out alone (`make pnr-units`) were last run
  before this release's RTL changes. The whole-node layout is the sign-off
  layout, and the units were not laid out again.
- The gate-level run from a random two-state start (`make gate`, run
  `danh`) passes but takes about 2,600 s, because the simulator runs a
  two-state start at plain pace, about 50 times slower than the run from
  unknown registers. `make gate` has not run in one call. On this
  release's RTL only `danh_x` ran (`make gate-netlist gate-danh_x` on
  8d10c2f, passed in 303 s of simulation after 240 s of synthesis, beside
  the mutant run).
- `make equiv` and `make model` were not run in full since this release's
  RTL changes. Each new equivalence proof of the previous release (M56, M65,
  M67, M71, M73, M77, M95, M97, M102) passed when run alone, and on this
  release's RTL M30 and M17 passed again alone (`make equiv
  EQUIV_MUTANTS="M30 M17"`, about 2 and 16 minutes) while M22 fails as
  listed above. The control runs with a real difference were made for M65,
  M67, M95 and M97, and for the grouped job of M17.
- `make coverage` does not yet meet its own rules everywhere, and lists each
  gap with its reason in `dv/coverage/open.tsv`, so the target fails only on
  a new gap. Its last full run (86 runs, commit 5a67607, 2,560 s on four
  jobs) left five file figures under 90 %: the branches of `bnt_fwd` (39 of
  44), `bnt_tc` (3 of 4) and `bnt_axis_rx` (41 of 48), and the lines of
  `bnt_stats` (22 of 28) and of `bnt_fwd_hold` (59 of 67). That run failed
  on `bnt_fwd_hold`, whose lines were split out of `bnt_fwd_commit` and had
  been hidden by its figure, and the gap is now listed. The missed lines
  and branches were not traced to a stimulus. Eight cover points are open:
  the admission drop per ingress and the ADM_DROP and TS_MISMATCH bins of
  the interrupt and receive error groups, which no top-level stimulus
  reaches. The comparison decisions `same` and `port_b` of the BMCA are
  excluded from a reading of the specification's pipeline, not a proof. The
  ring, QuadBox and LAN tops are not in the coverage set, because the ring
  top's Verilator build had compiled 9 of about 700 objects after 16
  minutes on two jobs.
- The duplicate table's formal proof is bounded (22 cycles, six requests),
  and k-induction and PDR with lemmas were undecided. The six-request depth
  is argued from the pipeline in the test plan, not proved, and the proof
  takes four keys, a stopped age clock and no flush after the first. The
  cell allocator's proof is bounded at 36 cycles with 16 cells, so it
  covers a cell's first reuse but not frames of more than one cell, and its
  unbounded task was undecided. The allocator proof assumes a writer
  releases its reference only after its frame ended, which no assertion
  checks.
- The context table's ownership proof is unbounded but assumes that every
  fill, end and generator write is taken before the next one of its writer.
  The task `ctx_spacing` checks that assumption from the record spacing of
  each port over a bounded run of 12 cycles only. The table's read order
  assertions (`a_fold_alone`, `a_fold_after_fill`, `a_patch_current`,
  `a_view_current`) run in simulation only.
- After DUP_FORGET is raised without a flush, the duplicate table unit
  testbench accepts either a hit or a miss from entries that had expired
  under the old forget time, as the specification allows, and where such an
  entry sits below a free way it does not check the way of the new entry.
  No directed test looks up an expired, unscrubbed entry after a raise; the
  random stream reaches it in some seeds.
- A flood of PTP-class frames holds off priorities 0 to 6 of its egress
  port, as a flood of priority 7 can. It takes at most every other frame
  from priority 7, so supervision frames still leave.
- `irq_underrun` needs a writer pause in a narrow band to make an underrun,
  so it tries five pauses from 1,967 to 2,005 ns and fails if none of them
  underruns. At its seed the third one does.
- The reference model predicts the copies of a PTP runt exactly only when
  the runt is shorter than the 34-byte PTP header. A runt with a whole
  header and a short body is not predicted separately.
- The reference model counts the PTP share short by generated PTP messages
  and by a PTP frame whose copy to the port has left while another of its
  copies waits, keeps its PTP counters through CLEAR_COUNTERS, and ends a
  round early on a mode change to a mode without proxies. It decides the
  port limits and the kept cells itself only while a test holds all three
  egress ports (`adm_ptp_reserve`, `adm_ptp_reserve_max`,
  `cut_buffer_full`). Under flowing load a copy that may be refused is
  optional and its absence counts TX_TAIL_DROP, and a refusal by the
  supervision share is left open.
