=========================================
Debrecen-TM Interface Specification
=========================================

1 Overview
==========

Debrecen-TM is a shared-buffer traffic manager for a switch of ``P`` Ethernet
ports (16 in the full build, 4 in the reduced build). Frames arrive on ``P``
AXI4-Stream ingress ports with a sideband that names their length, traffic
class, priority group and targets. They are stored in a buffer of 128-byte
cells, queued per egress port and class, scheduled per port, and sent on ``P``
AXI4-Stream egress ports to the MACs. Control and statistics are reached
through an AXI4-Lite slave. This document specifies what is seen at the ports
and registers. The microarchitecture is described in the Debrecen-TM
Architecture document.

The block has one clock, ``clk``, with a target frequency of 533 MHz, and one
asynchronous active-low reset, ``rst_n``. All ports are synchronous to ``clk``.

2 Ports
=======

2.1 Port list
-------------

The ports of ``dtm_top`` are listed in the table below. Arrays are indexed by
port number ``p`` from 0 to ``P-1``.

=====================  =====  ==================  ==========================================
Port                   Dir    Width               Description
=====================  =====  ==================  ==========================================
``clk``                in     1                   Core clock
``rst_n``              in     1                   Asynchronous reset, active low
``s_axis_tvalid``      in     ``[P]``             Ingress beat valid
``s_axis_tready``      out    ``[P]``             Ingress beat accepted
``s_axis_tdata``       in     ``[P][256]``        Ingress data, byte 0 in bits 7:0
``s_axis_tkeep``       in     ``[P][32]``         Ingress byte enables
``s_axis_tlast``       in     ``[P]``             Last beat of a frame
``s_axis_tuser``       in     ``[P][38]``         Sideband and error flag (Section 3.2)
``m_axis_tvalid``      out    ``[P]``             Egress beat valid
``m_axis_tready``      in     ``[P]``             Egress beat accepted by the MAC
``m_axis_tdata``       out    ``[P][256]``        Egress data
``m_axis_tkeep``       out    ``[P][32]``         Egress byte enables
``m_axis_tlast``       out    ``[P]``             Last beat of a frame
``m_axis_tuser``       out    ``[P][2]``          Bit 0 error, bit 1 ECN mark
``pause_rx``           in     ``[P][8]``          Pause state per priority from the MAC
``xoff_tx``            out    ``[P][8]``          XOFF request per priority to the MAC
``s_axil_awvalid``     in     1                   AXI4-Lite write address valid
``s_axil_awready``     out    1                   AXI4-Lite write address ready
``s_axil_awaddr``      in     16                  Byte address
``s_axil_awprot``      in     3                   Ignored
``s_axil_wvalid``      in     1                   Write data valid
``s_axil_wready``      out    1                   Write data ready
``s_axil_wdata``       in     32                  Write data
``s_axil_wstrb``       in     4                   Write byte strobes
``s_axil_bvalid``      out    1                   Write response valid
``s_axil_bready``      in     1                   Write response ready
``s_axil_bresp``       out    2                   Write response
``s_axil_arvalid``     in     1                   Read address valid
``s_axil_arready``     out    1                   Read address ready
``s_axil_araddr``      in     16                  Byte address
``s_axil_arprot``      in     3                   Ignored
``s_axil_rvalid``      out    1                   Read data valid
``s_axil_rready``      in     1                   Read data ready
``s_axil_rdata``       out    32                  Read data
``s_axil_rresp``       out    2                   Read response
``irq``                out    1                   Interrupt, active high, level
=====================  =====  ==================  ==========================================

All handshakes follow AXI4. A transfer takes place in a cycle in which both
valid and ready are high. A source must not lower valid or change its payload
until the transfer takes place. ``tready`` and the AXI4-Lite ready signals may
depend on the corresponding valid in the same cycle, and no valid output of
the block depends on a ready input in the same cycle.

3 Ingress
=========

3.1 Frames
----------

A frame is a sequence of beats ending with ``tlast``. Every beat but the last
carries 32 bytes (``tkeep`` all ones). The last beat carries 1 to 32 bytes in
its low byte lanes (``tkeep`` of the form ``2**n - 1``). The byte count of a
frame is the sum of the set ``tkeep`` bits. A source may insert idle cycles
anywhere, also inside a frame. The block never holds ``tready`` low inside a
frame for a reason other than those given in Section 3.4.

3.2 Sideband
------------

``s_axis_tuser`` is read on the first beat of a frame, except the error flag,
which is read on the last beat. Its fields are listed in the table below.

==========  =========== ===================================================
Bits        Field       Meaning
==========  =========== ===================================================
13:0        ``len``     Frame length in bytes, as declared by the pipeline
16:14       ``tc``      Traffic class, 0 to 7, 7 the highest priority
19:17       ``pg``      Priority group, 0 to 7
35:20       ``dest``    Egress bitmap (``mcast`` = 0), bit ``p`` for port ``p``,
                        or multicast group index in bits 31:20 (``mcast`` = 1)
36          ``mcast``   Selects the meaning of ``dest``
37          ``err``     Frame errored, read on the last beat
==========  =========== ===================================================

Bits of ``dest`` above ``P-1`` are ignored in the reduced build, as are group
index bits above the group table size.

3.3 Outcome of a frame
----------------------

Every frame received has exactly one of the outcomes below. The decision to
admit or drop is taken at the first beat from the sideband alone (Section 6).
A dropped frame is still accepted beat by beat at the full rate and then
discarded.

================================================  =========================================  =================
Condition                                         Outcome                                    Counted in
================================================  =========================================  =================
``len`` is 0 or above 9,216                       Dropped                                    ``RX_DROP``
Target set empty after masking with ``P``         Dropped                                    ``RX_DROP``
Admission refuses (Section 6)                     Dropped                                    ``RX_DROP``, ``Q_DROP``
Admitted, ``err`` set on the last beat            Discarded, not sent                        ``RX_ERR``
Admitted, byte count differs from ``len``         Discarded, not sent                        ``RX_ERR``
Admitted, none of the above                       Sent once on every target port             ``TX_PKTS``
================================================  =========================================  =================

Every received frame is counted once in ``RX_PKTS`` and its byte count in
``RX_BYTES``. A frame longer than ``len`` is cut after ``ceil(len/128)``
cells, and the rest of its beats are accepted and discarded.

A frame that is sent leaves each target port with the same bytes, the same
``tkeep`` on every beat and the same number of beats as it arrived with.

3.4 Ready
---------

``s_axis_tready`` is low while the block is in reset (Section 9). Otherwise it
is high, except while the port's staging buffer is full or its enqueue stream
is full. With the default registers and at any load up to one beat per cycle
on every port, the staging buffer does not fill. The enqueue stream fills only
while a queue-manager lane has no free descriptor, which admission prevents
for lossy traffic.

4 Egress
========

4.1 Frames toward the MAC
-------------------------

Frames leave in the beat format of Section 3.1. Once the first beat of a frame
has been presented, ``m_axis_tvalid`` stays high until the last beat has been
transferred, so the MAC sees no idle cycle inside a frame. ``tuser`` bit 1
(ECN) is constant over a frame. ``tuser`` bit 0 (error) is zero on every beat
but the last, and is set on the last beat when the frame must be discarded by
the MAC: a cell of the frame had an uncorrectable ECC error, or the port ran
out of data inside a frame (underrun). An underrun ends the frame at once with
one extra beat that carries ``tlast``, the error flag and ``tkeep`` all ones,
with undefined data. The MAC may hold ``tready`` low at any time.

4.2 Order
---------

For every ingress port, egress port and class, frames leave in the order in
which their first beats arrived. Order between different classes of one egress
port is set by the scheduler (Section 5). Order between frames of different
ingress ports in one queue is the order of their enqueue, which the test
cannot observe and is free. Frames of different ingress ports that arrive in
the same cycle for one queue may leave in either order.

4.3 Store-and-forward start
---------------------------

A store-and-forward frame is enqueued after its last beat has been received
and all its cells are written. Its first beat leaves when the egress FIFO
holds ``min(cells, EGR_START)`` of its cells, and no underrun can then occur
while the MAC takes at most one beat per cycle at an average no faster than
its line rate.

5 Scheduling and pause
======================

Each egress port schedules its eight class queues. A class is eligible when its
queue is not empty and its ``pause_rx`` bit is clear. One packet is chosen at a
time, at most one every two cycles.

#. Eligible classes marked strict in ``CLASS_CFG`` are served first, the
   highest class number first.
#. The remaining eligible classes share the port by deficit weighted round
   robin. Each class has a deficit counter. When the round reaches a class,
   its ``QUANTUM`` is added, and it sends packets while the deficit is at least
   the head packet's length, which is then subtracted. A class whose queue
   becomes empty has its deficit cleared.

Over any interval in which a set of non-strict classes is backlogged and no
strict class is eligible, the bytes each class sends are proportional to its
quantum within one maximum frame per round.

``pause_rx[p][c]`` is a level. While it is high, no new packet of class ``c``
is chosen for port ``p``. The bit is sampled every cycle, with a delay of at
most 4 cycles. A port holds at most 6 packets that have been chosen and have
not started on ``m_axis``, which covers the 10 cycles from a choice to the
first beat at the 64-byte frame rate with room for read conflicts. So at most
6 frames of class ``c`` start after the bit rises, besides the frame in
progress.

The minimum and maximum shapers of Section 13 are not built.

6 Admission
===========

Admission decides every frame at its first beat, from its length ``len``, the
number of cells it needs ``n = ceil(len/128)``, its ingress port ``i``,
priority group ``g``, class ``c`` and target port set ``T``. A frame admitted
reserves ``n`` cells. Cells are returned when they are freed, and a frame that
uses fewer cells than reserved returns the rest at its last beat.

The counters are listed below. Each is in cells unless stated otherwise.

===============================  =================================================
Counter                          Charged
===============================  =================================================
``min_used[i][g]``               Cells admitted in the group's minimum
``shared_used[i][g]``            Cells admitted in the shared pool
``shared_total``                 Sum of ``shared_used`` over all ports and groups
``queue_cells[q]``               Cells of packets queued in queue ``q``, charged
                                 at admission and returned when read
``slice_descs[s]``               Descriptors (packets) queued for the two ports of
                                 slice ``s`` (ports ``2s`` and ``2s+1``)
===============================  =================================================

A frame is admitted by the first rule that fits, in this order:

#. **Minimum.** ``min_used[i][g] + n <= PG_MIN[g]``.
#. **Shared.** With ``free = SHARED_SIZE - shared_total``, the frame fits when
   ``shared_used[i][g] + n <= free >> PG_DT[g]``. For a lossy class it must
   also pass, for every target queue ``q = 8*p + c``, the queue threshold
   ``queue_cells[q] + n <= free >> QUEUE_DT[c]``, and for every target slice
   ``slice_descs[s] + 1 <= SLICE_DESC_LIMIT``.
#. Otherwise the frame is dropped. The reason is counted against every target
   queue.

Cells are returned first to the shared use of their group and then to its
minimum. The counters that admission uses may lag the admissions that change
them by up to two cycles and the returns by up to four, and decisions of
frames whose first beats fall within two cycles of each other do not see each
other. A frame within ``P`` maximum frames of a
threshold may therefore be admitted or dropped. The shared pool size default
leaves a guard of ``P`` maximum frames so that the buffer and descriptor pools
cannot be exhausted by such a burst.

Lossless headroom, XOFF and XON, WRED and ECN marking are not built (Section
13). A lossless class is admitted by the rules above and counted in
``RX_DROP`` when dropped.

7 Multicast
===========

Multicast and bitmaps with more than one target port are not built. Such frames
are dropped at the first beat and counted in ``RX_DROP`` (Section 13).

8 Errors
========

The table below gives the outcome of every error the block detects.

=============================================  ================================================  ===================
Error                                          Outcome                                           Counted
=============================================  ================================================  ===================
``err`` on the last beat                       Frame discarded                                   ``RX_ERR``
Byte count differs from ``len``                Frame discarded                                   ``RX_ERR``
Single-bit ECC error in a buffer word          Corrected, frame sent intact                      ``ECC_SBE_COUNT``
Double-bit ECC error in a buffer word          Frame sent with ``tuser`` error on its last beat  ``ECC_DBE_COUNT``,
                                                                                                 ``TX_ERR``
Egress underrun                                Frame ended at once with the error flag           ``TX_ERR``
=============================================  ================================================  ===================

9 Reset
=======

``rst_n`` is asserted asynchronously and released synchronously inside the
block by a two-stage synchronizer. The block is in reset while ``rst_n`` is
low and until the second rising edge of ``clk`` at which ``rst_n`` is high.
There is one clock domain, so this reset covers the whole block.

Reset clears all packets, queues, counters and free lists, and sets every
register to its reset value. No RAM is initialized, and no RAM word is read
before it is written after reset.

While in reset:

* ``s_axis_tready``, ``s_axil_awready``, ``s_axil_wready`` and
  ``s_axil_arready`` are low, so no transfer is accepted;
* ``m_axis_tvalid``, ``s_axil_bvalid``, ``s_axil_rvalid``, ``xoff_tx`` and
  ``irq`` are low.

In the first cycle after reset ends, every ingress port has ``tready`` high and
the AXI4-Lite slave accepts a read or a write. A frame whose beats were
accepted before a reset is lost, and one that is in progress at the source when
reset ends is treated as starting with its next accepted beat. A source must
therefore restart its frame after reset.

10 Control interface
====================

10.1 Accesses
-------------

The slave handles one write and one read at a time, independently. A write
needs ``AWVALID`` and ``WVALID``, in either order, and is answered on B. A
read is answered on R. ``WSTRB`` is honored per byte for read-write
registers. Responses are listed in the table below.

===================================  ==========  =====================================
Access                               Response    Effect
===================================  ==========  =====================================
Read of a mapped register            OKAY        Data returned
Write of a read-write register       OKAY        Bytes with strobe set are written
Write of a read-only register        OKAY        Ignored
Write of ``INT_STATUS``              OKAY        Bits written with 1 are cleared
Access to an unmapped address        SLVERR      Read data zero, write ignored
Address not a multiple of 4          SLVERR      Read data zero, write ignored
===================================  ==========  =====================================

A write and a read accepted in the same cycle are independent. A read of an
address written in the same cycle returns the value before the write.
Counters count every event, also events of many ports in the same cycle. A
counter read returns the value after all events up to 4 cycles before the read
address was accepted. A configuration write takes effect within 4 cycles of
its response. Configuration must only be changed while the affected ports and
classes carry no traffic, because the shadow registers of Section 13 are not
built.

10.2 Register map
-----------------

The registers are listed in the table below. Addresses are byte addresses.
``p`` is a port number, ``c`` a class and ``g`` a priority group, each from 0.
Unused bits read as zero. All counters are 32 bits, count up from zero after
reset, wrap, and are read-only.

=======================  ===================  ======  ====================================  =========================================
Name                     Address              Access  Reset                                 Fields
=======================  ===================  ======  ====================================  =========================================
``ID``                   0x0000               RO      0x44544D01                            Block identifier and version
``BUILD``                0x0004               RO      ports, banks, rows                    7:0 ports, 15:8 banks, 31:16 rows per bank
``INT_STATUS``           0x000C               RW1C    0                                     0 ECC single-bit, 1 ECC double-bit,
                                                                                            2 lossless drop, 3 underrun
``INT_ENABLE``           0x0010               RW      0                                     Same bits. ``irq`` = OR of status AND enable
``FREE_CELLS``           0x0014               RO      banks x rows                          Free buffer cells
``ECC_SBE_COUNT``        0x0018               RO      0                                     Single-bit errors corrected
``ECC_DBE_COUNT``        0x001C               RO      0                                     Double-bit errors detected
``SHARED_SIZE``          0x0040               RW      see below                             16:0 shared pool size in cells
``SLICE_DESC_LIMIT``     0x0044               RW      lanes x (descs per lane - 16)         15:0 descriptors per slice
``XON_HYST``             0x0048               RW      32                                    15:0 cells (not built)
``EGR_CFG``              0x004C               RW      0x23                                  3:0 ``EGR_LOW`` cells, 7:4 ``EGR_START``
                                                                                            cells
``CLASS_CFG[c]``         0x0100 + 0x10 c      RW      0                                     0 lossless, 1 strict, 2 ECN enable
``QUANTUM[c]``           0x0104 + 0x10 c      RW      2048                                  15:0 DWRR quantum in bytes
``QUEUE_DT[c]``          0x0108 + 0x10 c      RW      1                                     2:0 queue threshold shift
``PG_MIN[g]``            0x0200 + 0x10 g      RW      16                                    15:0 minimum cells per port
``PG_DT[g]``             0x0204 + 0x10 g      RW      1                                     2:0 shared threshold shift
``PG_XOFF[g]``           0x0208 + 0x10 g      RW      1024                                  15:0 XOFF point in cells (not built)
``PG_HEADROOM[g]``       0x020C + 0x10 g      RW      420                                   15:0 headroom in cells (not built)
``PORT_CFG[p]``          0x0400 + 0x10 p      RW      0                                     1:0 speed: 0 100G, 1 50G, 2 25G, 3 10G
``PORT_CT[p]``           0x0404 + 0x10 p      RW      0                                     P-1:0 cut-through per egress port
                                                                                            (not built)
``PORT_CT_START[p]``     0x0408 + 0x10 p      RW      2                                     6:0 cut-through start cells (not built)
``RX_PKTS[p]``           0x1000 + 0x40 p      RO      0                                     Frames received
``RX_BYTES[p]``          0x1004 + 0x40 p      RO      0                                     Bytes received
``RX_DROP[p]``           0x1008 + 0x40 p      RO      0                                     Frames dropped at the first beat
``RX_ERR[p]``            0x100C + 0x40 p      RO      0                                     Frames discarded at the last beat
``TX_PKTS[p]``           0x1010 + 0x40 p      RO      0                                     Frames sent
``TX_BYTES[p]``          0x1014 + 0x40 p      RO      0                                     Bytes sent
``TX_ERR[p]``            0x1018 + 0x40 p      RO      0                                     Frames sent with the error flag
``Q_DEPTH[q]``           0x2000 + 0x10 q      RO      0                                     Cells charged to queue ``q = 8p + c``
``Q_DROP[q]``            0x2004 + 0x10 q      RO      0                                     Frames dropped with ``q`` among their targets
=======================  ===================  ======  ====================================  =========================================

The reset value of ``SHARED_SIZE`` is the buffer size less the guard and the
default minimums: ``banks x rows - 72 P - 8 x 16 P``, which is 29,568 cells in
the full build. The registers at offsets 0x1000 and up exist for ports and
queues of the build only, and the rest of that range is unmapped.

11 Invariants
=============

The following hold in every cycle, and the testbench checks them:

* the free cells plus the cells allocated to packets equal banks times rows;
* no cell is allocated to two packets at once;
* after all traffic has left and all frames have been counted, ``FREE_CELLS``
  equals banks times rows and every ``Q_DEPTH`` is zero.

12 Latency
==========

The block has no latency target for store-and-forward frames. A frame is
enqueued within 8 cycles of its last beat being accepted or 5 cycles of its
admission decision, whichever is later. The decision is taken 7 cycles after
the first beat is accepted.

13 Features not built
=====================

The features below have their ports and registers, but no function yet. Each
output of such a feature is held at the value given.

=======================================  ==============================================
Feature                                  Behaviour now
=======================================  ==============================================
Cut-through                              Every frame is stored and forwarded
Multicast, bitmaps with several targets  Dropped at the first beat
Lossless headroom, XOFF and XON          ``xoff_tx`` held low
WRED and ECN marking                     ``tuser`` ECN bit held low
Minimum and maximum shapers              Not applied
Shadow registers and commit              Writes take effect within 4 cycles
ECC error log, watermarks                Not present
=======================================  ==============================================
