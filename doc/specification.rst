=============================
Bitternut-HSR specification
=============================

Overview
========

Bitternut-HSR (``bnt_node``) is one IEC 62439-3 node with two ring ports (A
and B), one interlink port (C) and an IEEE 1588 hybrid clock. The ring ports
run GMII at 1 Gb/s or MII at 100 and 10 Mb/s. The interlink is a 32-bit
AXI4-Stream pair, and the registers sit on AXI4-Lite. The node works as a
DANH, a DANP, an HSR RedBox for single attached nodes (HSR-SAN) or an HSR-PRP
RedBox, chosen at run time. A QuadBox is two nodes in HSR-PRP mode with their
interlinks joined.

Every frame from every port lands in one shared 64 KiB buffer. It is
classified once near its start and leaves through per-port transmit paths
that insert or remove the HSR tag and the PRP redundancy control trailer
(RCT) in flight. The PTP units sit beside this path. They read parsed PTP
records and egress timestamps and hold no frame bytes of their own, so HSR
and transparent-clock buffering are one and the same.

The ports, the register map and the frame encodings are given in the
Bitternut-HSR interface specification. This document describes what the
node does with them.

.. code-block:: text

   GMII/MII A -> rx_mac A =CDC=> rx_parser A --+             +--> tx_path A =CDC=> tx_mac A -> GMII/MII A
   GMII/MII B -> rx_mac B =CDC=> rx_parser B --+             +--> tx_path B =CDC=> tx_mac B -> GMII/MII B
   AXIS in  C -> axis_rx -------> rx_parser C --+--> fwd --> bqm --> tx_path C ------> axis_tx -> AXIS out C
   frame_gen (PTP, Pdelay, supervision) -------+     |  ^      |
                                                    v  |      | egress timestamps
                                                   dup  proxy  v
     time_base <-- servo <-- tc / pdelay / bmca <-- parsed PTP records
     regs (AXI4-Lite), counters, supervision and node table, interrupts

The units are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Unit
     - Modules
     - Job
   * - MAC and parser
     - ``bnt_rx_mac``, ``bnt_axis_rx``, ``bnt_rx_parser`` with
       ``bnt_rx_comp`` and ``bnt_rx_stamp``
     - GMII/MII and AXI4-Stream receive, FCS check, 64-bit words, SFD
       event, header, VLAN, HSR tag, PTP fields, RCT and length checks
   * - Buffer and queues
     - ``bnt_bqm``
     - shared RAM with a fixed TDM slot per client, 128-byte cells,
       admission, reference counts, eight priorities of transit and local
       queues per egress port, cut-through reads behind the live writer
   * - Duplicate discard
     - ``bnt_dup``, ``bnt_hash_way``
     - four-way skewed hash table of 4,096 entries, pipelined test-and-set,
       same-set bypass, aging scrub
   * - Forwarding
     - ``bnt_fwd``
     - per-mode rules, address filter, proxy node table, egress set, edit
       commands, cut-through or store-and-forward, end-of-frame commit,
       mode transitions, reboot hold
   * - Transmit
     - ``bnt_tx_path``, ``bnt_tx_mac``, ``bnt_axis_tx``
     - tag and RCT edits, padding, PTP patch, CDC, preamble, FCS
       regeneration that keeps a bad frame bad, underrun abort
   * - Time base
     - ``bnt_time_base``, ``bnt_pulse_gen``
     - residence counter, time of day, step, slew, 1PPS, sampling pulse
   * - Registers
     - ``bnt_regs``
     - AXI4-Lite register file, counters, interrupts
   * - Transparent clock
     - ``bnt_tc``
     - PTP context table, residence and link delay correction, held
       two-step Syncs and Follow_Up match, Sync samples for the servo
   * - Peer delay
     - ``bnt_pdelay``
     - Pdelay requester and responder per ring port, filtered link delay
   * - Servo
     - ``bnt_servo``
     - per-path offsets, path combination, PI loop, step and holdover
   * - BMCA
     - ``bnt_bmca``
     - foreign masters per port, dataset comparison, port states, own
       Sync and Announce messages
   * - Frame generator
     - ``bnt_frame_gen``
     - Sync, Follow_Up, Announce, Pdelay and supervision frames into the
       local ingress
   * - Supervision
     - ``bnt_sup``, ``bnt_node_table``
     - own and proxy supervision frames, supervision TLV extraction, node
       table of 256 hashed entries with per-path counts and aging

Clocks and resets
=================

.. list-table::
   :header-rows: 1
   :widths: 18 26 20 36

   * - Domain
     - Clock
     - Rate
     - Contents
   * - core
     - ``i_clk``
     - 384 MHz
     - everything except the MAC halves of the ring ports, AXI4-Lite and
       AXI4-Stream included
   * - A rx, B rx
     - ``i_a_rx_clk``, ``i_b_rx_clk``
     - 125, 25 or 2.5 MHz
     - receive MAC, FCS check, word assembly, SFD event
   * - A tx, B tx
     - ``i_a_tx_clk``, ``i_b_tx_clk``
     - 125, 25 or 2.5 MHz
     - transmit MAC, preamble, FCS generation, start event

Each domain has its own active-low reset, synchronous to its own clock. A
reset takes effect at the first rising edge of its clock at which it is
sampled low, and one cycle low is enough. Every crossing goes through one of
the wrappers ``bnt_sync_bit``, ``bnt_sync_pulse`` and ``bnt_cdc_fifo``. Each toggle and FIFO crossing has a two-sided reset
handshake. While either side is in reset, both sides clear their pointers
and toggle levels, hold their interfaces and report the crossing inactive.
They resume only after both sides have seen the other leave reset. A unit
that sees its crossing go inactive treats any open frame as cut.

The crossing of a ring port is active again at most 32 cycles of the port
clock after the later of the two resets ends. This bound is what the tests
use for "the first access after a reset".

Port speed is set per port in PORT_CTRL and reaches the MAC domains through
``bnt_sync_bit``. Software changes a port speed only while that port is
disabled, or in the write that disables or enables it. The node is full duplex only.

Reset of one domain alone
-------------------------

Core reset (``i_rst_n``)
  Every core unit resets. Registers return to their reset values, so all
  ports are disabled, every counter reads 0 and the mode is DANH. The
  buffer, every queue, the duplicate table and the proxy node table are
  emptied, and copies queued before the reset are lost. The receive MACs
  discard what they receive, and the transmit MACs keep ``o_x_tx_en`` low,
  because their crossings are inactive. A frame in transmission on a ring
  port is cut on the wire. A frame in transmission on ``m_axis`` is
  abandoned without ``tlast``, and the next frame after the reset starts
  with SOF. ``o_s_axis_tready``, ``o_s_axil_awready``, ``o_s_axil_wready``
  and ``o_s_axil_arready`` are low during the reset. After the reset the
  own sequence counter is 0 and the reboot hold runs (see `Reboot hold`_).
  The AXI4-Lite slave accepts a request in the first cycle after the reset
  ends.

  The node table clears itself in the 64 cycles after the reset, with
  NT_STATUS.BUSY high, and takes no frame meanwhile. The supervision
  sequence number restarts at 0.

  The proxy node table is cleared by the reset itself. The duplicate
  table flushes itself when the reset ends (see `Duplicate discard`_) and
  accepts no request until the flush is done, so frames that arrive
  meanwhile wait in the buffer and are not dropped. This flush does not
  show in MODE_STATUS.

Receive reset of port A or B (``i_x_rx_rst_n``)
  The frame being received ends as truncated and counts RX_TRUNC. Its
  store-and-forward copies are freed. A cut-through copy already leaving
  the other ring port ends bad (inverted FCS and ``tx_er``) and clears its
  forwarded bit. This holds wherever the reset cuts the frame after its
  SFD event, also before its first word has reached the core. The SFD
  event enters its synchronizer at the second receive clock edge after the
  one that samples the SFD. A reset that takes effect at that edge or
  earlier stops the event, and the frame counts nowhere. The port takes
  the next frame only after its crossing is active again, and only from a
  new preamble. Frames whose SFD comes before that are ignored whole and
  counted nowhere. Nothing else in the node changes.

Transmit reset of port A or B (``i_x_tx_rst_n``)
  The frame on the wire is cut and ``o_x_tx_en`` stays low until the
  crossing is active again. The port flushes from the cycle in which its
  crossing goes inactive until the crossing is active again and neither
  its buffer reader nor its transmit path holds a copy. Meanwhile the
  egress queue drops each copy it takes, one per read slot, the MAC drops
  every word that reaches it, and each copy dropped counts in that port's
  TX_TAIL_DROP. Copies still queued when the flush ends are sent. The
  flush lasts at most 512 core cycles after the crossing is active again
  (one maximum frame through the transmit path). A copy that was in
  transmission counts TX_TAIL_DROP too, not TX_FRAMES, and if it was
  cut-through it clears its forwarded bit.
  This includes a copy whose words were still in the transmit FIFO or in
  the transmit path, and one that the buffer reader had taken just before
  the reset. A copy that the flush drops never leaves the port, also after
  a reset of one edge. A frame counts TX_FRAMES only once its last FCS byte
  is on the wire, so a frame the reset cuts in its FCS counts TX_TAIL_DROP.
  Such a frame may already have counted TX_BAD or TX_UNDERRUN, because
  those count when its data ends.
  Copies decided for the port while it flushes are dropped the same way,
  and no copy is cut through to it. The BMCA stops waiting
  for the report of a dropped copy of an own Sync at once (see Messages as
  master in `BMCA`_). The transparent clock frees the context of a dropped copy's
  frame when the buffer frees the frame, and every unit still waiting for
  an egress report of that context then stops waiting, so no PTP unit
  waits for a report that will not come. The other ports are not affected.

A core reset also makes every ring crossing inactive, so the receive and
transmit sides of A and B behave during it as if their own reset were held.

Frame life
==========

1. The receive MAC strips preamble and SFD, checks FCS and length, packs
   bytes into 64-bit words with a byte count on the last word, and toggles
   an SFD event. Every frame it starts, good or bad, produces exactly one
   SFD event and one end word. The first word carries a 4-bit frame number,
   which the core checks against its own count of SFD events. A mismatch
   marks the timestamp invalid, counts RX_TS_MISMATCH and resynchronizes
   the pairing. On the interlink, the first beat of a frame plays the part
   of the SFD.

   A ring port keeps up to four SFD events waiting for their first words,
   and a new event that finds the queue full replaces the oldest. A receive
   reset can cut a frame after its SFD event has reached the core and
   before its first word has. The words still in the crossing are lost, so
   the core side of the MAC then sends an empty first and last word of its
   own, marked truncated and carrying the frame number of that SFD event.
   The event is paired with it, the frame counts RX_TRUNC, and the next
   frame pairs with its own SFD event.
2. The core captures the time base on the synchronized SFD event and
   removes the mean synchronizer delay and the receive PHY latency of the
   port. The result is the ingress timestamp of the frame at its reference
   instant.
3. The buffer writer of the ingress port writes the words into cells as they
   arrive, whatever the decision. Admission is checked at the first word
   (see `Admission and limits`_). The writer holds a reference on the frame
   until its end record. A bad frame that ends in its first word is not
   stored and takes no cell. It is parsed and counted as usual, and counts
   neither RX_ADM_DROP nor MODE_DROP. Runts at the shortest gap on both ring
   ports would otherwise need a new cell more often than the free list can
   hand one out, and the receive crossing would overflow.
4. When the parser has the encapsulated EtherType, ``bnt_fwd`` decides the
   egress set. For a PTP message it waits for the word that holds flagField,
   so a two-step Sync is never cut through. Mode, NET_ID, LAN_B and the own
   MAC are latched for the frame at this decision and used for every later
   step of it. A ring egress that qualifies for cut-through gets its copy
   now. Every other copy is store-and-forward.
5. At the frame end ``bnt_fwd`` receives the length, the receive status
   (with the LSDU check) and the RCT. Store-and-forward copies of a good
   frame test-and-set their bits and are enqueued if the bit was clear and
   the queue admits them. The interlink delivery is decided here too. The
   writer reference is then dropped, and the frame is freed when every
   copy, cut-through copies included, has been read, cancelled or
   flushed.
6. ``bnt_tx_path`` reads the cells, applies the edit command and passes the
   words on. A ring transmit MAC starts the preamble once two words are
   queued in its FIFO and sends a start event back, which the core turns
   into the egress SFD time. The MAC regenerates the FCS over what it sends.

Frames from one ingress port to one egress port at one priority leave in the
order in which they were enqueued, where the PTP queue and the supervision
queue (see `Priority`_) each count as a priority of their own. There is no other ordering guarantee.

Frame classes
-------------

The parser classifies each frame from its DA and encapsulated EtherType
(after a VLAN tag and an HSR tag, when present). The first rule that applies
is taken.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Class
     - Rule
   * - PTP_EVENT
     - EtherType 0x88F7 and messageType 0 or 1 (Sync, Delay_Req)
   * - PDELAY
     - EtherType 0x88F7 and messageType 2, 3 or 0xA
   * - PTP_GENERAL
     - EtherType 0x88F7 and any other messageType
   * - LINK_LOCAL
     - DA 01-80-C2-00-00-00 to 01-80-C2-00-00-0F
   * - SUPERVISION
     - EtherType 0x88FB and DA 01-15-4E-00-01-xx
   * - PLAIN
     - any other frame
   * - RUNT
     - the frame ended before its decision word

Only one VLAN tag (TPID 0x8100) is recognized. A frame that ends before its
decision word is decided after its end, with class RUNT, and is dropped.

Forwarding rules
================

Definitions
-----------

Addressed
  The address filter accepts the frame when its DA equals the own MAC, or is
  broadcast, or is multicast and ALL_MULTI is set or it equals a valid
  MCAST entry, or when PROMISC is set. In HSR-SAN and HSR-PRP it also
  accepts a unicast DA found in the proxy node table, so that the nodes
  behind the interlink get their unicast frames without PROMISC.

Sole destination
  DA equals the own MAC. In HSR-SAN a unicast DA found in the proxy node
  table also makes the node the sole destination.

Good
  The receive status is all clear: no FCS, receive, alignment, runt,
  oversize, truncation or LSDU error. The receivers of all three ports
  check the LSDU size of an HSR tag themselves and flag a mismatch in the
  end status of the frame, so an HSR-tagged frame whose LSDU size does
  not match is bad in every mode.

Deliver
  Enqueue a store-and-forward copy to egress C after the frame end.

Enabled egress
  A copy is only made for a port that is enabled in PORT_CTRL and, for A
  and B, whose link is up. Copies to other ports are not made and not
  counted.

The duplicate key is {SA, sequence number}, where the sequence number is the
one of the HSR tag, or of the RCT in DANP and for HSR-PRP injections that
keep it. Each entry holds three bits, ``fwd_a``, ``fwd_b`` and ``deliv``.

Ring ingress in the HSR modes (DANH, HSR-SAN, HSR-PRP)
------------------------------------------------------

An HSR-tagged frame arriving on A or B is handled as follows.

1. If SA equals the own MAC, the frame is dropped and counts RX_OWN_DROP.
   In HSR-SAN a frame whose SA is in the proxy node table is dropped and
   counted the same way. A runt with the own SA may count RX_OWN_DROP.
2. It is forwarded unchanged, tag kept, to the other ring port, unless the
   node is the sole destination, the DA is link-local, the class is PDELAY,
   or the forwarded bit of that port is already set. The forwarded bit is
   tested and set, and a set bit counts DUP_FWD_DISCARD.
3. It is delivered to C with the tag removed if it is addressed and good and
   its delivered bit wins its test-and-set. A lost test-and-set counts
   DUP_DELIV_DISCARD. PDELAY frames are never delivered (they are consumed).
   In HSR-PRP a frame whose path NetId equals the own NET_ID is never
   delivered, and a delivered frame gets an RCT holding the HSR sequence
   number and the own LAN id (0xA, or 0xB with LAN_B set).

An untagged frame on A or B in an HSR mode is never forwarded, and counts
UNTAGGED_RX when it is good. It is delivered unchanged if it is addressed and good, without
a duplicate test. PDELAY frames are consumed.

Ring ingress in DANP
--------------------

- There is no ring-to-ring forwarding.
- A frame whose SA equals the own MAC is dropped and counts RX_OWN_DROP.
- A frame with a valid RCT (suffix 0x88FB and matching LSDU size) whose LAN
  id matches the port (0xA on A, 0xB on B) is delivered once, with the RCT
  removed. The delivered bit of {SA, RCT sequence number} is tested and set,
  and a set bit counts DUP_DELIV_DISCARD.
- A frame with a valid RCT and the wrong LAN id counts RX_WRONG_LAN and is
  delivered unchanged, without a duplicate test.
- A frame without a valid RCT is delivered unchanged, without a duplicate
  test.
- Only good and addressed frames are delivered, and PDELAY frames are
  consumed.

Interlink ingress
-----------------

Only good frames from C are injected. Frames with an abort or a length error
are counted on port C and dropped. Interlink frames are always
store-and-forward.

A link-local frame (DA 01-80-C2-00-00-00 to 01-80-C2-00-00-0F) or a frame of
class PDELAY from C is never injected, because it belongs to the link between
the interlink and its neighbour. It is dropped at its frame end in every
mode, takes no sequence number and is not learned into the proxy node table.
It counts RX_GOOD (or its error) like any other frame and no drop counter,
just as a ring port consumes link-local and PDELAY frames without a counter
of its own.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Mode
     - Frame from C
   * - DANH
     - HSR tag inserted with the own sequence number and path 0, to A and B.
   * - HSR-SAN
     - as DANH, and the SA is learned into the proxy node table.
   * - DANP
     - RCT appended with the own sequence number, LAN id 0xA on A and 0xB on
       B, to A and B.
   * - HSR-PRP
     - A frame with a valid RCT gets an HSR tag that keeps the RCT sequence
       number, with path {NET_ID, LAN_B}, and the RCT is removed. These
       injections test and set the forwarded bits of {SA, RCT sequence
       number} and go only to the ports whose bit was clear, each set bit
       counting DUP_FWD_DISCARD. A bit found set while a cut-through copy
       of the key is being sent on that port falls under the hold rule
       (see `Cut-through and store-and-forward`_). The LAN id of the RCT is
       not checked. A frame without a valid RCT is injected as in DANH.
       The SA is learned into the proxy node table in both cases.

Every injection with the own sequence number sets all three bits ``deliv``,
``fwd_b`` and ``fwd_a`` of its key, whatever they held, so that a copy
returning from the ring is neither forwarded nor delivered, whatever the
proxy node table holds. It always goes to both ring ports and counts no
duplicate discard. Both copies of one injection carry the same number.

The own sequence counter is 16 bits, starts at 0 after a core reset and
wraps. The interlink and the local ingress share it. A number is used by
every good interlink or local frame that takes one at its frame-end
decision and is not dropped by a mode transition, whether or not a copy is
then made (a port may be down or its queue full). Frames dropped at
admission or for errors take no number. A held two-step Sync from the
interlink takes its number when it is released (see `PTP messages`_), so it
can carry a higher number than frames injected after it, and one that times
out takes none.

The proxy node table holds 64 source MACs and is used in HSR-SAN and
HSR-PRP. In both modes the SA of every good interlink frame is learned if it
is not present. When the table is full, a new source replaces the entry
learned longest ago (entries are replaced in turn). A flush (a mode
transition or core reset) empties it. In DANH and DANP it stays empty.

In both modes the table widens the address filter (see Addressed), so a
RedBox delivers the unicast frames for the nodes behind its interlink without
PROMISC. Only in HSR-SAN does a proxied SA also make a ring frame an own
frame, and a proxied unicast DA make the node its sole destination. In
HSR-PRP neither applies, because the RedBox of the other LAN must still
receive the frame from the ring, and an injection returning from the ring is
already stopped by its forwarded bits and by the NetId test.

Local ingress
-------------

Frames from ``bnt_frame_gen`` go to the egress ports that the generator asks
for, less the ports that are disabled or down. They are always
store-and-forward. PTP messages use the PTP queue and supervision frames the
supervision queue of their port (see `Priority`_). To A and B they
follow the interlink column of their mode with the own sequence number: an
HSR tag with path 0 in DANH, HSR-SAN and HSR-PRP, or an RCT with the LAN id
of the port in DANP. Like every injection with the own sequence number they
set all three bits of their key. A copy to C is sent unchanged.

A Pdelay frame goes untagged to the one ring port it belongs to and takes
no sequence number. A generated Follow_Up goes only to the egress port whose
timestamp report caused it, because each Follow_Up describes the Sync that
left that port. The own-frame, link-local and PTP drop rules of the other
ports do not apply to local frames, and their source is never learned.

PTP messages
------------

The transparent clock (see `Transparent clock`_) works through the
forwarding engine as follows.

- An event message (class PTP_EVENT) from A, B or C that takes a context
  entry carries the entry in the descriptor of every copy. The engine
  reports the frame handle and its admission to ``bnt_tc`` once per such
  frame, also when the frame is then dropped, so that the entry is freed
  with the frame. An event message that finds no entry, or whose ingress
  timestamp is not valid, is dropped whole.
- A two-step Sync that holds an entry is never cut through. At its frame
  end, good or bad, its copies are neither tested nor enqueued. The engine
  parks the whole work item (copies, duplicate key and writer release) in
  ``bnt_tc`` and runs it through the commit pipeline when ``bnt_tc``
  releases it, like any other frame end. A Sync whose Follow_Up times out
  comes back without copies, so only its writer reference is dropped.
- A Follow_Up (class PTP_GENERAL, messageType 8) from A, B or C is consumed.
  It is never forwarded or delivered and sets no duplicate bit.

A held Sync is tested and enqueued when it is released, so frames that
arrived after it on the same port, other held Syncs included, can be
enqueued and leave before it. The ordering rule of `Frame life`_ holds in
the order of enqueueing.

Cut-through and store-and-forward
---------------------------------

Only ring-to-ring copies in the HSR modes are cut-through. A forwarded copy
is cut-through when, at the header decision, the egress port is idle, both
ring ports run at the same speed, and the key {SA, sequence number} of the
frame is not in progress on the egress port (see the hold rule below). The
port is idle when nothing is queued for it, its queue is not reading a copy
into the transmit path, its transmit crossing is active and the end of its
previous cut-through copy has been reported. The MAC may still be sending
that copy.

A copy whose key is in progress is store-and-forward because its
test-and-set at the decision would find the bit of the earlier copy set
while that copy still waits for its verdict. The copy would be discarded,
and if the earlier copy then ended bad, the frame would never leave the
port. As a store-and-forward copy it waits under the hold rule instead.

A cut-through copy test-and-sets its forwarded bit at the decision and is
enqueued at once. Every other copy is store-and-forward. At the frame end,
if the frame is good, it test-and-sets its bit and is enqueued when the bit
was clear and its queue admits it.

An event message that holds a context entry is not cut through at 10 Mb/s.
Its copy holds back the words from word 2 on until the entry is ready, which
is only after the PTP header through sequenceId has arrived. At 1 Gb/s and
100 Mb/s the core latency leaves the copy far enough behind (about 3 byte
times at 100 Mb/s), but at 10 Mb/s it would reach word 2 first and underrun.

A cut-through copy whose frame turns out not to be good leaves with the FCS
inverted and ``tx_er`` high during the last FCS byte, and counts TX_BAD.
This covers a receive error, an LSDU size mismatch, a truncation (for
example by a receive reset or a link loss) and a copy ended by the writer
stall timeout (see `Cut-through reads and stall timeout`_). Such a copy then
clears its forwarded bit again (test-and-clear), so that a later good copy
of the same frame from another source, for example the twin RedBox over the
interlink, can still use that port.

Hold rule
  A store-and-forward copy or an injection whose test-and-set finds its
  forwarded bit set while its key is in progress on that egress port waits
  until the key is no longer in progress there, and then test-and-sets its
  bit again. If the earlier cut-through copy ended bad, its clear has been
  made, and the waiting copy is enqueued if the bit is then clear. If it
  ended good, the bit is still set, and the waiting copy is dropped and
  counts DUP_FWD_DISCARD. A key is in progress on a port while the port
  holds it in one of these places:

  - the key slot, which holds the key of the cut-through copy being sent,
  - the tail queue of two entries, which holds the keys of copies whose
    end report was good until the MAC gives their verdicts,
  - the clear register, which holds the key of a copy that left bad until
    its clear has been passed to the duplicate table.

  Because a key in progress is never cut through again (see above), a later
  copy of that key to the port always falls under this rule. The keys are
  kept in these registers of each port, and the rule needs no state in the
  duplicate table.

Without the hold, a RedBox that dies in mid-frame can make its twin lose
the frame. The twin cuts the dying copy through, its own good copy finds the
bit set and is discarded, and the cut-through copy then ends bad. The
protocol model of the HSR and PRP rules found this loss (Duplicate-discard
models, section HSR and PRP rules).

Each ring egress keeps the key of its cut-through copy in one slot, from the
header decision until the transmit path reports that the last word of the
copy has left. That report can come up to one word time (about 3, 31 or 307
core cycles at 1 Gb/s, 100 Mb/s or 10 Mb/s) after the egress queue has
emptied, when the transmit FIFO is full behind an earlier frame. A header
decision takes three cycles to reach the slot, so a port that counted as idle
in that window could see its slot overwritten and release a waiting copy too
early. A port whose slot is taken is therefore never idle for cut-through.
Reports of one port come in the order of their copies, and a report is
matched to the slot by that order, not by the key it carries, because a copy
cut short before its sequence number never had its key. The clear that
follows a bad end uses the key of the slot.

The words of a copy are still in the transmit FIFO or on the wire when its
last word leaves the transmit path, so the MAC gives a verdict on every
cut-through copy whose first word reaches it. The verdict is good only once
the last FCS byte has left uninverted. It is bad when the copy ends with an
inverted FCS for any reason (a bad end word, an underrun, or a port disable
that ends the frame), when the MAC drops the copy before its start or in its
preamble, and when a transmit reset loses it in the FIFO or on the wire, its
FCS included, in line with the copy's count in TX_TAIL_DROP. Verdicts come
in the order of the copies, also when a copy dropped at its first word
follows one still in the FIFO.

The end report is bad when the last word is bad or when the verdict has
already come (it is then always bad). An end report that comes before the
verdict is open, and the verdict follows it as a tail report. A good end
report frees the slot at once, so a copy of another key can be cut through
while the MAC still sends this one. Its key then waits in the tail queue until
the tail report. A bad tail report clears the forwarded bit, and the entry
leaves the queue only once that clear is queued, so a copy waiting under the
hold rule for that key tests again only after it. A good tail report releases
the key, and the waiting copy is discarded. A tail report follows its end
report by at most the time that the words in the transmit FIFO take on the
wire with their gaps and FCS, about 0.9 us at 1 Gb/s and 90 us at 10 Mb/s.

A transmit reset flushes the egress queue of its port, so a cut-through copy
that was not read yet is dropped and never reports its end. A copy whose
port was in transmit reset at any time since its commit is therefore taken
as dropped once the egress queue of the port has stayed idle for the settle
time without an end report. Its forwarded bit is then cleared and its slot
freed, so the port can cut through again at once, and a copy waiting under
the hold rule tests again. A copy that was being read when the reset came is
ended bad by the queue and reports that end. An assertion checks in every
run that no end report comes for a copy taken as dropped. The settle time
depends on the egress speed:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Egress speed
     - Settle time (core cycles)
   * - 1000 Mb/s
     - 64
   * - 100 Mb/s
     - 256
   * - 10 Mb/s
     - 2,048

A 100 Mb/s or 10 Mb/s ingress into a 1 Gb/s egress is never cut through,
because the speeds differ.

Priority
--------

A copy takes the PCP of its VLAN tag, or DEFAULT_PCP without one. PTP_EVENT,
PTP_GENERAL, PDELAY and SUPERVISION frames use priority 7. A ring egress
serves its eight priorities strictly, highest first. Within a priority,
transit (ring-to-ring) copies go before local (interlink and generator)
copies, and each queue is FIFO. Egress C serves its priorities in the same
way. A frame is never preempted.

Two kinds of copies bypass the queues of their priority:

- Every copy of class PTP_EVENT, PTP_GENERAL or PDELAY, forwarded or
  generated, goes to the PTP queue of its egress port. The PTP queue has a
  transit and a local half, and its transit copies go first as in every
  priority. While its local half waits, the PTP queue sends at most four
  transit copies in a row, then one local copy, so that transit PTP load
  near the line rate cannot hold the interlink's event messages, and their
  transparent clock contexts, for as long as it lasts.
- Every copy of a supervision frame from the local ingress (the node's own
  frame or one of a proxied node) goes to the supervision queue of its ring
  port. Supervision frames forwarded from the ring and user frames of PCP 7
  stay in the queues of priority 7.

A ring egress picks its next copy in this order:

1. the PTP queue, unless the previous copy came from the PTP queue and the
   supervision queue or a queue of priority 7 holds a copy;
2. the supervision queue;
3. priority 7 transit, then priority 7 local;
4. priorities 6 to 0, transit before local in each.

Egress C has no supervision queue and uses the same order without it.

After a PTP copy, the turn therefore goes to a waiting supervision frame
first and to priority 7 next. A cut-through PTP copy passes through the PTP
queue and counts as a PTP copy here. A cut-through copy is made only on an
idle egress, so it never passes a queued copy. Only the supervision queue
and priority 7 take turns with the PTP queue. Turns with long best-effort
frames would cut the PTP rate to one message per frame, and every queued
event message keeps its transparent clock context.

A PTP message waits at most for the frame in transmission and, for each PTP
copy sent ahead of it, that copy and one frame of the supervision queue or
priority 7. The copies sent ahead of a transit message are the transit
copies queued before it. Ahead of a local message go the local copies
queued before it and, for each of these and for the message itself, at
most four transit copies.

A supervision frame of the node waits at most for the frame in transmission
and one PTP message, whatever the load of priority 7 (see `Sending`_).
Supervision frames forwarded from the ring wait in priority 7 transit, ahead
of interlink load but behind earlier transit frames of PCP 7, and are
admitted like any of them. A source that floods PTP-class frames can hold
off priorities 0 to 6, as a flood of priority 7 can, but takes at most every
other frame from the supervision queue and priority 7 together.

Egress frame content
--------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Edit
     - Result
   * - keep
     - bytes unchanged (ring-to-ring copies and unchanged deliveries)
   * - tag insert
     - six bytes {0x89, 0x2F, path << 4 | lsdu[11:8], lsdu[7:0], seq[15:8],
       seq[7:0]} after the SA, or after the VLAN tag, with lsdu computed
       from the outgoing length
   * - tag removal
     - the six tag bytes are removed, and the frame is padded with zero
       bytes to 60 bytes if shorter
   * - RCT append
     - the frame is padded with zeros to 60 bytes if shorter, then the RCT
       is appended
   * - RCT removal
     - the last six bytes are removed, and the frame is padded with zeros
       to 60 bytes if shorter

An HSR-PRP injection of a frame with an RCT first removes the RCT (with
padding) and then inserts the tag. An HSR-PRP delivery removes the tag (with
padding) and then appends the RCT.

A ring egress sends a preamble of seven 0x55 bytes, the SFD 0xD5, the frame
and the FCS, and keeps at least 12 bytes of inter-frame gap.

QuadBox
-------

A QuadBox is two nodes in HSR-PRP mode whose interlinks are joined. Each
node delivers the frames of its ring to the other with an RCT that carries
the HSR sequence number, and the other injects them into its own ring
keeping that number. Two QuadBoxes between the same pair of rings give
redundancy. The two nodes of both QuadBoxes that sit on one ring carry the
same NET_ID and opposite LAN_B, so that a frame that one of them injected is
never delivered back to the interlink by the other, and the duplicate table
stops the second injection of {SA, sequence number} on each ring port.

Duplicate discard
=================

The table holds 4,096 entries in four ways of 1,024. Each way has its own
RAM and its own hash of {SA, sequence number}, so a key has one candidate
entry in each way (its set of four). An entry holds the full key, a valid
flag, ``fwd_a``, ``fwd_b``, ``deliv``, a 10-bit age stamp and three 2-bit
copy counts, one for each ingress port (A, B and C). The copy counts feed
the LRE counters (see `Redundancy statistics`_).

Hashes
  The set index of way w is a CRC-10 of the 64-bit key {SA, sequence
  number}. SA octet 0 (the first on the wire) sits in key bits [63:56]
  and the sequence number in bits [15:0], most significant byte first.
  The register starts at the start value of the way, and the key is
  shifted in from bit 63 down to bit 0. For each key bit the feedback is
  register bit 9 XOR the key bit, the register shifts left by one, and
  the polynomial is XORed in when the feedback is 1. There is no
  reflection and no final XOR, and the final register value is the set
  index.

  .. list-table::
     :header-rows: 1
     :widths: 20 40 40

     * - Way
       - Polynomial (without x^10)
       - Start value
     * - 0
       - 0x233
       - 0x000
     * - 1
       - 0x3D9
       - 0x155
     * - 2
       - 0x175
       - 0x2AA
     * - 3
       - 0x2B3
       - 0x3FF

Requests
  Every request is one test-and-set, or one test-and-clear, of a mask of
  the three bits, and returns whether a live entry held the key and its
  old bits (zero on a miss). One request is accepted at most every other
  cycle, and its response comes exactly 4 cycles after acceptance, so
  responses come in request order. A request on a key that is still in
  flight sees the in-flight update through a bypass, so two copies of one
  frame that meet in the pipeline see each other's update, and exactly
  one of them finds each bit clear.

  A test-and-set can be marked as counted, with its ingress port. It adds
  one to that port's copy count in the entry that it hits or allocates,
  and the count saturates at 3. A counted request that misses allocates an
  entry even when its mask is empty. The bypass carries the counts as well,
  so two counted copies that meet in the pipeline both land in the one live
  entry. A request that is not counted leaves the counts as they are, and
  an entry allocated by it starts with all counts at 0.

  Scrubber visits (see Aging) take the free request slots and pass through
  the same pipeline and bypass as requests. A visit and a request on one
  set therefore see each other in slot order, and an entry leaves the table
  exactly once, by whichever of the two comes first.

  Each ring port writes the buffer in its own TDM slot behind its own
  receive crossing. The requests of two copies of one frame whose ends
  reach the pins of A and B within 16 core cycles (about 42 ns) of each
  other can therefore reach the table in either order, and either copy
  can be the one delivered. The same holds for the header-decision tests
  of two cut-through copies whose decision words reach the pins within 16
  core cycles of each other.

Allocation
  A test-and-set with a non-empty mask that misses allocates in the
  lowest way whose entry is invalid or no longer live, else in the way of
  the oldest live entry, which is evicted (the lower way wins a tie). A
  test-and-clear or an empty mask that misses allocates nothing. The age
  stamp is written when the entry is allocated, and a hit does not
  refresh it.

Aging
  The age clock ticks every DUP_TICK core cycles (384,000, 1 ms, after
  reset). DUP_TICK must be 16 or more, or 0, which stops the age clock and
  with it all aging. An entry is live while fewer than DUP_FORGET ticks
  (400 after reset) have passed since its allocation, counting the ticks
  modulo 1,024. An entry that is not live counts as absent at lookup. With
  DUP_FORGET 0 no entry is ever live, which turns duplicate discard off.
  DUP_FORGET must not exceed 511, below half the 1,024-tick period of the
  age stamp, and larger values act as 512. A scrubber visits three sets of
  every way per tick, so it walks the whole table within about 345 ticks
  and invalidates the entries that are no longer live. A sequence number
  that wraps therefore never meets a stale entry.

  When DUP_FORGET is raised without a mode transition, it is open whether
  entries that had already expired count again (Bitternut-HSR interface
  specification, section Requests that meet). A mode transition flushes
  the table and avoids the question.

Table window
  An entry stays live for the forget time after its allocation
  (DUP_FORGET x DUP_TICK cycles, less at most one tick) unless it is
  evicted. Eviction happens only when more than four live keys compete
  for the same set in every way, and it removes the oldest. The window is
  therefore the forget time while set pressure stays below four live keys
  per set, and shorter under heavy traffic. At line rate with minimum
  frames on both ring ports (about 3 M new keys per second) the table
  turns over in roughly 1.4 ms. The two copies of a frame normally meet
  well within that time.

When a bit is set
  A bit is set only by a copy that really leaves or is really delivered.
  A cut-through copy sets its forwarded bit at the decision and clears it
  again if it ends bad. A store-and-forward copy sets its bit when it is
  enqueued, and waits under the hold rule while a cut-through copy of its
  key is being sent (see `Cut-through and store-and-forward`_). A held
  two-step Sync sets its bits only when it is released. Injections are
  described in `Interlink ingress`_.

Invariants
  Within the table window, no frame leaves a ring port twice for one SA
  and sequence number, and no node forwards its own frame.

Flush
  A flush lets the requests in flight finish and then invalidates one set
  of every way at a time. Requests wait while it runs. The table flushes
  itself after every core reset, and every mode transition flushes it. The
  flush after a core reset counts nothing, because the table held unknown
  contents, and writes one set per cycle, about 1,030 core cycles in all.
  The flush of a mode transition reads each set before it writes it, one
  set per two cycles, about 2,060 core cycles, and counts the entries that
  it invalidates.
  Counts reach each LRE counter one per cycle, and a flush ends only once
  all of its counts have, so a full table can stretch it to about 4,110
  cycles. MODE_STATUS.DONE therefore finds every count of the flush in the
  counters.

Buffer and queues
=================

The frame buffer is 8,192 words of 64 bits in single-port RAM, as 512 cells
of 128 bytes. A fixed eight-slot TDM gives each client one access every
eight core cycles: write A, write B, write C, write local, read A, read B,
read C and cell-link maintenance. That is 384 MB/s per client, against
125 MB/s per ring port.

Admission and limits
--------------------

The buffer sets cells aside for three kinds of holder that must never find
it full: the open reservation of every writer, the PTP share of every egress
port and the supervision share of both ring ports. Frames of every other
kind can keep only a fixed number of cells between them (``KEEP_CELLS``),
whatever the port limits say. The cells are split as follows:

.. list-table::
   :header-rows: 1
   :widths: 55 15 30

   * - Holder
     - Cells
     - Bound
   * - Open reservations, four writers (A, B, C, local)
     - 64
     - 4 x 16
   * - PTP shares, three egress ports
     - 96
     - 3 x ``PTP_SHARE_CELLS``
   * - Supervision shares, two ring ports
     - 4
     - 2 x ``SUP_SHARE_COPIES`` of one cell
   * - Kept frames
     - 224
     - ``KEEP_CELLS``
   * - Frames in flight
     - 124
     - the rest of 512

- At the first word of a frame the ingress port reserves 16 free cells (one
  maximum frame of 2,048 bytes). The unused part of the reservation is
  returned at the frame end. If 16 cells are not free, the frame is dropped
  whole and counts RX_ADM_DROP. While the frames in flight stay within
  their allowance, the split above keeps 16 cells free for every writer at
  all times and this drop does not occur. An assertion checks in every run
  that a frame is dropped at admission only when the cells of the frames
  that have ended, less the kept cells and the cells of the shares, exceed
  the allowance.
- A frame is kept from the charge of its first store-and-forward copy that
  is neither a PTP copy nor a copy of a supervision frame from the local
  ingress, until the frame is freed (its cells are back on the free list
  after its last reference). The kept cells are the cells of the kept
  frames, each frame counted once however many copies it has. A kept frame
  counts its stored length divided by 128, rounded down, plus one cell.
  This is never less than the cells it occupies, because a frame whose
  length is a multiple of 8 bytes can end with an empty word. The stored
  length is the frame as written into the buffer, without the FCS of a
  ring frame, and every copy of the frame carries it, whatever its egress
  edits.
- Such a copy of a frame that is not kept yet is refused when the kept
  cells and the frame's cells would together exceed ``KEEP_CELLS`` (224),
  or 208 for a copy of priority 0 to 6 (see the priority-7 reserve below).
  A copy of a frame that is already kept adds no cells and is never refused
  by this rule. A cut-through copy is never charged.
- QUEUE_FRAME_LIMIT (64 after reset) limits the copies in each egress
  queue. Each egress port has sixteen queues, one per priority and per
  transit or local, beside its PTP queue and, on A and B, its supervision
  queue.
- PORT_CELL_LIMIT (192 after reset) limits the cells held by the
  store-and-forward copies queued to one egress port. A cell shared by
  copies to two ports counts for each. A copy is charged its stored length
  rounded up to whole cells from its reservation until it has been read,
  cancelled or flushed. A copy counts in QUEUE_FRAME_LIMIT from its
  reservation until it leaves its queue for the reader, or is cancelled or
  flushed.
- A copy refused by a limit is not made and counts TX_TAIL_DROP of its
  egress port. A copy is refused when the port's cells and its own would
  together exceed the limit. A limit lowered below the present occupancy
  drops nothing already queued, so it refuses new copies until enough
  cells have been read.
- A copy is made only when every rule that applies to it admits it.
  QUEUE_FRAME_LIMIT, PORT_CELL_LIMIT and the kept cells do not apply to PTP
  copies or to copies of supervision frames from the local ingress to A and
  B, which have their shares instead (see `PTP share`_ and `Sending`_). The
  generator sends no supervision frame to C, and such a copy would be an
  ordinary copy of priority 7.
- The buffer decides one copy per core cycle, in the order in which the
  forwarding engine asks for them, which is the order of its commit
  pipeline. A decision sees every copy decided before it and every release
  of an earlier cycle (a read, cancel, flush or free), but not a release of
  its own cycle. A copy dropped by a flush releases its frame reference at
  its port's next read slot, eight core cycles after it leaves its queue.

While the frames in flight stay within their allowance, no frame is
dropped at admission, and the copies of PTP messages and of the node's
supervision frames are refused only by their own shares, for every value of
QUEUE_FRAME_LIMIT and PORT_CELL_LIMIT.

Frames in flight hold cells but are neither kept nor charged to a share.
We allow for them as follows:

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Frames in flight
     - Cells
   * - The last frame of each writer from its end until its copies are
       charged, or until its cut-through copy has been read and the frame
       freed
     - 64 (4 x 16)
   * - Frames of the two parked copies of the hold rule
     - 32 (2 x 16)
   * - Two-step Syncs held for their Follow_Up, one cell each
     - 8
   * - Frames that are not kept and not held by a share, whose copies were
       all refused or have all been read, on their way to the free list
     - 20

The rows are argued from the pipelines, not proved. A writer ends at most
one frame of 8 words or more per 64 core cycles, because its write slot
comes every 8 cycles, and a frame end is decided within far fewer. The eight held slots of the transparent clock bound the
held Syncs, and the free list takes back one frame every 16 to 24 core
cycles. The allowance can be exceeded, and a writer can then find fewer
than 16 free cells at its first word, in these cases:

- a held two-step Sync longer than 127 bytes;
- frame ends faster than the free list takes frames back for long, such as
  runts of two words or more on both ring ports at 1 Gb/s together with
  interlink frames of fewer than 8 words back to back;
- frames that end while the duplicate table flushes in a mode transition,
  for up to about 4,110 core cycles, and wait undecided.

Every frame fits its reservation. A ring frame of more than 2,048 bytes on
the wire and an interlink frame of more than 2,038 bytes end as
RX_OVERSIZE, so a good frame is stored in at most 256 words, an empty end
word included, and its kept or share charge is at most 16 cells. A writer
discards the words of a longer frame past its 16th cell and marks the frame
bad.

The last 16 cells of PORT_CELL_LIMIT (one maximum frame,
``PRIO7_RESERVE_CELLS``) are a reserve for priority 7, that is
supervision frames forwarded from the ring and user frames of PCP 7. A
store-and-forward copy of priority 0 to 6 is refused when the cells of its
port would exceed PORT_CELL_LIMIT minus the reserve, while a copy of
priority 7 may fill the port up to PORT_CELL_LIMIT. The kept cells have
the same reserve of 16 cells. Without the reserves, best-effort copies could
fill a port or the buffer and have a supervision frame tail dropped.

- Cells held by priority 7 count against the lower priorities as well.
  While PORT_CELL_LIMIT is not lowered under traffic, priorities 0 to 6
  together never hold more than PORT_CELL_LIMIT minus 16 cells, so priority
  7 finds room for 16 cells less those it holds itself. After the limit is
  lowered below what priorities 0 to 6 hold, priority 7 finds room only
  once enough of their cells have been read.
- A PORT_CELL_LIMIT of 16 or less leaves priorities 0 to 6 no room, and
  every store-and-forward copy of theirs is refused. Priority 7 keeps the
  whole limit.
- A cut-through copy holds no cells, so the reserve never refuses it.
- QUEUE_FRAME_LIMIT applies to the sixteen queues alike and has no
  reserve.
- The limit of priorities 0 to 6 is registered, so a write of
  PORT_CELL_LIMIT reaches it one core cycle after it reaches priority 7.

PTP share
---------

The PTP queue of each egress port has its own share, which no other copy
can use. It admits a copy while its two halves together hold fewer than
``PTP_QUEUE_FRAMES`` (32) copies and while its store-and-forward copies,
this one included, hold at most ``PTP_SHARE_CELLS`` (32) cells. Its copies
count from their reservation until they leave the queue for the reader, or
are cancelled or flushed. Its cells are charged per frame, like the kept
cells: a frame counts its stored length divided by 128, rounded down, plus
one cell, once per port however often it is asked for there, from the
reservation of its first store-and-forward PTP copy to that port until the
frame is freed. A cut-through copy charges no cells.

A store-and-forward PTP copy whose descriptor carries a transparent clock
context entry (an event message, see `Transparent clock`_) must also find
fewer than ``PTP_CTX_COPIES`` (8) such copies counted at its port. A copy
counts from its reservation until it has been read, cancelled or flushed,
as for PORT_CELL_LIMIT. Each of these copies keeps its frame and so its
entry, and the count bounds the entries that a port which stops sending can
keep. A cut-through copy is neither counted nor refused by this rule. It is
made only on an idle port, which holds no counted copy, and its port sends
one at a time.

The share is fixed. PTP copies are not counted in QUEUE_FRAME_LIMIT,
PORT_CELL_LIMIT or the kept cells, so other frames can fill their queues,
their port limits and the kept cells without taking any room from PTP
messages. A PTP copy refused by the share or by ``PTP_CTX_COPIES`` counts
TX_TAIL_DROP like any other.

The share is a true reservation. Its cells are set aside in the split of
`Admission and limits`_, so a PTP frame always finds its 16 cells at its
first word, and its copies find their cells within the share whatever the
load of other frames.

Because the PTP queue goes ahead of priorities 0 to 6 and gets at least
every other frame against the supervision queue and priority 7, a port
running at line rate with supervision and PCP 7 load still sends one PTP
message per maximum frame time plus PTP message time (about 13 us at 1 Gb/s
with frames of 1,522 bytes). As long as PTP messages arrive no faster, the
share only has to hold those that arrive during a few frame times. Each
generated or forwarded PTP message of up to 127 bytes takes one cell.

Cut-through reads and stall timeout
-----------------------------------

A cut-through reader never passes the live position of the writer. When the
writer makes no progress for the stall time of its ingress speed while a
reader waits on it, the stall timeout ends every cut-through copy that waits
on that writer. Each such copy ends with an inverted FCS and ``tx_er``,
counts TX_BAD and clears its forwarded bit. The stall time is about four
word times:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Ingress speed
     - Stall time (core cycles)
   * - 1000 Mb/s
     - 100
   * - 100 Mb/s
     - 1,000
   * - 10 Mb/s
     - 10,000

The timeout acts on the readers only. The writer keeps writing, and the
frame completes normally and is judged by its own end status, so the
timeout does not by itself make the frame RX_TRUNC. Its store-and-forward
copies and its delivery are decided at its end as for any other frame. An
egress whose cut-through copy the timeout ended gets no other copy of that
frame.
A link cut or a receive reset also ends the frame as truncated, through its
own end status. The egress MAC often runs dry before the stall time and
aborts on underrun.

Interlink and local frames are always store-and-forward, since the HSR tag
and the RCT carry the frame length.

Transmit underrun
-----------------

A transmit MAC whose FIFO empties in mid-frame ends the frame at once with
the FCS inverted and ``tx_er`` high during the last FCS byte, and drops the
rest of the copy as it arrives. The copy counts TX_UNDERRUN, not TX_BAD, and
raises IRQ_STATUS.UNDERRUN. Only a cut-through copy can underrun, behind a
writer that makes no progress for longer than the transmit FIFO holds but
shorter than the stall time. Its frame can then still end good, and the copy
clears its forwarded bit as any copy that left bad (see `Cut-through and
store-and-forward`_).

Timestamping
============

``bnt_time_base`` keeps two counters advanced by the same addend, the
addend in force. While the servo drives the time base (``i_servo.en``, which
follows SERVO_EN) the addend in force is the servo's, otherwise it is
{TB_ADDEND_INT, TB_ADDEND_FRAC}. It is shown on ``o_addend_int`` and
``o_addend_frac`` and in ADDEND_INT_NOW and ADDEND_FRAC_NOW.

Residence counter
  64 bits in units of 2^-16 ns (the unit of the correctionField), with 16
  further fraction bits kept internally. It adds the addend in force every
  core cycle and is never stepped or slewed.

Time of day
  48-bit seconds, 30-bit nanoseconds and 16 bits of sub-nanoseconds. It
  advances by the same addend plus, during a slew, the slew increment, and
  its nanoseconds wrap at 1,000,000,000 into the seconds. The 32-bit
  ``o_tod_ns`` carries the 30-bit nanoseconds with its two upper bits 0.

The reset addend is 2 + 0x9AAAAAAB x 2^-32 ns, the nominal core period of
2.604167 ns. The addend in force is registered. A new register value or
servo addend becomes the addend in force one cycle after it reaches the time
base and is added from the cycle after that. For a TB_ADDEND write, the
first time of day advanced by the new addend shows 7 core cycles after the
write commit. This is later than the cycle after the write, as the general
rule for registers would have it, because the sum does not fit one core
cycle. The register value, the addend in force and the increment are each
registered, the fraction and the nanoseconds are added in successive
cycles with a registered carry, and the output is held one more cycle so
that the seconds, which follow the nanosecond wrap, belong to the same
instant.

Step
  TB_CTRL.STEP sets the time of day to {TB_SET_SEC, TB_SET_NS} with
  sub-nanoseconds 0 and increments the step epoch. The first cycle in which
  the new time shows on the outputs holds exactly that value, and it comes
  4 core cycles after the write commit. The next cycle adds the addend in
  force without slew. TB_SET_NS must be below
  1,000,000,000. A step ends a running slew.

Slew
  TB_CTRL.SLEW increments the step epoch and adds the signed TB_SLEW_NS to
  the time of day, spread at the rate set in TB_SLEW_RATE (1 ns per cycle
  after reset) in the direction of its sign. The last cycle adds the
  remainder. A new SLEW while one runs replaces the remainder of the
  old one. When STEP and SLEW are written together, only the step is made.

Servo step
  ``i_servo.step`` adds ``i_servo.adjust_sec`` seconds (modulo 2^48) and
  ``i_servo.adjust_ns`` nanoseconds (0 to 999,999,999) to the time of day,
  leaving the sub-nanoseconds unchanged, and increments the step epoch.
  The nanoseconds enter the time of day through the increment of one
  cycle, and the seconds are added beside the seconds counter. The stepped
  time shows, with its new epoch, 5 core cycles after the strobe, and the
  time of day counts on without a gap until then. A servo step ends a
  running slew.

Servo slew
  ``i_servo.slew`` starts a slew of the signed ``i_servo.adjust_ns`` like
  TB_CTRL.SLEW, at TB_SLEW_RATE, with its magnitude limited to 2^32 - 1 ns,
  and increments the step epoch. It acts two cycles after a register SLEW
  of the same cycle would. The servo of this node does not use it.

Register and servo together
  A servo request is registered before it acts. A register STEP or SLEW in
  the cycle of the servo strobe or in the next cycle is made, and the servo
  request is dropped. A register STEP written later wins at every stage of
  the time of day that it loads.

Epoch
  The 4-bit step epoch wraps. Every timestamp carries the residence
  counter, the time of day and the epoch of one cycle, so the three fields
  always agree.

Snapshot
  TB_CTRL.SNAPSHOT copies the time of day and the residence counter of the
  write cycle into the TB_SNAP registers. A step or slew written together
  with it is not yet visible in the snapshot.

Residence, turnaround and link delay are always differences of residence
counter values, so a step or slew never enters a correction. The residence
counter follows the addend in force, so once the servo is locked it counts
the grandmaster's nanoseconds. The time of day
drives the outputs, originTimestamp and the servo. A timestamp taken in a
cycle where a step or slew starts carries the new epoch with the new time.

Ingress and egress timestamps
-----------------------------

The ingress timestamp is taken on the synchronized SFD event and refers to
the SFD-in instant at the pins, less the port's receive PHY latency
(A_RX_LAT, B_RX_LAT). The egress time is the scheduled SFD-out instant: the
synchronized preamble start event plus the fixed preamble duration of the
port speed plus the transmit PHY latency (A_TX_LAT, B_TX_LAT). Both
synchronizer delays are compensated by their mean, so each adds a uniform
error within half a core period. The interlink reference instant is the
first cycle in which the first beat of a frame is presented. The reference
instants are defined exactly in the Bitternut-HSR interface specification.

Ingress timestamp error
-----------------------

On a ring port the SFD event takes two receive clock cycles to reach the
toggle of its synchronizer, and the core sees the toggle at the first core
edge after it plus two more edges. The time base is captured in that cycle.
The two receive cycles are taken off at the nominal period of the port
speed and the wait for the first core edge by its mean, half a core period.
The error of one timestamp is therefore u - T/2, where T is the core period
(2.604167 ns) and u, the wait for the first core edge, lies in (0, T]. The
time of day keeps 2^-16 ns, and its truncation is below 0.1 ps.

The receive PHY latency is taken off exactly. A port clock that is off its
nominal frequency by p ppm adds 2p ppm of a receive period (0.08 ns at
10 Mb/s and 100 ppm), because the MAC delay is taken at the nominal period.
On the interlink the time of day of the presentation cycle is taken as it
is, with no synchronizer error.

``m_tuser_t`` carries the nanoseconds of the ingress time of day, with the
fraction dropped, which adds an error in (-1, 0] ns.

When the SFD instants of a port fall evenly over the core period, u is
uniform and the errors over many frames have the figures below. The limits
apply to at least 1,000 frames of one port at one speed. With N frames the
mean has a standard error of sigma / sqrt(N), which is 0.026 ns at 1,000
frames, so the limit of 0.1 ns on the mean is about four standard errors.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Timestamp
     - Each error
     - Mean
     - Mean limit
     - Standard deviation
   * - ring port, time of day
     - -1.302 to 1.302 ns
     - 0
     - -0.1 to 0.1 ns
     - 0.752 ns (T / sqrt(12)), 0.65 to 0.85 ns
   * - ring port, ``m_tuser_t``
     - -2.302 to 1.302 ns
     - -0.5 ns
     - -0.6 to -0.4 ns
     - 0.805 ns, 0.7 to 0.9 ns
   * - interlink, ``m_tuser_t``
     - -1 to 0 ns
     - -0.5 ns
     - -0.6 to -0.4 ns
     - 0.289 ns, 0.2 to 0.4 ns

The port clock must drift against the core clock for the phases to spread.
Clocks that are locked to each other meet only a few phases, five at
10 Mb/s and 25 at 100 Mb/s when the ratios are exact, and a run of frames
spaced by whole microseconds can meet only one or two. The error of each
frame then still holds, but the mean moves by up to half a core period.

While the time base slews, the time of day advances faster or slower than
the residence counter. The slew steps of the window between the SFD instant
and the capture are taken off with the compensation. The window lasts the two
receive cycles and the synchronizer, on average 8.64 core cycles at
1 Gb/s, 33.22 at 100 Mb/s and 309.70 at 10 Mb/s. The timestamp is then the
time of day of the SFD instant, and the slew adds an error below one slew
step (TB_SLEW_RATE) with a zero mean. Each ring port keeps the changes of
the slew step for its window, at most eight of them. A slew makes at most
three (its start, its last step and its end) and a TB_SLEW_RATE write
during a slew one more, so any two slews that start within the window are
taken off exactly. A ninth change empties the port's window and starts it
again, so for one window length (up to 0.8 us at 10 Mb/s) the timestamps of
that port leave out the slew from before the restart. A speed change
empties the window in the same way. The parser registers the port speed, so
its compensation follows a new speed four core cycles later. A frame whose
SFD came in before the change keeps the compensation of its SFD cycle, and
because the speed changes only while the port is disabled, such a frame is
truncated if it is still arriving. A step in the window is not taken
off. The timestamp then gives the SFD instant in the time of day after the
step, with the new epoch.

The model above takes the SFD toggle to change at the receive clock edge at
the pin, and its first synchronizer stage to sample at the core clock edge at
the pin. In the layout the toggle also passes the port clock tree, its flop and
the wire, and the first stage is clocked through the core clock tree. We call
the launch clock latency plus the data delay, less the capture clock latency,
the shift of the crossing. It is negative where the core tree is the deeper
one. Nothing compensates it, so every ingress timestamp of a ring port is late
by the shift of its SFD toggle, and every egress time of a ring port by the
shift of its transmit start toggle. The limits in the table above are those of
the RTL, whose clocks have no trees. In the layout the mean also moves by the
shift.

A residence time is the egress time less the ingress time. Its mean therefore
moves by the start shift of the egress port less the SFD shift of the ingress
port from ring to ring, by minus the SFD shift from a ring port to C, and by
the start shift from C to a ring port. The synchronizers are compensated at
their mean and the quantization is below 0.1 ps, so apart from the shifts and
the rate of the residence counter the mean keeps only the frequency error of
the port clocks. It acts on the two receive cycles at ingress, and at egress
on the cycles from the start event to the SFD-out (7 at 1 Gb/s, 15 at 100 and
10 Mb/s), which are also taken at the nominal period. Every shift must lie
within -0.15 to 0.15 ns at both corners, which the layout checks. The table
gives the largest part of the mean from each source, with port clocks
100 ppm off, and what is left of the target of plus or minus 1 ns. The
shifts also widen the error of each message by up to 0.3 ns.

.. list-table::
   :header-rows: 1
   :widths: 22 20 32 26

   * - Port pair
     - Mean from the shifts
     - Mean from the port clocks, 1000, 100 and 10 Mb/s
     - Left of the target, 1000, 100 and 10 Mb/s
   * - ring to ring
     - up to 0.30 ns
     - 0.007, 0.068 and 0.68 ns
     - 0.69, 0.63 and 0.02 ns
   * - ring to C
     - up to 0.15 ns
     - 0.002, 0.008 and 0.08 ns
     - 0.85, 0.84 and 0.77 ns
   * - C to ring
     - up to 0.15 ns
     - 0.006, 0.060 and 0.60 ns
     - 0.84, 0.79 and 0.25 ns

The table and the residence target assume that the residence counter runs
at the true rate. It does once the servo is locked, and with SERVO_EN clear
when TB_ADDEND is set to the actual core period. A rate error of e adds e
times the residence time to every residence, and so to the mean as well. A
residence of 50 us, common at 100 Mb/s under heavy background load, is off
by 1 ns at 20 ppm.

Transmit patch and egress reports
---------------------------------

Each transmit path rewrites the PTP fields of every copy whose descriptor
carries a context entry. It reads the entry of the copy at the output of its
edit stage and finds the PTP header at the entry's header offset, moved by
the copy's own edit: 6 bytes later behind an inserted HSR tag and 6 bytes
earlier where one was removed. An RCT sits at the end and moves nothing. The
MAC computes the FCS over the patched bytes, and a copy whose frame ended
bad still leaves with an inverted FCS and ``tx_er``.

What is rewritten depends on the egress step mode (PTP_CTRL A_TWO_STEP,
B_TWO_STEP and C_TWO_STEP),
the messageType and the entry's operation. Here egress is the copy's
egress time, and base and origin come from the entry.

.. list-table::
   :header-rows: 1
   :widths: 14 14 14 12 24 22

   * - Egress port
     - Message
     - Operation
     - twoStepFlag
     - correctionField
     - originTimestamp
   * - one-step
     - any
     - ``PATCH_NONE``
     - kept
     - kept
     - kept
   * - one-step
     - any
     - ``PATCH_CF``
     - kept
     - base + egress residence counter
     - kept
   * - one-step
     - any
     - ``PATCH_FOLD``
     - cleared
     - base + egress residence counter
     - origin
   * - one-step
     - any
     - ``PATCH_ORIGIN``
     - kept
     - egress sub-nanoseconds
     - egress seconds and nanoseconds
   * - two-step
     - Sync
     - ``PATCH_ORIGIN``
     - set
     - kept
     - egress seconds and nanoseconds
   * - two-step
     - Sync
     - any other
     - set
     - kept
     - kept

A message other than Sync leaving a two-step port is patched as on a
one-step port. The sums are modulo 2^64.

The word that holds flagField is the first one the patch may change. Words
before it leave at once, and it waits until the entry is ready and the
egress time of the copy is known. Until the entry gives the header offset,
every word from word 2 on waits, because flagField never lies earlier. The
64-bit sum takes two 32-bit stages, so the waiting word leaves 4 core
cycles after the later of the two conditions. On a ring port the MAC starts
with two words queued, so the start event always comes while the path
waits. A cut-through copy whose entry is not ready when the MAC has sent the
words ahead of the patch word underruns and leaves bad.

Every copy with a context that its MAC starts gives exactly one egress
report (``egress_report_t``): the context, the port, the egress timestamp,
and ``two_step`` when it left as a two-step Sync. The report comes before
the patch word leaves. A copy owing its report keeps the first word of the
next copy back, so each transmit path owes at most one report at a time,
and the MAC's start and drop events are matched to copies in order. A copy
the MAC drops before its start (port disabled or flushing) gives no
report and leaves unpatched. If the port is disabled after the MAC took
the first word of a copy and before it took the last one, the MAC writes a
bad end word in place of the next word, so the copy leaves with an inverted
FCS and ``tx_er`` instead of running on into the next frame, and it is let
go unpatched. This holds for a disable of any length. The bad end word takes
the place of the next word even when the enable is back before that word
comes, because the patch has already let the copy go. Such a copy still
gives its report, with ``two_step`` set only if it had read its entry before
the disable.

Once the MAC holds the last word, only the sender can end the copy. The
sender reads the enable through its two-flop synchronizer at the end of
every data byte except the last byte of an end word that carries data, and
ends the copy bad at the first read that finds the port disabled. A disable
that reaches the sender after that byte leaves the copy whole. So can a
disable shorter than one byte time (8, 80 or 800 ns at 1 Gb/s, 100 Mb/s or
10 Mb/s), because it may fall between two reads, and at 100 Mb/s and 10 Mb/s
the outcome then depends on the phase of the transmit clock. The MAC's
verdict on a cut-through copy always matches what left the wire.

Pulses
------

``o_pps`` rises at each second boundary of the time of day and
``o_sample_pulse`` at each sampling instant, k x (SAMPLE_PERIOD_NS +
SAMPLE_PERIOD_FRAC x 2^-32) ns after each second boundary for k = 0, 1, and
so on, restarting at every second. The reset period is 208,333.33 ns
(4.8 kHz). Each pulse rises in the first core cycle whose time of day has
reached its instant and falls in the first cycle that reaches the instant
plus PULSE_WIDTH ns. An instant is compared at the 2^-16 ns resolution of
the time of day, with its fraction below that dropped. PPS_EN and SAMPLE_EN
low hold the outputs low without stopping the generators.

The sample period must be at least 1 us, and PULSE_WIDTH must be less than
it. A new period is first used for the instant after the pending one, and
the instants are k x period again from the next second boundary or step.

``bnt_pulse_gen`` works on ``o_next`` of ``bnt_time_base``, the value that
``o_now`` will show in the next cycle, so both outputs are registered and
still change in the cycle whose time of day reaches the edge. Only the
nanoseconds and sub-nanoseconds are used, together with a flag of the time
base that marks the first stepped value of ``o_next``.

Step
  A step is a register STEP or a servo step. In the first cycle that shows
  the stepped time (the step cycle) both outputs are low, so a step ends a
  pulse that is high. Instants up to and including the time of the step
  cycle give no pulse.

Slew
  A slew is no step, although its start changes the step epoch too. The
  time of day runs forward through a slew and only faster or slower, so a
  slew neither ends a pulse that is high nor re-aims the sampling
  generator. Each instant rises in the first cycle that reaches it, as
  without a slew, and a pulse falls in the first cycle that reaches its
  instant plus PULSE_WIDTH ns of the time of day. A slew therefore makes a
  pulse longer or shorter in real time by the slew over its width.

1PPS after a step
  Only a second entered through its boundary gives a 1PPS pulse. A step
  into a second, even to its first nanosecond, gives none, and the next
  pulse comes at the following boundary.

Sampling after a step
  The sampling generator is re-aimed at the first instant after the time of
  the step cycle. The index k is found by a restoring division of the time
  within the second by the period, one quotient bit every two cycles. The
  re-aim takes 65 core cycles, counted from the step cycle. In these cycles
  ``o_sample_pulse`` is low, and an instant first reached in them gives no
  pulse. This includes the instant of a second boundary crossed during the
  re-aim. An instant first reached after them rises on time. A further step
  starts the re-aim again. The 1PPS output does not depend on the re-aim.

Reset
  Reset re-aims the sampling generator like a step. The first 1PPS pulse
  comes at the first second boundary after reset.

PTP units
=========

The PTP units sit beside the forwarding path and hold no frame bytes of
their own. They read the parser's PTP records and the transmit paths'
egress timestamp reports, and their own messages enter the buffer through
the frame generator. Their registers are in the Bitternut-HSR interface
specification.

Transparent clock
-----------------

``bnt_tc`` keeps a table of 32 PTP contexts, one for each event message in
flight: Sync and Delay_Req from A, B and C, and the event messages
of the generator. Each ingress port, the generator included, holds one
pre-allocated free entry. An event frame with a valid ingress timestamp takes
the entry of its port at its header record, and every copy of the frame
carries the entry number in its descriptor. If its port has no entry, the
frame is dropped whole and counts CTX_FULL.

An entry stays taken until its frame is freed, so an egress port that stops
sending keeps the entries of the copies it has not sent. The PTP share lets
a port hold at most ``PTP_CTX_COPIES`` store-and-forward copies with an
entry that have not been read (see `PTP share`_). Apart from these, a port
keeps the entries of at most four copies:

- its one cut-through copy, on A and B only;
- the copy that the hold rule parks while that cut-through copy is sent, on
  A and B only, which keeps its frame without being counted at the port;
- one copy in its transmit path ahead of the patch stage, because the edit
  stage takes the first word of a copy only when the previous one has left
  it;
- one copy past the patch stage whose report is owed, because the patch
  stage keeps the next first word back until that report.

A copy whose first word waits at the input of the transmit path is still
being read, because every store-and-forward copy with an entry has at least
8 words and the output FIFO of the egress queue holds 4. A ring egress
port thus keeps at most 12 entries and C at most 10, and two ports that stop
sending keep at most 24. Besides these and the pre-allocated entry of the
generator, at least 7 of the 32 entries remain for the pre-allocated entries
of A, B and C and for the event messages on their way to the third port.

When the PTP header has been parsed, the entry receives the part of the
correction that does not depend on the egress:

  base = cf + link delay + delayAsymmetry - ingress time

in 2^-16 ns modulo 2^64, where the interlink has zero link delay and
asymmetry. The transmit path of each copy reads the entry and writes
cf = base + egress time. The entry is freed when the buffer frees the frame,
or at once if the frame was not admitted, and it is handed out again only
under the reuse rule below.

- Forwarded event message: cf + (egress - ingress) + ingress link delay.
- Own one-step Sync: originTimestamp is the egress time of day and cf its
  sub-nanosecond part.
- One-step Pdelay_Resp: cf + (egress - request ingress).

PTP messages from each port are treated as coming from separate clocks. The
node corrects an event message delivered to C up to the cycle in which it
first presents it on ``m_axis``. The residence error target is given in
`Targets`_.

Context reuse
  An entry is never handed out again while a report against it can still
  arrive. The buffer can free a short frame before its copies have left the
  transmit paths. A cut-through runt of 3 to 5 words, for example, is read
  whole and freed while its first word still waits in front of the patch
  stage behind an earlier frame. Every transmit path therefore holds, on
  ``o_ctx_hold``, one bit for each entry that one of its copies carries. A
  copy holds its entry from the cycle in which its first word is presented
  at the path's input until its report has been given, or until the patch
  stage has let it go without a report (no context, port disabled or
  flushing, MAC drop before the start). The egress queue presents
  the first word of a copy before it reads the copy's last word, and the
  buffer frees a frame only after its last copy was read whole, so every
  copy that can still report holds its entry when the free arrives.

  An entry whose frame was freed or not admitted waits while any path holds
  it, in the cycle in which a two-step report names it, and while the
  Follow_Up stage waits on it. A path's hold drops in the cycle after its
  report cycle, and the report reaches the transparent clock in that same
  cycle and the Follow_Up stage in the next, so the three overlap and there
  is no cycle in which such an entry is free to go. It is then released, one
  entry per cycle, and only after its release can the pre-allocation pick it
  again. Every report must name an entry that its path held in the cycle
  before, no path may start to hold an entry that is not owned, and no entry
  is released in a cycle in which a two-step report or a waiting Follow_Up
  request names it.

Table storage and read ports
  Each entry has its control state in flops: allocation, ownership, the
  frame handle for the free, readiness, the frame end and its status, the
  owed reports, the operation, ingress port, messageType, header offset and
  logMessageInterval. Its data are kept in two parts, written at different
  times, each in a register file of 32 words with one read and one write
  port behind the RAM wrapper:

  .. list-table::
     :header-rows: 1
     :widths: 20 40 40

     * - Part
       - Fields
       - Written by
     * - base
       - base, Follow_Up base (base less the Sync's cf)
       - fill, fold, generator take
     * - origin
       - origin, Sync key (domainNumber, sourcePortIdentity, sequenceId)
       - frame end, fold, generator take

  PTP event messages come at most once per minimum frame time per port, so
  the table has one staged read port shared by time slot instead of a port
  per reader. A slot repeats every four core cycles: one slot each for the
  patch reads of A, B and C, and one for the transparent clock itself, which
  takes a waiting fold first and otherwise a waiting Follow_Up request. A
  read takes the entry's control state in its slot cycle and the data parts
  a cycle later, and its answer is registered two cycles after the slot. A
  patch answer stays until the next read of its port, so the context shown
  on ``i_patch_ctx`` is answered at most six cycles after it appears there,
  and the transmit path keeps the patch word back until then. An answer
  counts as ready only while ``i_patch_ctx`` still shows the context it
  was read for.

  Each part has one write port. The fill and end writes of each ingress
  port, the fold write and the generator take each wait in a register of
  their own. Each port serves the fold first, then the generator take, then
  C, A and B. C goes ahead of the ring ports because its records can come
  four core cycles apart, while a fold or a generator take comes at most
  once in four cycles, so a write of C lands within two cycles. The fold and the generator take write both parts, so both
  land in the same cycle. The header record that takes an entry
  clears its readiness, its frame end and its owed reports in the cycle of
  the take, and sets its header offset from the frame's VLAN and HSR tags,
  so that a runt shows the patch stage the word of its flagField. An entry is made ready only in the cycle in which its base write
  lands, or at its frame end if its PTP header never came whole (a runt),
  when its operation stays ``PATCH_NONE``. Its frame end is marked known
  only when its origin write has landed. A fold makes the entry not ready
  in the cycle of its request, before its read. A read whose entry was not
  ready in its slot cycle, or whose entry is freed or folded before its
  answer is registered, gives ``ready`` low, and a
  Follow_Up request reads an entry only when it is ready and its frame end
  is known, so no reader sees a base or origin that a pending write is
  about to replace. The held slots have storage of their own, described
  under Held slot storage below.

Two-step Syncs
  A Sync with twoStepFlag from A, B or C is held. When its PTP header is
  parsed it reserves one of 8 held slots, keyed by ingress port,
  domainNumber, sourcePortIdentity and sequenceId. At its frame end the
  forwarding engine parks the frame instead of committing it, so no copy is
  enqueued and no duplicate bit is set yet. A good Follow_Up from the same
  ingress port with the same key is compared with every held slot of that
  port at its end record. On a match, its preciseOriginTimestamp becomes the
  entry's origin, its cf is added to base, and the Sync is released. It then
  leaves as a one-step Sync, with twoStepFlag cleared and its
  originTimestamp and cf rewritten. The Follow_Up may come before the frame
  is parked, in which case the Sync is released when it is parked. A
  Follow_Up from another port never matches. Every received Follow_Up is
  consumed, and one that matches no slot counts FU_UNMATCHED.

Follow_Up timeout
  A held Sync whose Follow_Up has not come FU_TIMEOUT microseconds after its
  PTP header is released without copies: the frame is freed, no duplicate
  bit is set, and FU_TIMEOUT counts and raises the FU_TIMEOUT interrupt.
  Each slot counts its own 1 us ticks, so the timeout is met to within 1 us.
  A second two-step Sync with the key of one still waiting replaces it, and
  the older one is released in the same way. A Sync that ended bad is
  released at once.

Held slots full
  A two-step Sync that finds no free slot counts HELD_FULL and is freed at
  its frame end without copies.

Held slot storage
  Each slot keeps in flops everything that is compared or read in the
  cycle of a match: its state, timer, ingress port, Sync key, context
  number and the Sync's ingress timestamp. A Follow_Up is compared with
  every slot in one cycle, and a RAM would have to be searched for that.
  The timestamp stays beside the key because up to three reservations can
  write it in one cycle and up to three matched Follow_Ups read it in the
  cycle of their match. Its 1,296 bits would also fill four register file
  tiles.

  The work item that the forwarding engine parks (``event_t``, 323 bits) is
  written once, when it is parked, and read once, when it is released. It
  is kept in a register file of 32 words with one read and one write port
  behind the RAM wrapper, in eight ``fakeregfile_32x46`` tiles of which the
  slots use the first eight words. A slot that reaches release is picked,
  lowest first, and read in that cycle, and its work item goes into the
  output register in the next, so ``o_unpark_valid`` rises two cycles after
  the slot was picked. A work item that found no slot goes back through its
  own return register and is served first. While the output waits, the
  picked slot is read again in every cycle and is freed only when its work
  item is taken into the output register.

Two-step egress port
  On a port whose TWO_STEP bit is set, a Sync leaves with twoStepFlag set and
  its cf unchanged. Its egress report makes ``bnt_tc`` ask the generator for
  a Follow_Up to that port alone, with the Sync's domainNumber, sequenceId,
  sourcePortIdentity and logMessageInterval, and:

  * preciseOriginTimestamp = the Sync's originTimestamp, or the
    preciseOriginTimestamp of the Follow_Up it was folded with;
  * cf = base - Sync cf + egress time, so that the two cf fields together
    carry the whole correction.

  A report of a cut-through Sync waits until the Sync's own end has been
  received, and no Follow_Up is asked for if that Sync ended bad. Such a
  report is dropped as soon as the bad end is known, whether or not the
  entry is ready. A report of a Sync that ended good also waits while its
  entry is not ready, so a request that meets a fold of its Sync in flight
  always carries the folded base. Requests of the three
  ports are queued, four per port, and served in turn.

The counter events of the transparent clock are listed below. Events of
several ports in one cycle are all counted.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Counter
     - Counts
   * - CTX_FULL
     - event frames dropped because their port had no context entry
   * - SYNC_HELD
     - two-step Syncs that reserved a held slot
   * - HELD_FULL
     - two-step Syncs dropped because every held slot was busy
   * - FU_MATCHED
     - Follow_Ups folded into a held Sync
   * - FU_UNMATCHED
     - good Follow_Ups that matched no held Sync
   * - FU_TIMEOUT
     - held Syncs released without their Follow_Up, replaced ones included
   * - REPORT_CANCEL
     - contexts freed while a report for a Follow_Up was still owed

Servo samples
  Every good Sync from A, B or C that holds a context gives one sample
  (``sync_sample_t``) on ``o_sample_valid`` / ``o_sample``. A one-step Sync
  gives it at its end record, with origin = its originTimestamp and
  corr = cf + link delay + delayAsymmetry of its port. A two-step Sync gives
  it when its Follow_Up is folded and only if its own frame ended good, with
  origin = the preciseOriginTimestamp and corr = Sync cf + Follow_Up cf +
  link delay + delayAsymmetry. The link delay and asymmetry are those added
  into base. The sample also carries the ingress port, domainNumber,
  sourcePortIdentity, sequenceId, and the time of day and epoch of the
  ingress timestamp. A Sync whose context is freed before its end (not
  admitted) gives no sample. Samples of the three ports wait in a queue of
  two per port and leave one per cycle in turn, a few cycles after the
  event, so none is lost when several ports finish together.

A report is known to be owed only for the copies of a released held Sync to
a two-step egress port. The copies of a one-step Sync are committed without
``bnt_tc`` seeing them, so a transmit reset that drops one of them sends no
Follow_Up and counts nothing.

Peer delay
----------

``bnt_pdelay`` runs on each ring port (port number 1 on A, 2 on B). It
holds a requester, a responder and the link delay filter. The requester and
the responder run independently and share one request register towards the
frame generator, which they fill in turn (request, response, Follow_Up). A
request stays in that register unchanged until the generator takes it.
Timers count in microseconds of 384 core cycles.

Every Pdelay message is taken from the parser records of its port at the
frame end. Only a good frame of class PDELAY is used, and a Pdelay_Req or
Pdelay_Resp must also carry an ingress timestamp.

The requester sends a Pdelay_Req every PDELAY_INTERVAL microseconds while
the port's PDELAY_EN bit is set. The request carries sourcePortIdentity
{CLOCK_ID, port number}, domainNumber PTP_CTRL.DOMAIN, its own sequenceId
(one more for every request), originTimestamp 0 and logMessageInterval
0x7F. It takes a context without a patch, and t1 is the residence counter
of its egress report. One exchange is open at a time. Clearing PDELAY_EN
starts no further exchange, but a request already started is still sent
and its exchange runs to its end.

- A Pdelay_Resp matches when its sequenceId equals the request's and its
  requestingPortIdentity is {CLOCK_ID, port number}. Its ingress residence
  counter is t4. The first match is used and later ones are ignored.
- With twoStepFlag clear, the turnaround is the Pdelay_Resp cf.
- With twoStepFlag set, the exchange also waits for the
  Pdelay_Resp_Follow_Up with the same keys. The turnaround is then
  (t3 - t2) + Pdelay_Resp cf + Pdelay_Resp_Follow_Up cf, where t2 is the
  requestReceiptTimestamp and t3 the responseOriginTimestamp.
- The sample is ((t4 - t1) - turnaround) / 2, in 2^-16 ns.

The message timestamps are converted without a divider. The seconds
difference of t3 - t2 must be -1, 0 or 1, so scaling it by 10^9 selects one
of three constants. The difference in nanoseconds must lie in [0, 2^30) and
is then shifted left by 16. A sample outside ±2^31 units (about ±32.7 us) is
dropped, as is a sample whose t1 and t4 carry different epochs. A dropped
sample counts neither SAMPLE nor LOST.

The filter loads the first good sample. Each later sample moves the value by
(sample - value) >>> PDELAY_FILTER, an arithmetic shift. The value is kept
signed and shown in X_LINK_DELAY clamped at 0. The transparent clock adds
the clamped value, so a negative filter value adds nothing.
PDELAY_STATUS.X_VALID rises with the first sample and stays high until a
core reset, so the last good value holds while responses are missing. The
sample datapath takes ten cycles and handles one sample per exchange.

An exchange is lost, counts LOST and raises the PDELAY_LOST interrupt when:

- no complete response has arrived PDELAY_TIMEOUT microseconds after the
  generator took the request,
- the request's context is freed before its egress report,
- or the next interval starts while the exchange still waits.

The responder answers every Pdelay_Req on the port it came from, in any
domain. The Pdelay_Resp carries the request's sequenceId and domainNumber,
requestingPortIdentity equal to the request's sourcePortIdentity, the own
sourcePortIdentity and logMessageInterval 0x7F. The step mode is the
port's X_TWO_STEP bit when the request arrives.

- One-step: a Pdelay_Resp with requestReceiptTimestamp 0 and patch
  PATCH_CF with base = request cf - t2, so the transmit path writes
  cf = request cf + (t3 - t2).
- Two-step: a Pdelay_Resp with twoStepFlag set, timestamp and cf 0, and no
  patch. Its egress report gives t3, and a Pdelay_Resp_Follow_Up follows
  with responseOriginTimestamp 0 and cf = request cf + (t3 - t2). If the
  context of the Pdelay_Resp is freed without a report, no Follow_Up is
  sent.

Requests waiting for their Pdelay_Resp sit in a queue of two entries, and
two two-step responses can wait for their egress reports at once. A
two-step request stays queued until one of those two places is free. A
Pdelay_Req that finds the queue full is not answered and counts PDELAY_DROP,
and its requester counts a lost exchange. This only happens when requests
arrive faster than the generator takes the responses.

The queue and the Follow_Up places are kept in flops. With two entries each
they are far below the size of a register file tile, and the rest of the
unit's registers are the message capture, the open exchange and the sample
pipeline, none of which is read by index.

.. list-table:: Peer delay counters, per ring port
   :header-rows: 1
   :widths: 25 75

   * - Counter
     - Counts
   * - REQ_SENT
     - Pdelay_Req taken by the generator
   * - RESP_SENT
     - Pdelay_Resp taken by the generator
   * - SAMPLE
     - samples taken into the filter
   * - LOST
     - exchanges lost, as listed above

Servo
-----

``bnt_servo`` steers the time of day to the grandmaster chosen by the BMCA.
It forms an offset for every Sync sample of ``bnt_tc`` that comes from the
parent, combines the offsets that one Sync gives through several paths, and
runs a fixed-point PI loop on the result. The loop output is the addend of
``bnt_time_base``. An offset above STEP_THRESHOLD is removed by a relative
step of the time of day instead. The loop runs once per Sync on a sequencer
with one 64-bit adder and two shift-add multipliers, and needs at most 150
core cycles per update (230 for a step that integrates, see Steps). The
interlink is a third ingress port, with zero link delay and the ``s_axis``
ingress timestamp.

The loop is defined below in integers, in the order in which the design
computes it, so that a model can reproduce each update.

Samples
  A sample (``sync_sample_t``) is used when every condition below holds in
  the cycle it reaches the servo. Other samples are ignored.

  * ``gm_valid`` is set and its sourcePortIdentity equals
    ``parent_port_id`` of the BMCA.
  * Its ingress port is in SLAVE or PASSIVE_SLAVE state.
  * Its domainNumber equals PTP_CTRL.DOMAIN.
  * Its epoch equals the present epoch of the time base.
  * The origin nanoseconds are below 1,000,000,000 and corr lies in
    [-2^46, 2^46) units of 2^-16 ns (about ±1.07 s).

Offset
  For a used sample, in units of 2^-16 ns:

  * d = ingress seconds - origin seconds, modulo 2^48 and taken as signed;
  * f = ingress ns x 2^16 + ingress sub-ns - origin ns x 2^16 - corr.

  When -8 <= d <= 7 the offset is near, and o = d x 10^9 x 2^16 + f exactly.
  Otherwise it is far (more than 5.9 s) and is only ever stepped. A positive
  offset means that the node is ahead of the grandmaster.

Path offsets
  X_OFFSET of the ingress port is set from every used sample to floor(o /
  2^16) ns, saturated to [-2^31, 2^31 - 1]. A far offset reads -2^31 or
  2^31 - 1 by the sign of d. The path offsets are also updated while
  SERVO_EN is low.

A used sample is taken into the loop only while SERVO_EN is set and no step
of the servo is waiting for its epoch (see Steps below).

Combination window
  A sample taken into the loop opens a window when none is open. A later
  one joins the window when its sequenceId and epoch are those of the
  window and its ingress port has not joined yet. The window closes when
  any of these happens:

  * COMBINE_WINDOW ticks of 1 us have passed since it opened (the ticks are
    counted by a free-running counter of 384 cycles, so the window lasts
    between COMBINE_WINDOW - 1 and COMBINE_WINDOW us, plus two cycles);
  * every port in SLAVE or PASSIVE_SLAVE state has joined (in the cycle
    after the last join);
  * a sample taken into the loop cannot join. That sample opens the next
    window.

  A window holds one to three paths. A lone sample is used alone.

Combined offset
  Let S be the sum of the near offsets of the window and n their number.
  The combined offset is c = sign(S) x floor(abs(S) x w / 65536), with
  w = 65536, 32768 and 21845 for n = 1, 2 and 3. One path is used as it is,
  two are averaged by a shift, and three by the multiply with 21845 / 65536
  (0.33333). If any path of the window is far, the window steps by the
  first far path alone and the others are dropped.

Sync interval
  The servo times the interval T between Syncs by the residence counter,
  in whole nanoseconds from the opening of one window to the opening of
  the next. The residence counter is never stepped, so a step does not
  enter T. The loop uses its octave k = floor(log2 T), limited to 10 to
  35. T is unknown for the first window after SERVO_EN rises and for the
  first after holdover, and k is then 35.

The loop keeps the values below. N is read from the registers at each
update.

.. list-table:: Loop values
   :header-rows: 1
   :widths: 14 36 50

   * - Value
     - Unit and range
     - Meaning
   * - N
     - 2^-32 ns per core cycle, 36 bits
     - nominal addend, TB_ADDEND_INT x 2^32 + TB_ADDEND_FRAC
   * - KP, KI
     - unsigned 32 bits, scaled by 2^-32
     - SERVO_KP and SERVO_KI, gains per Sync
   * - I
     - 2^-48 ns per core cycle, signed 48 bits
     - integrator, 0 after a core reset and while SERVO_EN is low
   * - A
     - 2^-32 ns per core cycle, 36 bits
     - addend sent to the time base
   * - F
     - 2^-32 ns per core cycle, 36 bits
     - frequency kept for holdover

One unit of addend moves the time of day by 384 x 10^6 x 2^-32 = 0.0894 ns
per second at the nominal core clock.

Update
  A window with near paths only is used as follows, with sign(c) = -1 for
  a negative c and +1 otherwise:

  1. m = abs(c). If m > STEP_THRESHOLD x 2^16, the window steps (below) and the
     update ends.
  2. e = min(m, 2^31 - 1), the magnitude of the loop input (about 32.8 us).
  3. p = min(floor(KP x e / 2^(k + 16)), 2^40 - 1) and
     di = min(floor(KI x e / 2^k), 2^47 - 1).
  4. I = I + sign(c) x di, saturated to [-2^47, 2^47 - 1].
  5. u = sign(c) x p + floor(I / 2^16).
  6. A = N - u, clamped to [0, 2^36 - 1]. A becomes the addend.
  7. F = N - floor(I / 2^16), clamped in the same way.
  8. A = F once the residence counter has advanced 2^(k + 1) ns since A
     was set, unless a later update or holdover comes first. The servo
     sends it 3 cycles after the first cycle in which the difference of
     whole nanoseconds reaches 2^(k + 1), because the difference is
     registered before its test. With k = 35 (no interval known)
     the term lasts until the next update or holdover.

  The window logic sees a sample 6 cycles after it reaches the servo. The
  new A reaches the time base at most 150 core cycles after the window
  closes, and the time base adds it from the second cycle after that (see
  `Timestamping`_). The first update after SERVO_EN rises runs the same
  way, with I = 0. A step reaches the time of day 5 cycles after
  ``o_tb.step``, which comes at most 150 cycles after the window closes.

Steps
  A near window with m above the threshold steps the time of day by
  a = -sign(c) x floor((m + 2^15) / 2^16) ns, the offset rounded to whole
  nanoseconds with halves away from zero and negated. A far window steps
  by a = -(d x 10^9 + floor((f + 2^15) / 2^16)) ns, whatever the size of d.
  A near step whose previous update in the loop was a step too updates I
  by steps 2 to 4 of Update with KI = 2^32 - 1, because its offset is then
  the drift of one interval. A time step of the grandmaster gives one
  step, so it is never taken as a frequency error. Every other step keeps
  I. In all cases A and F both become N - floor(I / 2^16), clamped.
  Without this, a frequency error above STEP_THRESHOLD / T (20 ppm at
  1 s Syncs and the reset threshold) would step at every Sync and never
  lock. Holdover and a normal update end the run of steps. The step of an
  integrating window still comes within 150 cycles, and its A and F reach
  the time base at most 230 cycles after the window closes. The step reaches the time base as ``o_tb.step`` with a split
  into ``o_tb.adjust_sec`` = floor(a / 10^9) (modulo 2^48) and
  ``o_tb.adjust_ns`` = a - 10^9 x floor(a / 10^9) (see `Timestamping`_), and
  counts STEP. After its step the servo takes no sample into the loop
  until the time base shows a new epoch, and a window whose epoch is not
  the present one when the loop takes it is dropped. Samples measured
  across a register STEP or SLEW are dropped in the same way.

The servo never slews the time base. ``o_tb.slew`` stays low, and the SLEW
counter of the servo does not count.

Gains per Sync
~~~~~~~~~~~~~~

The gains act per Sync, whatever the Sync interval. We scale p and di by
2^-k rather than divide by T, so the scale is exact to within a factor of
two, and the factor is known. Let T_c = T / P be the interval in core
cycles (P is the core period in ns, 2.604167 at the nominal clock) and
rho = T_c / 2^k, which lies in [0.384, 0.768). Then:

* the proportional term stays in A for one interval and removes
  gp = rho x KP / 2^32 of the offset by the next Sync;
* each integrator step changes the time of day by gi = rho x KI / 2^32 of
  the offset in every later interval.

For a Sync interval of 2^L s, k = L + 29 and rho = 0.7153 for every L, so
the loop has the same gains at every logSyncInterval from -7 (7.8 ms) to
0 (1 s), and beyond.

With x_n the offset at Sync n and steady clocks, the loop follows
x_(n+1) = x_n + T_c phi_n - gp x_n, where phi_n is the frequency error of F
after update n, and phi_n = phi_(n-1) - gi x_n / T_c. Its characteristic
polynomial is z^2 - (2 - gp - gi) z + (1 - gp), which is stable for
0 < gp < 2, gi > 0 and 2 gp + gi < 4. Since gp and gi stay below 0.768:

* every KP and KI from 1 to 2^32 - 1 gives a stable loop at every Sync
  interval;
* KI = 0 leaves a standing offset of (frequency offset x T_c) / gp, and
  KP = 0 leaves an undamped oscillation;
* at the largest register values (2^32 - 1) the poles at rho = 0.7153
  are 0.53 in magnitude;
* the reset gains KP = 2^31 and KI = 2^28 give gp = 0.358 and gi = 0.045
  at power-of-two intervals, with both poles at 0.80, so an offset falls to
  1 % in about 20 Syncs.

Noise in the offsets reaches the time of day in proportion to gp, and the
frequency kept for holdover in proportion to gi / T_c.

Lock
  LOCK in PTP_STATUS is set by the fourth update in a row with
  m < 100 x 2^16 (100 ns). An update with m of 100 ns or more restarts the
  count, and one with m of 1,000 ns or more also clears LOCK. A step,
  holdover and SERVO_EN low clear LOCK.

Holdover
  The servo counts 1 us ticks since the last sample taken into the loop.
  When the count reaches HOLDOVER_TIME, with at least one sample taken since
  SERVO_EN rose and no window or update in progress, the servo enters
  holdover: A = F, LOCK is cleared, HOLDOVER in PTP_STATUS is set, and the
  HOLDOVER interrupt is raised. The next sample taken into the loop ends
  holdover, and its window updates the addend as usual. HOLDOVER_TIME must
  be longer than the Sync interval. Holdover keeps F, the frequency of the
  integrator after the last update, and drops the proportional term.

SERVO_EN low
  ``o_tb.en`` is low and the time base uses TB_ADDEND. The servo clears I,
  LOCK, HOLDOVER, the open window and any update in progress, and its A and
  F follow N. An update in progress sends no step.

A window that closes while the loop is still busy with the one before is
dropped. This needs Syncs of the parent less than about 0.4 us apart.

Holdover drift
~~~~~~~~~~~~~~

In holdover the time of day runs at F, so it drifts from the grandmaster at
the frequency error of F. That error follows from the last two updates.
Let x1 be the combined offset of the last update before holdover and x0
the one before it, at Sync interval T_c cycles, with gp and gi of `Gains
per Sync`_. With the core clock and the grandmaster steady, F misses the
grandmaster's frequency by::

  phi = ((1 - gi) x1 - (1 - gp) x0) / T_c

in ns per cycle, to within one unit of addend (2^-32 ns per cycle), since F
and p are both rounded down to whole units. The proportional term of the
last update removes gp x 2^(k + 1) / T of x1, at most 2 gp x1, before it
ends, so the offset is within abs(x1) when it ends. From then on, t core
cycles after the last update, the offset is bounded by::

  abs(x(t)) <= abs(x1) + t abs(phi) + t x 2^-32 ns

A servo that held LOCK with its last four updates below 100 ns (x0 and x1
both within 100 ns) therefore drifts by at most::

  100 ns x (1 + 2 t / T_c) + 0.0894 ns per second of t

at the nominal clock. For a 7.8 ms Sync interval this is 25.6 ns per
millisecond of holdover. The offsets x0 and x1 are those the servo
measured. An error w of the measured offsets against the true time (the
ingress timestamp error and any path delay not corrected) adds up to
(abs(w0) + abs(w1)) x t / T_c to the drift of the true time error.

.. list-table:: Servo counters
   :header-rows: 1
   :widths: 25 75

   * - Counter
     - Counts
   * - SAMPLE
     - updates of the PI loop, one per window that does not step
   * - STEP
     - steps of the time base made by the servo
   * - SLEW
     - never counts
   * - HOLDOVER
     - entries into holdover


BMCA
----

``bnt_bmca`` runs the best master clock algorithm of IEEE 1588-2008 over the
three ingress ports A, B and C. Each port keeps its own foreign masters,
qualifies them and ages them out. The best qualified master of each port
(Erbest) is found by a comparison tree, the best of the three (Ebest) is
compared with the own dataset, and the state decision gives the state of
every port. The unit then sends Sync, Follow_Up and Announce messages on the
ports in MASTER state.

A port takes part when its bit in BMCA_CTRL.PORT_EN and its X_EN bit in
PORT_CTRL are set and, for A and B, its link is up. Any other port is
DISABLED and keeps no foreign master. Every table is also emptied when
CLOCK_ID or PTP_CTRL.DOMAIN changes.

Foreign masters
  An Announce is taken at its end record when the frame is good, its
  domainNumber is PTP_CTRL.DOMAIN and it came on a port that takes part. An
  Announce from this clock (sourcePortIdentity with the own CLOCK_ID), one
  that names this clock as grandmaster, and one with stepsRemoved of 255 or
  more is ignored. Such an Announce could never beat the own dataset, so
  ignoring it changes no decision.

  In HSR-SAN and HSR-PRP (the RedBox modes, as set in MODE) an Announce on
  A or B is also ignored when its sourcePortIdentity is held in the
  foreign master table of C. The interlink injects such an Announce into
  the ring, and its copies come back on A and B before the forwarding
  engine drops them. Taken, they would win the tie-break on the receiver
  port number and make A the SLAVE port of a grandmaster that sits behind
  C. The entry on C lives until its Announce receipt timeout, so the rule
  holds while C hears the sender, and a grandmaster that reaches the ring
  through another RedBox too is followed through C.

  Each port holds four foreign masters in flops, keyed by sourcePortIdentity.
  An Announce from a known sender with a new sequenceId replaces the stored
  fields. A repeated sequenceId is ignored. A new sender takes the lowest
  free entry, and is dropped when all four are in use. It is taken once an
  entry frees by timeout.

  The entries stay in flops because they are not read sparsely. Every
  Announce compares its sender with all four entries, and the Erbest tree
  compares all four records in every cycle, so a register file would need a
  search of the table. A port's table also holds only about 1,250 bits.

Qualification and timeout
  Ages count ticks of 2^-12 s (93,750 core cycles), and each entry keeps the
  age of its latest and of its previous Announce. The interval of an entry
  is 2^n s, where n is the logMessageInterval of its latest Announce, taken
  as -8 below -8 and as 7 above 7.

  * An entry is qualified while its previous Announce is less than four
    intervals old (FOREIGN_MASTER_THRESHOLD 2 within
    FOREIGN_MASTER_TIME_WINDOW 4).
  * An entry is removed once its latest Announce is ANNOUNCE_TIMEOUT
    intervals old. ANNOUNCE_TIMEOUT must be at least 2, and with the default
    of 3 an entry is removed before its window runs out.
  * When the entry that is its port's Erbest loses its qualification this
    way, ANNOUNCE_TIMEOUT counts and the ANNOUNCE_TIMEOUT interrupt is
    raised. A new Erbest is then chosen from what is left.

Comparison
  Two records are compared by the dataset comparison of IEEE 1588-2008
  9.3.4. With different grandmasterIdentity, priority1, clockClass,
  clockAccuracy, offsetScaledLogVariance, priority2 and grandmasterIdentity
  decide in that order. With the same grandmaster the topology part
  applies: stepsRemoved that differ by more than one decide, a difference of
  one is decided by the receiver and sender identities of the record with
  more steps, and equal steps by the sender identities and then the receiver
  port numbers. The receiver identity of a record is {CLOCK_ID, port number},
  with port numbers 1, 2 and 3 for A, B and C. An empty or unqualified record
  loses to any qualified one.

  The own dataset D0 is {PRIORITY1, CLOCK_CLASS, CLOCK_ACCURACY, VARIANCE,
  PRIORITY2, CLOCK_ID} from DATASET_0, DATASET_1 and CLOCK_ID, with
  stepsRemoved 0. No stored record names this clock as grandmaster, so D0 is
  compared by the grandmaster fields alone.

Pipeline
  One comparison and the selection of its winner take one cycle. Erbest is
  found in two levels (two pairs, then their winners). Ebest is found in one
  cycle from the three pairwise comparisons of the Erbests (A against B,
  then the winner against C), together with D0 against each Erbest. The
  state decision is registered in the cycle after. Each level reads only
  the registers of the level before, so every result belongs to one state of
  the tables, and the whole tree is evaluated again in every cycle. The
  states change seven cycles after the end record of the Announce that
  caused the change.

State decision
  The states follow IEEE 1588-2008 9.3.3, applied to each port r that takes
  part:

  .. list-table::
     :header-rows: 1
     :widths: 55 45

     * - Condition, first match
       - State of port r
     * - port r does not take part
       - DISABLED
     * - port r is listening and no foreign master is qualified
       - LISTENING
     * - CLOCK_CLASS below 128, D0 better than Erbest of r
       - MASTER
     * - CLOCK_CLASS below 128, otherwise
       - PASSIVE
     * - D0 better than Ebest, or no Ebest
       - MASTER
     * - Ebest came on port r
       - SLAVE
     * - Ebest better by topology than Erbest of r
       - PASSIVE, or PASSIVE_SLAVE as below
     * - otherwise
       - MASTER

  A port enters LISTENING when it starts to take part and after a core
  reset. It leaves it when a foreign master is qualified on any port, or
  after ANNOUNCE_TIMEOUT + 1 ticks of the own Announce interval timer
  (between ANNOUNCE_TIMEOUT and ANNOUNCE_TIMEOUT + 1 intervals). With
  ANNOUNCE_INTERVAL 0 it only leaves on a qualified foreign master.

  A doubly attached clock hears the same parent through both ring ports
  (IEC 62439-3, Annex C). When the SLAVE port is A or B and the other ring
  port would be PASSIVE while its Erbest has the same sourcePortIdentity as
  Ebest, that port is PASSIVE_SLAVE. Its Syncs come from the same parent
  over the second path, and the servo uses them. The interlink is never
  PASSIVE_SLAVE. In HSR and PRP both copies of the parent's Announce carry
  the same steps and sender, so A (port number 1) is SLAVE and B is
  PASSIVE_SLAVE when both paths are up.

  With SLAVE_ONLY set, a port whose state would be MASTER is LISTENING, so
  the node never sends Sync or Announce.

Selection
  ``o_sel`` holds the states and the followed grandmaster, and PTP_STATUS,
  GM_ID, PARENT_ID and PARENT_PORT show it.

  .. list-table::
     :header-rows: 1
     :widths: 25 75

     * - Field
       - Value
     * - gm_valid
       - a port is SLAVE
     * - gm_id
       - grandmasterIdentity of Ebest with gm_valid, else CLOCK_ID
     * - parent_port_id
       - sourcePortIdentity of Ebest with gm_valid, else {CLOCK_ID, 0}
     * - state
       - the state of A, B and C

  STATE_CHANGE counts once per cycle in which any port changes state.
  GM_CHANGE counts when gm_valid changes, or while gm_valid when the
  grandmaster or the parent changes. Both also raise their interrupts.

Messages as master
  While at least one port is MASTER, a Sync is due every SYNC_INTERVAL
  microseconds and an Announce every ANNOUNCE_INTERVAL microseconds. An
  Announce goes to the set of ports in MASTER state when it is requested.
  The timers count down the node's microsecond ticks and run whatever the
  port states. A write that changes an interval restarts its timer, so the
  first message of the new interval is due one new interval after the
  write, less the part of a microsecond that the tick phase takes off (up
  to 1 us). An interval of 0 stops the messages of its kind. The requests share one request register to
  the generator, and a Follow_Up goes first, then a Sync, then an Announce.

  Every own message carries sourcePortIdentity {CLOCK_ID, 1}, one identity
  for the whole node, and domainNumber PTP_CTRL.DOMAIN. Sync and Announce
  have their own sequenceIds, each one more for every message taken by the
  generator. logMessageInterval is floor(log2(interval in us)) - 19, which
  is exact for intervals of 2^n s (1,000,000 us gives 0, 125,000 us gives
  -3).

  .. list-table::
     :header-rows: 1
     :widths: 18 82

     * - Message
       - Content
     * - Sync
       - a context with patch PATCH_ORIGIN, so the transmit path writes the
         egress time of day as originTimestamp and its sub-nanoseconds in cf
         on a one-step port. On a two-step port the Sync leaves with
         twoStepFlag set.
     * - Follow_Up
       - to one two-step port, with the sequenceId, domainNumber and
         logMessageInterval of its Sync, preciseOriginTimestamp = the egress
         time of day of the Sync on that port, and cf = its sub-nanoseconds
     * - Announce
       - flagField bits ptpTimescale, currentUtcOffsetValid and the other
         bits of octet 1, originTimestamp = the time of day when the request
         is loaded, and the body from the dataset below

  The Announce body is the own dataset when no port is SLAVE: UTC_OFFSET,
  the fields of D0, stepsRemoved 0, TIME_SOURCE, and ptpTimescale and
  currentUtcOffsetValid set. When a port is SLAVE and others are MASTER, the
  node passes the parent's data on: the grandmaster fields,
  currentUtcOffset, timeSource and flagField octet 1 of Ebest, with
  stepsRemoved one more than in Ebest.

  Each egress port of an own Sync owes an egress report on the Sync's
  context. A report with two_step set makes that port owed a Follow_Up. A
  port whose copy is let go without a report stops owing as soon as the unit
  that lets it go names the copy's context and port to the BMCA:

  - the forwarding engine, for a copy that the frame's end leaves out
    (frame not live, or the port's link down or the port disabled by then),
  - the buffer, for a copy refused at its reservation, given back, or
    dropped from its queue by a flush,
  - the transmit path, for a copy that its patch stage lets go (see Context
    reuse in `Transparent clock`_).

  A port thus owes only while its own copy can still leave, and a copy
  waiting on another port, such as a held interlink, does not keep it
  owing. A copy that can still report keeps its port owing even after its
  frame was freed. The release of the context also ends any wait left. A
  port owes its Follow_Up until the request for it is loaded into the
  request register. The request is loaded whatever the port's state by
  then, and a refusal of the Follow_Up copy changes nothing more.

  A Sync goes to the ports in MASTER state when it is requested, less those
  that still owe a report or a Follow_Up of an earlier Sync. It waits past
  its interval only while every MASTER port owes. A port whose copy cannot
  leave, such as an interlink held by the switch, therefore misses Syncs
  without delaying those of the other ports. A Sync that falls due while an
  earlier due Sync still waits is merged with it into one request, and the
  timer keeps its phase. SYNC_SENT and ANNOUNCE_SENT count the requests
  taken by the generator, one per message whatever the number of ports.

Frame generator
---------------

``bnt_frame_gen`` is the only local writer into the buffer. It has five
request ports (transparent clock, peer delay A, peer delay B, BMCA and
supervision) and serves them in turn, one frame at a time. A requester holds
its request until it is taken. A request that asks for a context is taken
only while ``bnt_tc`` has one free for the local ingress, and the others are
served meanwhile. The generator fills in the context's message type and
header offset (14) and takes the patch and base from the request.

A frame is built from the request record by a word counter and one field
multiplexer per word, and its words go through the local writer slot. Frames
are untagged, have no FCS and are padded to 60 bytes. The forwarding engine
adds the HSR tag or the RCT by mode and follows the rules of
`Local ingress`_. Every PTP frame has SA OWN_MAC, EtherType 0x88F7,
transportSpecific 0 and versionPTP 2. The flagField holds the flags of the
request with its twoStepFlag ORed in. The reserved bytes are 0, and
domainNumber, correctionField, sourcePortIdentity, sequenceId and the
message timestamp come from the request.

.. list-table:: Generated frames
   :header-rows: 1
   :widths: 22 20 14 10 10 10 14

   * - Kind
     - DA
     - Class
     - Message length
     - Frame length
     - Control
     - Log interval
   * - Sync
     - 01-1B-19-00-00-00
     - PTP_EVENT
     - 44
     - 60
     - 0
     - request
   * - Follow_Up
     - 01-1B-19-00-00-00
     - PTP_GENERAL
     - 44
     - 60
     - 2
     - request
   * - Announce
     - 01-1B-19-00-00-00
     - PTP_GENERAL
     - 64
     - 78
     - 5
     - request
   * - Pdelay_Req
     - 01-80-C2-00-00-0E
     - PDELAY
     - 54
     - 68
     - 5
     - request
   * - Pdelay_Resp
     - 01-80-C2-00-00-0E
     - PDELAY
     - 54
     - 68
     - 5
     - 0x7F
   * - Pdelay_Resp_Follow_Up
     - 01-80-C2-00-00-0E
     - PDELAY
     - 54
     - 68
     - 5
     - 0x7F
   * - supervision
     - 01-15-4E-00-01-00
     - SUPERVISION
     -
     - 60
     -
     -

The bytes after the message timestamp are requestingPortIdentity for
Pdelay_Resp and Pdelay_Resp_Follow_Up, the 20 body bytes of the request for
Announce (currentUtcOffset to timeSource), and 0 for Pdelay_Req. A
supervision frame carries EtherType 0x88FB and then the 20 body bytes
(path and version, sequence number and TLVs), followed by zero padding. The
body field is sent most significant byte first.

The header record of a local frame is issued in the cycle after its first
word is written and the end record in the cycle after its last word. The
header record carries port LOCAL, the class, the messageType, twoStepFlag,
the egress set of the request and the context when one was taken. Its
timestamp is 0 with ts_valid set. The end record carries the length and a
clear status. A frame takes one word per local slot, so 8 to 10 rounds of
eight cycles, and the next request is taken while the last word waits for
its slot.

Supervision
-----------

Supervision frames are forwarded and delivered by the ordinary rules, at
priority 7. Beside that, ``bnt_sup`` sends the node's own supervision
frames and feeds the node table from received frames. Both run on the node
tick, which is NODE_TICK core cycles long (1 ms after reset). NODE_TICK 0
stops the tick, and any other value must be at least 1,024. A new value takes
effect at once. The next tick comes NODE_TICK cycles after the previous one
(or after the core reset), or within two cycles of the write when that many
cycles have already passed.

Sending
~~~~~~~

While SUP_CTRL.SUP_EN is set and LIFE_CHECK is not 0, a supervision round
starts at the first tick after SUP_EN is set and then every LIFE_CHECK
ticks. A round that is still running when the next one is due delays it to
its own end, and the interval after it still counts from the tick at which it
was due. At most one round waits, so a round that falls due while another
already waits is merged into it. Clearing SUP_EN, or writing LIFE_CHECK to 0,
during a round ends the round after the request in progress. A new
LIFE_CHECK takes effect at once: the next round falls due at the first tick
at which the ticks since the last round fell due reach it. Writing SUP_EN 1
again while it is set changes nothing. A round requests, through the frame generator and with the
egress set {A, B}:

1. one frame for the node itself,
2. in HSR-SAN and HSR-PRP, then one frame for each valid proxy node table
   entry, in index order from 0 to 63.

The active mode and OWN_MAC at the start of the round decide the contents
of all its frames. A mode transition during a round does not end it, so its
later frames carry the TLVs of the old mode with the tag or RCT of the new
one. The proxy table is read entry by entry as the round reaches each index,
so an entry that becomes valid before the round reaches it is sent, and an
entry that the table replaces during a round can be sent with the old or the
new MAC, which is free. The forwarding engine then adds the HSR tag or
the RCT as for any local frame (see `Local ingress`_).

A round is paced by its egress ports, so that it never fills the queues of
priority 7 of a slow port. The first frame of a round is requested at its
start and goes to A and B. Every later frame is requested only when the
previous one has been taken by the generator and is no longer open in the
generator, and when neither egress A nor egress B holds a copy of an own
supervision frame. It goes to A and B as well, unless a port stays held (see
below).

- The generator keeps a supervision frame open from the cycle it takes the
  request until ``SUP_SETTLE_CYCLES`` (128) core cycles after its end
  record. This covers the forwarding engine's decision and reservation of
  the copies.
- The buffer counts the copies of supervision frames from the local
  ingress held by each ring egress port, from their reservation until their
  last word has been read, or until they are cancelled or flushed. It shows
  a port that holds one on ``o_sup_held``.
- Each ring port admits a copy of a supervision frame from the local
  ingress of at most 127 bytes while it holds fewer than
  ``SUP_SHARE_COPIES`` (2) of them. This is the supervision share, and each
  of its copies takes one cell. A copy it refuses counts TX_TAIL_DROP. The
  pacing keeps at most one copy per port, and a second only after the wait
  for a held port below or when a round starts while the previous round's
  last frame is still held. The share therefore refuses a generated
  supervision frame only when rounds fall due faster than the port drains
  them, that is when LIFE_CHECK is below the round time given below.

A round therefore sends one frame at a time, at the rate at which the slower
of A and B drains it: 65 frames take about 0.5 ms at 100 Mb/s and 4.7 ms
at 10 Mb/s. A port that is down or disabled gets no copy and does not slow
the round. The first frame of a round that was waiting for the previous
round can follow that round's last frame without waiting.

The forwarding engine asks for every copy of a generated supervision frame
less than ``SUP_SETTLE_CYCLES`` core cycles after the frame's end record
reaches it (one cycle after the generator writes the last word). The copy
then shows on ``o_sup_held`` no later than the cycle in which the generator
lets go of the frame, so the pacing never runs a frame ahead. An assertion
in the forwarding engine checks this bound in every run.

Copies of generated supervision frames wait in the supervision queue of
their port, which goes ahead of priority 7 (see `Priority`_). Each frame
therefore waits at its port at most for the frame in transmission and one
PTP message, whatever the load of priority 7 or lower priorities, and a
round of n frames ends within n times the sum of a maximum frame time, a
PTP message time, its own frame time and the generation and settle time
(about 0.7 us), at the slower of the ring ports that take it. With frames
and PTP messages of the largest stored length, this is:

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - Slower ring port
     - 65 frames take at most
     - Smallest LIFE_CHECK (ticks of 1 ms)
   * - 1000 Mb/s
     - 2.3 ms
     - 3
   * - 100 Mb/s
     - 22 ms
     - 23
   * - 10 Mb/s
     - 220 ms
     - 221

With user frames of at most 1,522 bytes and PTP messages of at most 127
bytes, 65 frames take at most about 1.0 ms at 1 Gb/s. A round that still
outlasts its LifeCheck interval delays the next one as described above.

A port that still holds a copy is waited for at most 2^16, 2^19 or 2^22
core cycles (about 0.17, 1.4 or 11 ms) at 1000, 100 or 10 Mb/s, which is
about ten maximum frames, at the speed of the held port (of the slower one
when both hold a copy). The wait runs from the moment the next frame could
otherwise be requested. When the other port holds none by then, the next
frame goes to the other port alone, and so do the later frames until the
held port lets go of its copy. These frames are not sent on the held port,
so a congested or stuck port does not stop the supervision of the other
path. When both ports still hold a copy at the end of the wait, the frame
goes to both, and the wait starts again for the frame after it. SUP_SENT
counts every frame taken by the generator, whatever its ports.

Each frame carries the 20 body bytes below after EtherType 0x88FB, then zero
padding. SupSequenceNumber is a 16-bit counter that starts at 0 after a core
reset and increments with every supervision frame the generator takes.

.. list-table:: Supervision body
   :header-rows: 1
   :widths: 14 40 46

   * - Bytes
     - Field
     - Value
   * - 0 to 1
     - SupPath (4 bits) and SupVersion (12 bits)
     - 0x0001
   * - 2 to 3
     - SupSequenceNumber
     - counter
   * - 4
     - TLV1 type
     - 23 (HSR node) in DANH, HSR-SAN and HSR-PRP, 20 (PRP node, duplicate
       discard) in DANP
   * - 5
     - TLV1 length
     - 6
   * - 6 to 11
     - MacAddressA
     - OWN_MAC, or the proxied MAC
   * - 12 to 13
     - TLV2 type and length
     - 30 and 6 in HSR-SAN and HSR-PRP, else 0 and 0 (end of the list)
   * - 14 to 19
     - RedBoxMacAddress
     - OWN_MAC in HSR-SAN and HSR-PRP, else 0

The frame's SA is always OWN_MAC, so every supervision frame of the node is
removed as an own frame when it returns from the ring.

Node table
~~~~~~~~~~

``bnt_node_table`` holds up to 256 nodes, keyed on MAC address, in a
four-way set-associative table of 64 sets in single-port RAM. The set of a
MAC is the XOR of its eight 6-bit groups, with the MAC taken as a 48-bit
number whose octet 0 is bits 47 to 40:

``set = m[47:42] ^ m[41:36] ^ m[35:30] ^ m[29:24] ^ m[23:18] ^ m[17:12] ^ m[11:6] ^ m[5:0]``

An entry's index is 4 times its set plus its way. A new node takes the
lowest free way of its set. When the set is full, the node is not learned
and NODE_TABLE_FULL counts, once for every frame of that node that finds
the set full. A live node is never evicted.

The table takes a frame from A or B when the frame is good and either
carries an HSR tag in an HSR mode or carries a valid RCT of the port's own
LAN in DANP (LAN A on A, LAN B on B), and is not an own frame (RX_OWN_DROP).
This holds for frames that are later dropped for other reasons, such as a
mode transition or a duplicate. Untagged frames, PDELAY and link-local
frames are not taken.

- A supervision frame whose first TLV has type 20, 21 or 23 and length 6
  updates the entry of its MacAddressA, and counts SUP_RX. Its node type
  replaces the entry's: REDBOX when TLV2 has type 30 and length 6 and its
  RedBoxMacAddress equals MacAddressA, VDAN when TLV2 has type 30 and
  length 6 with another address, else DANH for type 23 and DANP for types
  20 and 21. SUP_RX counts every such frame passed to the table, whether or
  not its node can be learned.
- Any other frame taken updates the entry of its SA. A new entry made this
  way gets type DANH (HSR tag) or DANP (RCT), and an existing entry keeps
  its type.
- A MAC equal to OWN_MAC is never learned, and a supervision frame that
  names it counts no SUP_RX.

An update on path A (port A) or B increments that path's 32-bit frame count
(it wraps), stamps the path with the present tick count and marks the path
seen and alive. A new node counts NODE_ADDED. The update shows in the table
at most 64 core cycles after the frame's end record leaves the parser, and
so at most 2 us after ``rx_dv`` falls at the pins, at any speed.

Aging
~~~~~

At every tick the table is scanned, every set within 256 cycles after the
tick. The age of a seen path is the number of ticks since its last frame.
At a scan:

- A node whose seen paths are all older than NODE_FORGET ticks is removed
  and counts NODE_REMOVED.
- Otherwise, an alive path older than PATH_FORGET ticks becomes not alive.
  If the other path is alive and not older than PATH_FORGET, the path counts
  A_PATH_LOST or B_PATH_LOST. A node whose two paths fall silent together
  loses no path.

NODE_FORGET and PATH_FORGET are up to 65,535 ticks (60,000 and 6,000 after
reset). The age of a path stops at 65,536 ticks, so a path that stays silent
while the other keeps the node alive reads NT_AGE 65,536. A mode transition
leaves the table as it is.

The scan can find several nodes of one set removed or losing a path at once.
Their events are issued one per cycle, all before the next tick.

The scan, the updates from frames and the software commands go through one
pipeline, one set at a time. Two of them on the same set are serialized,
and their order is free. A frame that ends as its node ages out therefore
either keeps the node (one more frame counted) or finds it removed and
learns it again as a new node (NODE_REMOVED, then NODE_ADDED, with its
counts and type restarted). A new node whose set is full while one of its
ways ages out is learned into that way or counts NODE_TABLE_FULL. Each
result, and the age it shows, comes from one read of the set.

Software access
~~~~~~~~~~~~~~~

A write of NT_CTRL.READ_INDEX reads the entry at NT_INDEX, and a write of
NT_CTRL.READ_MAC looks up the MAC in NT_KEY. NT_STATUS.BUSY is set from the
commit cycle of the write until the result registers hold the result, at
most 32 cycles. A write that sets both bits reads by index. FOUND is set when the entry is valid or the key is present,
and then the result registers show the entry (MAC, type, seen and alive
bits, counts and the age of each path at the read). Otherwise they read 0,
and after READ_MAC, INDEX shows the index of the set's way 0. A command
written while BUSY is set is ignored. The result is one consistent snapshot
of the entry. A frame that updates the entry around the command is in the
result or not, and which is free.

NODE_COUNT holds the number of valid entries, and PROXY_COUNT the number of
valid proxy node table entries.

Redundancy statistics
---------------------

The LRE counters of IEC 62439-3 map onto the node's counters as follows, for
port A, B and C.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - LRE counter
     - Node counter
   * - transmitted
     - TX_FRAMES
   * - received
     - RX_GOOD
   * - wrong LAN
     - RX_WRONG_LAN
   * - errors
     - LRE_ERRORS: frames that count in one of the six ordered error
       counters
   * - unique, duplicate, multiple
     - LRE_UNIQUE, LRE_DUPLICATE, LRE_MULTI, below
   * - own received
     - RX_OWN_DROP
   * - nodes, proxy nodes
     - NODE_COUNT, PROXY_COUNT

LRE_UNIQUE, LRE_DUPLICATE and LRE_MULTI count duplicate-table entries, as
the LRE counters of IEC 62439-3 do (Industrial communication networks, High
availability automation networks, Part 3: Parallel Redundancy Protocol and
High-availability Seamless Redundancy, the section on its management
information base, objects lreCntUniqueA to lreCntMultiC). Those count, per
port, the entries of the duplicate discard for which no duplicate, one
duplicate or more than one duplicate was received. We count an entry when
it leaves the table, from the copy counts that it holds.

A frame makes at most two duplicate tests. At its header decision it tests
the forward bits of its cut-through copies, if it has any. At its end it
tests the bits of its delivery and of its store-and-forward copies
together, in one request. A good frame of A, B or C that made a test asking
for any bit adds one to the copy count of its ingress port in the entry of
its key, once, with the request at its end. A good frame whose cut-through
copy was tested at the header decision, but whose end tests no bit (it is
neither delivered nor forwarded store-and-forward), sends a counted
test-and-set with an empty mask at its end for this. A frame whose
cut-through copy was not made (for example because its reservation failed)
is counted only if its end test asks for a bit. The following are never
counted:

- a frame that is not good, also one whose cut-through copy was tested at
  the header decision,
- a frame that takes no duplicate test, for example one dropped at
  admission, a MODE_DROP frame, an untagged frame or a frame whose every
  reservation failed,
- interlink frames that take the own sequence number (their request sets
  all three bits and tests nothing) and local frames,
- the second test of a copy parked by the hold rule,
- the requests that clear a forward bit after a bad cut-through copy.

An HSR-PRP injection that keeps the RCT sequence number tests its forward
bits, so it is counted on port C.

An entry leaves the table when its valid flag is cleared or another key is
written over it:

- aging: the scrubber invalidates it, or an allocation takes its way, after
  it stopped being live,
- eviction: an allocation takes its way while it is still live,
- flush: a mode transition invalidates it.

When an entry leaves, let n be the sum of its three copy counts. Every port
whose count is not 0 counts the entry once, in one of the three counters:

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - n
     - Counter of each such port
     - Meaning
   * - 1
     - LRE_UNIQUE
     - no duplicate was received
   * - 2
     - LRE_DUPLICATE
     - one duplicate was received
   * - 3 or more
     - LRE_MULTI
     - more than one duplicate was received

An entry whose counts are all 0 counts nothing. In a healthy HSR ring or
PRP network every frame of another node gives one entry with one copy from
A and one from B, which counts LRE_DUPLICATE once on A and once on B, and
LRE_MULTI stays 0. With one path broken the entry counts LRE_UNIQUE on the
port that received the frame. In HSR-PRP, a frame that both RedBoxes of a
LAN pair inject reaches this node from C and from A and B, so its entry
counts LRE_MULTI on all three ports. The counts do not depend on the order
in which the copies reach the table.

The counters lag the traffic. An entry leaves by aging within DUP_FORGET
ticks plus one scrub pass (about 345 ticks) of its allocation, and with
DUP_TICK 0 only eviction and a flush count. A write to MODE, also one that
changes nothing, flushes the table and so counts every entry at once.
CLEAR_COUNTERS clears the counters only, so an entry that leaves after the
clear counts all its copies, also those seen before it. With DUP_FORGET 0
no entry is live, every counted copy allocates an entry of its own, and
each copy counts LRE_UNIQUE on its port. This holds also for two copies that
meet in the pipeline, because an entry seen through the bypass is not live
either.

The counts match one entry per key and its copies exactly, unless a key's
copies were split over two entries or one was lost:

- a copy dropped at admission or by a mode transition, a bad copy and a
  copy whose every reservation failed are not counted,
- a copy tested after its entry was evicted or had aged starts a new entry,
  so the key counts twice with fewer copies each,
- a flush between two copies of a key splits them the same way.

Errors and counters
===================

Each received frame counts in exactly one of RX_GOOD or one error counter of
its port, the first that applies in this order: RX_TRUNC, RX_OVERSIZE,
RX_RUNT, RX_ALIGN_ERR, RX_ERR, RX_FCS_ERR. RX_LSDU_ERR, RX_WRONG_LAN,
RX_OWN_DROP, RX_ADM_DROP and RX_TS_MISMATCH count in addition. Only a
frame that counts RX_GOOD is checked for its LSDU size, so an HSR-tagged
frame whose only fault is its LSDU size counts RX_GOOD and RX_LSDU_ERR, and
a frame with an error of the ordered list never counts RX_LSDU_ERR. A frame
that is not good is never delivered and never enqueued store-and-forward.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Counter
     - Counts
   * - RX_GOOD
     - frames received with no error of the ordered list
   * - RX_FCS_ERR
     - FCS mismatch (ring ports only)
   * - RX_ERR
     - ``rx_er`` high while ``rx_dv`` was high (ring ports only)
   * - RX_ALIGN_ERR
     - odd number of nibbles at 100 or 10 Mb/s
   * - RX_RUNT
     - under 64 bytes on the wire on a ring port, under 60 bytes on the
       interlink
   * - RX_OVERSIZE
     - over 2,048 bytes on the wire on a ring port, over 2,038 bytes on the
       interlink
   * - RX_TRUNC
     - cut by a reset, a disable, a link loss, an interlink ABORT, an SOF
       inside an open frame or a bad ``tkeep``
   * - RX_TS_MISMATCH
     - SFD pairing mismatch (ring ports only)
   * - RX_LSDU_ERR
     - HSR-tagged frame that counts RX_GOOD and whose LSDU size does not
       match, in any mode
   * - RX_WRONG_LAN
     - DANP frame with a valid RCT of the other LAN, own frames included
   * - RX_OWN_DROP
     - own frame (or a proxied SA in HSR-SAN) returned from the ring
   * - RX_ADM_DROP
     - frame dropped whole at admission
   * - TX_FRAMES
     - copies sent, good, bad or cut short by an underrun, counted when
       the last FCS byte is on the wire, and copies the MAC drops while the
       port is disabled (on C, frames whose last beat fired)
   * - TX_UNDERRUN
     - copies cut short by a transmit underrun (ring ports only)
   * - TX_TAIL_DROP
     - copies refused by a limit, or dropped or cut by a transmit reset
   * - TX_BAD
     - copies sent with an inverted FCS and ``tx_er`` for any cause other
       than an underrun: a frame that ended bad, a cut-through copy ended
       by the stall timeout, or a copy cut by a port disable (ring ports
       only)
   * - DUP_FWD_DISCARD
     - forward copies suppressed by a set forwarded bit
   * - DUP_DELIV_DISCARD
     - deliveries suppressed by a set delivered bit
   * - MODE_DROP
     - stored frames decided while a mode transition ran
   * - UNTAGGED_RX
     - good untagged frames on a ring port in an HSR mode
   * - LRE_ERRORS
     - frames that count in one of the six ordered error counters
   * - LRE_UNIQUE, LRE_DUPLICATE, LRE_MULTI
     - see `Redundancy statistics`_
   * - SUP_SENT
     - supervision frames taken by the frame generator
   * - SUP_RX
     - supervision frames with a valid first TLV taken into the node table
   * - NODE_ADDED, NODE_REMOVED
     - nodes learned into and removed from the node table
   * - NODE_TABLE_FULL
     - frames of new nodes not learned because their set was full
   * - A_PATH_LOST, B_PATH_LOST
     - paths lost while the node's other path was alive

A ring frame during which ``i_x_link_up`` is low for at least three receive
clock cycles before ``rx_dv`` falls ends as truncated and counts RX_TRUNC.
This includes a frame received while the link is down. A link loss closer
to the end of the frame may or may not be seen, so such a frame counts
RX_TRUNC or the error of its own status, and the tests accept either.

Interrupts
----------

Every interrupt event sets its bit in IRQ_STATUS, whatever IRQ_ENABLE holds.
A bit stays set until software writes 1 to it, and ``o_irq`` is high while
any bit is set in both IRQ_STATUS and IRQ_ENABLE. The events of each bit are
given in the Bitternut-HSR interface specification, section Register notes.
Each event sets its bit in the cycle after it occurs, and ``o_irq`` follows
one cycle later.

Ports disabled or down
----------------------

A disabled receive port ignores its input and counts nothing. A frame open
when its port is disabled ends as truncated. An enable takes effect at the
next frame start, which on a ring port comes after ``rx_dv`` has been low
and on the interlink at the next SOF. A frame on a ring port whose link is
down or falls ends as truncated (see `Errors and counters`_). Copies
already queued to a port whose link goes down are still sent. With C_EN
low, ``o_s_axis_tready`` is high and beats are discarded uncounted. No
copy is made for C, and copies already queued are still sent.

Interlink framing
-----------------

``tuser[1]`` (SOF) is high on the first beat of every frame in both
directions, and ``tuser[0]`` (ABORT) may be high only on a last beat. After
the interlink receiver leaves reset, or is enabled, it discards beats until
one with SOF. A beat with SOF inside an open frame ends the open frame as
truncated and starts the new one. Without the start mark, a reset of either
node in mid-frame would join or split frames into well-formed frames with a
valid FCS. The interlink carries no FCS.

Reboot hold
-----------

After a core reset no frame is taken from the interlink for REBOOT_CYCLES
core cycles (192,000,000, the 500 ms node reboot interval of the standard).
Meanwhile ``o_s_axis_tready`` is low, whatever C_EN holds, and
PORT_STATUS.REBOOT_HOLD is high. This keeps new frames with restarted
sequence numbers away from the duplicate entries other nodes still hold for
the numbers used before the reset. Ring traffic and deliveries to C are not
held. Tests set the parameter small.

Mode transition
===============

A write to MODE sets MODE_STATUS.BUSY and clears DONE.

1. Stored frames whose header is decided while BUSY is high are dropped
   whole and count MODE_DROP. Their words are still written and then freed,
   and they take no sequence number. A Follow_Up decided while BUSY is high
   counts MODE_DROP and still matches its held Sync.
2. Frames decided before the write finish under their latched mode.
3. When every such frame has passed its end-of-frame commit, the duplicate
   table and the proxy node table are flushed.
4. The new MODE, NET_ID and LAN_B take effect (MODE_STATUS.ACTIVE_MODE),
   BUSY clears, and DONE and IRQ_STATUS.MODE_DONE are set.

Copies already queued are sent normally. A write to MODE while BUSY is high
updates the value that the running transition applies, and no second
transition starts. Every write starts a transition, also one that changes
nothing.

The transition lasts until the last frame in flight at the write has ended,
at most one maximum frame time at the slowest enabled ring port speed (about
1.64 ms at 10 Mb/s), plus the flush of the duplicate table. A parked
two-step Sync counts as in flight until ``bnt_tc`` releases it, so it can
hold the transition for up to FU_TIMEOUT. An
interlink sender that stalls in mid-frame lengthens it. A frame whose
receive clock stops holds the transition until the clock runs again and the
frame ends, by its own end or by a receive reset, a disable or a link loss.
The stall timeout does not end it.

Known limit: because the flush empties the duplicate table, a frame whose
first copy was handled before the transition and whose second copy arrives
after it is handled again.

Register writes and frames in flight
------------------------------------

MODE, NET_ID and LAN_B change only through a transition. Every other
register takes effect in the cycle after its write. A frame whose first
byte arrives after the write response uses the new value. For a frame
already in flight, each decision uses either the old or the new value, and
the order is free. The own MAC is latched per frame at its header decision.

Targets
=======

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Target
     - Value
   * - ring-to-ring latency, 1 Gb/s, idle egress, SFD in to SFD out, any
       length and class
     - under 600 ns
   * - residence time error per node (with the transparent clock), over
       10,000 event messages with background traffic up to 90% on every
       port
     - within plus or minus 6 ns, mean within plus or minus 1 ns
   * - path cut at line rate with minimum frames on both ring ports
     - nothing lost, every frame delivered to the interlink exactly once
   * - servo against a double-precision model (with the servo)
     - within 2 ns
   * - time error of a locked slave against its grandmaster, with at most
       three transparent clocks between them (see Budgets)
     - time of day within plus or minus 30 ns, 1PPS and sampling pulse
       within 30 ns plus one core cycle

Budgets
-------

Ring-to-ring latency at 1 Gb/s with an idle egress, for an HSR-tagged frame
(decided at word 2): word complete 192 ns, input registers 16 ns, receive CDC 16 ns,
parse and decision 26 ns, lookup arbitration up to 26 ns, enqueue 10 ns, two
TDM reads with RAM latency 47 ns, transmit CDC 24 ns, MAC start and output
registers 16 ns, preamble and SFD 64 ns. That is about 437 ns. An HSR-tagged
PTP message is decided at word 3, which adds 64 ns (about 501 ns).

The receive and transmit event synchronizers each add at most 1.3 ns after
mean compensation, and timestamp quantization is below 0.1 ns. In the
layout the shifts of the event crossings add at most 0.3 ns, and port
clocks 100 ppm off add up to 0.68 ns at 10 Mb/s from ring to ring (see
`Ingress timestamp error`_). The residence error is therefore within 3.7 ns
against the 6 ns target, with the residence counter at the true rate.

A slave's time error comes from the correction of the Syncs on its path.
Each transparent clock adds at most 6 ns of residence error (the target
above) and the filtered link delay of its ingress link at most 2 ns. A ring
of four nodes puts at most three transparent clocks between a grandmaster
behind one node's interlink and another node, which gives 24 ns. The
slave's own ingress timestamp adds 1.45 ns with its SFD shift, and the
fixed-point loop at most 2 ns against the exact loop, about 27 ns in all,
so we set the bound at 30 ns. A combined offset averages the errors of its
paths and is never worse than the worst of them. A pulse rises at the first
core clock edge at which the time of day has reached its instant, so it can
be up to one cycle (2.6 ns) later than the time of day alone would give.

The bound holds while LOCK is set, from 32 Sync intervals after it was set,
and so not in holdover. It leaves out the grandmaster's own timestamp error
and the uncorrected delay of any network without transparent clocks ahead of
the first node. Those reach the offsets unchanged, so a test adds their
largest value to the bound.

At 1 Gb/s minimum-size frames arrive at 1.49 M/s per port, one per 258 core
cycles. The duplicate table takes 192 M requests/s against at most about
8 M/s. The TDM slot of the interlink (384 MB/s each way) is above the
250 MB/s of deliveries at line rate.
