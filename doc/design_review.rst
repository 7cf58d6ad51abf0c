==============================
Bitternut-HSR design review
==============================

The plan was reviewed before design work by reviewers who had no part in it
and saw only the requirements and the plan. They worked concrete cases
through it and reported the faults they could show. A second reading of the
plan found six more cases (DR-13 to DR-18). Every row below held for the
plan, and each fix is now part of the Bitternut-HSR specification.

The supervision unit, the node table, the LRE counters and the priority-7
cell reserve were reviewed the same way once they were specified, by a
reviewer who saw only the requirements and those sections of the two
specifications (DR-19 to DR-26).

The transparent clock's context reuse rule and shared read port, the
per-entry copy counts of the duplicate table, and the PTP queue with its
share and the pacing of supervision rounds changed the architecture. They
were reviewed the same way before their RTL, by a reviewer who saw only the
requirements and those sections (DR-27 to DR-37). DR-36 had no fix in the
RTL until the buffer split of DR-40.

DR-38 and DR-39 were not found by a review. The residence runs found the
first on the merged RTL, and a bounded proof of the context table found the
second. They are kept here because each changed a section of the
specification.

DR-40 to DR-42 are the faults that led to the buffer split with kept cells,
the supervision queue and the pacing assertion. The changed sections
(Priority, Admission and limits, PTP share and Sending) were reviewed the
same way before their RTL, by a reviewer who saw only the requirements and
those sections (DR-43 to DR-57). Where a row has no fix, it says why, and
the limits it leaves stand in the specification and the README's known
issues.

DR-58 to DR-64 were not found by a review. Tests and a probe found them on
the RTL. DR-58, DR-59, DR-63 and DR-64 changed sections of the
specification, and the other three were faults of the RTL or of an
assertion against text that already held. The four changed parts (the own
Syncs of the BMCA, the limit of PTP copies with a context, the bad one-word
frame that is not stored and the bound on the shift of the timestamp
crossings) were then reviewed by a reviewer who saw only the requirements
and the two specifications (DR-65 to DR-71). DR-72 and DR-73 were found
on the RTL after that review.

DR-74 was found on the RTL by a probe of the node. Its fix, the verdict of
the MAC on each cut-through copy with the tail reports behind it, was then
reviewed by a designer who worked cases through the changed RTL and the
changed section (Cut-through and store-and-forward). That review found
DR-75 and DR-76, and the transmit path testbench found DR-75 too. DR-77
was found on the RTL after that review.

Each row names the tests, models and runs of the Bitternut-HSR test plan
that cover it, by the names used there. A name marked planned has no test
yet.

.. list-table::
   :header-rows: 1
   :widths: 7 37 8 28 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-01
     - A two-step Sync reaches an idle egress. It is decided at word 2,
       before its twoStepFlag (word 3) is seen, so it goes out cut-through
       as a two-step Sync with no Follow_Up behind it, and the next hop
       times it out.
     - high
     - PTP messages are decided at the word that holds flagField, so a
       two-step Sync is held and folded to one-step.
     - ``tc_two_step_fold``
   * - DR-02
     - A one-step Sync goes out cut-through. Its start event comes before
       the incoming correctionField (word 4) has been parsed, so the patch
       would use a value not yet known.
     - high
     - The transparent clock computes the egress-independent part when cf
       is parsed, and the transmit path holds the patch word until both
       parts are there.
     - ``tc_one_step_cut``
   * - DR-03
     - A servo step lands while a Sync is held or in flight, or inside a
       Pdelay exchange. The correction or the link delay is off by the
       whole step, and the filter keeps the wild sample.
     - high
     - A residence counter that is never stepped or slewed carries every
       difference. Timestamps carry a step epoch, and samples that span a
       step are dropped.
     - ``time_step`` and ``time_slew`` (epoch per step and slew, residence
       counter never stepped), ``tc_step_inflight`` (known: the ingress time
       of day during a slew), ``time_step_inflight`` (planned)
   * - DR-04
     - In a QuadBox or behind a switch core, the interlink timestamp is
       read in another node's time base, and ``tuser`` would change while
       ``tvalid`` waits, which AXI4-Stream forbids.
     - high
     - The interlink reference instant is the first cycle a first beat is
       presented, on both sides, and ``tuser`` is fixed at presentation.
     - ``backpressure`` with the assertion ``a_m_axis_hold`` (``tuser``
       held until the first beat fires), ``tc_interlink_backpressure``,
       the ``tc_residence_*`` runs, ``quad_backpressure`` (stability on the
       joined interlinks; the residence across a QuadBox pair is planned)
   * - DR-05
     - Two QuadBoxes (or an HSR-PRP RedBox pair) with skewed delays both
       inject {X, n}. The second injection only set the forwarded bits, so
       {X, n} leaves a ring port twice.
     - high
     - Injections that keep an RCT sequence number test-and-set the
       forwarded bits and go only to the ports whose bit was clear.
     - ``hsr_modes`` (injection after the twin goes only to the port whose
       bit is clear), the ``hsr_rules`` model, ``quad_skew``
   * - DR-06
     - A Follow_Up is lost on path A. The held Sync from A had already set
       the delivered bit and then timed out, so path B's good Sync is never
       delivered. Likewise a store-and-forward copy that set its bit at the
       header and was then dropped suppresses its good twin.
     - high
     - A bit is set only by a copy that really leaves or is delivered:
       cut-through at the decision, store-and-forward at enqueue, a held
       Sync at release.
     - ``node_tail_drop`` (delivery refused by the queue and cell limits,
       forward copy refused on a busy egress), ``tc_fu_lost``
   * - DR-07
     - A reset of one domain, or a stopped receive clock, in mid-frame
       makes a toggle seen twice or an end word arrive after the stall
       timer. SFD events and frames fall out of step, and every later
       frame carries its predecessor's time.
     - high
     - Each frame's first word carries a frame number, checked against the
       core's event count. A mismatch invalidates the timestamp, is counted
       and resynchronizes.
     - ``node_ts_pairing`` (receive reset, core reset and stopped
       receive clock in mid-frame, ingress times of the following frames),
       ``tc_ts_pairing``, ``rx_reset_before_word`` (receive resets from the
       SFD to past the first word)
   * - DR-08
     - A reset on one side of a CDC FIFO only. After a transmit reset the
       core's write pointer is still live, and the MAC sends stale words
       with a fresh, good FCS. A core reset does the same to the receive
       FIFOs.
     - high
     - Every FIFO and toggle crossing has a two-sided reset handshake, and
       ``tx_en`` stays low until both sides have resumed.
     - ``resets`` (each domain alone in mid-traffic, a register read in the
       first cycle after the core reset)
   * - DR-09
     - A change from DANH to DANP while an HSR frame is in flight delivers
       it as non-PRP, and its twin is delivered again. The reverse change
       meets stale PRP entries and discards HSR frames.
     - high
     - Mode, LAN id and NetId are latched per frame, and a MODE write runs
       a sequenced transition that drains, flushes both tables and sets a
       done bit.
     - ``mode_change``, ``ring_mode_change``
   * - DR-10
     - A 1 Gb/s cut-through copy whose receive clock stops. The stall timer
       had to exceed a 10 Mb/s word gap, so the egress FIFO runs dry much
       earlier, and the MAC could close the frame with a good FCS over
       wrong bytes.
     - medium
     - The transmit MAC ends an underrun frame with ``tx_er`` and an
       inverted FCS, and the stall time is set per ingress speed.
     - ``corner`` (stopped receive clock at 1 Gb/s), ``bqm_unit`` (stall
       phases at 1 Gb/s and 100 Mb/s), ``node_stall`` (100 and 10 Mb/s,
       cut-through and store-and-forward egress, recovery after each)
   * - DR-11
     - The latency budget left out the input registers, lookup
       arbitration, RAM read latency and the MAC output registers (about
       63 ns), and the later decision of PTP messages.
     - medium
     - Budget corrected to about 437 ns for plain frames and 501 ns for
       PTP messages, against 600 ns.
     - ``latency``
   * - DR-12
     - The plan gave the interlink 1.5 GB/s, but its TDM slot limits it to
       384 MB/s each way.
     - low
     - Figure corrected. It still exceeds the 250 MB/s of deliveries at
       line rate.
     - ``node_line_rate`` (interlink throughput at line rate on both
       ring ports, 60-byte and 1,518-byte frames)
   * - DR-13
     - RedBoxes R1 and R2 serve one ring in HSR-PRP mode. R1 dies 300 bytes
       into an injection. Its fragments are cut through by R2 on both ring
       ports and end bad, but leave both forwarded bits set, so the good
       LAN B copy arriving on R2's interlink goes to no port. A QuadBox
       pair fails the same way.
     - high
     - A cut-through copy that ends bad clears its forwarded bit again. A
       copy that finds the bit set while a cut-through copy of its key is
       still being sent on that port waits for its end and tries again if
       it ends bad (the hold rule). The first fix discarded such a copy,
       and the ``hsr_rules`` model found that this still loses the frame
       when a RedBox dies in mid-frame.
     - the ``hsr_rules`` model, ``dup_clear`` (a cleared bit is won again),
       ``twin_hold``, ``ring_redbox_fragment``
   * - DR-14
     - One node of a QuadBox is reset while the other sends it a long frame
       on the interlink. The rest of the frame is taken as a new frame, or
       the sender's next frame is joined to the first beats, and the result
       leaves with a valid FCS. The interlink had no start mark.
     - high
     - ``tuser[1]`` marks the first beat in both directions. After reset
       the receiver discards beats until SOF, and an SOF inside an open
       frame ends it as truncated.
     - ``interlink`` (frame without ``tlast``, then SOF), ``resets`` (core
       reset with an interlink frame waiting at its end),
       ``quad_reset_mid_frame``
   * - DR-15
     - In HSR-SAN with 65 sources behind the interlink, one source is
       missing from the 64-entry proxy table. Its injected frame sets only
       the forwarded bits, returns from the ring, wins the delivered bit
       and floods back into the switch core.
     - high
     - Every injection with the own sequence number sets the delivered bit
       together with both forwarded bits.
     - the ``hsr_rules`` model, ``ring_san_proxy_full``, ``node_inject``
       (planned)
   * - DR-16
     - A node injecting at 4.8 kHz has a short core reset. Its sequence
       numbers restart at 0 while the other nodes still hold live entries
       for them, so about 200 ms of new samples are discarded with both
       paths healthy.
     - high
     - After a core reset no frame is taken from the interlink for the
       500 ms node reboot interval (parameter REBOOT_CYCLES), shown in
       PORT_STATUS.REBOOT_HOLD.
     - ``interlink`` (hold from the first cycle after reset, REBOOT_HOLD),
       ``ring_reboot_seq``
   * - DR-17
     - Master with two-step egress on both ring ports. The Sync leaves A at
       T and B 12 us later, but the Follow_Up generated from A's report
       goes to both ports, and B's neighbor accepts T. Its time is wrong
       by 12 us.
     - high
     - A generated Follow_Up goes only to the egress port whose timestamp
       report caused it.
     - ``ptp_fu_per_port``
   * - DR-18
     - The grandmaster sits behind the interlink. The BMCA keeps foreign
       masters only for the ring ports, finds none, makes the node master
       and lets its clock run free, so the sampling pulse drifts away from
       the rest of the ring.
     - high
     - The interlink is a third ingress port of the BMCA and the servo,
       with its own foreign masters and Announce timeout, zero link delay
       and the ``s_axis`` ingress timestamp.
     - ``ptp_gm_interlink``
   * - DR-19
     - The aging scan meets a frame or a command on the same set. A node due
       for removal whose frame ends a few cycles after the tick may be kept
       or removed and learned again, a new node in a full set whose way ages
       out may be learned or refused, and nothing said which.
     - medium
     - The scan, the updates and the commands share one pipeline and are
       serialized per set, order free and never a mix. Both outcomes of
       each case are stated, and a result comes from one read of the set.
     - ``node_table_unit`` (reads behind learns, scan against learns on
       entries it leaves alone), ``nt_aging``
   * - DR-20
     - In HSR-SAN with 64 proxies a round of 65 frames takes at least 4,160
       cycles, about four ticks at NODE_TICK 1,024. With LIFE_CHECK 1 a
       round falls due every tick, and the rule let the backlog grow
       without bound.
     - medium
     - At most one round waits. A round that falls due while another
       already waits is merged into it.
     - ``sup_unit`` (rounds that outlast several ticks)
   * - DR-21
     - Supervision frames and user frames of PCP 7 share the priority-7
       queue and cell reserve with PTP messages. A round of 65 supervision
       frames to a 100 Mb/s port passes QUEUE_FRAME_LIMIT, and 16 of them
       can fill the reserve, so a generated Follow_Up behind them is tail
       dropped.
     - medium
     - Supervision rounds are paced by the ring egress ports, one frame at
       a time, and a port that stays held is left out after a bounded
       wait. PTP messages have their own queue per egress port, served
       ahead of priority 7, with a fixed share of 32 copies and 32 cells
       outside QUEUE_FRAME_LIMIT and PORT_CELL_LIMIT.
     - ``ptp_sup_load``, ``bqm_unit``, ``sup_unit``
   * - DR-22
     - PORT_CELL_LIMIT is lowered below what priorities 0 to 6 hold, so the
       promise that priority 7 finds room fails, and "until the occupancy
       falls below it" and "would exceed" disagreed for a copy that fits
       exactly.
     - low
     - One rule (the port's cells and the copy's together within the
       limit), and the promise holds only while the limit is not lowered
       under traffic.
     - ``bqm_unit`` (limit per priority), ``node_tail_drop``
   * - DR-23
     - LIFE_CHECK is rewritten while SUP_EN is set, or SUP_EN is written 1
       again, and nothing said when the next round comes.
     - low
     - A new LIFE_CHECK takes effect at once, counted from the tick at which
       the last round fell due. A repeated SUP_EN write changes nothing.
     - ``sup_unit``
   * - DR-24
     - A MODE write from HSR-SAN to DANP in mid-round sends the rest of the
       round with an RCT and HSR TLVs, and an entry that becomes valid
       during the round may or may not be sent.
     - low
     - Stated as the behavior: a round keeps the mode and OWN_MAC of its
       start, and each proxy entry is read when the round reaches it.
     - ``sup_unit`` (mode change in mid-round)
   * - DR-25
     - "64 cycles after the frame's end" named no instant at the pins, and
       at 10 Mb/s the end reaches the core long after ``rx_dv`` falls.
     - low
     - The bound runs from the parser's end record, and the update is in
       the table at most 2 us after ``rx_dv`` falls at any speed.
     - ``sup_rx``, ``nt_full``
   * - DR-26
     - A fifth node in a full set that sends 1,000 frames counts
       NODE_TABLE_FULL 1,000 times while the counter was described as new
       nodes, and SUP_RX for a frame whose node cannot be learned was not
       defined.
     - low
     - NODE_TABLE_FULL counts frames, and SUP_RX counts every valid
       supervision frame passed to the table, learned or not.
     - ``nt_full``
   * - DR-27
     - A cut-through runt Sync whose PTP header never comes whole is copied
       to a two-step egress port. Its report waits for a readiness that
       never comes, so the Follow_Ups of that port stall and the context
       entry leaks.
     - high
     - An entry whose PTP header never came whole is made ready at its
       frame end, and the report of a Sync that ended bad is dropped as
       soon as its end is known.
     - ``tc_unit``, ``tc_runt_reuse``
   * - DR-28
     - A transmit path's hold of a context entry drops after its report
       while the report has not yet reached the Follow_Up stage, so the
       entry is released in the gap, taken again, and the Follow_Up request
       reads the new frame's base.
     - medium
     - The hold drops in the cycle after the report, and the Follow_Up
       stage holds the entry from that cycle, so the two overlap. The
       context table asserts that no entry is released while a report or
       request names it (``a_release_no_report``).
     - ``tc_unit``, ``tc_unit_rand``, every top-level run
   * - DR-29
     - An entry released while ready is taken again and read by a
       cut-through copy before its new fill write lands, so the copy gets
       the previous frame's base.
     - low
     - The take clears readiness, the frame end and the owed reports in its
       cycle (``a_patch_current``).
     - ``tc_unit``, ``tc_one_step_cut``
   * - DR-30
     - The scrubber and an allocation both take one entry that is no longer
       live, so the entry is counted twice or the scrubber's write removes
       the new key's entry, and a second copy of that key is forwarded.
     - medium
     - A scrub visit takes a request slot of the pipeline and passes the
       same-set bypass, so an entry leaves exactly once.
     - ``dup_unit``, ``dup_unit_s7``
   * - DR-31
     - A cut-through frame that ends bad is counted as a received copy, so
       its entry leaves as LRE_DUPLICATE where one good copy came.
     - low
     - Only good frames count, at their end test, and a bad end counts
       nothing for its port.
     - ``dup_unit``, ``rx_errors``, ``cut_underrun``
   * - DR-32
     - With DUP_FORGET 0 two copies that meet in the pipeline were said to
       land in one entry and also to allocate an entry each.
     - low
     - The bypass applies with DUP_FORGET 0 as well, and both sections say
       so.
     - ``dup_unit``
   * - DR-33
     - The interface specification still described LRE_UNIQUE,
       LRE_DUPLICATE and LRE_MULTI per copy.
     - low
     - The interface rows count table entries as they leave, with a pointer
       to Redundancy statistics.
     - the LRE comparison at the end of every ``tb_node`` test
   * - DR-34
     - Pacing a round on both ring ports at once lets a congested or stuck
       port stop supervision on the other, so the ring loses this node's
       supervision on a healthy path.
     - medium
     - A port that stays held is left out after 2^16, 2^19 or 2^22 core
       cycles (1000, 100, 10 Mb/s), and the round goes on to the other port
       alone until it lets go.
     - ``sup_unit`` (stuck port)
   * - DR-35
     - One PTP queue for transit and local copies sends a ring-to-ring Sync
       after interlink injections, against the rule that ring-to-ring
       traffic goes first.
     - low
     - The PTP queue has a transit half and a local half, transit first,
       sharing one share.
     - ``bqm_unit``, the scoreboard's order check
   * - DR-36
     - With the reset limits, 3 x 192 cells of PORT_CELL_LIMIT, three PTP
       shares of 32 cells and four open reservations of 16 cells exceed the
       512 cells of the buffer, so under best-effort overload on all three
       ports a PTP message can be dropped at admission.
     - medium
     - None in the RTL. Software that must rule it out keeps 3 x
       PORT_CELL_LIMIT at or below 352 cells (README known issues).
     - none
   * - DR-37
     - PTP-class frames from the interlink above the line rate keep the PTP
       queue full, and served ahead of priority 7 it starves every other
       queue.
     - low
     - After each PTP copy, one copy of priority 7 goes first if one
       waits, so supervision frames still leave. Priorities 0 to 6 wait
       behind the PTP queue as they wait behind priority 7.
     - ``bqm_unit``
   * - DR-38
     - When a copy of any other queue went first after each PTP copy, a
       port under best-effort load of long frames sent one PTP message per
       frame. Its PTP queue grew, the local half never had a turn behind
       the transit half, and every queued event message kept its
       transparent clock context until the table ran full.
     - high
     - Only priority 7 takes turns with the PTP queue, and the local half
       gets one copy after at most four transit copies in a row.
     - ``tc_residence_*``, ``bqm_unit`` (PTP local turn)
   * - DR-39
     - The context table's write ports served C after the ring ports, so an
       end write of C could wait behind the fold, the generator take and
       the ring writes until the next record of C, four cycles later,
       replaced it.
     - medium
     - C is served ahead of the ring ports.
     - ``ctx_spacing``
   * - DR-40
     - With the reset limits, three egress ports of 192 cells, three PTP
       shares of 32 and four open reservations of 16 add up to 736 cells
       against 512, so with all three egress ports congested a PTP message
       is dropped at admission.
     - high
     - The buffer sets aside the four writers' reservations, the PTP shares
       and the supervision shares. Other frames keep at most KEEP_CELLS
       (224), counted once per frame until it is freed, whatever the port
       limits, and the rest is an allowance for frames in flight.
     - ``adm_ptp_reserve``, ``adm_ptp_reserve_max``, ``bqm_unit``
       (congested phases), ``a_no_adm_drop``, ``a_keep_bound``
   * - DR-41
     - Under PCP 7 load from the interlink, the node's supervision frames
       wait in the local queue of priority 7, so a round of 65 frames
       outlasts its LifeCheck interval and neighbours age the node out.
     - high
     - Supervision frames of the local ingress use a supervision queue on A
       and B, served ahead of priority 7 and in the turn after a PTP copy,
       with a share of two copies per port.
     - ``sup_turn_pcp7``, ``ptp_sup_load``, ``bqm_unit``, ``a_sup_turn``
   * - DR-42
     - A forwarding engine that asks for a supervision copy after the
       generator lets go of the frame lets a round run one frame ahead, and
       no check sees it.
     - low
     - The bound is stated from the end record, and an assertion checks it
       in every run.
     - ``a_sup_settle_bound``, ``ptp_sup_load``, ``sup_turn_pcp7``
   * - DR-43
     - The last in-flight row was argued in frames, not cells. Long refused
       frames of two writers, and long PTP copies read on three ports while
       their cells wait for the free list, exceed its 20 cells, and a
       sustained stream of short frame ends outruns the free list.
     - high
     - The PTP share holds its cells until the frame is freed, and a refused
       frame stays in its writer's row until it is freed. Frame ends that
       outrun the free list for long are stated as a limit of the
       allowance.
     - ``bqm_unit`` (congested phases, frames in flight),
       ``a_no_adm_drop``
   * - DR-44
     - A 2,048-byte frame with an empty end word takes 17 cells, one more
       than its reservation and the priority-7 reserve.
     - high
     - None in the RTL: a good frame is at most 2,044 bytes from a ring port
       and 2,038 from the interlink (RX_OVERSIZE above), so it fits 256
       words. The text now says so, and what the writer does past 16 cells.
     - ``a_no_overflow_words``
   * - DR-45
     - Held two-step Syncs were not bounded in number or length, so a lost
       Follow_Up stream or long Syncs exceed their in-flight row.
     - medium
     - The eight held slots bound the number (HELD_FULL beyond). A held
       Sync longer than 127 bytes is stated as a limit of the allowance.
     - none
   * - DR-46
     - Read as written, a flushed or cancelled PTP copy never released its
       share, so a transmit reset would stop PTP on its port.
     - medium
     - Every charge now says when it ends: a read, cancel or flush for the
       queue and port counts, the frame's free for the kept cells and the
       PTP share's cells.
     - ``bqm_unit`` (flush phase)
   * - DR-47
     - The first frame of a round is not paced, so at a short LIFE_CHECK on
       a slow loaded port the supervision share refuses a third copy.
     - medium
     - None in the RTL: rounds that fall due faster than a port drains them
       cannot all leave. The text states the refusal and the smallest
       LIFE_CHECK per speed.
     - none
   * - DR-48
     - Supervision frames forwarded from the ring stay in priority 7 transit
       and can be tail dropped under transit PCP 7 overload at a speed
       mismatch.
     - medium
     - None: the change protects the node's own frames. Forwarded ones
       already go ahead of interlink load, and a share for them would need
       a rate bound that the ring does not give.
     - none
   * - DR-49
     - The PTP wait bound ignored transit copies that pass a local PTP
       message, up to four for each local copy.
     - medium
     - The bound counts the PTP copies sent ahead, transit copies included.
     - ``bqm_unit`` (PTP local turn), ``tc_residence_*``
   * - DR-50
     - The PTP throughput under priority-7 load was given as half the line
       rate, but the turn gives one message per frame.
     - medium
     - Stated as one message per maximum frame time plus PTP message time.
     - none
   * - DR-51
     - The round bound assumed 1,522-byte frames and gave no smallest
       LIFE_CHECK.
     - medium
     - The bound uses the largest stored frame and PTP message per speed,
       with the smallest LIFE_CHECK.
     - ``sup_turn_pcp7``
   * - DR-52
     - A receive reset in mid-frame appeared to leave the writer's frame
       open and the SFD pairing off.
     - medium
     - None: Reset of one domain alone ends the frame as truncated and
       restarts the port from a new preamble. The reviewer did not see that
       section.
     - ``resets``
   * - DR-53
     - Frame life did not say that a cut-through copy holds its frame, so a
       frame could seem freed while it is read.
     - low
     - The text says that every copy holds the frame. The RTL already did.
     - ``cut_reservation``, ``a_free_after_last_ref``
   * - DR-54
     - The settle bound named no end record and left no margin for
       ``o_sup_held``.
     - low
     - The end record is the one that reaches the forwarding engine, and a
       copy must be asked for less than 128 cycles after it, which shows it
       on ``o_sup_held`` by the time the generator lets go.
     - ``a_sup_settle_bound``
   * - DR-55
     - The order of decisions that meet on one counter was not stated.
     - low
     - One decision per cycle in commit order, seeing every earlier
       decision and every release of an earlier cycle.
     - ``bqm_unit``
   * - DR-56
     - Whether a cut-through copy can pass queued copies, and whether a
       cut-through PTP copy takes a PTP turn, was open.
     - low
     - Cut-through needs an idle egress, and a cut-through PTP copy counts
       as a PTP copy.
     - ``bqm_unit``
   * - DR-57
     - PORT_CELL_LIMIT rounds a copy's length up to cells, the kept cells
       and the PTP share count one cell more for some lengths.
     - low
     - None: the port limit is a per-port limit, not the cell budget, and
       keeping its rule keeps every port limit as it was.
     - none
   * - DR-58
     - A held interlink (``m_axis`` ``tready`` low, or C disabled with
       copies queued) held every own Sync, because the next Sync waited for
       the report of every port.
     - high
     - A port that owes a report or a Follow_Up is left out of the next own
       Sync, which waits only while every MASTER port owes.
     - ``held_interlink``, ``held_ring_egress``
   * - DR-59
     - A held egress port kept the transparent clock contexts of all its
       queued event copies, so the table ran full and every event message
       of every port was dropped with CTX_FULL.
     - high
     - At most ``PTP_CTX_COPIES`` (8) store-and-forward PTP copies with a
       context wait at each egress port, so the entries a port keeps are
       bounded.
     - ``held_interlink``, ``held_ring_egress``, ``tc_ctx_full``,
       ``bqm_unit``
   * - DR-60
     - ``rx_er`` on a preamble or SFD byte was ignored, so the frame counted
       RX_GOOD and was delivered.
     - medium
     - ``rx_er`` counts from the first preamble byte.
     - ``rx_er_preamble``
   * - DR-61
     - MODE_STATUS read BUSY and DONE both clear for one cycle at the end of
       a transition.
     - low
     - BUSY reads 1 through the done strobe, so BUSY, DONE and ACTIVE_MODE
       change at one edge.
     - ``mode_status_poll``, ``regs_unit``
   * - DR-62
     - The SFD pairing assertion rejected the shortest legal gap after a
       runt with one preamble byte, whose successor's SFD event reaches the
       queue first.
     - low (assertion only)
     - The assertion checks that the paired entry is the oldest.
     - ``sfd_min_gap``
   * - DR-63
     - The SFD and transmit start crossings had no bound on their shift,
       which moves every timestamp of a port.
     - medium
     - The shift, clock latency included, is bounded to 0.15 ns either way,
       and the layout reports and checks it at both corners.
     - ``make pnr``
   * - DR-64
     - One-word runts at the shortest gap on both ring ports at 1 Gb/s
       needed a cell per frame, more than the link slot hands out, so a
       buffer writer stalled, the receive crossing of B overflowed and
       RX_TS_MISMATCH climbed.
     - high
     - A bad frame that ends in its first word is not stored.
     - ``runt_flood``
   * - DR-65
     - An own Sync's wait for a port's report ended when its context was
       freed. A short copy can be read whole and its frame freed before the
       MAC starts it, so the port stopped owing while its report, and with
       TWO_STEP its Follow_Up, could still come.
     - medium
     - The wait ends at the release of the context, after every transmit
       path's hold and report (Context reuse), so a copy that can still
       report keeps its port owing.
     - ``held_interlink``, ``bmca_master``
   * - DR-66
     - Nothing said when a port stops owing a Follow_Up, so a refused
       Follow_Up copy could leave its port owing for ever. Nor did it say
       whether Syncs that fall due while one waits merge or queue.
     - low
     - A port owes a Follow_Up until its request is loaded, whatever the
       port's state then. A Sync that falls due while one waits merges with
       it, and the timer keeps its phase.
     - ``bmca_master``
   * - DR-67
     - The bound on the context entries of a port that stops sending left
       out the copy that the hold rule parks, so A or B can keep 12 entries
       and two ring ports 24, not 11 and 22.
     - low
     - The parked copy is in the bound. A and B keep at most 12 entries, C
       10 and two ports 24, and at least 7 remain.
     - none (``tc_ctx_full`` has no parked copy)
   * - DR-68
     - A bad frame that ends in its first word counts no MODE_DROP, but Mode
       transition, the MODE_DROP row and the interface row for a MODE write
       said that every frame decided during a transition counts MODE_DROP
       and is written.
     - low
     - Those three now speak of stored frames, and Frame life alone states
       that the frame is not stored.
     - none
   * - DR-69
     - The budget of the residence mean left out the rate of the residence
       counter. A rate error of e adds e times the residence to every
       residence, and at 20 ppm a 55 us residence under load at 100 Mb/s is
       off by 1.1 ns.
     - medium
     - The term is in the budget, and the target assumes the counter at the
       true rate (servo locked, or TB_ADDEND set to the actual core period).
     - none
   * - DR-70
     - At 10 Mb/s ring to ring the budget leaves 0.02 ns of the mean
       target, about two standard errors of a mean over 10,000 messages
       (0.011 ns). A layout at the shift limits with port clocks 100 ppm off
       would measure a mean above 1 ns in about 3% of runs.
     - low
     - None in the specification. The margin is listed as a known issue.
     - none
   * - DR-71
     - Budgets kept a residence error within 3.0 ns and a slave ingress
       timestamp of 1.4 ns, without the port clocks (up to 0.68 ns at
       10 Mb/s ring to ring) and the SFD shift.
     - low
     - Budgets give 3.7 ns at 10 Mb/s and 1.45 ns. The slave total stays
       about 27 ns.
     - none
   * - DR-72
     - A port whose copy of an own Sync was refused at the buffer, flushed
       or let go in its transmit path kept owing its report until the
       context was released, and the release waited for the copy to a held
       interlink. The port got no own Sync while the interlink was held.
     - high
     - The forwarding engine, the buffer and the transmit path name every
       copy they let go without a report, and the port stops owing at once.
     - ``held_refused_sync``, ``held_tx_reset_sync``,
       ``held_link_drop_sync``, ``bqm_unit``, ``tx_path_tx_reset``
   * - DR-73
     - A transmit reset of one or two edges keeps the crossing of a ring
       port inactive for about 12 core cycles. A copy that the buffer
       reader had taken just before it was ended by the flush with an empty
       first word, which reached the MAC after the crossing was active again
       and left as a frame of zeros with its HSR tag and an inverted FCS.
     - high
     - The flush of the port lasts until the crossing is active again and
       the reader and the transmit path hold no copy, and the MAC drops
       every word meanwhile.
     - ``tx_reset_one_edge``, ``tx_reset_short_burst``,
       ``tx_path_tx_reset``
   * - DR-74
     - A cut-through copy that the MAC ended bad at a port disable, or lost
       to a transmit reset after its last word had left the transmit path,
       kept its forwarded bit, because the forwarding engine learned the end
       only from the transmit path and from an underrun. A later good copy
       of the key to that port was discarded.
     - high
     - The MAC gives a verdict on every cut-through copy once its last FCS
       byte is out or the copy is dropped or lost. A good end report of the
       transmit path frees the key slot and leaves the key waiting for the
       verdict, and a bad verdict clears the bit.
     - ``cut_disable_clear``, ``cut_tx_reset_tail``, ``cut_underrun``,
       ``twin_hold``, ``tx_path_unit``
   * - DR-75
     - A cut-through copy dropped by the MAC at its first word, while an
       older one was still in the transmit FIFO, got its bad verdict only
       once the FIFO held no cut-through copy. A newer copy written in the
       meantime gave its good verdict first, so the dropped copy kept its
       bit and the newer copy, which had left good, cleared its own.
     - high
     - The MAC keeps one record per cut-through copy in the order taken,
       decided at once for a drop, and gives verdicts only from the oldest.
     - ``tx_path_cut_late``
   * - DR-76
     - Two open copies of one port lost by a transmit reset gave bad tail
       reports in consecutive cycles while the clear register was still
       busy. The key of the first was kept in a single register and
       overwritten, so its bit stayed set.
     - high
     - Each tail entry records its verdict and leaves only once its clear
       is queued.
     - none in the test list. A testbench of the hold unit alone showed the
       fault and the fix, and the node tests reach the case only in a
       window of a few byte times
   * - DR-77
     - Two frames of one key came into B back to back, and the first was
       cut through to the idle A. Its good end report freed the key slot
       while the MAC still sent it, so the second was cut through too, and
       its test-and-set at the header decision found the first copy's bit
       set and discarded it. A port disable or a transmit reset of A in the
       last bytes of the first copy then ended that copy bad, and its clear
       came too late. No copy of the key left A whole.
     - high
     - A header decision does not cut through while its key waits in the
       tail queue or the clear register of the egress. The copy goes
       store-and-forward and waits under the hold rule for the verdict of
       the earlier copy.
     - ``cut_second_disable``, ``cut_second_tx_reset``, the assertion
       ``a_cut_key_not_owed`` of ``bnt_fwd_hold``
