==========================
Bitternut-HSR test plan
==========================

We verify the node against one C reference model, written from the
Bitternut-HSR specification and the Bitternut-HSR interface specification
by an engineer who has not read the RTL. Where the model and the RTL
disagree, the specification decides which one is fixed. Expected values come
from the model or from an independent implementation, never from the design.

The tests below are planned, and the PTP tests wait for their units.

Strategy
========

Reference model
---------------

The model is a transaction-level C program called over DPI. For every
stimulus it predicts each egress frame byte for byte, its departure window,
every interlink delivery with its ``tuser``, every counter and every
IRQ_STATUS bit at each checkpoint, and, once the transparent clock exists,
each outgoing correctionField. Where the specification lets an outcome go
either way (its "order free" cases), the model returns the set of allowed
outcomes and the scoreboard accepts any of them.

Testbench tops
--------------

``tb_node``
  One node with a GMII/MII PHY model on each ring port (link cut, stopped
  clock, clock offset in ppm, ``rx_er`` injection), AXI4-Stream models on
  both interlink directions with random backpressure and gaps, an
  AXI4-Lite model, and a scoreboard fed by the reference model.

``tb_ring``
  A ring of four nodes plus a PRP pair (two HSR-PRP RedBoxes joining the
  ring to PRP LANs A and B, with DANP nodes on the LANs). A parameter turns
  it into two rings joined by a pair of QuadBoxes. Grandmaster models with
  seeded delay variation per path join once the PTP units exist.

Unit testbenches exist only for ``bnt_dup`` (``tb_dup``) and ``bnt_bqm``
(``tb_bqm``), the two hardest units. Everything else is tested at the top.

The testbench uses plain classes, mailboxes and tasks. Payloads are sized
and filled with ``$urandom`` from a seeded generator rather than with
``randomize()``. Each test runs on fixed seeds with assertions on, in the
simulator and in Verilator (``--assert``), and once from a random initial
state of the design in the simulator. Traffic on every ring port is written
as pcap and decoded by tshark's HSR, PRP and PTP dissectors, which must
report no malformed frame.

Assertions
----------

Every unit carries concurrent assertions on its handshakes (stability,
valid held until fire), FIFOs (no overflow, no underflow) and invariants.
The testbench binds these in addition:

- AXI4-Stream rules on both interlink directions, ``tuser`` stable from
  first presentation to fire, SOF only on first beats, ABORT never sent.
- AXI4-Lite rules on all five channels.
- ``o_x_tx_en`` low while the transmit crossing is inactive.
- The two duplicate invariants as concurrent properties (also proved, see
  `Formal proofs`_).

Sequences do not use ``or``, ``within`` or ``[->N]``, which Verilator does
not check.

Murphi models
-------------

Two small models are checked before the ``bnt_dup`` RTL is written, with
``make model`` outside CI.

``hsr_rules``
  The HSR and PRP forwarding rules for one duplicate key on a ring of three
  nodes: an HSR-PRP RedBox pair (LAN A and LAN B) and a DANH or HSR-SAN
  node that injects with its own sequence number. Links can be cut and an
  injector can die in mid-frame, leaving a fragment. A message that a
  state does not expect is an error. It checks that no frame leaves a port
  twice, that every live destination gets the frame once, that no node
  forwards its own frame, and that the model never deadlocks. It leaves out
  every other key (other traffic shows only as the free choice between
  cut-through and store-and-forward at an idle egress), aging, eviction and
  frame contents.

``dup_pipeline``
  The ``bnt_dup`` request pipeline, one rule firing per core cycle, with
  alternating read and write slots, the same-set bypass, the scrubber, the
  flush and reset, and only the stalls and bypasses the specification
  states. It is cut down to two skewed ways of two sets, three keys, two of
  the three bits and a 2-bit age stamp, so that keys collide in a set. A
  sequential table with the same allocation rule, updated at acceptance,
  predicts every response. It checks that every response matches, that a
  key lives in at most one way, and that the pipeline never deadlocks.

Idle fields are undefined in both models to keep the state space small. A
model that runs past five minutes is cut down, and this section then says
what it leaves out. Each counterexample becomes a directed test.

Formal proofs
-------------

SymbiYosys proves the two duplicate invariants on ``bnt_dup`` with the
forwarding decision logic around it, at 4 sets per way, 8-bit MACs and
4-bit sequence numbers.

``fv_dup_once``
  Within the table window no {SA, sequence number} is granted the same
  ring port twice.

``fv_no_own_forward``
  No frame whose SA equals the own MAC is ever granted a ring port.

Each proof is a bounded check of depth 40 cycles, with induction where it
closes. The depth reached is reported with the result. Each property is
also written as concurrent SVA and runs in every simulation.

Coverage
--------

Line and branch coverage is measured in Verilator and must reach 90% of the
RTL, with every exclusion given a reason beside it. The cover points below
are covergroups with plain crosses, read from Verilator's coverage data.

Mutants
-------

Thirty one-line faults are drawn once with ``shuf`` over the lines of the
shipped RTL units, half of them in control logic. A script picks the fault
of each line from a fixed list of operators:

- invert a condition or swap ``==`` and ``!=``,
- swap ``<`` and ``<=``, or ``>`` and ``>=``,
- swap ``&&`` and ``||``, or ``&`` and ``|``,
- replace a constant by the constant plus or minus one,
- drop one term of a sum or of a condition,
- tie the right-hand side of an assignment to 0 or to 1,
- swap two arms of a conditional.

The rows are kept in one table, with the file, the line, the old text, the
new text and the test that must catch the fault. The table is committed
before any mutant is run. A row leaves it only if the mutant does not build
or its line is gone, and later draws only add rows. Each mutant is applied
to a copy of the RTL and run against its test. A survivor gets a new test or
is proved equivalent with eqy or mcy. At most two survivors are waived, each
with a reason. A unit's share of the mutants joins CI in the landing where
its own tests first pass.

CI targets
----------

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Target
     - Contents
   * - lint
     - Verilator ``-Wall`` and slang on each shipped build
   * - test
     - every unit and top-level test below that has its units, on fixed
       seeds, with assertions on
   * - elab
     - synthesis reads the whole design and finds no latch, loop,
       undriven or multiply driven net
   * - coverage
     - line, branch and cover points (once every unit runs at the top)
   * - formal
     - ``fv_dup_once`` and ``fv_no_own_forward``
   * - mutants
     - the mutant table against its tests

Tests
=====

Each test has a short identifier, used in the design review table, the
known-issues list and CI. "Top" is the testbench it runs in.

Duplicate discard unit
----------------------

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Test
     - Top
     - Checks
   * - ``dup_basic``
     - tb_dup
     - test-and-set of each bit, hit and miss, old bits, responses in order
       within 8 cycles, ready at most every other cycle
   * - ``dup_bypass``
     - tb_dup
     - back-to-back requests on one key and on one set, outcome equal to the
       serial order
   * - ``dup_clear``
     - tb_dup
     - test-and-clear of a forwarded bit, then a test-and-set that wins
   * - ``dup_age``
     - tb_dup
     - entry live while fewer than DUP_FORGET ticks have passed, DUP_FORGET
       0, DUP_TICK 0, tick and forget changed at run time
   * - ``dup_wrap``
     - tb_dup
     - sequence wrap against an aged entry, age-stamp wrap, scrubber pass
       within 512 ticks
   * - ``dup_evict``
     - tb_dup
     - five and more keys on one set in every way, invalid and aged entries
       taken first, then the oldest evicted
   * - ``dup_flush``
     - tb_dup
     - flush invalidates every entry within 4,096 cycles, requests during
       the flush
   * - ``dup_random``
     - tb_dup
     - random keys, masks and operations against the model

Buffer and queue unit
---------------------

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Test
     - Top
     - Checks
   * - ``bqm_tdm``
     - tb_bqm
     - one access per client every eight cycles, full rate on all clients
       at once
   * - ``bqm_admit``
     - tb_bqm
     - 16-cell reservation at the first word, admission drop, unused cells
       returned
   * - ``bqm_limits``
     - tb_bqm
     - queue frame limit, port cell limit, tail drop, limit lowered below
       the occupancy
   * - ``bqm_prio``
     - tb_bqm
     - strict priority, transit before local, FIFO within a queue
   * - ``bqm_cut``
     - tb_bqm
     - cut-through reader never passes the writer, at each writer speed
   * - ``bqm_stall``
     - tb_bqm
     - stall timeout of four word times per speed ends the frame truncated
   * - ``bqm_flush``
     - tb_bqm
     - egress flush drops every queued copy and counts tail drops
   * - ``bqm_leak``
     - tb_bqm
     - random multi-copy traffic, every cell free again at the end

Node
----

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Test
     - Top
     - Checks
   * - ``node_smoke``
     - tb_node
     - ID and VERSION, one frame each way in DANH
   * - ``node_regs``
     - tb_node
     - reset value and access type of every register, ``wstrb``, unmapped
       and unaligned addresses, AW and W in either order and together, read
       and write of one register in one cycle, B and R backpressure
   * - ``node_counters``
     - tb_node
     - every counter and its ordering rule, read in the event cycle, clear
       against an event, wrap (counter preloaded by the testbench)
   * - ``node_irq``
     - tb_node
     - each IRQ_STATUS source, enable, W1C against a new event
   * - ``node_classes``
     - tb_node
     - every frame class with and without VLAN and HSR tag, priorities,
       RUNT class
   * - ``node_filter``
     - tb_node
     - own MAC, broadcast, MCAST entries and VALID, ALL_MULTI, PROMISC
   * - ``node_fwd_danh``
     - tb_node
     - DANH ring rules: own drop, forward exceptions, delivery with tag
       removal, untagged frames, PDELAY consumed
   * - ``node_fwd_danp``
     - tb_node
     - DANP rules: first copy delivered, wrong LAN, no RCT, own drop
   * - ``node_fwd_san``
     - tb_node
     - HSR-SAN: proxy learning, proxied SA dropped, proxied DA not
       forwarded, full table
   * - ``node_fwd_prp``
     - tb_node
     - HSR-PRP: own NetId not delivered, RCT appended on delivery,
       injection keeping the RCT number and path, forwarded bits tested
   * - ``node_inject``
     - tb_node
     - interlink injection in each mode, own sequence numbers (start, use,
       wrap), three bits set, both copies one number
   * - ``node_edits``
     - tb_node
     - tag insert and removal, RCT append and removal, padding, VLAN
       placement, longest frames (2,038 bytes in, 2,048 on the wire)
   * - ``node_rx_errors``
     - tb_node
     - FCS, ``rx_er``, alignment, runt, oversize and truncation at each
       speed, one counter per frame in the stated order
   * - ``node_lsdu``
     - tb_node
     - LSDU mismatch counted and not forwarded store-and-forward, and a
       cut-through copy ends bad
   * - ``node_axis_rx``
     - tb_node
     - ``tkeep`` patterns, ABORT, runt and oversize, C_EN low, random
       backpressure
   * - ``node_axis_sof``
     - tb_node
     - core reset in mid-frame on ``s_axis``, sender abandoning a frame
       without ``tlast``, SOF inside an open frame, with no partial frame
       injected
   * - ``node_axis_tx``
     - tb_node
     - SOF and ``m_tuser_t`` layout, ``tuser`` held while stalled, random
       ``tready``
   * - ``node_cut_through``
     - tb_node
     - cut-through only with an idle egress and equal speeds, and 100 Mb/s
       ingress into an idle 1 Gb/s egress goes store-and-forward
   * - ``node_cut_bad_clear``
     - tb_node
     - a cut-through copy that ends bad clears its forwarded bit, and a
       later good copy from the interlink or the other ring port uses the
       port
   * - ``node_cut_bad_overlap``
     - tb_node
     - a good copy decided while the bad copy is still being sent is
       discarded (the listed limit)
   * - ``node_stall``
     - tb_node
     - stopped receive clock during cut-through at each speed: RX_TRUNC,
       copy ends with inverted FCS and ``tx_er``, underrun counted when the
       egress runs dry first
   * - ``node_tail_drop``
     - tb_node
     - a tail-dropped store-and-forward copy sets no bit, and its twin
       passes
   * - ``node_adm_drop``
     - tb_node
     - interlink stalled until the buffer fills, admission drops counted,
       ring transit keeps flowing
   * - ``node_prio``
     - tb_node
     - strict priority, transit before local, DEFAULT_PCP, PTP and
       supervision at 7
   * - ``node_port_enable``
     - tb_node
     - disabled and down ports get no copies and count nothing, disable
       and link loss in mid-frame, enable in mid-frame, speed change while
       disabled
   * - ``node_latency``
     - tb_node
     - SFD in to SFD out at 1 Gb/s with an idle egress for every length
       from 60 to 2,044 bytes and every class, under 600 ns
   * - ``node_line_rate``
     - tb_node
     - minimum frames at line rate on both ring ports, every delivery
       reaches the interlink, nothing dropped
   * - ``node_reset_core``
     - tb_node
     - core reset in mid-traffic: no stale or good-FCS garbage on any port,
       tables empty, frames arriving during the table flush delayed and not
       dropped, register access in the first cycle after the reset
   * - ``node_reset_rx``
     - tb_node
     - each receive reset alone in mid-frame: RX_TRUNC, cut-through copy
       ends bad and clears its bit, first frame 32 port cycles after the
       reset received whole
   * - ``node_reset_tx``
     - tb_node
     - each transmit reset alone in mid-frame: ``tx_en`` low, queued copies
       counted as tail drops, bits cleared, first copy after the crossing
       is active sent whole
   * - ``node_ts_pairing``
     - tb_node
     - receive reset, core reset and stopped clock in mid-frame, then the
       ingress times of the following frames, RX_TS_MISMATCH and zero
       times on a mismatch
   * - ``node_reboot_hold``
     - tb_node
     - ``tready`` low and REBOOT_HOLD high for REBOOT_CYCLES after a core
       reset whatever C_EN holds, ring traffic not held, own numbers
       restart at 0
   * - ``node_mode_change``
     - tb_node
     - transitions in each direction under traffic, MODE_DROP, BUSY and
       DONE, MODE_DONE interrupt, write during BUSY, write that changes
       nothing
   * - ``node_random``
     - tb_node
     - long random traffic in every mode with errors, backpressure and
       register writes, against the model
   * - ``node_random_init``
     - tb_node
     - random initial state, then reset: every control output known, and
       ``node_smoke`` passes

Time base
---------

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Test
     - Top
     - Checks
   * - ``time_addend``
     - tb_node
     - residence counter and time of day rate, ns wrap into seconds, addend
       change
   * - ``time_step``
     - tb_node
     - exact stepped value within 4 cycles, epoch, snapshot coherent, STEP
       with SNAPSHOT and with SLEW
   * - ``time_slew``
     - tb_node
     - positive and negative slew, rate 0, slew replaced, slew ended by a
       step
   * - ``time_pulses``
     - tb_node
     - 1PPS and 4.8 kHz sampling instants and widths, enables, re-aim after
       a step
   * - ``time_step_inflight``
     - tb_node
     - step and slew while frames are in flight, with ``m_tuser`` times
       following the epoch rule

Ring
----

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Test
     - Top
     - Checks
   * - ``ring_basic``
     - tb_ring
     - every frame delivered once to each addressee, own frames removed,
       nothing circulates
   * - ``ring_path_cut``
     - tb_ring
     - minimum frames at line rate both ways, a link cut mid-run and a
       frame truncated mid-forward: nothing lost, every frame on the
       interlink exactly once
   * - ``ring_wrap``
     - tb_ring
     - sequence wrap against aged entries at a short forget time
   * - ``ring_redbox_fragment``
     - tb_ring
     - HSR-PRP RedBox pair, one loses power in mid-injection, and the good copy
       from its twin still reaches every ring node
   * - ``ring_reboot_seq``
     - tb_ring
     - a node injecting at 4.8 kHz is reset, and after the hold its new frames
       are delivered by every other node
   * - ``ring_san_proxy_full``
     - tb_ring
     - HSR-SAN with 65 sources behind the interlink: returning frames are
       never delivered back to the interlink
   * - ``ring_mode_change``
     - tb_ring
     - one node changes mode in a live ring
   * - ``ring_pcap``
     - tb_ring
     - every ring frame decoded by tshark's dissectors with no malformed
       warning
   * - ``quad_skew``
     - tb_ring
     - two QuadBoxes with skewed delays, no frame leaves a port twice
   * - ``quad_backpressure``
     - tb_ring
     - random backpressure on the joined interlinks, AXI4-Stream
       assertions, no loss and no duplicate
   * - ``quad_reset_mid_frame``
     - tb_ring
     - either node of a QuadBox reset in mid-frame, no corrupt frame with a
       valid FCS on any ring

PTP (units not yet implemented)
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Test
     - Top
     - Checks
   * - ``tc_residence``
     - tb_ring
     - residence error within plus or minus 6 ns and mean within plus or
       minus 1 ns over 10,000 event messages with 90% background traffic
   * - ``tc_one_step_cut``
     - tb_node
     - one-step Sync cut-through at 10, 100 and 1000 Mb/s, with and without
       VLAN, correctionField against the model
   * - ``tc_two_step_fold``
     - tb_ring
     - two-step grandmaster through an idle egress: one-step Sync with
       correct cf and origin out of every hop
   * - ``tc_fu_lost``
     - tb_ring
     - a Follow_Up lost on its own path is never matched with the other
       path's, and the other path's Sync is delivered and forwarded
   * - ``tc_step_inflight``
     - tb_node
     - step and slew while Syncs are held and in flight and during Pdelay
       exchanges, with cf and link delay within target
   * - ``tc_tx_reset``
     - tb_node
     - transmit reset cancels owed egress timestamp reports
   * - ``pdelay_basic``
     - tb_ring
     - link delay per port, filter, value held while responses are missing
   * - ``servo_track``
     - tb_ring
     - servo within 2 ns of the double-precision model
   * - ``bmca_failover``
     - tb_ring
     - one grandmaster per LAN, failover between them
   * - ``ptp_fu_per_port``
     - tb_node
     - two-step egress on both ports with the Sync leaving B late, where each
       Follow_Up goes only to its own port and carries its own time
   * - ``ptp_gm_interlink``
     - tb_ring
     - grandmaster behind the interlink is selected and followed, and the sampling
       pulse stays within target
   * - ``sup_basic``
     - tb_ring
     - supervision frames sent and read, node table counters

Cover points
============

Each cover point is a covergroup or a cross of them. The covering tests are
those above whose checks name the same feature.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Cover point
     - Bins
   * - class x ingress x mode
     - every frame class, ingress A, B and C, the four modes
   * - class x egress
     - every class leaving A, B and C
   * - length
     - 60, 61 to 63 (padded on removal), 64, 65 to 1,500, 1,501 to 2,037,
       2,038 (interlink maximum), 2,044 (ring maximum), runt, oversize
   * - tags
     - no tag, VLAN, HSR, VLAN and HSR, RCT, VLAN and RCT
   * - speed
     - 1000, 100, 10 Mb/s per ring port, and both mismatched pairs
   * - receive error kind
     - each of RX_TRUNC, RX_OVERSIZE, RX_RUNT, RX_ALIGN_ERR, RX_ERR,
       RX_FCS_ERR, RX_LSDU_ERR, RX_WRONG_LAN, RX_OWN_DROP, RX_ADM_DROP,
       RX_TS_MISMATCH, and two errors in one frame
   * - truncation cause
     - receive reset, core reset, disable, link loss, stall timeout,
       ABORT, SOF in an open frame, bad ``tkeep``
   * - reset per domain in mid-traffic
     - core, A rx, B rx, A tx, B tx, each in mid-frame, between frames and
       with an access in the first cycle after
   * - copy kind
     - cut-through, store-and-forward on busy egress, store-and-forward on
       speed mismatch, interlink, local
   * - cut-through end
     - good, bad FCS, stall truncation, underrun, LSDU mismatch, transmit
       reset
   * - tail drop
     - queue frame limit, port cell limit, transmit reset
   * - admission drop
     - per ingress port
   * - duplicate outcome
     - hit, miss, aged, evicted, bypass, test-and-clear, per bit
   * - sequence wrap
     - own counter wrap, wrap against an aged entry
   * - mode transition
     - every ordered pair of modes, write during BUSY, write without change,
       frame dropped with MODE_DROP
   * - register races
     - counter read in its event cycle, clear with an event, W1C with an
       event, AW with W, AW before W, W before AW, read and write in one
       cycle
   * - interlink flow
     - ``tready`` low in mid-frame, ``tvalid`` gap in mid-frame, reboot
       hold, C_EN low
   * - time base
     - step, slew up, slew down, slew replaced, step with snapshot, epoch
       wrap
   * - requirement corners
     - Follow_Up lost on its own path, frame truncated by a link cut
       mid-forward, sequence wrap against an aged entry, one grandmaster
       per LAN with failover, 100 Mb/s ingress into a 1 Gb/s idle egress
   * - review cases
     - fragment from a dying RedBox, reset in mid-frame on the interlink,
       injection returning with a full proxy table, reboot hold,
       Follow_Up per port, grandmaster behind the interlink
