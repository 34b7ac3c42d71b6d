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
port number ``p`` from 0 to ``P-1``. The top level of the reduced build,
``dtm_top_reduced``, has the same ports with ``CFG`` fixed to the reduced
configuration.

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
discarded. The target set is the bitmap masked to the ``P`` ports, or the
group table entry of Section 7 for a multicast frame.

================================================  =============================================  ===========================
Condition                                         Outcome                                        Counted in
================================================  =============================================  ===========================
``len`` is 0 or above 9,216                       Dropped                                        ``RX_DROP``
Target set empty                                  Dropped                                        ``RX_DROP``
Admission refuses every target (Section 6)        Dropped                                        ``RX_DROP``, ``Q_DROP_*``
Admission refuses some targets                    Sent on the admitted targets only              ``Q_DROP_*``
Admitted, store-and-forward, ``err`` set on the   Discarded, not sent                            ``RX_ERR``
last beat or byte count differs from ``len``
Admitted, cut-through, the same                   Sent with the error flag, or discarded at the  ``RX_ERR``, ``TX_ERR`` or
                                                  egress if it had not started (Section 4.4)     ``TX_DISCARD``
Admitted, none of the above                       Sent once on every admitted target port        ``TX_PKTS``
================================================  =============================================  ===========================

Every received frame is counted once in ``RX_PKTS`` and its byte count in
``RX_BYTES``. A frame longer than ``len`` is cut after ``ceil(len/128)``
cells, and the rest of its beats are accepted and discarded.

A frame that is sent without the error flag leaves each target port with the
same bytes, the same ``tkeep`` on every beat and the same number of beats as
it arrived with.

3.4 Ready
---------

``s_axis_tready`` is low while the block is in reset (Section 9). Otherwise it
is high, except while the port's staging buffer is full or its enqueue stream
is full. The enqueue stream fills only while a queue-manager lane has no free
descriptor, which admission prevents for lossy traffic, or while more copies
are offered to one slice than the 8 it accepts per cycle, as 64-byte multicast
at line rate from more than 14 ports to both ports of one slice does. The
staging buffer
fills when frames arrive faster than the rule below allows, or while a
discarded frame of the port waits for bank reads of its cells, as described
at the end of this section.

A port writes at most one cell every second cycle, so it takes at most one
frame every second cycle. With the default registers the staging buffer does
not fill while every port receives at most one beat per cycle and the first
beats of its frames are at least 2 cycles apart. Frames of two beats or more
always meet this rule. A frame of ``B`` bytes lasts ``(B + 20) / R`` cycles on
the wire, with 20 bytes of preamble and gap and a line rate of ``R`` bytes per
cycle, so the shortest frame carried at line rate with ``s_axis_tready`` high
is the smallest ``B`` with ``B + 20 >= 2R``. These lengths are given in the
table below.

==========  ====================  ============================
Port speed  ``R`` (bytes/cycle)   Shortest frame at line rate
==========  ====================  ============================
100 Gb/s    23.45                 27 bytes
50 Gb/s     11.73                 4 bytes
25 Gb/s     5.86                  1 byte
10 Gb/s     2.35                  1 byte
==========  ====================  ============================

Shorter frames at line rate arrive more often than every second cycle. The
port then holds ``s_axis_tready`` low for part of the time and takes one frame
every second cycle. Such frames are never lost or reordered, and each has the
outcome of Section 3.3.

A discarded frame of one cell is freed without a bank read and never holds the
port, at any rate of errored frames and of multicast releases. A discarded
frame of two cells or more (a chain job) is freed on one of the port's own
walker chains through bank reads of its cells. The egress ports' urgent reads
of a bank go ahead of such a read for up to 32 cycles at a time. Chain reads
of other ports and of multicast releases with cells in the same bank can also
go ahead of it. The walker serves the sources of a bank in turn, so at most 32
of them in the full build (8 in the reduced build) are requested ahead of the
port's next chain read of that bank, beyond the read already waiting for its
grant. ``s_axis_tready`` may fall only while the port's walk FIFO holds two
chain jobs and a chain of the port waits for a bank read of the port's own
cells, every other chain of the port being busy with its own jobs. This can
happen when a port receives errored frames of two cells or more while the
egress ports drain a backlog from the same banks. The block reads at least one
waiting chain cell of a bank in every 33 cycles, so a chain read of the port
is granted within about 1,120 cycles and the port always resumes (Debrecen-TM
Architecture, Section 4.6). Outside this case and the cases above,
``s_axis_tready`` stays high.

4 Egress
========

4.1 Frames toward the MAC
-------------------------

Frames leave in the beat format of Section 3.1. Once the first beat of a frame
has been presented, ``m_axis_tvalid`` stays high until the last beat has been
transferred, so the MAC sees no idle cycle inside a frame. ``tuser`` bit 1
(ECN) is the frame's ECN mark (Section 6.4) and is constant over the frame.
``tuser`` bit 0 (error) is zero on every beat but the last, and is set on the
last beat when the frame must be discarded by the MAC: a cell of the frame had
an uncorrectable ECC error, the port ran out of data inside a frame
(underrun), or a cut-through frame ended errored, short or long at its
ingress. The MAC may hold ``tready`` low at any time.

4.2 Order
---------

For every ingress port, egress port and class, frames leave in the order in
which their first beats arrived, whether they are unicast or multicast and
stored or cut through. Order between different classes of one egress port is
set by the scheduler (Section 5). Order between frames of different ingress
ports in one queue is the order of their enqueue, which the test cannot
observe and is free. Frames of different ingress ports that arrive in the
same cycle for one queue may leave in either order.

4.3 Start of a frame
--------------------

A store-and-forward frame is enqueued after its last beat has been received
and all its cells are written. A cut-through frame is enqueued when its first
cell is written. The egress starts a frame on ``m_axis`` when it holds the
number of the frame's cells given below, or all of them. ``S`` is the
effective start of ``EGR_START`` for a store-and-forward frame and of
``PORT_CT_START[p]`` of the egress port ``p`` for a cut-through frame.

===========================================  ==================================================
Frame                                        Cells held before the first beat
===========================================  ==================================================
Store-and-forward, unicast, 1 to 3 cells     ``cells``
Store-and-forward, unicast, 4 cells or more  ``min(cells, S)``
Cut-through, unicast, 1 to 3 cells, its      ``cells``
ingress already storing a later frame when
the egress begins to read it
Cut-through, unicast, other                  ``min(cells, S)``
Admitted to more than one port, either mode  ``min(cells, max(S, 4))``
===========================================  ==================================================

A unicast frame of up to 3 cells starts only when all its cells are held,
whatever ``EGR_START`` or ``PORT_CT_START`` gives, when it is stored and
forwarded, or when it is cut through and its ingress port has already begun
to store a later frame when the egress begins to read it. The last cells of
such frames for every port can lie in one memory bank, whose reads could not
then be supplied in time (Debrecen-TM Architecture, Section 4.10.3). Any
other cut-through frame keeps the start of the table, so that the latency of
Section 4.4 does not depend on whether a short frame was completed just
before the egress reads it.

Both registers keep the value written and return it when read. The
effective start is the value written from 2 to 8. A write of 0 or 1 gives an
effective start of 2, and a write above 8 (9 to 15 for ``EGR_START``, 9 to
127 for ``PORT_CT_START``) gives 8. A start of one cell is not offered,
because the next cell's data could then arrive only as the last beat of the
first cell leaves, and one cycle of wait in the read scheduler would end the
frame in an underrun. ``EGR_START`` resets to 3, so at reset a stored frame
of 4 cells or more starts with 3 cells held.

The MAC must keep to its line rate as measured by a credit bucket. The bucket
gains the rate of the port's speed code (``PORT_CFG``) in every cycle, holds
at most two beats and loses one beat for every beat taken. A beat may be
taken only while the bucket holds a full beat, so a MAC that has been idle
takes at most two beats ahead of its line rate. While the MAC keeps to this
rule, no store-and-forward frame ends in an underrun.

Every read of a frame that has started, or that starts as soon as the data
already being read arrives, is urgent at the bank read ports, whatever
``EGR_LOW``. Among urgent reads, those of a frame that holds fewer cells,
arrived or being read, go first, and a read of a frame holding 3 cells or
more goes last (Debrecen-TM Architecture, Sections 4.9 and 4.10.1). The
reads of packets that have not started cannot end a frame in an underrun.
They are plain, except in the cases below, where they are placed at a
start level of their own, below every read of a started or due frame and
above plain reads. The start level shortens the start of a frame at a port
that has run dry.

* The port's FIFO holds fewer than ``EGR_LOW`` cells of arrived data, from
  the next cycle on.
* The port is below its minimum rate (Section 5.2).
* The port sends no frame and its FIFO holds no arrived cell, whatever
  ``EGR_LOW``.

``EGR_LOW`` therefore changes the rank of no read that can end a frame in
an underrun, at any value from 0 to 15, and a port that has run dry reaches
the start level even at ``EGR_LOW`` 0.

The egress reads cell ``k`` of a cut-through frame that its ingress is still
writing only once cell ``k+1`` has been written, or once cell ``k`` has been
written as the last cell, because the pointer to cell ``k+1`` is written
with it (Debrecen-TM Architecture, Section 6.1). Such a frame therefore
starts only once one cell more than the table gives has arrived at its
ingress, or all its cells. At an effective start of 2, which a write of 0, 1
or 2 gives, a cut-through frame still being written starts once 3 of its
cells have arrived or the whole frame, and holds 2 cells at its first beat.

A cut-through frame that its ingress is still writing also starts no earlier
than ``floor((4S + 3) B) + 12`` cycles after its first beat was accepted, with
``S`` the effective ``PORT_CT_START`` (``max(S, 4)`` for a frame admitted to
more than one port) and ``B`` the time of one beat at the line rate of the
egress port in cycles. Beat ``4S + 3``, the last beat of cell ``S``, arrives
at that rate ``floor((4S + 3) B)`` cycles after the first beat at the latest,
and a frame whose beats keep to that rate needs 12 more cycles to write cell
``S`` and read the cell before it. A frame whose first beats arrive early is
therefore not started ahead of its later beats.

4.4 Cut-through
---------------

A frame from ingress port ``i`` to egress port ``p`` is cut through when bit
``p`` of ``PORT_CT[i]`` is set and port ``i`` is not slower than port ``p``
(``PORT_CFG`` speed code of ``i`` at most that of ``p``), both read at the
first beat. A multicast frame is cut through only when every pair of its
target set is, and otherwise every copy is stored and forwarded. A frame
from a slower port to a faster one is therefore always stored and forwarded.

The speed rule is applied again when the frame starts at the egress. If
port ``i`` is then slower than port ``p``, the frame waits until all its
cells are written. A cut-through frame is never held for a later packet of its
ingress, whatever the number of packets the ingress sends while the frame
waits in a paused queue.

The first-beat latency of a frame is the number of cycles from the rising
edge at which its first beat is accepted on ``s_axis`` to the rising edge at
which its first beat is first presented on ``m_axis`` (``tvalid`` high). For a
cut-through frame from a 100 Gb/s ingress port into an empty queue of an idle
100 Gb/s egress port, with ``PORT_CT_START`` at its default of 2, it is at
most 48 cycles, with a spread of at most 4 cycles, while every other port
carries 90% load. At a lower port speed the latency grows with the time that
the first cells take to arrive.

If the egress runs out of data inside a cut-through frame because its ingress
stalled, that is, a beat of the frame arrived later than the egress port's
line rate allows, counted from the frame's first beat, the frame is ended at once with one extra beat that carries
``tlast``, the error flag and ``tkeep`` all ones, with undefined data. The
underrun is counted in ``TX_UNDERRUN`` and ``TX_ERR`` and sets interrupt bit
3, and the rest of the packet is read and discarded.

A cut-through frame that ends errored, shorter or longer than ``len`` at its
ingress is counted in ``RX_ERR``. At each egress port it is either sent with
the error flag on its last beat (counted in ``TX_ERR``), when it had started,
or discarded without a beat (counted in ``TX_DISCARD``). A copy that starts
after its frame has ended at the ingress may be sent flagged or discarded.
The first cell of
a copy sent with the error flag carries the bytes received in it, unless that
cell had an uncorrectable ECC error. The other bytes of an errored frame are
not defined.

Every copy of such a frame, unicast or multicast, ends at the length given in
the table below. The ingress stops writing a frame at the cell count of
``len`` and marks the last cell it writes, and every copy follows the one
chain of cells up to that mark or up to the cell count of ``len``, whichever
comes first. The copies of a multicast frame therefore all end at the same
length, whichever port they leave on and whenever they start. ``B`` is the
number of bytes received at the ingress, and ``cells(n)`` is ``n`` divided by
the 128-byte cell, rounded up.

================================================  ============================================
Frame at its ingress                              Bytes of a flagged copy
================================================  ============================================
Errored, ``B`` equal to ``len``                   ``len``
Longer than ``len``                               ``len``
Shorter, ``cells(B)`` equal to ``cells(len)``     ``len``
Shorter, ``cells(B)`` below ``cells(len)``        ``128 cells(B)``, the last cell sent whole
================================================  ============================================

A copy whose ingress stalled can end earlier by an underrun, with the extra
beat described above, so it is ``128 k + 32`` bytes long for some ``k`` and at
most 32 bytes longer than the table gives. No other length is sent with the
error flag.

5 Scheduling, shaping and pause
===============================

5.1 Choice of a class
---------------------

Each egress port schedules its eight class queues and chooses at most one
packet every two cycles. A class is eligible when its queue is not empty, its
``pause_rx`` bit is clear, its maximum shaper is not negative and the port's
maximum shaper is not negative. Among the eligible classes:

#. classes below their minimum rate (Section 5.2) are served first, the
   highest class number first;
#. then classes marked strict in ``CLASS_CFG``, the highest class number
   first;
#. the remaining classes share the port by deficit weighted round robin.
   Each class has a deficit counter. When the round reaches a class, its
   ``QUANTUM`` is added, and it sends packets while the deficit is at least
   the head packet's length, which is then subtracted. A class keeps its
   deficit while it is backlogged, also while it is paused, and has it
   cleared only when its queue becomes empty.

A queued packet can be chosen once the queue manager shows it, at most 16
cycles after it was queued (Debrecen-TM Architecture, Section 4.7). Until
then its class keeps its place in the order above. The highest class below
its minimum, or else the highest strict class, lets no lower class go while
it waits for its packet, which takes at most 16 cycles.
The round passes over a class whose packet is not shown yet without adding
its quantum, and the class keeps its deficit. A class in the middle of its
turn whose next packet is not shown yet keeps the turn, for at most 16
cycles, while its deficit is above zero.

A ``QUANTUM`` below 64 counts as 64. Every step of the round from one class
to the next costs a decision cycle and credits one quantum, so the round must
credit at least one minimum frame per step to keep a 100 Gb/s port at line
rate (a choice of a 64-byte frame then takes 3 cycles against the 3.58 cycles
the frame needs on the wire). With 9,216-byte frames at the smallest quantum
a frame takes 146 decision cycles against 394 on the wire.

Over any interval in which a set of non-strict classes is backlogged, none is
below its minimum and no strict class is eligible, the bytes each class sends
are proportional to its quantum within one maximum frame per round.

5.2 Shapers
-----------

Every class of every port has a maximum and a minimum shaper, and every port
has a maximum and a minimum shaper. Each is a token bucket of bytes with
20 fraction bits. A bucket gains its rate (``*_RATE``, in units of
2\ :sup:`-20` bytes per cycle) every cycle, up to its burst (``*_BURST``, in
bytes). When a packet of ``len`` bytes is chosen, ``len`` is subtracted from
the class's two buckets and the port's two buckets. A rate of 0 turns the
shaper off. An off shaper holds its bucket at 0 and is not charged, so an off
maximum shaper never blocks and an off minimum shaper never makes its class or
port below minimum. After reset every bucket holds
0. At a commit (Section 10.3) every bucket is clipped to its new burst.

A class is below its minimum while its minimum shaper is on and its bucket is
not negative. A port is below its minimum while its minimum shaper is on, its
bucket is not negative and it has a packet in progress. The read requests of
such a port are urgent at the bank read ports, where all ports compete
(Debrecen-TM Architecture, Section 4.9), so it keeps its minimum rate when the
banks are congested. The only request above them is a buffer release that
has waited 32 cycles, which takes its bank for one cycle.

The bytes a port or class sends in any interval of ``T`` cycles are at most
``T`` times its maximum rate plus its burst plus one maximum frame. A
backlogged class with a maximum rate below its share sends at that rate to
within 0.1% over 100,000 cycles. Frame bytes are counted without preamble and
gap.

5.3 Pause
---------

``pause_rx[p][c]`` is a level. While it is high, no new packet of class ``c``
is chosen for port ``p``. The bit is sampled every cycle, with a delay of at
most 4 cycles. A port holds at most 6 packets that have been chosen and have
not started on ``m_axis``, which covers the 10 cycles from a choice to the
first beat at the 64-byte frame rate with room for read conflicts. So at most
6 frames of class ``c`` start after the bit rises, besides the frame in
progress.

6 Admission and flow control
============================

6.1 Counters
------------

Admission decides every frame at its first beat, from its length ``len``, the
number of cells it needs ``n = ceil(len/128)``, its ingress port ``i``,
priority group ``g``, class ``c`` and target port set ``T``. A frame is
lossless when ``CLASS_CFG[c]`` marks its class lossless. A frame admitted
reserves ``n`` cells once, whatever the number of its copies. The counters are
listed below. Each is in cells unless stated otherwise.

===============================  =================================================
Counter                          Charged
===============================  =================================================
``min_used[i][g]``               Cells admitted in the group's minimum
``shared_used[i][g]``            Cells admitted in the shared pool
``headroom_used[i][g]``          Cells admitted in the group's headroom
``shared_total``                 Sum of ``shared_used`` over all ports and groups
``queue_cells[q]``               Cells of packets queued in queue ``q``, charged
                                 per admitted copy and returned as each copy is
                                 read
``slice_descs[s]``               Descriptors (copies) queued for the two ports of
                                 slice ``s`` (ports ``2s`` and ``2s+1``)
``port_descs[p]``                Descriptors queued for port ``p``
===============================  =================================================

Cells are returned when they are freed, and a frame that uses fewer cells
than reserved returns the rest at its last beat. Returned cells are credited
to the group's headroom use first, then to its shared use, then to its
minimum. A slice holds ``lanes x descs per lane`` descriptors (16,384 in the
full build, 512 in the reduced build), and its free descriptors are that less
``slice_descs[s]``.

6.2 Rules
---------

A frame is admitted by the first rule that fits, in this order. With
``free = SHARED_SIZE - shared_total``:

#. **Minimum.** ``min_used[i][g] + n <= PG_MIN[g]``. Admitted to every
   target.
#. **Shared.** ``shared_used[i][g] + n <= free >> PG_DT[g]``. A lossless frame
   is admitted to every target. A lossy frame is checked per target port
   ``p`` with ``q = 8p + c`` and ``s = p/2``, and admitted to the targets
   that pass all of: ``queue_cells[q] + n <= free >> QUEUE_DT[c]``,
   ``slice_descs[s] + 1 <= SLICE_DESC_LIMIT``,
   ``port_descs[p] + 1 <= PORT_DESC_LIMIT`` and WRED (Section 6.4). If no
   target passes, the frame is dropped.
#. **Headroom**, lossless frames only.
   ``headroom_used[i][g] + n <= PG_HEADROOM[g] >> k``, where ``k`` is 0, 1, 2
   or 3 for port ``i`` at 100, 50, 25 or 10 Gb/s. Admitted to every target,
   and the group enters XOFF in the same decision.
#. Otherwise the frame is dropped. A lossless frame dropped here is counted in
   ``PG_LOSSLESS_DROP[i][g]`` and sets interrupt bit 2.

A refused target is counted in the ``Q_DROP_*`` counter of its queue for the
first check it failed in the order above (``Q_DROP_SHARED`` when the frame
failed the group's shared test, ``Q_DROP_LOSSLESS`` when the headroom was
full). A lossless frame refused at its headroom is counted in
``Q_DROP_LOSSLESS`` only. A multicast frame charges its group once, ``queue_cells`` of every
admitted target queue, and one descriptor to each admitted target in
``slice_descs`` and ``port_descs``. The defaults of ``SLICE_DESC_LIMIT`` and
``DESC_RESERVE`` leave the reserve free for lossless traffic, which is not
held to the descriptor limits.

The counters that admission uses may lag the admissions that change them by
up to two cycles and the returns by up to four, and decisions of frames whose
first beats fall within two cycles of each other do not see each other. A
frame within ``P`` maximum frames of a threshold may therefore be admitted or
dropped. The shared pool size default leaves a guard of ``P`` maximum frames
so that the buffer and descriptor pools cannot be exhausted by such a burst.
Software that enables lossless classes must lower ``SHARED_SIZE`` by the
headroom it expects to be used at once.

6.3 XOFF and XON
----------------

Priority group ``g`` of ingress port ``i`` drives ``xoff_tx[i][g]``, and a
group is lossless when class ``g`` is lossless in ``CLASS_CFG``. The XOFF point
of a group is ``max(1, min(PG_XOFF[g], free >> PG_DT[g]))`` and its XON level
is ``max(1, point - XON_HYST)``, both in cells. ``xoff_tx[i][g]`` of a
lossless group rises within 16 cycles of any of these:

* a frame of the group is admitted into headroom;
* ``shared_used[i][g]`` is at or above the XOFF point, whether the use rose
  or the point fell;
* any slice has fewer free descriptors than ``DESC_RESERVE``.

It falls, by level, only when ``headroom_used[i][g]`` is 0,
``shared_used[i][g]`` is below the XON level and every slice has at least
``DESC_RESERVE`` free descriptors. Because both levels are at least 1, a group
that holds no cells is never held in XOFF by its thresholds. ``xoff_tx`` of a
group that is not lossless is low, so XOFF falls within 16 cycles of a class
becoming lossy.

The headroom default of 420 cells covers about 1,100 cycles of 129-byte frames
at 100 Gb/s (0.315 cells per cycle) plus one maximum frame, which is the
XOFF delay, a MAC pause response of 1,024 cycles and the block's own latency.
It is the same in both builds, because it is set by the link and not by the
buffer. The reduced build can hold it for only a few lossless groups
(Section 6.5). The ``DESC_RESERVE`` default of 9,824 in the full build covers 16 ports
sending lossless 64-byte multicast to both ports of one slice for 1,100
cycles.

6.4 WRED and ECN
----------------

Every queue has an average depth ``avg[q]`` in cells with 8 fraction bits.
A sweep visits one queue per cycle in turn and sets
``avg[q] = avg[q] + (queue_cells[q] - avg[q]) >> WRED_WEIGHT``, so every queue
is updated once every ``8 P`` cycles. WRED applies to lossy frames in the
shared rule and is off for a class whose ``WRED_MAX[c]`` is 0. For a target
queue ``q`` of class ``c``:

* below ``WRED_MIN[c]`` the frame passes;
* at ``WRED_MAX[c]`` or above it is refused;
* between, it is refused with probability
  ``min(65535, (avg[q] - WRED_MIN[c]) x WRED_SLOPE[c]) / 65536``, the
  integer part of ``avg`` taken, against a 16-bit pseudo-random number drawn
  per decision.

The sweep visits queue ``k mod 8P`` in cycle ``k`` after reset and writes its
new average at the end of cycle ``k+2``. The threshold tests and the
probability of the queue lag that average by 2 cycles, so decisions from cycle
``k+5`` on use it. The tests against ``WRED_MIN[c]`` and ``WRED_MAX[c]`` are
repeated every cycle and follow a register change within 2 cycles, as the other
admission registers do. The probability is computed once per visit, in cycle
``k+3`` with ``WRED_MIN[c]`` and ``WRED_SLOPE[c]`` of that cycle, and is 0 for
an average below ``WRED_MIN[c]``. A change of either register therefore
reaches the probability of a queue at its next visit, 2 to ``8P + 1`` cycles
after it reaches admission.

When the class has ECN enabled in ``CLASS_CFG``, a target refused between
the thresholds is admitted and marked instead. A frame marked at any admitted
target carries the ECN mark on every beat of every copy, and is counted in
``Q_ECN_MARKED`` of each admitted target queue.

6.5 Limits of the reduced build
-------------------------------

The reduced build has 1,024 cells. Its reset values leave a guard of
``72 x 4 = 288`` cells and minimums of ``8 x 2 x 4 = 64`` cells, so the
shared pool is 672 cells and the three add up to the buffer. Headroom in use
is not part of this sum, so software that enables a lossless class must lower
``SHARED_SIZE`` by the headroom of its lossless senders (Section 6.2). The
limits below follow.

* **Lossless senders.** The headroom of one lossless group is
  ``PG_HEADROOM >> k`` cells for a sender at ``100 / 2^k`` Gb/s, 420 cells at
  100 Gb/s. The shared pool of 672 cells, lowered by the headroom of every
  lossless group, holds one group at 100 Gb/s (252 cells of shared pool
  left), three at 50 Gb/s (``3 x 210 = 630``) or six at 25 Gb/s
  (``6 x 105 = 630``). Two lossless groups at 100 Gb/s need 840 cells, more
  than the shared pool.
* **Lossless 9,216-byte frames.** A lossless group that has entered XOFF
  must still take the 72-cell frame that crossed the threshold and the frame
  its sender started before the pause took effect, so it needs at least
  ``2 x 72 = 144`` cells of headroom. Three such senders into one port need
  ``3 x 144 = 432`` cells, which leaves at most ``672 - 432 = 240`` cells of
  shared pool.

7 Multicast
===========

A frame with ``mcast`` set names a group by the index in ``dest`` bits 11:0
(bits above the table size are ignored). Its target set is the bitmap in
``MC_GROUP`` for that index, masked to the ``P`` ports. A frame without
``mcast`` whose bitmap has several bits set is replicated the same way. A
target set may include the ingress port of the frame, and a copy is then
sent back on it. The frame is stored once, and every admitted target port
receives one copy with the frame's bytes, in the order of Section 4.2. The
cells are freed after the last copy has been read.

A frame uses the group entry written by the last write whose response was
given before the frame's first beat was accepted. A write answered later may
or may not be seen by frames whose first beats were accepted within 8 cycles
before its response. A copy paused at one port never delays the copies at
other ports.

8 Errors
========

The table below gives the outcome of every error the block detects.

=============================================  ================================================  ==============================
Error                                          Outcome                                           Counted
=============================================  ================================================  ==============================
``err`` on the last beat                       Frame discarded, or ended with the error flag     ``RX_ERR`` (Section 4.4)
                                               when cut through, every copy at the length of
                                               Section 4.4
Byte count differs from ``len``                The same                                          ``RX_ERR``
Single-bit ECC error in a buffer word          Corrected, frame sent intact, logged              ``ECC_SBE_COUNT``, bit 0
Double-bit ECC error in a buffer word          Every copy that reads the cell is sent with the   ``ECC_DBE_COUNT``, bit 1,
                                               error flag on its last beat, logged               ``TX_ERR``
Egress underrun                                Frame ended at once with the error flag           ``TX_UNDERRUN``, ``TX_ERR``,
                                                                                                 bit 3
Lossless frame finds its headroom full         Dropped                                           ``PG_LOSSLESS_DROP``, bit 2
=============================================  ================================================  ==============================

An ECC error is reported once per read of a cell, for the first word of the
cell with an error, so a cell read by several copies is counted once per
copy. The bits named are those of ``INT_STATUS``.

9 Reset
=======

``rst_n`` is asserted asynchronously and released synchronously inside the
block by a two-stage synchronizer. The block is in reset while ``rst_n`` is
low and until the second rising edge of ``clk`` at which ``rst_n`` is high.
There is one clock domain, so this reset covers the whole block.

Reset clears all packets, queues, counters, free lists and reference counts,
and sets every register to its reset value. No RAM is initialized, and no RAM
word is read before it is written after reset. The multicast group table is
a RAM and is not reset, so software writes an entry before frames use it.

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
Write of a W1C register              OKAY        Bits written with 1 are cleared
Write of a watermark                 OKAY        Watermark set to the present value
Access to an unmapped address        SLVERR      Read data zero, write ignored
Address not a multiple of 4          SLVERR      Read data zero, write ignored
===================================  ==========  =====================================

A write and a read accepted in the same cycle are independent. A read of an
address written in the same cycle returns the value before the write. A read
may take up to 8 cycles to answer, and a group-table access up to 16.

10.2 Counters
-------------

Counters count every event, also events of many ports and queues in the same
cycle, and never wrap within one second at line rate. A counter read returns
the value after all events up to 4 cycles before the read address was
accepted. The 64-bit counters are read as two words. A read of the low word
captures the whole counter, and a read of the high word returns the high half
of the last captured counter, so software reads the low word first. Counters
reset to zero and are read-only.

10.3 Shadow registers and commit
--------------------------------

The registers marked S in the map are shadowed. A write changes the shadow
copy, a read returns the shadow copy, and the block keeps working with the
active copy until a write of 1 to ``COMMIT`` bit 0 copies every shadow
register into its active copy in one cycle. The copy is made at the rising
edge that ends the first cycle of the write response on B, which is the second
rising edge after the one at which the last of the write's address and data
was accepted. The other read-write registers take effect within 4 cycles of
their write response.

Each consumer applies the active copy at its next packet boundary: admission
at its next decision, the egress scheduler at its next choice, the egress and
the cut-through rule at the next frame start. No decision uses a mix of old
and new values.

The egress scheduler takes its first choice under the new copy in the cycle
that follows the copy, and that choice is presented to the queues one cycle
later. A choice taken in an earlier cycle, including one still in flight to
the queues when the copy is made, is never undone, and its packet leaves in
the order chosen. When the copy is made a port holds at most 6 packets that
were chosen and have not started (Section 5.3), so at most 7 frames chosen
under the old copy start at or after the edge of the copy: those 6 and one
that starts at that edge. One more such frame can start at the edge of
acceptance or the edge after it, because a frame lasts at least 2 beats, so
counted from the edge of acceptance the bound is 8.

10.4 Register map
-----------------

The registers are listed in the table below. Addresses are byte addresses.
``p`` is a port number, ``c`` a class, ``g`` a priority group, ``q = 8p + c``
a queue and ``m`` a group-table index, each from 0. Unused bits read as zero.
Counters marked 64 occupy two words, the low word at the address given.

==========================  ===================  ======  ====================================  =========================================
Name                        Address              Access  Reset                                 Fields
==========================  ===================  ======  ====================================  =========================================
``ID``                      0x0000               RO      0x44544D02                            Block identifier and version
``BUILD``                   0x0004               RO      ports, banks, rows                    7:0 ports, 15:8 banks, 31:16 rows per bank
``COMMIT``                  0x0008               RW      0                                     0 commit, reads as 0
``INT_STATUS``              0x000C               W1C     0                                     0 ECC single-bit, 1 ECC double-bit,
                                                                                               2 lossless drop, 3 underrun,
                                                                                               4 ECC log overflow
``INT_ENABLE``              0x0010               RW      0                                     Same bits. ``irq`` = OR of status AND enable
``FREE_CELLS``              0x0014               RO      banks x rows                          Free buffer cells
``ECC_SBE_COUNT``           0x0018               RO      0                                     Single-bit errors corrected
``ECC_DBE_COUNT``           0x001C               RO      0                                     Double-bit errors detected
``ECC_LOG_STATUS``          0x0020               RO      0                                     4:0 entries held, 31:16 entries lost
                                                                                               since the last pop of a full log
``ECC_LOG_ENTRY``           0x0024               RO      0                                     Oldest entry: 0 double, 5:1 word,
                                                                                               13:6 syndrome, 17:14 bank, 31:18 row
``ECC_LOG_POP``             0x0028               WO      0                                     Any write removes the oldest entry
``SHARED_WATERMARK``        0x0030               RO, WM  0                                     Highest ``shared_total`` since cleared
``SHARED_SIZE``             0x0040               RW, S   see below                             16:0 shared pool size in cells
``SLICE_DESC_LIMIT``        0x0044               RW, S   see below                             15:0 descriptors per slice, lossy
``XON_HYST``                0x0048               RW, S   32                                    15:0 cells
``EGR_CFG``                 0x004C               RW, S   0x33                                  3:0 ``EGR_LOW`` cells, 7:4 ``EGR_START``
                                                                                               cells
``WRED_WEIGHT``             0x0050               RW, S   4                                     3:0 averaging shift
``DESC_RESERVE``            0x0054               RW, S   see below                             15:0 descriptors
``PORT_DESC_LIMIT``         0x0058               RW, S   see below                             15:0 descriptors per port, lossy
``CLASS_CFG[c]``            0x0100 + 0x10 c      RW, S   0                                     0 lossless, 1 strict, 2 ECN enable
``QUANTUM[c]``              0x0104 + 0x10 c      RW, S   2048                                  15:0 DWRR quantum in bytes, at least 64
``QUEUE_DT[c]``             0x0108 + 0x10 c      RW, S   1                                     2:0 queue threshold shift
``PG_MIN[g]``               0x0200 + 0x10 g      RW, S   see below                             15:0 minimum cells per port
``PG_DT[g]``                0x0204 + 0x10 g      RW, S   1                                     2:0 shared threshold shift
``PG_XOFF[g]``              0x0208 + 0x10 g      RW, S   see below                             15:0 XOFF point in cells
``PG_HEADROOM[g]``          0x020C + 0x10 g      RW, S   420                                   15:0 headroom in cells at 100 Gb/s
``PORT_CFG[p]``             0x0400 + 0x10 p      RW, S   0                                     1:0 speed: 0 100G, 1 50G, 2 25G, 3 10G
``PORT_CT[p]``              0x0404 + 0x10 p      RW, S   0                                     P-1:0 cut-through toward each egress port
``PORT_CT_START[p]``        0x0408 + 0x10 p      RW, S   2                                     6:0 cut-through start cells
``WRED_MIN[c]``             0x0600 + 0x10 c      RW, S   0                                     15:0 cells
``WRED_MAX[c]``             0x0604 + 0x10 c      RW, S   0                                     15:0 cells, 0 turns WRED off
``WRED_SLOPE[c]``           0x0608 + 0x10 c      RW, S   0                                     15:0 probability per cell, 1/65536 units
``RX_PKTS[p]``              0x1000 + 0x40 p      RO, 64  0                                     Frames received
``RX_BYTES[p]``             0x1008 + 0x40 p      RO, 64  0                                     Bytes received
``RX_DROP[p]``              0x1010 + 0x40 p      RO, 64  0                                     Frames dropped at the first beat
``RX_ERR[p]``               0x1018 + 0x40 p      RO, 64  0                                     Frames discarded or flagged at the last
                                                                                               beat
``TX_PKTS[p]``              0x1020 + 0x40 p      RO, 64  0                                     Frames sent, with or without error flag
``TX_BYTES[p]``             0x1028 + 0x40 p      RO, 64  0                                     Bytes sent
``TX_ERR[p]``               0x1030 + 0x40 p      RO      0                                     Frames sent with the error flag
``TX_UNDERRUN[p]``          0x1034 + 0x40 p      RO      0                                     Frames ended by an underrun
``TX_DISCARD[p]``           0x1038 + 0x40 p      RO      0                                     Cut-through copies discarded before start
``Q_DEPTH[q]``              0x2000 + 0x40 q      RO      0                                     Cells charged to queue ``q``
``Q_WATERMARK[q]``          0x2004 + 0x40 q      RO, WM  0                                     Highest ``Q_DEPTH`` since cleared
``Q_ENQ_PKTS[q]``           0x2008 + 0x40 q      RO, 64  0                                     Copies enqueued
``Q_ENQ_BYTES[q]``          0x2010 + 0x40 q      RO, 64  0                                     Their declared lengths (``len``)
``Q_DEQ_PKTS[q]``           0x2018 + 0x40 q      RO, 64  0                                     Copies dequeued
``Q_DEQ_BYTES[q]``          0x2020 + 0x40 q      RO, 64  0                                     Their declared lengths (``len``)
``Q_DROP_SHARED[q]``        0x2028 + 0x40 q      RO      0                                     Refused by the group's shared test
``Q_DROP_QUEUE[q]``         0x202C + 0x40 q      RO      0                                     Refused by the queue threshold
``Q_DROP_DESC[q]``          0x2030 + 0x40 q      RO      0                                     Refused by a descriptor limit
``Q_DROP_WRED[q]``          0x2034 + 0x40 q      RO      0                                     Refused by WRED
``Q_DROP_LOSSLESS[q]``      0x2038 + 0x40 q      RO      0                                     Lossless, headroom full
``Q_ECN_MARKED[q]``         0x203C + 0x40 q      RO      0                                     Admitted with the ECN mark
``PG_WATERMARK[p][g]``      0x4000 + 0x20p + 4g  RO, WM  0                                     Highest sum of minimum, shared and
                                                                                               headroom use
``PG_HR_WATERMARK[p][g]``   0x4200 + 0x20p + 4g  RO, WM  0                                     Highest headroom use
``PG_LOSSLESS_DROP[p][g]``  0x4400 + 0x20p + 4g  RO      0                                     Lossless frames dropped
``MC_GROUP[m]``             0x8000 + 4 m         RW      not reset                             P-1:0 target ports
``CLASS_MAX_RATE[p][c]``    0xC000 + 0x100 p     RW, S   0                                     31:0 bytes per cycle x 2**20, 0 off
                            + 0x10 c
``CLASS_MAX_BURST[p][c]``   0xC004 + 0x100 p     RW, S   16384                                 15:0 bytes
                            + 0x10 c
``CLASS_MIN_RATE[p][c]``    0xC008 + 0x100 p     RW, S   0                                     31:0 bytes per cycle x 2**20, 0 off
                            + 0x10 c
``CLASS_MIN_BURST[p][c]``   0xC00C + 0x100 p     RW, S   16384                                 15:0 bytes
                            + 0x10 c
``PORT_MAX_RATE[p]``        0xC080 + 0x100 p     RW, S   0                                     31:0 bytes per cycle x 2**20, 0 off
``PORT_MAX_BURST[p]``       0xC084 + 0x100 p     RW, S   16384                                 15:0 bytes
``PORT_MIN_RATE[p]``        0xC088 + 0x100 p     RW, S   0                                     31:0 bytes per cycle x 2**20, 0 off
``PORT_MIN_BURST[p]``       0xC08C + 0x100 p     RW, S   16384                                 15:0 bytes
==========================  ===================  ======  ====================================  =========================================

The build-dependent reset values are given in the table below. The values
that divide the buffer scale with the cells per port ``C = banks x rows / P``
(2,048 in the full build, 256 in the reduced build), so both builds use their
buffers in the same proportions. The guard of ``72 P`` cells in
``SHARED_SIZE`` is set by the largest frame and the number of ports (Section
6.2), and ``PG_HEADROOM`` by the link delay (Section 6.3), so neither is
scaled. ``L`` is the number of lanes (8) and ``D`` the descriptors per lane.
Divisions round down.

=====================  ==========================================  ==========  =============
Register               Reset value                                 Full build  Reduced build
=====================  ==========================================  ==========  =============
``PG_MIN[g]``          ``16 C / 2048``                             16          2
``PG_XOFF[g]``         ``1024 C / 2048``                           1,024       128
``SHARED_SIZE``        ``banks x rows - 72 P - 8 P x PG_MIN``      29,568      672
``DESC_RESERVE``       ``min(614 P, 3 L (D - 16) / 4)``            9,824       288
``SLICE_DESC_LIMIT``   ``L (D - 16) - DESC_RESERVE``               6,432       96
``PORT_DESC_LIMIT``    ``SLICE_DESC_LIMIT / 2``                    3,216       48
=====================  ==========================================  ==========  =============

The port registers at 0x0400 and the registers at 0x1000 and up exist for
the ports, queues and group-table entries of the build only, and the rest of
those ranges is unmapped.
``TX_BYTES`` counts the set ``tkeep`` bits of the beats transferred on
``m_axis``, so a frame sent with the error flag adds the bytes it was sent
with, the 32 bytes of an underrun's extra beat included. A
watermark (WM) is set to the present value of its quantity by any write.
``ECC_LOG_ENTRY`` reads zero while the log is empty. The log holds 16 entries,
an error reported while it is full is lost, counted in ``ECC_LOG_STATUS`` and
sets interrupt bit 4, and the lost count clears when an entry is popped from a
full log.

11 Invariants
=============

The following hold in every cycle, and the testbench checks them:

* the free cells plus the cells allocated to packets equal banks times rows;
* no cell is allocated to two packets at once;
* every multicast packet's reference count reaches zero exactly once, and its
  cells are freed once, after its last copy has been read;
* after all traffic has left and all frames have been counted, ``FREE_CELLS``
  equals banks times rows and every ``Q_DEPTH`` is zero.

12 Latency
==========

A store-and-forward frame is enqueued within 8 cycles of its last beat being
accepted or 5 cycles of its admission decision, whichever is later. The
decision is taken 7 cycles after the first beat is accepted. The cut-through
first-beat latency is given in Section 4.4.
