=========================================
Bitternut-HSR interface specification
=========================================

This is what ``bnt_node`` shows at its ports and registers. The behavior
behind it is described in the Bitternut-HSR specification.

Conventions
===========

- Byte n of a frame is the n-th byte on the wire after the SFD, counting
  from 0. Multi-byte fields are big-endian on the wire (first byte most
  significant).
- Frame length is counted in bytes without FCS. On the wire a frame is four
  bytes longer.
- The FCS never crosses the interlink. Ring receive MACs check and strip it,
  and ring transmit MACs regenerate it.
- A stream fires in a cycle in which its valid and ready are both high.
  Once valid, data is held stable until it fires, and valid never drops
  before firing.
- Every output is driven directly by a flop of its own clock domain.
- While a domain is in reset, no port behind it accepts a transfer.

Top-level ports
===============

Core and registers
------------------

.. list-table::
   :header-rows: 1
   :widths: 26 8 8 14 44

   * - Port
     - Dir
     - Width
     - Domain
     - Timing and use
   * - ``i_clk``
     - in
     - 1
     - core
     - 384 MHz core clock
   * - ``i_rst_n``
     - in
     - 1
     - core
     - synchronous, active low
   * - ``i_s_axil_awaddr``
     - in
     - 16
     - core
     - byte address, sampled when AW fires
   * - ``i_s_axil_awvalid``
     - in
     - 1
     - core
     -
   * - ``o_s_axil_awready``
     - out
     - 1
     - core
     - low in reset
   * - ``i_s_axil_wdata``
     - in
     - 32
     - core
     - sampled when W fires
   * - ``i_s_axil_wstrb``
     - in
     - 4
     - core
     - bytes with a low strobe are not written
   * - ``i_s_axil_wvalid``
     - in
     - 1
     - core
     -
   * - ``o_s_axil_wready``
     - out
     - 1
     - core
     - low in reset
   * - ``o_s_axil_bresp``
     - out
     - 2
     - core
     - always 0 (OKAY)
   * - ``o_s_axil_bvalid``
     - out
     - 1
     - core
     - at least one cycle after the write commit
   * - ``i_s_axil_bready``
     - in
     - 1
     - core
     -
   * - ``i_s_axil_araddr``
     - in
     - 16
     - core
     - byte address, sampled when AR fires
   * - ``i_s_axil_arvalid``
     - in
     - 1
     - core
     -
   * - ``o_s_axil_arready``
     - out
     - 1
     - core
     - low in reset
   * - ``o_s_axil_rdata``
     - out
     - 32
     - core
     - value at the start of the AR cycle
   * - ``o_s_axil_rresp``
     - out
     - 2
     - core
     - always 0 (OKAY)
   * - ``o_s_axil_rvalid``
     - out
     - 1
     - core
     - at least one cycle after AR fires
   * - ``i_s_axil_rready``
     - in
     - 1
     - core
     -

Ring ports
----------

Port B is identical, with ``b`` in place of ``a``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 14 48

   * - Port
     - Dir
     - Width
     - Domain
     - Timing and use
   * - ``i_a_rx_clk``
     - in
     - 1
     - A rx
     - 125 MHz at 1 Gb/s, 25 MHz at 100 Mb/s, 2.5 MHz at 10 Mb/s, may stop
   * - ``i_a_rx_rst_n``
     - in
     - 1
     - A rx
     - synchronous to ``i_a_rx_clk``, active low
   * - ``i_a_rxd``
     - in
     - 8
     - A rx
     - sampled on the rising edge, only [3:0] is used at 100 and 10 Mb/s
   * - ``i_a_rx_dv``
     - in
     - 1
     - A rx
     - sampled on the rising edge
   * - ``i_a_rx_er``
     - in
     - 1
     - A rx
     - sampled on the rising edge, ignored while ``rx_dv`` is low
   * - ``i_a_tx_clk``
     - in
     - 1
     - A tx
     - same rates as the receive clock, independent of it
   * - ``i_a_tx_rst_n``
     - in
     - 1
     - A tx
     - synchronous to ``i_a_tx_clk``, active low
   * - ``o_a_txd``
     - out
     - 8
     - A tx
     - launched by the rising edge, [7:4] is 0 at 100 and 10 Mb/s
   * - ``o_a_tx_en``
     - out
     - 1
     - A tx
     - launched by the rising edge, low while the port crossing is inactive
   * - ``o_a_tx_er``
     - out
     - 1
     - A tx
     - high only during the last FCS byte of a bad copy
   * - ``i_a_link_up``
     - in
     - 1
     - async
     - from the PHY, synchronized by two flops in the core and in the A
       receive domain

At 100 and 10 Mb/s a byte crosses MII as two nibbles, low nibble first. The
receive MAC accepts any number of preamble bytes 0x55 (at MII speeds at
least one nibble 0x5) before the SFD. A burst with any other value before
the SFD, or without SFD, is ignored and counted nowhere. Back-to-back frames are
received with ``rx_dv`` low for at least four byte times between them.

Interlink
---------

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 10 50

   * - Port
     - Dir
     - Width
     - Domain
     - Timing and use
   * - ``i_s_axis_tdata``
     - in
     - 32
     - core
     - byte n of a beat in [8n+7:8n], the first frame byte is in [7:0]
   * - ``i_s_axis_tkeep``
     - in
     - 4
     - core
     - all ones except on the last beat
   * - ``i_s_axis_tvalid``
     - in
     - 1
     - core
     -
   * - ``o_s_axis_tready``
     - out
     - 1
     - core
     - low in reset and during the reboot hold, high with C_EN low
   * - ``i_s_axis_tlast``
     - in
     - 1
     - core
     - last beat of a frame
   * - ``i_s_axis_tuser``
     - in
     - 2
     - core
     - [0] ABORT on a last beat, [1] SOF on a first beat
   * - ``o_m_axis_tdata``
     - out
     - 32
     - core
     - as ``s_axis``
   * - ``o_m_axis_tkeep``
     - out
     - 4
     - core
     - as ``s_axis``
   * - ``o_m_axis_tvalid``
     - out
     - 1
     - core
     - may be low between beats of one frame
   * - ``i_m_axis_tready``
     - in
     - 1
     - core
     - may be low in any cycle
   * - ``o_m_axis_tlast``
     - out
     - 1
     - core
     - last beat of a frame
   * - ``o_m_axis_tuser``
     - out
     - 56
     - core
     - ``m_tuser_t`` on the first beat, zero on later beats

Time
----

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 10 52

   * - Port
     - Dir
     - Width
     - Domain
     - Timing and use
   * - ``o_tod_sec``
     - out
     - 48
     - core
     - time of day, seconds
   * - ``o_tod_ns``
     - out
     - 32
     - core
     - time of day, nanoseconds (below 1,000,000,000), [31:30] always 0
   * - ``o_tod_frac``
     - out
     - 16
     - core
     - time of day, 2^-16 ns
   * - ``o_pps``
     - out
     - 1
     - core
     - high from each second boundary for PULSE_WIDTH ns
   * - ``o_sample_pulse``
     - out
     - 1
     - core
     - high from each sampling instant for PULSE_WIDTH ns
   * - ``o_irq``
     - out
     - 1
     - core
     - level, OR over IRQ_STATUS AND IRQ_ENABLE, one cycle after them

The three time-of-day outputs change together every core cycle and always
belong to one instant. The value shown in a cycle is the time of day at the
rising edge that starts it.

Parameter
---------

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - Parameter
     - Default
     - Meaning
   * - ``REBOOT_CYCLES``
     - 192,000,000
     - core cycles of the reboot hold after a core reset (500 ms)

Interlink framing
=================

Both directions carry frames without FCS in 32-bit beats.

- ``tuser[1]`` (SOF) is high on the first beat of every frame and low on
  every other beat.
- ``tuser[0]`` (ABORT) marks a frame as bad and is sent only on a last
  beat. The receiver ends the frame at any beat that carries it.
- ``tkeep`` is all ones on every beat but the last, where it is contiguous
  from bit 0 (0x0, 0x1, 0x3, 0x7 or 0xF). An empty last beat (0x0) adds no
  byte.

Receive (``s_axis``)
--------------------

- After a core reset, and after C_EN rises, beats are discarded until one
  with SOF.
- A beat with SOF inside an open frame ends the open frame as truncated
  (RX_TRUNC) and starts the new one.
- A beat without SOF outside a frame is discarded and counted nowhere.
- Any other ``tkeep`` pattern ends the frame as truncated.
- A frame ended by ABORT counts RX_TRUNC, and its later beats are
  discarded until the next SOF. A frame of fewer than 60 bytes
  counts RX_RUNT and one of more than 2,038 bytes RX_OVERSIZE. All three are
  dropped.
- With C_EN low, ``o_s_axis_tready`` is high and every beat is discarded
  uncounted. During the reboot hold ``o_s_axis_tready`` is low whatever
  C_EN holds.
- ``o_s_axis_tready`` may be low in any cycle and for any number of cycles.

Transmit (``m_axis``)
---------------------

- Only good frames are sent, never with ABORT.
- The first beat carries SOF and the ``m_tuser_t`` below. Later beats
  carry ``tuser`` 0.
- The ``tuser`` value is fixed when the first beat is first presented and
  held until that beat fires.
- A PTP event message is corrected up to the interlink out instant of its
  first beat. Its beats from the one holding flagField on can follow after
  a gap, since they wait for that instant and for the transparent clock.
- A core reset abandons a frame in transmission without ``tlast``. The
  receiver recognizes the next frame by its SOF.
- With C_EN low no copy is made for C, and copies already queued are still
  sent.

``m_tuser_t`` layout
--------------------

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - Meaning
   * - [0]
     - ``abort``
     - always 0
   * - [1]
     - ``sof``
     - 1 on the first beat
   * - [3:2]
     - ``in_port``
     - ingress port (0 A, 1 B)
   * - [7:4]
     - ``cls``
     - frame class (``frame_class_e``)
   * - [37:8]
     - ``in_ns``
     - ingress time of day, nanoseconds
   * - [53:38]
     - ``in_sec``
     - ingress time of day, seconds [15:0]
   * - [55:54]
     - ``rsvd``
     - 0

The ingress time is the time of day of the frame's SFD-in instant (see
`Reference instants`_). When the timestamp of the frame is invalid (its SFD
pairing mismatched), ``in_ns`` and ``in_sec`` are 0.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - ``cls``
     - Class
   * - 0
     - PLAIN
   * - 1
     - SUPERVISION
   * - 2
     - LINK_LOCAL
   * - 3
     - PTP_EVENT
   * - 4
     - PTP_GENERAL
   * - 5
     - PDELAY (never delivered)
   * - 6
     - RUNT (never delivered)

Register interface
==================

The registers are 32 bits wide on AXI4-Lite in the core domain, at byte
addresses. The two low address bits are ignored. Unmapped addresses read 0,
and writes to them are ignored. Every response is OKAY. Writes to read-only
registers are ignored. Reserved bits read 0 and ignore writes. A byte whose
``wstrb`` bit is low is left unchanged, and a write-1 action (WS, W1C) in
that byte does not happen.

The slave handles one write and one read at a time, independently.

- AW and W may fire in the same cycle or in either order. The write commits
  in the cycle in which the later of the two fires, and its effect is
  visible from the next cycle. ``awready`` and ``wready`` stay low for a
  channel that has fired until B fires.
- A read samples its register at the start of the cycle in which AR fires
  (the read cycle). ``rvalid`` rises three cycles after the read cycle, and
  ``arready`` stays low until R fires.

Access types: RW read and write, RO read only, W1C write 1 to clear, WS
write 1 for a one-cycle action (reads 0).

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 12 22 8 14 44

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x424E5448
     - "BNTH"
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     -
   * - 0x008
     - CTRL
     - WS
     - 0
     - [0] CLEAR_COUNTERS
   * - 0x010
     - MODE
     - RW
     - 0
     - [1:0] MODE, [6:4] NET_ID, [8] LAN_B
   * - 0x014
     - MODE_STATUS
     - RO
     - 0
     - [0] BUSY, [1] DONE, [5:4] ACTIVE_MODE
   * - 0x018
     - MAC_LO
     - RW
     - 0
     - own MAC octets 2 to 5, octet 2 in [31:24]
   * - 0x01C
     - MAC_HI
     - RW
     - 0
     - [15:0] own MAC octets 0 and 1, octet 0 in [15:8]
   * - 0x020
     - PORT_CTRL
     - RW
     - 0
     - [0] A_EN, [1] B_EN, [2] C_EN, [5:4] A_SPEED, [7:6] B_SPEED
   * - 0x024
     - PORT_STATUS
     - RO
     - 0x10
     - [0] A_LINK, [1] B_LINK, [4] REBOOT_HOLD
   * - 0x028
     - FILTER_CTRL
     - RW
     - 0
     - [0] PROMISC, [1] ALL_MULTI
   * - 0x030 + 8n
     - MCAST_LO n (n = 0 to 3)
     - RW
     - 0
     - octets 2 to 5, octet 2 in [31:24]
   * - 0x034 + 8n
     - MCAST_HI n
     - RW
     - 0
     - [15:0] octets 0 and 1, octet 0 in [15:8], [31] VALID
   * - 0x050
     - QUEUE_FRAME_LIMIT
     - RW
     - 64
     - [9:0] copies per egress queue
   * - 0x054
     - PORT_CELL_LIMIT
     - RW
     - 192
     - [9:0] cells of store-and-forward copies per egress port
   * - 0x058
     - PRIO_CTRL
     - RW
     - 0
     - [2:0] DEFAULT_PCP for frames without a VLAN tag
   * - 0x060
     - DUP_FORGET
     - RW
     - 400
     - [9:0] forget time in age ticks, at most 511
   * - 0x064
     - DUP_TICK
     - RW
     - 384000
     - [23:0] core cycles per age tick, 0 (aging stopped) or at least 16
   * - 0x080
     - TB_CTRL
     - WS
     - 0
     - [0] SNAPSHOT, [1] STEP, [2] SLEW
   * - 0x084
     - TB_ADDEND_FRAC
     - RW
     - 0x9AAAAAAB
     - fraction of a ns per core cycle, 2^-32 ns
   * - 0x088
     - TB_ADDEND_INT
     - RW
     - 2
     - [3:0] whole ns per core cycle
   * - 0x08C
     - TB_SET_SEC_LO
     - RW
     - 0
     - seconds [31:0] for STEP
   * - 0x090
     - TB_SET_SEC_HI
     - RW
     - 0
     - [15:0] seconds [47:32] for STEP
   * - 0x094
     - TB_SET_NS
     - RW
     - 0
     - [29:0] ns for STEP, below 1,000,000,000
   * - 0x098
     - TB_SLEW_NS
     - RW
     - 0
     - signed ns added by SLEW
   * - 0x09C
     - TB_SLEW_RATE
     - RW
     - 0x10000
     - [16:0] 2^-16 ns added per cycle while slewing, 0 and any value of
       0x10000 or more mean 1 ns
   * - 0x0A0
     - TB_SNAP_SEC_LO
     - RO
     - 0
     - seconds [31:0] at SNAPSHOT
   * - 0x0A4
     - TB_SNAP_SEC_HI
     - RO
     - 0
     - [15:0] seconds [47:32] at SNAPSHOT
   * - 0x0A8
     - TB_SNAP_NS
     - RO
     - 0
     - [29:0] ns at SNAPSHOT
   * - 0x0AC
     - TB_SNAP_SUBNS
     - RO
     - 0
     - [15:0] 2^-16 ns at SNAPSHOT
   * - 0x0B0
     - TB_SNAP_RES_LO
     - RO
     - 0
     - residence counter [31:0] at SNAPSHOT
   * - 0x0B4
     - TB_SNAP_RES_HI
     - RO
     - 0
     - residence counter [63:32] at SNAPSHOT
   * - 0x0B8
     - TB_EPOCH
     - RO
     - 0
     - [3:0] present step epoch
   * - 0x0C0
     - PULSE_CTRL
     - RW
     - 0
     - [0] PPS_EN, [1] SAMPLE_EN
   * - 0x0C4
     - PULSE_WIDTH
     - RW
     - 1000
     - [29:0] ns
   * - 0x0C8
     - SAMPLE_PERIOD_NS
     - RW
     - 208333
     - [29:0] ns
   * - 0x0CC
     - SAMPLE_PERIOD_FRAC
     - RW
     - 0x55555555
     - 2^-32 ns
   * - 0x0D0
     - A_RX_LAT
     - RW
     - 0
     - receive PHY latency of A, 2^-16 ns
   * - 0x0D4
     - A_TX_LAT
     - RW
     - 0
     - transmit PHY latency of A, 2^-16 ns
   * - 0x0D8
     - B_RX_LAT
     - RW
     - 0
     - receive PHY latency of B, 2^-16 ns
   * - 0x0DC
     - B_TX_LAT
     - RW
     - 0
     - transmit PHY latency of B, 2^-16 ns
   * - 0x0E0
     - PTP_CTRL
     - RW
     - 0
     - [0] A_TWO_STEP, [1] B_TWO_STEP, [2] C_TWO_STEP, [4] A_PDELAY_EN,
       [5] B_PDELAY_EN, [15:8] DOMAIN
   * - 0x0E4
     - CLOCK_ID_LO
     - RW
     - 0
     - own clockIdentity octets 4 to 7, octet 4 in [31:24]
   * - 0x0E8
     - CLOCK_ID_HI
     - RW
     - 0
     - own clockIdentity octets 0 to 3, octet 0 in [31:24]
   * - 0x0EC
     - A_ASYM
     - RW
     - 0
     - signed delay asymmetry of the link at A, 2^-16 ns
   * - 0x0F0
     - B_ASYM
     - RW
     - 0
     - signed delay asymmetry of the link at B, 2^-16 ns
   * - 0x0F4
     - FU_TIMEOUT
     - RW
     - 1000
     - [15:0] us a held two-step Sync waits for its Follow_Up
   * - 0x0F8
     - PDELAY_INTERVAL
     - RW
     - 1000000
     - [23:0] us between Pdelay_Req messages of one port
   * - 0x0FC
     - PDELAY_TIMEOUT
     - RW
     - 10000
     - [23:0] us a Pdelay_Req waits for its complete response
   * - 0x100
     - IRQ_STATUS
     - W1C
     - 0
     - [0] MODE_DONE, [1] LINK_A, [2] LINK_B, [3] ADM_DROP, [4] UNDERRUN,
       [5] TS_MISMATCH, [6] RX_ERROR, [7] FU_TIMEOUT, [8] PDELAY_LOST,
       [9] PTP_DROP, [10] GM_CHANGE, [11] STATE_CHANGE,
       [12] ANNOUNCE_TIMEOUT, [13] HOLDOVER, [14] NODE_ADDED,
       [15] NODE_REMOVED, [16] PATH_LOST, [17] NODE_TABLE_FULL,
       [18] TAIL_DROP, [19] TX_BAD, [20] MODE_DROP, [21] SERVO_STEP,
       [22] WRONG_LAN, [23] LSDU_ERR
   * - 0x104
     - IRQ_ENABLE
     - RW
     - 0
     - same bits as IRQ_STATUS
   * - 0x108
     - PDELAY_FILTER
     - RW
     - 3
     - [3:0] filter weight n, each sample moves the link delay by 2^-n of
       its difference
   * - 0x10C
     - PDELAY_STATUS
     - RO
     - 0
     - [0] A_VALID, [1] B_VALID: the link delay of the port holds a
       measured value
   * - 0x110
     - A_LINK_DELAY
     - RO
     - 0
     - filtered mean link delay at A, 2^-16 ns
   * - 0x114
     - B_LINK_DELAY
     - RO
     - 0
     - filtered mean link delay at B, 2^-16 ns
   * - 0x120
     - BMCA_CTRL
     - RW
     - 0x300
     - [2:0] PORT_EN of A, B, C, [4] SLAVE_ONLY, [11:8] ANNOUNCE_TIMEOUT
       (announceReceiptTimeout, in Announce intervals)
   * - 0x124
     - DATASET_0
     - RW
     - 0xFEF88080
     - [7:0] PRIORITY1, [15:8] PRIORITY2, [23:16] CLOCK_CLASS,
       [31:24] CLOCK_ACCURACY of the own dataset
   * - 0x128
     - DATASET_1
     - RW
     - 0x00A0FFFF
     - [15:0] VARIANCE (offsetScaledLogVariance), [23:16] TIME_SOURCE
   * - 0x12C
     - UTC_OFFSET
     - RW
     - 37
     - [15:0] currentUtcOffset sent in Announce
   * - 0x130
     - SYNC_INTERVAL
     - RW
     - 125000
     - [23:0] us between Syncs sent as master
   * - 0x134
     - ANNOUNCE_INTERVAL
     - RW
     - 1000000
     - [23:0] us between Announces sent as master
   * - 0x140
     - SERVO_CTRL
     - RW
     - 0
     - [0] SERVO_EN
   * - 0x144
     - SERVO_KP
     - RW
     - 0x80000000
     - proportional gain of the servo per Sync, 2^-32 per unit
   * - 0x148
     - SERVO_KI
     - RW
     - 0x10000000
     - integral gain of the servo per Sync, 2^-32 per unit
   * - 0x14C
     - STEP_THRESHOLD
     - RW
     - 20000
     - ns of offset above which the servo steps the time base
   * - 0x150
     - COMBINE_WINDOW
     - RW
     - 100
     - [23:0] us within which offsets of one Sync from several paths
       are combined
   * - 0x154
     - HOLDOVER_TIME
     - RW
     - 3000000
     - [23:0] us without an offset after which the servo enters
       holdover
   * - 0x160
     - PTP_STATUS
     - RO
     - 0
     - [2:0] A_STATE, [6:4] B_STATE, [10:8] C_STATE, [16] GM_VALID,
       [17] LOCK, [18] HOLDOVER
   * - 0x164
     - GM_ID_LO
     - RO
     - 0
     - grandmasterIdentity octets 4 to 7, octet 4 in [31:24]
   * - 0x168
     - GM_ID_HI
     - RO
     - 0
     - grandmasterIdentity octets 0 to 3
   * - 0x16C
     - PARENT_ID_LO
     - RO
     - 0
     - parent clockIdentity octets 4 to 7
   * - 0x170
     - PARENT_ID_HI
     - RO
     - 0
     - parent clockIdentity octets 0 to 3
   * - 0x174
     - PARENT_PORT
     - RO
     - 0
     - [15:0] parent portNumber
   * - 0x178
     - A_OFFSET
     - RO
     - 0
     - last offset from master through A, signed ns
   * - 0x17C
     - B_OFFSET
     - RO
     - 0
     - last offset from master through B, signed ns
   * - 0x180
     - C_OFFSET
     - RO
     - 0
     - last offset from master through C, signed ns
   * - 0x184
     - ADDEND_FRAC_NOW
     - RO
     - 0x9AAAAAAB
     - fraction of the addend in force, 2^-32 ns
   * - 0x188
     - ADDEND_INT_NOW
     - RO
     - 2
     - [3:0] whole ns of the addend in force
   * - 0x190
     - SUP_CTRL
     - RW
     - 0
     - [0] SUP_EN
   * - 0x194
     - NODE_TICK
     - RW
     - 384000
     - [23:0] core cycles per node tick, 0 (tick stopped) or at least 1,024
   * - 0x198
     - LIFE_CHECK
     - RW
     - 2000
     - [15:0] ticks between supervision rounds, 0 sends none
   * - 0x19C
     - NODE_FORGET
     - RW
     - 60000
     - [15:0] ticks after which a silent node is removed
   * - 0x1A0
     - PATH_FORGET
     - RW
     - 6000
     - [15:0] ticks after which a silent path is lost
   * - 0x1A4
     - NT_CTRL
     - WS
     - 0
     - [0] READ_INDEX, [1] READ_MAC
   * - 0x1A8
     - NT_INDEX
     - RW
     - 0
     - [7:0] entry for READ_INDEX
   * - 0x1AC
     - NT_KEY_LO
     - RW
     - 0
     - MAC octets 2 to 5 for READ_MAC, octet 2 in [31:24]
   * - 0x1B0
     - NT_KEY_HI
     - RW
     - 0
     - [15:0] MAC octets 0 and 1, octet 0 in [15:8]
   * - 0x1B4
     - NT_STATUS
     - RO
     - 0x1
     - [0] BUSY, [1] FOUND, [15:8] INDEX, [17:16] NODE_TYPE, [18] A_ALIVE,
       [19] B_ALIVE, [20] A_SEEN, [21] B_SEEN
   * - 0x1B8
     - NT_MAC_LO
     - RO
     - 0
     - MAC octets 2 to 5 of the result, octet 2 in [31:24]
   * - 0x1BC
     - NT_MAC_HI
     - RO
     - 0
     - [15:0] MAC octets 0 and 1 of the result, octet 0 in [15:8]
   * - 0x1C0
     - NT_COUNT_A
     - RO
     - 0
     - frames of the node on path A
   * - 0x1C4
     - NT_COUNT_B
     - RO
     - 0
     - frames of the node on path B
   * - 0x1C8
     - NT_AGE_A
     - RO
     - 0
     - [16:0] ticks since the last frame on path A
   * - 0x1CC
     - NT_AGE_B
     - RO
     - 0
     - [16:0] ticks since the last frame on path B
   * - 0x1D0
     - NODE_COUNT
     - RO
     - 0
     - [8:0] valid node table entries
   * - 0x1D4
     - PROXY_COUNT
     - RO
     - 0
     - [6:0] valid proxy node table entries
   * - 0x200 + 0x40p + 4k
     - port counters
     - RO
     - 0
     - p = 0 A, 1 B, 2 C, and k below
   * - 0x2C0 + 4k
     - global counters
     - RO
     - 0
     - k below
   * - 0x2D0 + 4k
     - PTP counters
     - RO
     - 0
     - k below
   * - 0x340 + 0x20p + 4k
     - LRE counters
     - RO
     - 0
     - p = 0 A, 1 B, 2 C, and k below
   * - 0x3A0 + 4k
     - node counters
     - RO
     - 0
     - k below

Field values
------------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Values
   * - MODE
     - 0 DANH, 1 DANP, 2 HSR-SAN, 3 HSR-PRP
   * - A_SPEED, B_SPEED
     - 0 1000 Mb/s, 1 100 Mb/s, 2 10 Mb/s (3 is reserved and must not be
       written)
   * - DEFAULT_PCP
     - priority 0 (lowest) to 7 (highest)
   * - A_STATE, B_STATE, C_STATE
     - 0 DISABLED, 1 LISTENING, 2 MASTER, 3 PASSIVE, 4 SLAVE, 5 PASSIVE_SLAVE
   * - NODE_TYPE
     - 0 DANH, 1 DANP, 2 VDAN, 3 REDBOX

A MAC address 00-11-22-33-44-55 is written as MAC_HI = 0x00000011 and
MAC_LO = 0x22334455. MCAST, NT_KEY and NT_MAC use the same layout.

Register notes
--------------

CTRL
  CLEAR_COUNTERS zeroes every counter of the map: the port, global, PTP, LRE
  and node counters. A read from the cycle after the commit returns 0 plus
  the events counted since.

MODE
  Every write starts a mode transition, whatever its value and strobes,
  and reads return the last value written. ACTIVE_MODE shows the mode in
  force. BUSY is high while a transition runs. DONE is set at the end of a
  transition and cleared by the next MODE write.

PORT_CTRL
  A_SPEED and B_SPEED are changed only while the port is disabled, or by
  the write that disables or enables the port. A speed change of a port
  that stays enabled is not allowed, and an assertion flags it.

PORT_STATUS
  A_LINK and B_LINK are ``i_a_link_up`` and ``i_b_link_up`` through a
  two-flop synchronizer. A pin edge that the core clock first samples at the
  end of cycle t shows to reads from cycle t + 1 on. A pin that is up
  through a core reset counts as first sampled at the end of the last cycle
  of the reset, so it shows from the first cycle after the reset. REBOOT_HOLD is 1 during the
  reboot hold, so for REBOOT_CYCLES cycles after a core reset.

TB_CTRL
  SNAPSHOT copies the time of day and the residence counter of the write
  commit cycle into the six TB_SNAP registers together. STEP and SLEW are
  described in the Bitternut-HSR specification, section Timestamping.

IRQ_STATUS
  MODE_DONE is set at the end of a mode transition. LINK_A and LINK_B are
  set on either edge of the synchronized link, one cycle after PORT_STATUS
  shows the edge: a pin edge first sampled at the end of cycle t sets the
  bit for reads from cycle t + 2 on. A ring link that is up when a core
  reset ends sets its bit once, when the synchronized link rises after the
  reset. ADM_DROP, UNDERRUN and
  TS_MISMATCH are set by any RX_ADM_DROP, TX_UNDERRUN and RX_TS_MISMATCH
  event of any port. RX_ERROR is set by any RX_TRUNC, RX_OVERSIZE,
  RX_RUNT, RX_ALIGN_ERR, RX_ERR or RX_FCS_ERR event of any port.
  FU_TIMEOUT is set with every FU_TIMEOUT count, PDELAY_LOST with every
  A_PDELAY_LOST or B_PDELAY_LOST count, and PTP_DROP with every CTX_FULL or
  HELD_FULL count.
  GM_CHANGE, STATE_CHANGE, ANNOUNCE_TIMEOUT and HOLDOVER are set with every
  count of the PTP counter of the same name. NODE_ADDED, NODE_REMOVED and
  NODE_TABLE_FULL are set with every count of their node counter, and
  PATH_LOST with every A_PATH_LOST or B_PATH_LOST count. TAIL_DROP, TX_BAD,
  WRONG_LAN and LSDU_ERR are set by any TX_TAIL_DROP, TX_BAD, RX_WRONG_LAN
  and RX_LSDU_ERR event of any port, MODE_DROP with every MODE_DROP count
  and SERVO_STEP with every SERVO_STEP count.

  ``o_irq`` in cycle n + 1 is the OR over IRQ_STATUS AND IRQ_ENABLE as a
  read in cycle n returns them. So a write of either register that commits
  in cycle C changes ``o_irq`` in cycle C + 2, and an event shows at
  ``o_irq`` one cycle after a read first shows its bit.

SUP_CTRL, NODE_TICK, LIFE_CHECK, NODE_FORGET, PATH_FORGET
  These run the supervision rounds and the node table aging described in
  the Bitternut-HSR specification, section Supervision, which also says when
  a new NODE_TICK value takes effect.

NT_CTRL, NT_INDEX, NT_KEY, NT_STATUS and the result registers
  READ_INDEX reads the node table entry at NT_INDEX, and READ_MAC looks up
  the MAC in NT_KEY. A command uses the NT_INDEX or NT_KEY value of its
  commit cycle. A write with both bits set runs READ_INDEX only, and a write
  with ``wstrb[0]`` low or with neither bit set starts nothing.

  Like the effect of any write, BUSY reads 1 from the cycle after the
  commit of the NT_CTRL write, and it stays 1 until the result registers
  hold the result, at most 32 cycles after the commit. A command that
  commits in a cycle in which BUSY reads 1 is ignored. After a core reset
  BUSY reads 1 from the first cycle while the node table clears its 64 sets,
  and 0 again at the latest 64 cycles after the reset ends, which is why
  NT_STATUS resets to 0x1.

  With FOUND set, INDEX, NODE_TYPE, the ALIVE and SEEN bits, NT_MAC,
  NT_COUNT and NT_AGE show the entry. With FOUND clear they read 0, except
  that after READ_MAC INDEX shows way 0 of the key's set. NT_COUNT and
  NT_AGE of a path that is not seen read 0. The result registers (the
  NT_STATUS fields other than BUSY, NT_MAC, NT_COUNT and NT_AGE) change only
  when a command ends, in the cycle BUSY falls.

PTP_CTRL
  A port whose TWO_STEP bit is set sends every Sync as a two-step Sync,
  followed by a Follow_Up of its own, and answers Pdelay_Req messages in
  two-step form. DOMAIN is the domainNumber of the node's own Sync,
  Follow_Up, Announce and Pdelay_Req messages, and the BMCA and the servo
  take only messages of this domain. A Pdelay_Resp carries the domainNumber
  of its request, and the transparent clock forwards messages of every
  domain.

BMCA_CTRL, DATASET_0, DATASET_1, UTC_OFFSET
  PORT_EN selects the ports whose Announce messages the BMCA takes and on
  which the node can become master. A change of CLOCK_ID or of
  PTP_CTRL.DOMAIN empties the foreign master tables. The own dataset is
  compared as described in the Bitternut-HSR specification, section BMCA.

SYNC_INTERVAL, ANNOUNCE_INTERVAL
  An interval of 0 stops that message. A new value restarts the interval of
  its message, so after the write the next message is due one new interval
  later, less up to 1 us of the node's microsecond tick phase.

SERVO_CTRL, SERVO_KP, SERVO_KI, STEP_THRESHOLD, COMBINE_WINDOW, HOLDOVER_TIME
  With SERVO_EN low the time base follows the TB_ADDEND registers and the
  servo changes nothing. The gains and the loop are defined in the
  Bitternut-HSR specification, section Servo.

PTP_STATUS, GM_ID, PARENT_ID, PARENT_PORT, A_OFFSET to C_OFFSET
  These show the BMCA's result and the servo's last offset per ingress port.
  GM_ID and PARENT_ID are meaningful while GM_VALID is set. ADDEND_INT_NOW and
  ADDEND_FRAC_NOW show the addend in force, the servo's while SERVO_EN is
  set.

A_LINK_DELAY, B_LINK_DELAY
  These hold the filtered link delay that the transparent clock adds to
  event messages from the port. They read 0 and the VALID bit is low until
  the first complete Pdelay exchange. The last value is kept while responses
  are missing.

Counters
--------

.. list-table::
   :header-rows: 1
   :widths: 8 24 68

   * - k
     - Port counter
     - Notes
   * - 0
     - RX_GOOD
     -
   * - 1
     - RX_FCS_ERR
     - always 0 on C
   * - 2
     - RX_ERR
     - always 0 on C
   * - 3
     - RX_ALIGN_ERR
     - always 0 on C
   * - 4
     - RX_RUNT
     -
   * - 5
     - RX_OVERSIZE
     -
   * - 6
     - RX_TRUNC
     -
   * - 7
     - RX_TS_MISMATCH
     - always 0 on C
   * - 8
     - RX_LSDU_ERR
     -
   * - 9
     - RX_WRONG_LAN
     - always 0 on C
   * - 10
     - RX_OWN_DROP
     - always 0 on C
   * - 11
     - RX_ADM_DROP
     -
   * - 12
     - TX_FRAMES
     -
   * - 13
     - TX_UNDERRUN
     - always 0 on C
   * - 14
     - TX_TAIL_DROP
     -
   * - 15
     - TX_BAD
     - always 0 on C

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - k
     - Global counter
     - Address
   * - 0
     - DUP_FWD_DISCARD
     - 0x2C0
   * - 1
     - DUP_DELIV_DISCARD
     - 0x2C4
   * - 2
     - MODE_DROP
     - 0x2C8
   * - 3
     - UNTAGGED_RX
     - 0x2CC

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - k
     - PTP counter
     - Counts
   * - 0
     - SYNC_HELD
     - two-step Syncs held for their Follow_Up
   * - 1
     - FU_MATCHED
     - held Syncs released as one-step Syncs
   * - 2
     - FU_TIMEOUT
     - held Syncs freed without their Follow_Up
   * - 3
     - FU_UNMATCHED
     - Follow_Ups that matched no held Sync
   * - 4
     - CTX_FULL
     - event messages dropped for want of a context entry
   * - 5
     - HELD_FULL
     - two-step Syncs dropped for want of a held slot
   * - 6
     - REPORT_CANCEL
     - egress timestamp reports cancelled by the frame's release
   * - 7
     - GEN_FRAMES
     - frames written by the frame generator
   * - 8, 13
     - A_PDELAY_REQ, B_PDELAY_REQ
     - Pdelay_Req messages sent
   * - 9, 14
     - A_PDELAY_SAMPLE, B_PDELAY_SAMPLE
     - link delay samples taken into the filter
   * - 10, 15
     - A_PDELAY_LOST, B_PDELAY_LOST
     - requests without a complete response in time
   * - 11, 16
     - A_PDELAY_RESP, B_PDELAY_RESP
     - Pdelay_Resp messages sent
   * - 12, 17
     - A_PDELAY_DROP, B_PDELAY_DROP
     - Pdelay_Req messages left unanswered because the responder queue was
       full
   * - 18
     - SYNC_SENT
     - Syncs sent as master, one per request of all its ports
   * - 19
     - ANNOUNCE_SENT
     - Announces sent as master
   * - 20
     - ANNOUNCE_TIMEOUT
     - best foreign masters of a port lost by Announce receipt timeout
   * - 21
     - STATE_CHANGE
     - port state changes
   * - 22
     - GM_CHANGE
     - grandmaster or parent changes
   * - 23
     - SERVO_SAMPLE
     - offsets taken into the servo loop
   * - 24
     - SERVO_STEP
     - time base steps made by the servo
   * - 25
     - SERVO_SLEW
     - time base slews made by the servo
   * - 26
     - HOLDOVER
     - entries into holdover

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - k
     - LRE counter
     - Counts
   * - 0
     - LRE_ERRORS
     - frames counted in one of the six ordered receive error counters
   * - 1
     - LRE_UNIQUE
     - duplicate-table entries that left the table holding one copy in
       all, counted on the port that sent it
   * - 2
     - LRE_DUPLICATE
     - entries that left holding two copies, counted on each port that
       sent one
   * - 3
     - LRE_MULTI
     - entries that left holding three or more copies, counted on each
       port that sent one

LRE_UNIQUE, LRE_DUPLICATE and LRE_MULTI count an entry in the cycles after
it leaves the duplicate table by aging, eviction or flush, not when a copy
arrives. The specification's Redundancy statistics section gives the rules.

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - k
     - Node counter
     - Counts
   * - 0
     - SUP_SENT
     - supervision frames taken by the frame generator
   * - 1
     - SUP_RX
     - supervision frames taken into the node table
   * - 2
     - NODE_ADDED
     - nodes learned
   * - 3
     - NODE_REMOVED
     - nodes removed by aging
   * - 4
     - NODE_TABLE_FULL
     - frames of new nodes not learned because their set was full
   * - 5, 6
     - A_PATH_LOST, B_PATH_LOST
     - paths lost while the other path of the node was alive

Counters are 32 bits, reset to 0 and wrap. What each one counts is given in
the Bitternut-HSR specification, sections Errors and counters and Redundancy
statistics. A received frame counts in exactly one of RX_GOOD and the six
ordered error counters, and the other receive counters count in addition.

The counters take the addresses 0x200 to 0x3FC. The words there that hold no
counter (0x33C, 0x350 to 0x35C, 0x370 to 0x37C, 0x390 to 0x39C and 0x3BC to
0x3FC) read 0. Every counter, the LRE and node counters included, follows
the clear and race rules of `Requests that meet`_.

Requests that meet
==================

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Requests
     - Outcome
   * - counter read in the cycle the counter increments
     - the read returns the value before the event
   * - counter read in the cycle after the counter increments
     - the read returns the value after the event
   * - CLEAR_COUNTERS in the cycle of an event
     - the event counts after the clear, so the counter reads 1
   * - CLEAR_COUNTERS in the cycle after an event
     - the event is cleared, so the counter reads 0
   * - counter read in the cycle CLEAR_COUNTERS commits
     - the read returns the value before the clear
   * - W1C of an IRQ_STATUS bit in the cycle its event occurs
     - the bit stays set
   * - W1C of an IRQ_STATUS bit in the cycle after its event
     - the bit is cleared
   * - IRQ_STATUS read in the cycle an event of one of its bits occurs
     - the read returns the bit as it was before the event
   * - NT_CTRL command while NT_STATUS.BUSY is high
     - the command is ignored
   * - node table command and a frame updating the same entry
     - the result holds the entry before or after the update, order free,
       and never a mix
   * - read of a node table result register while BUSY is high
     - the read returns the previous result
   * - NT_CTRL write and NT_STATUS read in one cycle
     - the read returns the status before the write
   * - NT_INDEX or NT_KEY write while BUSY is high
     - the running command keeps the values of its own commit cycle
   * - SUP_EN cleared during a supervision round
     - requests already taken by the generator are sent, and the round
       ends after the request in progress
   * - IRQ_ENABLE write and a status event in one cycle
     - ``o_irq`` follows both one cycle later
   * - MODE write with frames in flight
     - frames decided before the commit finish under their latched mode.
       Stored frames decided from the commit on are dropped (MODE_DROP)
       until the transition ends
   * - MODE write while BUSY
     - the running transition applies the newest value. No second
       transition starts, and DONE is set once
   * - MODE write and MODE_STATUS read in one cycle
     - the read returns the status before the write
   * - other register write against a frame being decided
     - the decision uses the old or the new value (order free). Frames whose
       first byte arrives after the write response use the new value
   * - write and read of one register in the same cycle
     - the read returns the value before the write
   * - AW and W in the same cycle
     - both fire, and the write commits in that cycle
   * - STEP or SLEW against a timestamp being taken
     - the timestamp holds the residence counter, time of day and epoch of
       one cycle. If the step shows in that cycle, it holds the new time
       and epoch
   * - STEP or SLEW against an egress time being computed
     - corrections use only residence counter differences and are not
       affected. An originTimestamp uses the time of day of its start
       event sample with that sample's epoch
   * - SNAPSHOT with STEP or SLEW in one write
     - the snapshot holds the time before the step or slew
   * - SNAPSHOT and a read of a TB_SNAP register in one cycle
     - the read returns the previous snapshot
   * - STEP and SLEW in one write
     - only the step is made, and the epoch increments once
   * - two copies of one frame meeting in the duplicate pipeline
     - they are serialized. Exactly one finds each bit clear, and which one
       is free
   * - two copies reaching one egress queue in the same cycle
     - both are queued, and their order is free
   * - a cut-through copy still being sent and a store-and-forward copy or
       injection of the same key for the same port
     - the second copy waits for the end of the cut-through copy. If that
       ends bad, the second copy tests its bit again and uses the port when
       the bit is clear. If it ends good, the second copy is dropped and
       counts DUP_FWD_DISCARD
   * - link low for fewer than three receive clock cycles before ``rx_dv``
       falls
     - the frame counts RX_TRUNC or the error of its own status, order free
   * - DUP_FORGET raised without a mode transition
     - entries whose old forget time had passed but which the scrubber has
       not yet removed may count again or not, order free
   * - SOF inside an open interlink frame
     - the open frame counts RX_TRUNC and the new frame starts

Frame encodings
===============

The encodings are those of IEC 62439-3 and IEEE 1588 as Wireshark's HSR,
PRP, HSR/PRP supervision and PTP dissectors decode them. The offsets below
are byte numbers from the first DA byte, for a frame without VLAN tag. A
VLAN tag (0x8100 and two bytes of tag control) adds four bytes to every
offset after the SA.

HSR tag
-------

The six-byte tag follows the SA, or the VLAN tag when there is one.

.. list-table::
   :header-rows: 1
   :widths: 14 34 22 30

   * - Bytes
     - Field
     - Value
     - Wireshark field
   * - 12 to 13
     - EtherType
     - 0x892F
     -
   * - 14, bits 7 to 5
     - NetId (path[3:1])
     - 0 to 7
     - ``hsr.netid``
   * - 14, bit 4
     - LanId (path[0])
     - 0 A, 1 B
     - ``hsr.laneid``
   * - 14 to 15, low 12 bits
     - LSDU size
     - length - 14 (- 4 with VLAN)
     - ``hsr.lsdu_size``
   * - 16 to 17
     - sequence number
     -
     - ``hsr.sequence_nr``
   * - 18 to 19
     - encapsulated EtherType
     -
     - ``hsr.type``

The LSDU size covers the bytes from the path field to the end of the frame,
padding included and FCS excluded. The node inserts path 0 for its own
injections in DANH and HSR-SAN, and {NET_ID, LAN_B} for HSR-PRP injections
that keep an RCT sequence number.

PRP redundancy control trailer
------------------------------

The RCT is the last six bytes of the frame before the FCS.

.. list-table::
   :header-rows: 1
   :widths: 16 34 22 28

   * - Bytes from the end
     - Field
     - Value
     - Wireshark field
   * - -6 to -5
     - sequence number
     -
     - ``prp.trailer.prp_sequence_nr``
   * - -4, high nibble
     - LanId
     - 0xA on LAN A, 0xB on LAN B
     - ``prp.trailer.prp_lan``
   * - -4 to -3, low 12 bits
     - LSDU size
     - length - 14 (- 4 with VLAN)
     - ``prp.trailer.prp_size``
   * - -2 to -1
     - PRP suffix
     - 0x88FB
     - ``prp.trailer.prp1_suffix``

The LSDU size here includes the RCT. A frame shorter than 60 bytes is padded
before the RCT is appended, so the RCT is always the last six bytes. An RCT
is valid when its suffix is 0x88FB and its LSDU size matches.

Supervision frames
------------------

A supervision frame has DA 01-15-4E-00-01-xx and EtherType 0x88FB, after
the HSR tag when it is tagged. The node classifies it from these two fields
only, so the payload (path and version, sequence number and the TLVs that
Wireshark shows under ``hsr_prp_supervision``) is passed on unchanged.

PTP header
----------

PTP runs over Ethernet with EtherType 0x88F7, after the VLAN and HSR tags
when present. Pdelay messages use DA 01-80-C2-00-00-0E and the other
messages 01-1B-19-00-00-00. The header offsets below are from the first
byte of the PTP header, which is frame byte 14, 18 with a VLAN tag, and 20
with an HSR tag.

.. list-table::
   :header-rows: 1
   :widths: 14 40 46

   * - Offset
     - Field
     - Wireshark field
   * - 0, low nibble
     - messageType
     - ``ptp.v2.messagetype``
   * - 1, low nibble
     - versionPTP (2)
     - ``ptp.v2.versionptp``
   * - 2 to 3
     - messageLength
     - ``ptp.v2.messagelength``
   * - 4
     - domainNumber
     - ``ptp.v2.domainnumber``
   * - 6 to 7
     - flagField (twoStepFlag is bit 1 of byte 6)
     - ``ptp.v2.flags.twostep``
   * - 8 to 15
     - correctionField, signed, 2^-16 ns
     - ``ptp.v2.correction.ns``, ``ptp.v2.correction.subns``
   * - 20 to 29
     - sourcePortIdentity
     - ``ptp.v2.clockidentity``, ``ptp.v2.sourceportid``
   * - 30 to 31
     - sequenceId
     - ``ptp.v2.sequenceid``

messageType 0 is Sync, 1 Delay_Req, 2 Pdelay_Req, 3 Pdelay_Resp, 8
Follow_Up, 9 Delay_Resp, 0xA Pdelay_Resp_Follow_Up and 0xB Announce. In an
untagged frame the correctionField starts at byte 22 and flagField at byte
20.

Reference instants
==================

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Instant
     - Definition
   * - SFD in
     - the rising edge of ``i_x_rx_clk`` at which the SFD is sampled
       (``i_x_rxd`` = 0xD5 with ``i_x_rx_dv``), or at 100 and 10 Mb/s the
       edge sampling the upper SFD nibble 0xD on ``i_x_rxd[3:0]``
   * - SFD out
     - the rising edge of ``i_x_tx_clk`` that launches the SFD on
       ``o_x_txd``, the first edge after which ``o_x_txd`` = 0xD5 with
       ``o_x_tx_en``, or at 100 and 10 Mb/s the edge launching the nibble 0xD
   * - interlink in
     - the first cycle in which the first beat of a frame is presented on
       ``s_axis`` (``tvalid`` high)
   * - interlink out
     - the first cycle in which the first beat of a frame is presented on
       ``m_axis``

An ingress timestamp is the time of the SFD-in instant less the receive PHY
latency register of the port. An egress timestamp is the time of the
SFD-out instant plus the transmit PHY latency register. On the interlink no
latency is added. Two nodes joined back to back on one clock therefore meet
at the same instant, and a stall on the interlink is counted once, by the
receiver. A switch core between two nodes must add its own residence as a
transparent clock does.

Ring-to-ring latency is measured from the SFD-in instant on one ring port to
the SFD-out instant of the same frame on the other.
