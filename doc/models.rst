=========================
Duplicate-discard models
=========================

Two Murphi models were checked with Rumur before the ``bnt_dup`` RTL was
written. ``dv/murphi/hsr_rules.m`` holds the HSR and PRP message rules that
set and clear the duplicate bits, and ``dv/murphi/dup_pipeline.m`` holds the
``bnt_dup`` request pipeline cycle by cycle. ``make model`` builds each with
Rumur, compiles the verifier with ``-O2 -mcx16`` and runs it with a limit of
five minutes.

Idle fields (empty link slots, empty pipeline stages, invalid entries) are
undefined, so that states differing only in dead values are merged. Rumur
reports a state as a deadlock when no rule leads out of it. The rules model
has one rule, enabled only when everything has settled, that flips a marker
bit, so only a state that is stuck with work left is reported. The pipeline
model always moves, because every rule firing is a clock edge.

HSR and PRP rules
=================

Contents
--------

The ring has three nodes. Nodes 0 and 1 are an HSR-PRP RedBox pair on LAN A
and LAN B, and node 2 is an HSR node with its own interlink. One duplicate key
is modelled, in one of two start states:

- The frame comes from a PRP source. Each LAN hands its copy to its RedBox,
  which injects it keeping the RCT sequence number. Node 2 is the
  destination, and the RedBoxes never deliver it (own NetId).
- The frame comes from node 2 with its own sequence number. Both RedBoxes are
  destinations, and node 2 must never deliver it back.

Every egress link is a queue of up to three copies. A copy is open while it
is being sent and then ends good or bad. The receiver takes the header
decision on the copy at the head of the link and later its frame end. Each
node keeps ``fwd_a``, ``fwd_b`` and ``deliv`` for the key, with these rules:

- A cut-through copy test-and-sets its forwarded bit at the header decision.
  If its source copy ends bad, it ends bad too and clears the bit again.
- A store-and-forward copy test-and-sets its bit at the frame end of a good
  frame and is queued only if the bit was clear.
- Delivery test-and-sets ``deliv`` at the frame end of a good frame.
- An injection with the own sequence number sets all three bits and goes to
  both ports.
- An injection that keeps an RCT sequence number test-and-sets the forwarded
  bits and goes only to the ports whose bit was clear.

Other traffic is not modelled. It shows only as a free choice between
cut-through and store-and-forward whenever the egress holds no open copy. At
most one failure happens per run, at any point: a ring link is cut in both
directions, a RedBox dies (its links are cut and the copies it is sending
end bad at the neighbours), or a PRP LAN loses its copy.

We left out the own-SA and proxy-table drop on purpose, so that only the bits
keep a returning copy from being forwarded or delivered.

Checks
------

- A good copy leaves a ring port at most once.
- No node forwards a copy it injected itself.
- Node 2 never delivers its own frame back to its interlink.
- No interlink gets the frame twice.
- When everything has settled, every destination that is still alive has the
  frame exactly once.
- No deadlock, no link queue overflow, and no second copy held behind one
  cut-through copy.

What it found
-------------

With the rule as first written (a copy that finds its bit set is discarded),
the model lost the frame in seven rule firings. Call the RedBox that dies X
and its twin Y:

1. X injects its LAN copy on both ports.
2. Y cuts the copy from X through towards node 2 and sets its forwarded bit
   for that port.
3. Y injects its own LAN copy. The bit towards node 2 is set, so the copy
   goes only towards X.
4. X dies. Its copy towards node 2 was still queued and is lost, and its copy
   towards Y ends bad.
5. Y ends its cut-through copy bad and clears the bit, but its good copy is
   already gone.

Node 2 receives only bad copies, although Y, its LAN and the link from Y to
node 2 are healthy. The rule as first written was listed in the
specification as a known limit of the bad cut-through copy. The model shows
that it loses the frame, which breaks the requirement that no frame is lost
when a neighbour dies.

The fix in the model holds the copy instead of dropping it. A
store-and-forward copy or an injection whose test-and-set finds its bit set,
while a cut-through copy of the same key is still being sent on that port,
waits for the end of that copy. If the cut-through copy ends bad (and clears
the bit), the held copy test-and-sets again and is queued store-and-forward.
If it ends good, the held copy is discarded. The forwarding unit can tell
this case apart without new table state, because it keeps the key of every
cut-through copy of a port that is still being sent or still owes its
verdict, and a copy of such a key is never cut through. One held copy per
port was always enough. With the hold, every check passes.

The hold is a change to the forwarding rules, not to ``bnt_dup``. The
specification now states it as the hold rule and no longer lists the limit.
The directed test ``twin_hold`` on ``tb_node`` covers it.

We also made sure the checks are not empty by breaking one rule at a time.
Each broken rule is found in under a second:

.. list-table::
   :header-rows: 1

   * - Rule removed
     - Result
   * - RCT injections only mark the forwarded bits
     - a frame leaves a port twice
   * - own injections do not set ``deliv``
     - own frame delivered back
   * - a bad cut-through copy keeps its bit
     - a live destination misses the frame
   * - own injections do not set the forwarded bits
     - a node forwards its own frame

Size and run time
-----------------

.. list-table::
   :header-rows: 1

   * - Configuration
     - States
     - Rules fired
     - Time
     - Result
   * - with the hold
     - 338,786
     - 1,488,698
     - 2 s
     - no error
   * - without the hold
     - about 40,000 before the error
     - about 100,000
     - under 1 s
     - destination misses the frame

Times are for eight threads. With several threads the error is found after a
different number of states from run to run.

What it leaves out
------------------

- Other keys, table eviction and aging, so the table window is taken as
  endless.
- Delay between a link cut and the sender seeing the link down.
- Frame corruption without a failure, PTP held Syncs, mode changes and frame
  contents.
- More than one failure per run, and links that come back.

Request pipeline
================

Contents
--------

The model has two skewed ways of two sets and three keys. Keys 0 and 2 share
set 0 of way 0, and keys 1 and 2 share set 1 of way 1, so every set sees two
keys and key 2 can force an eviction. It keeps two of the three bits
(``fwd_a`` and ``deliv``) and a 2-bit age stamp, so half the stamp period is
two ticks.

Each rule firing is one clock edge. In an accept cycle the environment may
offer nothing, a test-and-set of ``fwd_a`` or ``deliv``, or a test-and-clear
of ``fwd_a``, on any key. The age clock ticks every four to six cycles, at a
free point. The pipeline is the one the RTL builds:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
   * - 0
     - accept a request, or a scrub visit in a free slot
   * - 1
     - read every way at the set of the key (scrub: at the scrub pointer)
   * - 2
     - bypass from the write of this cycle, compare keys and ages
   * - 3
     - hit, old bits, victim (first free way, else oldest, lower way on a tie)
   * - 4
     - write the one changed way (scrub: every stale way), response out

Reads fall in odd cycles and writes in even ones. The scrub owes two visits
per tick, uses free accept slots, and takes the accept slot from requests
once three visits are owed. After reset the flush clears one set of every
way per cycle once the pipeline is empty.

A sequential table predicts every response. It applies each request at its
acceptance, with the true age of each entry (ticks since allocation, never
wrapped) and the same allocation rule.

Checks
------

- Every response matches the sequential table in hit and old bits.
- A key is live in at most one way.
- The queue of expected responses matches the requests in flight.
- A way is never read and written in one cycle.
- The scrub debt never overflows.
- No deadlock.

What it found
-------------

The pipeline as built passed. The decisions it had to settle were these:

- The age of an entry is taken against the tick count captured at
  acceptance, so a tick between acceptance and compare does not make the
  response differ from the sequential order.
- Only the operation two slots ahead can write a set that an operation has
  already read, so one bypass register per way is enough, and the scrub
  visits take the same bypass as requests.
- The forget time in force is capped at half the stamp period. Without the
  cap (forget time 3 of 4 ticks), a stale entry looked live again and a key
  was found in two ways. The specification limits DUP_FORGET to 511 and the
  RTL caps it at 512.
- The scrub must be able to take slots from requests. Without stealing,
  back-to-back requests starved it and its debt overflowed.
- Removing the bypass gave a wrong hit within a few cycles of the start.

Size and run time
-----------------

.. list-table::
   :header-rows: 1

   * - Forget time (ticks)
     - States
     - Rules fired
     - Time
   * - 1
     - 169,817
     - 2,053,070
     - 2 s
   * - 2
     - 1,797,307
     - 21,405,930
     - 45 s
   * - 3 (capped to 2)
     - 1,797,307
     - 21,405,930
     - 34 s

The committed model uses a forget time of 2. Times are for eight threads,
and two cores should take about three minutes.

What it leaves out
------------------

A version with a flush input free in every cycle was stopped at five minutes
after 6.5 million states without an error. The model therefore runs the
flush only once, after reset, and leaves out a flush or reset in the middle
of traffic. The directed tests ``dup_flush`` and ``dup_reset`` cover both.
A first version that let the age clock tick at any gap of four cycles or
more (with the scrub then stealing at two owed visits) passed 9.9 million
states in 5.5 minutes, so the gaps were cut down to four to six cycles, and
longer gaps are left out.

It also leaves out the ``fwd_b`` bit, masks of more than one bit, lookups
with an empty mask, changes of the forget time and the tick period while
requests are in flight, and response tags.

Formal check of one win per window
==================================

``dv/formal/dup/fv_dup_once.sby`` checks ``bnt_dup`` with four sets per way
and full-width keys. The requests use at most four keys, chosen freely in
the first cycle, and the age clock is stopped with a forget time other than
zero, so no entry is evicted or aged and every run stays inside the table
window. Reset comes in the first cycle and the table is then flushed as
after every reset. For one key and one bit, also chosen freely, the harness
checks that a test-and-set finds the bit clear at most once unless a
test-and-clear of that bit was answered in between.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Result
   * - ``bmc``
     - smtbmc with Bitwuzla, 22 cycles
     - passes in about two minutes (``make formal-dup_once``, 116 s; bounded:
       reset, flush and six requests with their responses)
   * - ``cover``
     - smtbmc with Bitwuzla
     - a copy that finds the bit set at cycle 13, and a second win after a
       clear at cycle 15

The proof is bounded. ABC PDR was still at frame 9 after 25 minutes and was
stopped, and k-induction with smtbmc at depth 12 failed its induction step
from an unreachable state, so neither task is kept. A later attempt gave
the harness lemmas that tie the table, every pipeline stage, the bypass
and the response tags to one another. With them, k-induction of depth 2
(Bitwuzla, and Yices with two or four sets per way) and of depth 1 (Boolector
with two keys and two sets per way) was still undecided after 10 to 25
minutes, and PDR with two sets per way and keys cut to four free bits was
at frame 10 after 20 minutes. These runs shared the machine with other
jobs. A third attempt with invariants on the table, the pipeline stages,
the words read and a four-cycle delay line of requests was undecided after
5 to 13 minutes with k-induction and PDR. None of them is kept, and
``make formal`` runs the bounded task. The harness also asserts that every
response comes four cycles after its request, with its tag.

With the bypass removed, ``bmc`` fails at cycle 13. The same property runs in
simulation as ``a_one_win_per_window`` in ``tb_dup``, on a fixed key and
``fwd_a``, with the window taken from the reference table.

Counterexamples and tests
=========================

.. list-table::
   :header-rows: 1

   * - Finding
     - Test
   * - frame lost behind a bad cut-through copy (hold missing)
     - ``twin_hold`` on ``tb_node``: the LAN copy of a key arrives on the
       interlink while the twin's fragment of it is cut through and then
       ends bad, and one good copy must still leave the port
   * - a cleared forwarded bit must be won again
     - ``dup_clear``
   * - bypass needed between operations on one set
     - ``dup_bypass``
   * - stale entry looking young after a stamp wrap
     - ``dup_wrap``
   * - scrub starved by back-to-back requests
     - ``dup_random``, with the assertion ``a_scrub_keeps_up``
