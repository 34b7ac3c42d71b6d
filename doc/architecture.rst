=========================================
Debrecen-TM Architecture
=========================================

1 Design
========

Debrecen-TM stores frames of ``P`` ingress ports in a shared buffer of 128-byte
cells and sends them to ``P`` egress ports. The buffer is a quasi-shared output
buffer as described in "Quasi-Shared Output Buffer Switch" (Section 2). Every
ingress port has its own write path to every bank. A distributor places each
cell in the least-occupied bank whose write port is free in that cycle, and the
schedulers see only the packet descriptor with the address of its first cell.
Because ``banks >= ports``, every ingress port finds a free bank write port in
every cycle, and the arrangement is tested against the ideal output-queued
switch with FIFO queues.

The units and the main paths between them are shown below.

.. code-block:: text

   s_axis[P] -> ingress[P] --header--> replicator --request--> admission
                  |   ^                    |                       |
                  |   +------------ decision ----------------------+
                  | cells, write requests  | enqueue streams
                  v                        v
             distributor --rows--> buffer  queue manager[P/2] (lanes, descriptor pools)
                  ^  \--pointers--> link memory (next-cell RAMs, free walker)
                  |                        |  queue state, dequeue
                  | frees                  v
             read scheduler <--reads-- egress[P] <-- egress scheduler[P]
                                           |
                                           +--> m_axis[P]

The block runs on one clock. ``rst_n`` is synchronized by ``dtm_reset_sync``
and the synchronized reset drives the asynchronous reset of every flop,
except those of the control shadow registers, which are reset through one
more flop (Section 4.11). The synchronizer also has one copy of its last
stage per ingress port and one for control (``ready_rst_n``). These copies
release at the same edge as ``rst_n`` and gate ``s_axis_tready`` and the
AXI4-Lite ready outputs, so no chip output path passes through the reset
tree.

2 Configuration and shared definitions
======================================

All sizes come from one configuration struct, ``dtm_pkg::cfg_t``, passed to the
top level as the parameter ``CFG``. The two builds are given in the table
below.

==========================  ==========  ============
Field                       Full build  Reduced build
==========================  ==========  ============
``ports``                   16          4
``banks``                   16          4
``bank_rows``               2,048       256
``mc_groups``               4,096       256
``slice_lanes``             8           8
``lane_descs``              2,048       64
==========================  ==========  ============

Fixed sizes are constants of ``dtm_pkg``: a beat of 32 bytes, a cell of four
beats (128 bytes, ``CELL_W`` = 1,024 bits), eight classes and eight priority
groups, a largest frame of 9,216 bytes (72 cells).

The types that pass between units are declared in ``dtm_types.svh``, which
the top level includes after ``CFG`` and hands to every unit as type
parameters. A unit refers to the fields of its type parameters by name and
computes the widths it needs from ``CFG`` with the functions of ``dtm_pkg``.

A cell is addressed by ``cell_id_t`` = ``{bank, row}``. A packet is identified
by the address of its first cell. Ports form ``P/2`` slices, slice ``s``
holding ports ``2s`` and ``2s+1``. Queue ``q = 8p + c`` belongs to egress
port ``p`` and class ``c``.

The shared wrappers are listed below.

=====================  =====================================================
Module                 Function
=====================  =====================================================
``dtm_ram_1r1w``       One write port and one synchronous read port. Read
                       data is valid the cycle after ``rd_en``. A read of the
                       address written in the same cycle returns the old word.
                       No reset, random contents in simulation.
``dtm_fifo``           First-word-fall-through FIFO in flops, payload type
                       ``T``. With ``EARLY_WRITE`` the free entry at the
                       write pointer takes ``push_data`` in every cycle and
                       ``push`` moves only the pointer. A push is then allowed
                       only when the FIFO is not full.
``dtm_rr_arb``         Round-robin arbiter, one-hot grant, pointer advanced by
                       ``advance``.
``dtm_reset_sync``     Reset synchronizer, asynchronous assertion.
=====================  =====================================================

3 Timing of the main paths
==========================

The cycle numbers below are counted from the cycle named in the first column.
They are fixed, and every unit relies on them.

===================================  ========================================================
Event                                Consequence
===================================  ========================================================
First beat accepted at ``t``         ``hdr_valid`` at ``t+1``, ``adm_req_valid`` at ``t+3`` or
                                     ``t+4``, ``adm_rsp_valid`` at ``t+7`` or ``t+8``
Write grant (``wr_gnt``) at ``t``    ``bank_wr`` and ``link_wr`` at ``t``. The buffer samples
                                     the port's ``cell_data`` at ``t``. The row is written in
                                     ``t+2`` and the pointer in ``t`` or ``t+1``. The cell
                                     counts as committed from ``t``.
Read grant (``rd_gnt``) at ``t``     ``bank_rd`` at ``t+1``. Pointer at the egress
                                     (``ptr_ret``) at ``t+3``. Data at the egress
                                     (``rd_data``) at ``t+5``. A freed row reaches the
                                     distributor with ``bank_rd`` at ``t+1``.
Stream head copy taken by a slice    ``stream_ack`` at ``t``. From ``t+1`` the stream shows
at ``t``                             the remaining copies, or its next entry if none
                                     remain. A copy placed in a lane at ``t`` is pushed at
                                     ``t+1``, and ``q_ready`` of an empty queue rises at
                                     ``t+5``.
Dequeue (``deq_valid``) at ``t``     ``deq_desc_valid`` at ``t+1``. ``q_ready`` and
                                     ``q_len`` describe the new head from ``t+1``.
===================================  ========================================================

A cell committed at ``t`` may be read from a read grant at ``t+2`` on, because
its row is written in ``t+2`` and a read granted at ``t+2`` reads the RAM in
``t+3``. A row freed by a read grant at ``t`` cannot be written again before
``t+4``, after its read. A read of a packet follows its chain with a loop of
4 cycles: grant at ``t``, ``bank_rd`` at ``t+1``, pointer RAM read, ``ptr_ret``
at ``t+3``, new request registered at ``t+4`` and granted in that cycle.

3.1 Clock and unit budgets
--------------------------

The clock period is 1,876 ps (533 MHz) on ASAP7 RVT cells at the slow corner,
with 50 ps of clock uncertainty and a load of 2 fF on every unit output.
``make synth`` synthesizes every unit of the full build on its own, with its
hierarchy kept, and times it with OpenSTA. A unit that is instantiated more
than once is synthesized once, from its first instance, and the top level is
counted as the sum of its units. The top level itself holds only wires and the
reset synchronizer.

A path between two units is cut at the unit port and timed once, in the unit
that receives it. Every output of a unit is given the latest arrival found on
it, and that arrival plus 50 ps of wire becomes the input delay of the port it
drives, found from the connections of ``dtm_top``. The arrivals are carried
from unit to unit until no input delay moves by more than 1 ps, so a path that
passes unregistered through several units is timed over all of them. The
delays are given in the table below.

=============================================  ========================================
Port                                           Delay
=============================================  ========================================
Input driven by a unit output                  Input delay: arrival at that output plus
                                               50 ps
Chip input, or input driven by the reset       Input delay 150 ps
synchronizer (``ready_rst_n``)
``rst_n``                                      Input delay 469 ps, the budget of the
                                               top-level reset tree
Output to another unit                         None, timed in the receiver
Chip output                                    Output delay 938 ps
=============================================  ========================================

``rst_n`` is timed as data, and only its recovery and removal checks are
left to the timing after placement, because the reset nets of the
synthesized units are unbuffered. A path from ``rst_n`` to a data pin or a
unit output is a defect, and ``make synth`` fails on it.

An output is registered when only buffers or inverters lie between it and a
flop. Such an output arrives about 100 ps after the edge, so the receiver has
almost the whole cycle. The port tables of Section 4 mark every registered
output with "reg". An output without the mark may pass logic after its flops,
or logic from the unit's inputs, and its receiver then gets less of the cycle.
``make synth`` lists the kind of every output bit of every unit, and a bit that
is synthesized with logic behind a "reg" mark is a defect of the unit.

A RAM wrapper of more than 4,096 bits is a macro and is kept as a black box.
Its read data leaves 218 ps after the clock edge, and its address, data and
enables must arrive 50 ps before the edge. These are the figures of the ASAP7
``fakeram7`` macros. Those models have one corner only, so the same figures
are used at the slow corner. A smaller RAM wrapper is built from flops.

4 Units
=======

Every unit takes ``clk``, ``rst_n`` (the synchronized reset), the parameter
``CFG`` and the type parameters it needs, and the ingress and control also
take ``ready_rst_n``. Types are named as in ``dtm_types.svh``.
Arrays are unpacked and indexed by port, bank, slice or lane. In the tables,
"reg" marks an output that comes straight from a flop.

4.1 Ingress (``dtm_ingress``, one per port)
-------------------------------------------

The ingress takes frames from its AXI4-Stream port, asks for an admission
decision at the first beat, assembles admitted beats into cells, writes them
through the distributor, links them into a chain and enqueues the packet into
its ordered enqueue stream. A store-and-forward packet is enqueued when its
last cell is committed and a cut-through packet when its first cell is
committed. The ports are listed in the table below.

============================  ====  ================== ==================================================
Port                          Dir   Type               Function
============================  ====  ================== ==================================================
``s_axis_*``                  in    see interface      AXI4-Stream slave of the port
``hdr_valid``, ``hdr``        out   ``hdr_req_t``      reg. One per frame, the cycle after its first beat
``adm_rsp_valid``,            in    ``adm_rsp_t``      Decision, one per ``hdr_valid``, in order, 6
``adm_rsp``                                            cycles after it and never more than
                                                       ``ADM_LAT_MAX`` (8)
``wr_req_valid``, ``wr_req``  out   ``wr_req_t``       reg. Head cell wants a row. Held until granted
``cell_data``                 out   ``cell_t``         reg. Head cell data and tag, stable while requested
``wr_gnt_valid``,             in    ``cell_id_t``      Grant of one row for the head cell
``wr_gnt_cell``
``progress``                  out   ``progress_t``     reg. Packet being written and its committed cells
``enq_valid``, ``enq_req``,   out,  ``enq_req_t``      Enqueue stream toward the replicator
``enq_ready``                 in
``walk_valid``,               out,  ``walk_job_t``     Chain discard job toward the free walker
``walk_job``, ``walk_ready``  in
``single_valid``,             out   ``walk_job_t``     reg. One-cell discard, the cycle after the
``single_job``                                         grant of its cell, taken without a handshake
``charge_ret``                out   ``charge_ret_t``   reg. Returns to admission
``rx_event``                  out   ``port_event_t``   reg. Frame received, per frame at its last beat
``cfg``                       in    ``rt_cfg_t``       Run-time configuration (not read)
============================  ====  ================== ==================================================

The ingress contains two blocks connected by name. ``dtm_ingress_intake``
takes the beats, sends the header and keeps the staging buffer with the frame
information and decision FIFOs. ``dtm_ingress_cells`` drains the staging
buffer into cells and holds the cell queue, the write request, the grant
handling and the enqueue and walk FIFOs.

The sideband is captured at the first beat and sent as ``hdr``. Beats wait in
a staging buffer of 16 beats until their frame's decision arrives. Decisions
are queued in order as they come, so a latency that varies from frame to frame
is absorbed, and ``s_axis_tready`` stays high at back-to-back 64-byte frames
with the longest decision latency. A dropped frame's beats are popped and
discarded. An admitted frame's beats are packed four to a cell (the last cell
partial, unused bytes undefined), up to two beats per cycle, and cells wait in
a cell queue of 2 cells for their grant.

A cell is built in the cycle its final beat leaves staging, so its tag holds
everything known at that beat. The error flag and byte count of a frame's last
beat therefore always reach the tag of the last cell, also when that beat is
the one that completes the cell.

A finished cell goes straight to the write request when the cell queue is
empty and the request is free. Otherwise it enters the queue, which it can do
only when an entry is free at the start of the cycle, because the grant and
the room of the enqueue and walk FIFOs arrive too late to decide the drain of
staging. Grants are at least 2 cycles apart, so the queue refills between
them.

The write request carries the fields below. The distributor copies
``first``, ``last``, ``mcast`` and ``copies`` into ``bank_wr`` with the grant.

==============  ======================================================================
Field           Value
==============  ======================================================================
``prev_valid``  Set for every cell but the first of a packet
``prev``        The previous cell of the packet, whose next-cell pointer is written
                with the grant
``first``       First cell of the packet
``last``        Last cell written for the packet, also the last written cell of a
                frame that was cut or ended short
``mcast``       The decision admitted more than one target
``ct``          The frame is cut through, for the spreading rule (Section 4.4)
``copies``      Number of admitted targets
==============  ======================================================================

The ingress never requests more cells than ``n = ceil(len/128)``, the
reservation. A frame longer than ``len`` is cut at ``n`` cells and treated as
errored. A cell takes its place at the head of the request only when the
enqueue or walk job it will cause has room in its 2-entry FIFO, so a grant
never waits on a downstream handshake.

A discarded frame of one written cell does not enter the walk FIFO. Its job
leaves on ``single_valid`` and ``single_job`` in the cycle after the grant of
that cell, and the free walker takes it in that cycle (Section 4.6). The walk
FIFO therefore holds only chain jobs (two cells or more), and it is full only
while its head chain job waits for the walker. This is asserted at the end of
``dtm_ingress_cells``.

The enqueue request holds the descriptor and the admitted targets. Its fields
depend on the mode of the frame, which comes with the decision
(``adm_rsp.ct``), as listed below.

==============  ===================================  ===================================
Field           Store-and-forward                    Cut-through
==============  ===================================  ===================================
Enqueued        With the grant of the last cell      With the grant of the first cell
``head``        First cell                           First cell
``cells``       Cells written                        Cells reserved
``len``         Declared length                      Declared length
``mcast``       More than one admitted target        More than one admitted target
``ct``          0                                    1
``ecn``         From the decision                    From the decision
==============  ===================================  ===================================

Because both modes enqueue with a grant and cells are granted in order, the
enqueue stream of a port keeps the arrival order of its frames. A frame is
errored when ``err`` is set on its last beat, its byte count differs from
``len`` or it is cut. Its last written cell carries ``tag.last`` and
``tag.err``. The end of a frame is handled as follows:

* store-and-forward, good: enqueued. If fewer cells were written than reserved,
  a ``charge_ret`` with ``buf_cells`` = ``queue_cells`` = reserved less written
  and ``desc`` = 0;
* store-and-forward, errored: not enqueued. A ``walk_job`` for the written
  cells (``single_job`` for one cell) and a ``charge_ret`` with ``buf_cells`` = reserved less written,
  ``queue_cells`` = reserved and ``desc`` = 1, for every admitted target;
* cut-through, good or errored: already enqueued, so no walk job. Any unused
  reservation is returned as for a good stored frame, with ``desc`` = 0.

``progress`` names the packet whose cells are being written by its packet ID
(``head``), with the number of its cells committed and whether its last cell
is committed. It is loaded in the cycle of each grant, so it shows a commit from
the following cycle, and it holds until the next packet's first cell is
granted. ``valid`` is set by the first grant after reset. ``age`` counts the
cycles since the grant of the packet's first cell. It is 0 in the cycle after
that grant, rises by one in every cycle and saturates at 511
(``PROGRESS_AGE_W`` = 9 bits).

4.2 Multicast replicator (``dtm_replicator``, ``dtm_replicator_port``)
-----------------------------------------------------------------------

The replicator resolves the target set of every header, decides whether the
frame is cut through, and keeps one ordered enqueue stream per ingress port.
A header with ``mcast`` = 0 takes its ``dest`` bitmap masked to the ``P``
ports. A header with ``mcast`` = 1 reads the group table entry named by
``dest`` bits ``GroupW-1:0``, so index bits above the table size are ignored.
The ports are listed below.

==============================  ====  ===============  ==================================================
Port                            Dir   Type             Function
==============================  ====  ===============  ==================================================
``hdr_valid[P]``, ``hdr[P]``    in    ``hdr_req_t``    Headers from the ingresses
``adm_req_valid[P]``,           out   ``adm_req_t``    reg. 2 cycles after ``hdr_valid``, in order per
``adm_req[P]``                                         port. ``targets`` = the resolved target set,
                                                       ``mcast`` = more than one target, ``ct`` = cut
                                                       through, ``bad_len`` when ``len`` is 0 or above
                                                       9,216
``enq_valid[P]``,               in,   ``enq_req_t``    Enqueue streams from the ingresses. ``enq_ready``
``enq_req[P]``,                 out                    is high while the stream FIFO (4 deep) has room
``enq_ready[P]``
``stream_valid[P]``,            out   ``enq_req_t``    reg. Head of each stream with the targets whose
``stream_head[P]``                                     copies are still to be accepted
``stream_ack[P]``               in    ``port_mask_t``  Copies taken this cycle, one bit per target
                                                       port, from the slices
``gt_req_valid``, ``gt_req``    in    ``gt_req_t``     Group table write or read from control
``gt_rsp_valid``, ``gt_rsp``    out   ``port_mask_t``  reg. Entry read, 3 cycles after the read request
``cfg``                         in    ``rt_cfg_t``     ``pair_ct`` and ``port_speed``
==============================  ====  ===============  ==================================================

The group table holds ``mc_groups`` entries of ``P`` bits. It is kept in
``P + 1`` replicas behind ``dtm_ram_1r1w``. Replica ``p`` serves the headers
of port ``p`` (one ``dtm_replicator_port`` each), and the last replica serves
control reads only, because a port can send a group header in every cycle. A
write from control is registered and goes to every replica in the next cycle,
in parallel with any header read. The cycles of a table access are given in
the table below, counted from the cycle of ``gt_req_valid``.

==================================  ====================================================
Access at ``t``                     Effect
==================================  ====================================================
Write                               Entry written at the end of ``t+1``. Header reads
                                    issued from ``t+2`` on return the new entry
Read                                ``gt_rsp_valid`` and ``gt_rsp`` at ``t+3``. A read
                                    issued in the cycle after a write of the same entry
                                    returns the new entry
==================================  ====================================================

A header with ``mcast`` = 1 reads its port's replica in the cycle of its
``hdr_valid``. The header is registered in the same cycle and resolved in the
next from the replica output, and its request is registered from the
resolution, so every request follows its header by exactly 2 cycles. Headers
that need no read take the same pipeline. Every group header is therefore
resolved from its own table entry, also for one-beat frames sent back to back
on every port, and ``dtm_replicator_port`` asserts that no group header is
resolved without the table read of its index in the cycle before.

A frame is cut through when its target set is not empty and every target
``p`` has ``pair_ct[src][p]`` set and ``port_speed[src] <= port_speed[p]``.
This table of pairs is registered from ``cfg`` every cycle, so a header uses
the settings of the cycle in which its first beat was accepted.

A stream's head stays until every copy has been acknowledged, whatever the
number of targets, and a target equal to the ingress port is handled like
any other. A copy acknowledged in cycle ``t`` leaves the target mask at the end
of ``t``, so a slice never sees a copy it has acknowledged. When the last copy
of a head is acknowledged, the next entry is shown in the following cycle, and
a stream can give up one head per cycle.

4.2.1 Reference counts (``dtm_mc_refcount``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dtm_mc_refcount`` counts the copies of every multicast packet still to be
read and sends the packet to the free walker after the last one. The count of
a packet is held at its packet ID, in one ``dtm_ram_1r1w`` per bank of
``Rows`` words of ``PortW + 1`` bits (5 bits in the full build). Its ports are
listed below.

=============================  ====  ================  ==================================================
Port                           Dir   Type              Function
=============================  ====  ================  ==================================================
``bank_wr[Banks]``             in    ``bank_wr_t``     With ``valid``, ``first`` and ``mcast``, sets the
                                                       count of ``row`` to ``copies``
``mc_done_valid[P]``,          in,   ``walk_job_t``    A copy has read its last cell. ``mc_done_ready``
``mc_done[P]``,                out                     is room in a 2-entry input FIFO and does not
``mc_done_ready[P]``                                   depend on ``mc_done_valid``
``rel_valid[Banks]``,          out,  ``walk_job_t``    Release job of a packet whose count reached
``rel_job[Banks]``,            in                      zero, on the bank of its packet ID, held until
``rel_ready[Banks]``                                   ``rel_ready``, from a 4-entry FIFO
=============================  ====  ================  ==================================================

A count is set only from ``bank_wr`` and is never initialised otherwise. A
set always names a freshly allocated row, so it never meets a decrement of
the same row.

Each bank runs one decrement per cycle through three stages: choice, RAM read
and write back. In the choice stage the bank picks one input head of its bank
round robin, and takes with it every other input head that names the same
packet ID, so completions of one packet from many ports in one cycle cost one
decrement of their number. The heads are compared pairwise ahead of the
choice. In the write-back stage the new count is written and, when it is
zero, the job of the chosen completion is pushed into the bank's release
FIFO. A read issued in the cycle of a write to the same row returns the old
count, so the written count is passed to the next decrement of the bank
instead of the RAM output.

A set has the write port of its bank. A decrement in the write-back stage in
that cycle, or while the release FIFO is full, waits with its count in flops
and holds the stages behind it. The cycles of one packet are given in the
table below.

==========================================  =============================================
Event at ``t``                              Consequence
==========================================  =============================================
Set on ``bank_wr``                          Count written at the end of ``t``
Last completion taken (``mc_done_valid``    Release job on ``rel_valid`` at ``t+4`` at the
and ``mc_done_ready``)                      earliest
==========================================  =============================================

The unit keeps up with every port completing one copy every 3 cycles when
packet IDs are spread over the banks, and with all ports completing copies of
one packet in the same cycle. A bank whose packets are completed by many
ports at once serves one packet per cycle and holds the other completions at
their inputs.

The assertions check that a set names a row without a live count and carries
2 to ``P`` copies, that no decrement reaches a row without a live count or
takes a count below zero, that a count is released once per set, that a set
never names the row in the write-back stage, and the valid and ready rules
of ``mc_done`` and ``rel_job``. A simulation-only bit per row marks the
counts that are live.

4.3 Admission (``dtm_admission``)
---------------------------------

Admission implements Section 6 of the interface specification. It has one
decider per ingress port (``dtm_admission_decider``), one counter block
(``dtm_admission_counters``), one WRED block (``dtm_admission_wred``) and one
flow-control block (``dtm_admission_xoff``). Its ports are listed below.

=============================  ====  ================  ==================================================
Port                           Dir   Type              Function
=============================  ====  ================  ==================================================
``adm_req_valid[P]``,          in    ``adm_req_t``     Requests from the replicator. ``src`` must equal
``adm_req[P]``                                         the port index
``adm_rsp_valid[P]``,          out   ``adm_rsp_t``     reg. Exactly 4 cycles after the request.
``adm_rsp[P]``                                         ``targets`` = the admitted targets, ``ecn`` = the
                                                       frame's mark, ``ct`` copied from the request
``release_cell[Banks]``        in    ``release_t``     One freed or read cell per bank and cycle
``wk_free_valid[Banks]``,      in    ``rd_req_t``      One-cell discard free of the walker, one per
``wk_free[Banks]``                                     bank and cycle. Returns one buffer cell of
                                                       ``src`` and ``pg``
``rel_free_valid[Banks]``,     in    ``rd_req_t``      One-cell release free of the walker, one per
``rel_free[Banks]``                                    bank and cycle. Returns one buffer cell of
                                                       ``src`` and ``pg``
``charge_ret[P]``              in    ``charge_ret_t``  Returns from the ingresses, ``src`` equal to the
                                                       port index
``deq_valid[P]``               in    logic             A descriptor left a queue of port ``p``
``adm_event[P]``               out   ``adm_event_t``   reg. One per decided frame, in the cycle of its
                                                       response
``queue_cells[Queues]``        out   ``CellCountW``    reg. Per-queue cell counters
``pg_usage[P][8]``             out   ``pg_usage_t``    reg. ``used`` = minimum, shared and headroom use
                                                       of the group, ``headroom`` = its headroom use
``shared_used_total``          out   ``CellCountW``    reg. ``shared_total``
``xoff[P]``                    out   ``[8]``           reg. ``xoff_tx`` of each group
``cfg``                        in    ``rt_cfg_t``      Run-time configuration
=============================  ====  ================  ==================================================

4.3.1 Decision
~~~~~~~~~~~~~~

A request accepted at ``t`` waits in the decider for three cycles and is
decided in ``t+3`` against the counters of that cycle. The response, the
admission event and the charge toward the counters are registered together
and appear at ``t+4``. The decision applies the rules of the specification
in order: minimum, shared pool, headroom for lossless frames, drop. A frame
whose length is bad or whose target set is empty is dropped from the request
alone, with ``DROP_LENGTH`` or ``DROP_EMPTY`` and an empty ``refused`` mask.

A lossy frame in the shared pool is checked per target port ``p`` against
``queue_cells[8p+c]``, the slice and port descriptor limits and WRED. The
admitted mask is the set of targets that pass every check, so a copy refused
by one queue does not drop the others, and a frame with no target left is
dropped. The reason in ``adm_event`` is ``DROP_QUEUE`` when any refused
target failed its queue threshold, otherwise ``DROP_DESC`` when any failed a
descriptor limit, otherwise ``DROP_WRED``. The masks ``refused_desc`` and
``refused_wred`` name the targets refused by a descriptor limit or by WRED,
so the queue counters count every target under its own first failed check. A lossy frame that fails the shared test is refused
at every target with ``DROP_SHARED``, and a lossless frame whose headroom is
full with ``DROP_LOSSLESS``. ``adm_rsp.reason`` is ``DROP_NONE`` for an
admitted frame, also when some of its targets were refused.

The charge names the pool (minimum, shared or headroom), the group, the
class, the admitted targets and the cell count. A multicast frame charges its
group once, and each admitted target its queue, its slice and its port.

4.3.2 Counters
~~~~~~~~~~~~~~

The counters are updated in two stages. Stage A forms the sum of every
event for each counter: a group takes the end-of-packet return of its own
ingress port, the bank releases that name it and its count of walker frees,
a queue, port or slice takes terms from all 16 deciders and all 16 ingress
returns. A port's charge is registered once in stage A and split by group in
stage B, because a port admits one frame per cycle. The read scheduler grants
a port at most one cell per cycle, so the bank releases of one cycle read at
most one cell for each port, and a queue takes one read term instead of one
per bank. This is asserted in the counter block. Every stage-A sum, and the
count of walker frees, is a carry-save tree of full adders that ends in one
add, with a subtracted term entered as its complement, so its depth grows
with the logarithm of its terms whatever the mapper does. Stage B adds the
sums to the counters.

A walker free (``wk_free`` or ``rel_free``) returns one buffer cell of its
``src`` and ``pg``, as a release with ``buf_cell`` set and ``queue_cell``
clear does, and never a queue cell. A bank offers ``rel_free`` only in cycles
in which its ``release_cell`` frees no cell, so a bank still frees at most
two buffer cells per cycle. The walker frees of a cycle are counted per group
in a registered stage ahead of stage A, and the count enters the group sum as
a flop output. This keeps the walker's compares and count off the paths from ``charge_ret`` and
``release_cell``, which include the unit's worst path. A walker free
therefore reaches the counters one cycle after a release of the same cycle.

For a group, the returns are credited to headroom first, then to shared use,
then to the minimum, after the admits of the same cycle. The returns of one
cycle (one end-of-packet return, a release per bank and up to two walker
frees per bank) are fewer than 2^8 cells, so a pool that they empty held fewer than 2^8 cells.
Whether headroom and shared use are emptied is therefore found from the low
8 bits of those counters, and every counter then takes one wide add of a
narrow signed step. The slice counter is kept as its own register
and always equals the sum of its two port counters.

The lags seen by a decision are given below.

=============================================  ========================================
Event                                          First decision that sees it
=============================================  ========================================
Decision in cycle ``d``                        Decision in ``d+3`` (group, queue and
                                               descriptor counters and thresholds)
Release, return or dequeue in cycle ``r``      ``r+2`` for the counters, ``r+4`` for the
                                               dynamic thresholds
Walker free in cycle ``w``                     ``w+3`` for the counters, ``w+5`` for the
                                               dynamic thresholds
Register change in cycle ``k``                 ``k+2``, all fields together
=============================================  ========================================

The dynamic thresholds ``free >> PG_DT[g]`` and ``free >> QUEUE_DT[c]`` are
registered from the pool total, which adds the shared admits of the last two
cycles to the sum of the group counters, so that admits reach the thresholds
as early as the counters. The shared use is summed per port in one stage,
and ``free`` is formed in the next from ``SHARED_SIZE`` less the port sums and
the two admit terms in one adder, so the threshold stage holds one carry
chain ahead of the shift. The total reported on ``shared_used_total`` is the sum of the
group counters alone, so admits and returns reach it with the same lag of 3
cycles.

The admission registers are copied twice in the unit. The counter block
registers its thresholds from the first copy, and the deciders read the
second, which keeps every decision on one configuration.

4.3.3 WRED and ECN
~~~~~~~~~~~~~~~~~~

The averages are kept in flops, ``CellCountW + 8`` bits per queue. A sweep
visits queue ``k mod 8P`` in cycle ``k`` after reset over three stages: it
samples ``queue_cells`` and the old average, forms
``(queue_cells << 8 - avg) >>> WRED_WEIGHT`` with an arithmetic shift, and
writes the sum back. Consecutive stages hold different queues, so no bypass
is needed.

The band and drop flags of every queue are computed in two stages every
cycle. The first compares the integer part of the average with ``WRED_MIN``
and ``WRED_MAX`` of its class, the second registers the result toward the
deciders. A class whose ``WRED_MAX`` is 0 passes.

The probability is computed in the sweep, because a queue's average changes
only when the sweep writes it. The new average of the write-back stage is
registered, the next stage registers its excess over ``WRED_MIN`` (0 below
it) with the class's ``WRED_SLOPE``, and the last stage multiplies the two,
saturates the product at 65,535 and writes it into the queue's probability
register. When both the excess and the slope are 256 or more the product
saturates anyway, so the one multiplier is 8 x 16. The probability is
written in the same cycle as the flags of the new average, 2 cycles after
the average. The probabilities (16 bits per queue, 2,048 bits in the full
build) are kept in flops, below the 4,096-bit size for a RAM.

Each decider draws its 16-bit number from a 32-bit Galois LFSR (polynomial
``x^32 + x^22 + x^2 + x + 1``) that advances 16 steps every cycle from a seed
that differs per port. A target whose queue is between the thresholds is
refused when the number is below the probability, or, with ECN enabled for
the class, admitted and marked. The frame's mark is the OR over its
admitted targets.

4.3.4 XOFF
~~~~~~~~~~

Group ``g`` of port ``i`` raises ``xoff`` when class ``g`` is lossless and
any of the following holds: a frame of the group was admitted into headroom,
its headroom use is not zero, its shared use is at or above the XOFF point
``max(1, min(PG_XOFF[g], free >> PG_DT[g]))``, or a slice has fewer free
descriptors than ``DESC_RESERVE`` (registered in the counter block). An admit
into headroom is held one cycle more, because the headroom count rises 2
cycles after the admit and XOFF would otherwise drop for one cycle. It clears
only when its headroom use is zero, its shared use is below the XON level
``max(1, point - XON_HYST)`` and no slice is short of the reserve, and at once
when the class is not lossless. Both levels are at least 1, so a group that
holds no cells always clears. The point and the XON level are formed once per
priority group from the thresholds of the cycle, the XON level from the point
before its floor to keep the floor off the subtract, and compared with the
shared use of every port, so each group needs two comparators.

The thresholds are compared in the cycle they are registered, not through a
registered XOFF point. With a registered point a return could reach the
group counter before the admits of other groups had lowered the point, and
XOFF would drop for one cycle. The lossless mask is registered once more than
the deciders' copy, because the thresholds read as zero for two cycles after
reset. The latencies from the triggers are given below.

===========================================  ==================================
Trigger                                      ``xoff`` high
===========================================  ==================================
Headroom admit decided in ``d``              ``d+2``, one cycle after the
                                             response
Shared use or the point changed in the       1 cycle later
counters
Slice short of the reserve in the counters   2 cycles later
===========================================  ==================================

4.3.5 Assertions
~~~~~~~~~~~~~~~~

The unit asserts the 4-cycle response latency, one event per response with
disjoint admitted and refused masks, no mark on a dropped frame, no underflow
or overflow of any counter, that the group, queue and descriptor counters
equal the charges less the returns seen two cycles before (three for walker
frees), that every walker free has ``free`` set and ``tag`` 0, that each ingress
returns only its own charges, that the bank releases read at most one queue
cell per port and cycle, that the pool total matches the group counters
and recent admits, and that the XOFF of a lossless group rises within 16
cycles of a trigger and stays low for a group that is not lossless.

4.4 Distributor (``dtm_distributor``)
-------------------------------------

The distributor holds the free rows of every bank and grants one row to each
write request it can serve, with the next-cell pointer write of the previous
cell in the same cycle. Its ports are listed in the table below.

=============================  ====  ================  ==================================================
Port                           Dir   Type              Function
=============================  ====  ================  ==================================================
``wr_req_valid[P]``,           in    ``wr_req_t``      Held by each ingress until granted
``wr_req[P]``
``wr_gnt_valid[P]``,           out   ``cell_id_t``     reg. Row granted to the port's head cell
``wr_gnt_cell[P]``
``bank_wr[Banks]``             out   ``bank_wr_t``     reg. Same cycle as the grants: port, row,
                                                       ``first``, ``last``, ``mcast`` and ``copies``
                                                       of the request per bank
``link_wr[Banks]``             out   ``link_wr_t``     reg. Same cycle: pointer write per link bank,
                                                       the previous cell's row and the new cell
``bank_rd[Banks]``             in    ``bank_rd_t``     Read grants. ``valid`` and ``free`` return
                                                       ``row`` to the bank's read list
``wk_free_valid[Banks]``,      in    ``rd_req_t``      One-cell discard frees of the walker.
``wk_free[Banks]``                                     ``addr.row`` returns to the bank's walker list
``rel_free_valid[Banks]``,     in    ``rd_req_t``      One-cell release frees of the walker, never in
``rel_free[Banks]``                                    a cycle of a read free of the bank.
                                                       ``addr.row`` returns to the bank's read list
``free_cells``                 out   ``CellCountW``    reg. Free rows over all banks, lagging grants
                                                        and frees by at most 5 cycles
=============================  ====  ================  ==================================================

Each bank has a fresh-row counter that hands out rows 0 to ``Rows-1`` after
reset, two free-row FIFOs, 4 prefetched free rows in flops and an occupancy
count. The read list holds the rows freed through ``bank_rd`` and
``rel_free``, which never meet in one cycle, and the walker list holds those
freed through ``wk_free``. Each list is a ``dtm_ram_1r1w`` of ``Rows`` words,
because either may hold every free row of the bank. A bank therefore frees up
to two rows per cycle, one from a read or a release and one from a discard. Once the fresh rows are used up, the prefetch is refilled from the
lists with one list read per cycle, and the lists take turns while both hold
rows. A list read is issued only if its row will have room in the prefetch.
When both lists are empty and no list read is in flight, a freed row goes
straight into the prefetch, the read-list free ahead of the walker-list free.
The occupancy count and ``free_cells`` take both frees of the cycle.

Banks are ranked by occupancy from counts at most two cycles old, ties to the
lower bank number, except that a bank given a cut-through cell in the previous
cycle ranks behind every bank that was not (the spreading rule below). Requests are taken in rotating port order and the k-th
ranked request gets the k-th least-occupied open bank. A bank is open when it
has a prefetched row and is not reserved in that cycle.
The cell at every rank is formed from the bank side, which comes from flops,
while the request ranks are still being counted. Both ranks are counted in
one-hot form, so a request finds the bank at its rank with an AND-OR rather
than an adder and a compare. A ranked request then takes the cell at its
rank, and a bank is written when the request at its rank is not withheld
(below). A bank is written at most once per cycle. A request whose
previous cell lies in link bank ``b`` competes, round robin, with the other
requests for link bank ``b``, and the losers wait. Grants to one port are at
least 2 cycles apart.

The cells of a packet are kept apart. A cell after the first must not use a
bank holding one of its packet's previous ``S`` cells, with ``S`` = 7 in the
full build and ``Banks/2`` = 2 in the reduced build. This holds for stored,
cut-through and multicast packets alike, because a cut-through frame that
waits in a paused queue, behind a busy port or for the speed rule is read
later like a stored frame. These banks are the cell's excluded banks, and
every other bank is allowed for it. The distributor keeps the banks of the
latest ``S`` cells granted to each port, restarted by every first cell, so
the excluded banks of every port come from flops a cycle ahead of the
request. The first cell of a packet has no excluded bank.

A cell after the first is placed through the ranks and the offers together.
In cycle ``t`` port ``p`` is offered the ``Banks/2`` banks
``(p + t + 2k) mod Banks`` in the order ``k`` = 0, 1 and so on. The offers are
taken level by level. At one level every port is offered a different bank,
and a waiting request reserves its offer when the bank is allowed, has at
least two prefetched rows and was not reserved at a lower level. A request
waits for an offer in every cycle in which it holds no reservation and is
either a spread request or a ranked cell after the first. The spread
requests are the multicast cells after the first, the withheld cells and
the cells holding a reservation, and they are not ranked. A reservation is
granted in the next cycle if its request wins its link bank, and a ranked
cell that its rank grants drops the reservation it made in the same cycle.
Reservations therefore never collide with each other or with the ranked
requests, and a port reserves at most once in two cycles unless its
reservation loses its link bank.

The offers are formed in offer slots. Slot ``s`` holds port
``(s - t) mod Banks`` and is offered bank ``(s + 2k) mod Banks`` at level
``k`` in every cycle. The waiting requests and allowed masks are rotated into
the slots once, the levels run on fixed wiring at a few gates each, and the
reservations are rotated back once.

A waiting request that is not a multicast cell after the first is then
filled by occupancy. Its wanted bank is the least-occupied bank that it may
use and that holds two prefetched rows, with the banks ordered by the
occupancy counts alone, ties to the lower bank number. The spreading rule
is left out because it orders the ranked writes of one cycle, and a
reservation is written in the next. The request reserves its wanted bank
unless another request took that bank as its offer or a waiting request
ahead in port order wants the same bank, and it otherwise reserves its own
offer. The wanted banks and their overlaps come from flops, so only a check
of the wanted bank and a select follow the offer levels, and the result is
registered with the reservation. The fill adds no gate to the ranks or to
the bank side. A request therefore reserves in every cycle in which it would
have reserved its offer, and the offers of the other ports are unchanged.

A ranked cell after the first takes the open bank at its rank only when that
bank is allowed. The check is the excluded mask of the port, formed from the
history flops and ANDed into the rank match bank by bank, so it adds no gate
after the rank compare. Otherwise the cell is withheld, and the bank at its
rank is not written in that cycle. A withheld cell that reserved in the
withhold cycle is granted its reservation in the next cycle. One that did not
is a spread request from the next cycle until its grant. A ranked cell that
is granted lies in the least-occupied open bank left by the requests ahead
of it in port order, and that bank is allowed.

A withheld cell is placed by the reservation that its request made beside
its rank, and the bank at its rank is left unwritten, because the requests
behind it in port order keep their ranks. A port writing a long packet
alone beside an emptied bank takes that bank at rank 0 with one cell in
every ``S + 1``, and each of its other cells is withheld and placed in the
least-occupied bank it may use.

With several writers a withheld cell can depart from the least-occupied
bank it may use. This happens when that bank was another request's offer in
the withhold cycle, or when a waiting request ahead in port order wanted the
same bank, and the cell is then placed in its own offer, which need not be
the next bank in occupancy order. The requests choose side by side, and a
choice of each request after those ahead of it would need a chain over the
ports after the offer levels, which does not fit the cycle.

While no allowed bank of a cell held two prefetched rows in the previous
cycle, the rule is waived for that cell. The cell is then ranked, placed by
its rank alone and does not wait for an offer. The waiver is registered to
keep the prefetch counts off the request ranks. Without the waiver a cell
whose allowed banks stay full would wait until rows of those banks are
freed, which no bound covers.

A bank refills its prefetch by one row per cycle and is written at most
once per cycle. While it holds more free rows than its 4 prefetch places,
its lists are never empty when the prefetch has room. It therefore holds
fewer than two prefetched rows only while it holds at most 4 free rows, in
the two cycles after such a cycle, and while it is written in every cycle
since such a cycle or since reset (``a_two_rows``). Ports are granted at
most every second cycle, so at most 8 banks of the full build are written
in both of two consecutive cycles. In the full build a port has at least 9
allowed banks, so after the first cycles from reset the waiver needs an
allowed bank that held at most 4 free rows within the last few cycles,
which is a buffer near the limit of its shared pool or a bank far above the
others. In the reduced build the 2 allowed banks can both be written in
every cycle, so the waiver can also come from the write load alone. A
waived cell can lie in a bank of its packet's previous ``S`` cells, so the
bound below does not hold for its packet. Its port can then ask one bank for
two reads of the packet within 8 consecutive cells, and the count of 16
reads of one bank in any 43 cycles (Section 4.9.1) can be exceeded by one
read for every waived cell in the window.

Because every cell after the first that is not waived avoids the banks of
the 7 cells before it, any 8 consecutive cells of a packet lie in 8
different banks. A 100 Gb/s port reads one cell per 5.46 cycles, so it asks
one bank for at most one read of a packet in any 8 consecutive cells
(43.7 cycles), and 16 ports ask at most 16 reads of one bank in any window of
up to 43 cycles. A port whose window holds the end of one packet and the
start of the next can read a bank once in each packet. In the reduced build
any 3 consecutive cells of a packet lie in 3 banks.

In two consecutive cycles a port is offered every bank once. While every
bank holds two prefetched rows, a request that found no offer in one cycle
and is a spread request in the next reserves in the next
(``a_spread_pace``). In the reduced build this follows from the offers alone.
A port's level-0 offer is taken by no other port, so it reserves unless its
allowed banks are both level-1 offers. The level-1 offer of port ``p`` is
the level-0 offer of port ``p + 2`` in the same cycle, the only other port
offered it, and that port reserves at most once in the two cycles. In the
full build the bound is checked by the unit testbench and the assertion, and
it is not proved. A reservation that loses its link bank reserves again, so
the cycles of a lost or held reservation are left out, and so are the cycles
in which the cut-through gap takes an allowed bank from a cut-through
request.

A spread request takes part in the link arbitration only while it holds a
reservation, so a withheld cell that has not reserved never holds its link
bank (``a_withheld_link``).

A multicast cell after the first therefore reserves within 2 cycles of its
first request cycle and is granted at most 4 cycles after the previous grant
of its port, the cell time of an ingress port that receives one beat per
cycle. A withheld cell has waited for an offer in its withhold cycle, so it
reserves then or in the next cycle, and it too is granted at most 4 cycles
after the previous grant of its port. A reservation held for the
cut-through gap (below) adds one cycle to either bound. Every request is
granted by its third request cycle unless a bank holds fewer than two
prefetched rows, a reservation is lost or held, a link bank is lost, no open
bank is left at its rank, or the cut-through gap keeps an allowed bank from a
cut-through request (``a_grant_wait``), which keeps the cell time of 4
cycles that the interface specification (Section 3.4) relies on.

In a cycle in which all ports request, no spread request waits for a
reservation, no cell is withheld, there is no link-bank conflict and
every bank has a free row, all are granted. A ranked request may wait only because of a link-bank conflict,
because fewer open banks than ranked requests have a free row or because its
bank is excluded. The link bank of a request is the bank of the last cell
granted to its port, taken from the history flops. Its compare with the link
bank of every other port, ANDed with the port order, is loaded into a flop
per port pair from the next history and order, so the link arbitration
starts from flops. The distributor asserts that the link bank equals
``prev.bank`` of the request.

The spreading rule keeps the cut-through cells of consecutive cycles out of
one bank. It only orders the open banks, and the apart rule above keeps the
cells of one packet in different banks. Because the occupancy counts lag the grants, the least-occupied bank
would otherwise win every cycle until its count caught up, and the cut-through
frames written in those cycles would then be read from that one bank at more
than one cell per cycle. Each write request carries ``ct``, the mode of its
frame, and a flop per bank records a grant of a cut-through cell. The rule
reads these flops on the bank side, where it adds one gate level to the
flop-driven order ahead of the rank count. Stored cells do not mark a bank,
because their reads do not follow
their writes. Applied to every write, the rule also moved stored cells, and
the start times that ``shaper_min_strict`` measures on the full build shifted
past its limit on seed 1. The rank order is given in the table below.

==========================  ==================================================
Order                       Key
==========================  ==================================================
First                       Open banks not given a cut-through cell in the
                            previous cycle
Then                        Open banks given a cut-through cell in the
                            previous cycle
Within each group           Lower occupancy first, ties to the lower bank
==========================  ==================================================

A cell is so placed in the least-occupied bank of those it may use, and in a
bank given a cut-through cell in the previous cycle only when every other
open bank is taken in that cycle. One cycle of history is used rather than two. A port is
granted at most every second cycle, so the ports requesting in cycle ``t``
are at most ``P - g`` when ``g`` banks were written in ``t-1``, while
``Banks - g >= P - g`` banks were not. One cycle therefore never forces a
request into a recent bank, whereas two cycles could mark every bank recent
when the ports alternate in step and would leave the order to occupancy alone.
A bank therefore takes a ranked write in the cycle after a cut-through cell
only when no other open bank is left. Spread requests are not ranked and keep their reservations, and
a reserved bank stays out of the match whatever its history.

The reservations keep to the same gap. A cut-through request is not offered,
and does not fill, a bank that a cut-through reservation claims in that
cycle, because its own reservation would write the bank in the next cycle. A
cut-through reservation whose bank was given a cut-through cell by its rank
in the cycle of the reservation is held for one cycle. It keeps its bank and
is not granted in that cycle, although it still takes part in the link
arbitration and can keep another request off its link bank. No other request
may reserve the held bank meanwhile, and the reservation is granted in the
next cycle if it wins its link bank. The hold is a flop per port, loaded
from the reservation and the bank writes of the cycle, and the claimed banks
come from the reservation flops, so the offer levels and the request ranks
start no later than before. A ranked cell is never kept from the bank at its
rank by a reservation.

While every bank holds a prefetched row, no bank is given cut-through cells
in two consecutive cycles (``a_ct_gap``). A cut-through reservation never
writes a bank given a cut-through cell in the previous cycle. Ports are
granted at most every second cycle and a port holding a reservation is not
ranked, so the ranked requests are then no more than the open banks that
were not given a cut-through cell in the previous cycle, and the spreading
rule places them all in those banks. A ranked cut-through cell follows one
in the previous cycle only while a bank lacks a prefetched row and every
open bank that was not given one lies at a lower rank.

4.5 Buffer (``dtm_buffer``)
---------------------------

=============================  ====  ================  ==================================================
Port                           Dir   Type              Function
=============================  ====  ================  ==================================================
``bank_wr[Banks]``             in    ``bank_wr_t``     Write of ``cell_data[port]`` into ``row``
``cell_data[P]``               in    ``cell_t``        Sampled in the cycle of ``bank_wr``
``bank_rd[Banks]``             in    ``bank_rd_t``     Read of ``row`` for ``port`` (not walker reads)
``rd_data[P]``                 out   ``rd_data_t``     reg. 4 cycles after ``bank_rd``, ``tag`` copied
``ecc_report[Banks]``          out   ``ecc_report_t``  reg. One per corrected or detected error
=============================  ====  ================  ==================================================

Each row is 16 SECDED (72,64) words plus the cell tag under its own check bits.
The write crossbar and the read crossbar are registered on both sides. A
walker read does not read the cell bank.

4.6 Link memory (``dtm_link_memory``, ``dtm_free_walker``, ``dtm_desc_pool``)
-----------------------------------------------------------------------------

The link memory holds the chain of every packet in the buffer. Each bank has a
link RAM of ``Rows`` words behind ``dtm_ram_1r1w``, and a word holds the
next-cell pointer of its row and the row's last-cell flag. A pointer write
from ``link_wr`` stores the pointer with the flag cleared, and the commit of a
last cell (``bank_wr`` with ``last`` set) stores the flag set. Every cell
needs exactly one of the two, because a last cell never gets a pointer. The
RAM is read only through ``bank_rd``. The link memory also contains the free
walker. Its ports are listed below.

=============================  ====  ================  ==================================================
Port                           Dir   Type              Function
=============================  ====  ================  ==================================================
``link_wr[Banks]``             in    ``link_wr_t``     Next-cell pointer writes
``bank_wr[Banks]``             in    ``bank_wr_t``     Commits, the flag is set for ``last``
                                                       (``valid``, ``row``, ``last``)
``bank_rd[Banks]``             in    ``bank_rd_t``     Pointer and flag reads for egress and walker
                                                       grants
``ptr_ret[P]``                 out   ``ptr_ret_t``     reg. 2 cycles after ``bank_rd``, ``tag`` copied,
                                                       ``next`` and ``last`` of the row read
``walk_valid[P]``,             in,   ``walk_job_t``    Chain discard jobs from the ingresses
``walk_job[P]``,               out
``walk_ready[P]``
``single_valid[P]``,           in    ``walk_job_t``    One-cell discard jobs from the ingresses, taken
``single_job[P]``                                      in the cycle they are offered
``rel_valid[Banks]``,          in,   ``walk_job_t``    Release jobs from the reference counts, indexed
``rel_job[Banks]``,            out                     by the bank of the packet ID
``rel_ready[Banks]``
``wk_req_valid[Banks]``,       out   ``rd_req_t``      reg. One walker request per bank, ``tag`` = 0,
``wk_req[Banks]``                                      ``free`` = 1
``wk_gnt[Banks]``              in    logic             Grant of the bank's walker request, same cycle
``wk_free_valid[Banks]``,      out   ``rd_req_t``      reg. One-cell discard frees, one per bank and
``wk_free[Banks]``                                     cycle, ``addr``, ``src`` and ``pg`` of the job
``rel_free_valid[Banks]``,     out   ``rd_req_t``      One-cell release frees, one per bank in a cycle
``rel_free[Banks]``                                    without a read free of the bank
=============================  ====  ================  ==================================================

A pointer write and the commit of a last cell can fall on one bank in one
cycle, and the RAM has one write port. The pointer is written first, and the
flag waits in one of ``P`` pending slots of the bank, which drain into the RAM
in cycles without a pointer write. A read of a row held in a slot returns the
flag set, and a pointer write to such a row drops the slot, because the row
was freed and taken by a cell that is not last. ``P`` slots are enough: over
any stretch in which the write port is busy every cycle, the bank commits at
most one cell per cycle, each needing one write, and the only writes owed
from before the stretch are the pointers of the previous cells of the ``P``
ingress ports. A cell that is not last is read only after its pointer is
written (Section 6.1), so a flag left from an earlier use of the row is never
seen. The flag returns on ``ptr_ret`` with the pointer, and the egress ends a
chain at a row whose flag is set. For a walker read, the pointer and the flag
are registered per bank with the same timing as ``ptr_ret`` and go to the
walker, which hands them to the chain of the grant. The tag of a walker read
is not used.

The free walker frees the cells of packets that are never read with
``free`` set: store-and-forward frames discarded by their ingress and
multicast packets whose last copy has been read. A job with a cell count of 1
needs no pointer walk and is freed without a read, as described below. Every
other job is a chain job and is walked on a chain.

Each job source owns its chains. The sources are the ingress ports, with
their discard jobs on ``walk_job``, and the banks, with their release jobs on
``rel_job``. A port owns ``WALK_PORT_CHAINS`` (7) chains and a bank
``WALK_BANK_CHAINS`` (2). The banks also share a pool of release chains, one
per bank (``walk_pool_chains``), which a port never uses. The chains are
numbered from chain 0 with the ports first, then the banks and then the pool
(``walk_source_base`` in ``dtm_pkg``). The counts of the two builds are
listed below.

==============  ==========  ==========  ==========  ==========
Build           Ports       Banks       Pool        Chains
==============  ==========  ==========  ==========  ==========
Full            16          16          16          160
Reduced         4           4           4           40
==============  ==========  ==========  ==========  ==========

A chain job is taken in the cycle it is offered if one of its source's
chains is idle, and it starts on the lowest-numbered of them. A job with a
cell count of 0 is taken in the cycle it is offered and dropped without a
chain. A release job of two cells or more whose bank has no idle chain of its
own asks the pool instead. The pool starts at most one job per cycle, on its
lowest-numbered idle chain, and picks among the asking banks round robin, so
an asking bank waits at most ``Banks`` - 1 cycles while a pool chain is idle.
Jobs are taken without a queue. ``walk_ready`` of a chain job is formed only
from the job's valid and cell count and the states of the port's own chains.
``rel_ready`` is formed from the same signals of the bank, the states of the
pool chains and the pool's round robin over the requests of all banks.

A chain holds the job's current cell, the cells left, the ingress port and
the priority group. Its states are given in the table below.

===========  ==================================================================
State        Meaning
===========  ==================================================================
Idle         No job
Ready        The current cell is known and waits for its bank slot
Offered      The current cell is the request of its bank slot
Wait         The cell was granted and freed, its pointer has not returned
===========  ==================================================================

Each bank has one slot, a registered request toward the read scheduler. A slot
holds its request until it is granted and is refilled in the cycle of the
grant, so the walker can take a grant from every bank in every cycle. Only
chains use the slot. The refill considers the chains whose current cell lies
in the bank. It picks an owner of such a chain round robin and then one of
that owner's chains round robin, with one arbiter over the owners and one
per owner over its chains in every bank. The owners are the ports, the banks
and the pool, ``S`` = ``Ports`` + ``Banks`` + 1 of them (33 in the full build,
9 in the reduced build), and each of them can have a chain waiting at any
bank. An owner with a chain waiting at a bank therefore sees at most ``S`` - 1
refills of the slot for other owners before one of its chains is picked, and
an owner with ``m`` chains waiting there picks each of them within ``m`` of
its own refills. A grant frees the row. When
the cell count is reached the chain goes idle at the grant and can start a new
job in the next cycle. Otherwise it waits for the pointer, which returns 3
cycles after the grant, and offers the next cell to its slot in the same
cycle. A chain therefore loops from grant to grant in 4 cycles, so the
chains of either build can free a cell on every bank in every cycle. A
returned flag ends the chain even if cells are left in the count. The
pointer of a chain's last read by count returns while the chain no longer
waits and is ignored, and it must carry the flag.

The read tag has 5 bits and cannot name every chain, so a walker request
carries ``tag`` 0. The walker keeps, per bank, the index of the chain of each
grant for 3 cycles. The link memory returns the pointer and the flag of a
walker read per bank, 3 cycles after the grant, and the walker hands each
return to the chain kept for its bank.

A port's chain job waits only for the port's own chains, and a release job
only for its bank's chains and the pool. A chain waits only for the slots of
its own cells. Its request in a slot waits no longer than the read scheduler
allows (Section 4.9), and before that the chain waits at most ``S`` - 1
grants of the bank beyond the read scheduler's own bound, for the other
owners' requests. While port reads hold a bank and its walker request is
granted only when due, once in 33 cycles, every owner with a chain waiting
there is so granted within 34 grants of the bank, about 1,120 cycles in the
full build.

A chain frees a job of ``n`` cells in ``4n - 1`` cycles from the cycle the
job is taken when each of its slot requests is granted at once. A port at one
beat per cycle takes at least ``4n - 3`` cycles for a frame of ``n`` cells,
so the last beats of two frames are at least ``4n - 3`` cycles apart, with
``n`` the cells of the later frame. A job is handed over after the grant of
its last cell, some cycles after the last beat. This lag is about 3 cycles
when the first cell of the frame was granted before the last beat. It is
longer for a short frame, whose cells wait for the admission decision
(Section 3), and reaches about 10 cycles for a frame of two cells.

A port's jobs can overlap only while each earlier job still runs after every
later one has been handed over. With equal lags, the ``k``-th job from the
last needs ``4n - 1`` cycles more than the sum of ``4n - 3`` over the later
ones, which gives at least 2, 2, 3, 6, 11, 21 and 41 cells for the last seven
jobs, and an eighth would need 82. A frame holds at most 72 cells (9,216
bytes). The long lags belong to the short frames, which come last in such a
falling series, and a late last hand-over only raises the cells the earlier
jobs need. More jobs at once need every earlier hand-over to lag its last
beat by more than the last one does, as listed in the table below.

==================  ===================================  ==============================
Jobs of one port    Extra lag of the earlier hand-overs  Held by
==================  ===================================  ==============================
7                   0 cycles                             Chains
8                   2 cycles                             Chains, 1 walk FIFO entry
9                   7 cycles                             Chains, 2 walk FIFO entries
10                  12 cycles                            Not covered
==================  ===================================  ==============================

Such an extra lag comes only from waits for write grants (Section 4.4) of
the earlier, longer frames, which end by the third request cycle in normal
operation. The 7 chains and the 2 entries of the ingress walk FIFO therefore
take every job while no slot request of the port waits, and cover write-grant
waits that make the earlier lags exceed the last one by up to 11 cycles. Any
further wait of a job is the wait of a chain of the port for a bank read of
the port's own cells.

The release jobs of a bank are bounded by the reads of the bank, because
each follows the last read of a packet whose head lies in the bank. A bank's
2 chains free a two-cell release job every 3.5 cycles, against about one in
12 cycles per bank for 16 ports of 129-byte multicast frames at line rate.
The heads of packets can gather in one bank, because the first cell of a
packet has no excluded bank and takes the least-occupied open bank (Section
4.4). The 2 chains of a bank free an 8-cell job only every 15.5 cycles, and
with the whole pool its jobs hold 18 chains, which free one every 1.7 cycles.
A release job that finds its bank's chains and the pool busy waits in the
reference counts' release FIFO, which holds the egress reports behind it, and
never holds an ingress. A bank whose chains wait for the reads of a busy bank
can take the whole pool, but never the chains of another bank.

A one-cell job uses neither the slot nor the read scheduler, and its row is
not read. Discards and releases take separate free ports of the bank, because
together they can reach two per cycle. Releases share the read-list port
instead of a third free-row list, which would add a ``Rows``-word RAM per bank
(16 macros in the full build). That port is free in every cycle without a read
free, and every one-cell release follows a read that did not free. The two
paths are listed in the table below.

================  ===================================  ===================================
Path              Discards (``single_job``)            Releases (one-cell ``rel_job``)
================  ===================================  ===================================
Source            Ingress, the cycle after the grant   Reference counts of the bank,
                  of the cell                          through ``rel_ready``
Storage           Output register of the bank          Release queue of 4 entries per bank
Free port         ``wk_free``, into the walker list    ``rel_free``, into the read list,
                                                       or ``wk_free`` without a discard
Rate bound        Writes of the bank, one per cycle    Reads of the bank, one per cycle
Issued            One cycle after it is offered        In a cycle without a read free, or
                                                       without a discard, of the bank
================  ===================================  ===================================

Every one-cell discard reaches the walker exactly one cycle after the grant
of its cell, and the distributor writes a bank at most once per cycle, so at
most one discard per bank arrives in a cycle. The walker registers it and
offers it in the next cycle on ``wk_free_valid`` and ``wk_free`` (``addr`` =
the cell, ``src`` and ``pg`` of the job, ``free`` = 1, ``tag`` = 0). No
arbitration is needed and no discard waits. The distributor and admission
take every free in the cycle it is offered.

A one-cell release always names a cell of its own bank and enters that
bank's release queue of 4 entries, which is served in order. In a cycle in
which ``bank_rd`` of the bank does not free a row, the head leaves on
``rel_free_valid`` and ``rel_free`` (fields as for ``wk_free``) and takes the
bank's read-list write. In a cycle with a read free but no one-cell discard
for the bank, the head is registered into ``wk_free`` instead and is offered
on the walker list in the next cycle, where no discard can meet it. Discards
keep priority on ``wk_free``, and the read-list port is tried first. A bank
therefore frees at most two cells per cycle, one on each list, and every
release leaves the queue exactly once.

The head waits only in a cycle that has both a read free and a discard for
its bank. A discard in cycle ``t`` follows the write of its cell in cycle
``t`` - 1, and a bank is written at most once per cycle. Over a stretch of
such cycles every write of the bank is a discarded one-cell frame, so every
read free in the stretch names a row allocated before it began. The stretch
is therefore no longer than the rows of the bank. The head of a release queue
waits at most ``bank_rows`` cycles (2,048 in the full build, 256 in the
reduced build), and a release waits at most 4 times that from entering the
queue. The walker asserts the head bound. The bound holds whatever the read
scheduler grants, because a read without ``free`` or an idle read cycle
releases the head at once. No due flag or walker slot is used for releases,
so the read-lead budget of Section 4.9 is unchanged.

When the queue is full, ``rel_ready`` of a one-cell job is low and the job
waits in the reference counts' own 4-entry release FIFO. A full queue drains
at least once every ``bank_rows`` cycles by the bound above, and in every
cycle with a free port in practice. Releases never hold an ingress.
The walker's own ports are listed below.

=============================  ====  ================  ==================================================
Port                           Dir   Type              Function
=============================  ====  ================  ==================================================
``walk_valid[P]``,             in,   ``walk_job_t``    Chain discard jobs, port ``p`` to its own chains
``walk_job[P]``,               out
``walk_ready[P]``
``single_valid[P]``,           in    ``walk_job_t``    One-cell discard jobs, taken by the bank of
``single_job[P]``                                      ``head`` in the cycle they are offered
``rel_valid[Banks]``,          in,   ``walk_job_t``    Release jobs, bank ``b`` to its own chains, the
``rel_job[Banks]``,            out                     pool or, for one cell, release queue ``b``
``rel_ready[Banks]``
``read_free[Banks]``           in    logic             ``bank_rd`` of the bank frees a row this cycle
``wk_req_valid[Banks]``,       out   ``rd_req_t``      reg. Bank slots, chain cells only, ``tag`` = 0
``wk_req[Banks]``
``wk_gnt[Banks]``              in    logic             Grant in the same cycle
``ptr_valid[Banks]``,          in    ``cell_id_t``     Pointer and flag of the bank's walker read, 3
``ptr_next[Banks]``,                                   cycles after its grant, registered in the link
``ptr_last[Banks]``                                    memory
``wk_free_valid[Banks]``,      out   ``rd_req_t``      reg. One-cell discard frees, one per bank and
``wk_free[Banks]``                                     cycle
``rel_free_valid[Banks]``,     out   ``rd_req_t``      One-cell release frees. The head of the release
``rel_free[Banks]``                                    queue, valid when ``read_free`` is low
=============================  ====  ================  ==================================================

The budget is set by two cases. Sixteen ports of 129-byte multicast frames at
line rate leave about 2.7 cells per cycle to free on average and up to 5 in
bursts, nearly all in 2-cell chains, while the ports keep each bank busy in
about one cycle of three. Sixteen ports of one-beat errored frames with first
beats 2 cycles apart (interface specification, Section 3.4) give 8 one-cell
discard jobs per cycle, while egress ports that drain one-cell copies read up
to 8 cells per cycle and their releases add about 0.5 jobs per cycle. Through
the read ports that would be 16.5 bank cycles per cycle on 16 banks (4.5 on 4
in the reduced build), more than any walker priority or FIFO depth can give.

One-cell jobs therefore never wait for the read port. A bank frees up to two
rows per cycle, one from a read or a release and one from a discard. The
discards of a bank are bounded by its writes and the releases by its reads,
so each free port of a bank carries at most one cell per cycle over any
stretch, whatever the traffic. The read ports carry the egress reads and the
chain cells, and a chain request keeps the 32-cycle bound of Section 4.9.

The queue bounds are given in the table below.

===============================  ===========  ===============================================
Queue                            Depth        Bound
===============================  ===========  ===============================================
One-cell discard, per bank       1 (output    One per cycle, never waits
                                 register)
Release queue, per bank          4            Reads without ``free`` of the bank in the
                                              reference counts' lag, then ``rel_ready`` low
Ingress walk FIFO                2            Full only behind a chain job not yet taken
Chains, per port                 7            At most 7 jobs of a port run at once while
                                              no slot request waits
Chains, per bank                 2            A release job asks the pool only while both
                                              are busy
Release pool                     16 (4 in     A release job waits only while the pool is
                                 reduced)     busy, or for at most ``Banks`` - 1 cycles
===============================  ===========  ===============================================

The ingress walk FIFO holds chain jobs only, so 2 entries remain enough. An
ingress is held by it only while the FIFO holds two chain jobs and a chain of
the port waits for a bank read of the port's own cells, every other chain of
the port being busy with its own jobs.

``dtm_desc_pool`` is one lane's descriptor pool: a descriptor RAM and a
next-descriptor RAM of ``lane_descs`` words, and a free list in a FIFO RAM fed
by a fresh counter after reset, with a 4-entry ready FIFO of free indices. It
is instantiated by the queue manager, one per lane. Its ports are listed
below.

=============================  ====  ================  ==================================================
Port                           Dir   Type              Function
=============================  ====  ================  ==================================================
``alloc_valid``,               out   index             A free descriptor index is offered
``alloc_idx``
``alloc_taken``                in    logic             The index offered in the previous cycle was
                                                       taken
``desc_wr_en``,                in    ``desc_t``        Descriptor write
``desc_wr_idx``,
``desc_wr_data``
``link_wr_en``,                in    index             Next-descriptor write
``link_wr_idx``,
``link_wr_next``
``read_en``, ``read_idx``      in    index             Read of a descriptor and its next pointer
``read_desc``, ``read_next``   out   ``desc_t``        The cycle after ``read_en``
``free_en``, ``free_idx``      in    index             Return of a descriptor to the free list
``free_count``                 out   count             Free descriptors
=============================  ====  ================  ==================================================

A taken index is popped from the ready FIFO one cycle after it was offered,
because the take is formed from registers of the enqueue match. The ready FIFO
is split into two interleaved halves of 2 entries, so the entry behind the one
being popped can be offered in that cycle. A lane can so take a descriptor in
every cycle.

4.7 Queue manager (``dtm_qm_slice``, one per slice)
---------------------------------------------------

=============================  ====  ================  ==================================================
Port                           Dir   Type              Function
=============================  ====  ================  ==================================================
``stream_valid[P]``,           in    ``enq_req_t``     Heads of all enqueue streams
``stream_head[P]``
``stream_ack[P]``              out   ``logic [1:0]``   Copies taken from the head in this cycle: bit 0
                                                       for port ``2s``, bit 1 for ``2s+1``. The head's
                                                       own copies whenever the stream holds none
``q_ready[2]``                 out   ``[8]``           reg. Queue of class ``c`` has a head
``q_len[2]``                   out   ``[8][LEN_W]``    reg. Its head packet's length
``q_backlog[2]``               out   ``[8]``           From flops. Queue of class ``c`` holds at least
                                                       one packet, with its head shown or not
``deq_valid[2]``,              in    logic, class      Dequeue of the head of class ``deq_tc``, only
``deq_tc[2]``                                          where ``q_ready``
``deq_desc_valid[2]``,         out   ``desc_t``        reg. The dequeued descriptor, the next cycle
``deq_desc[2]``
=============================  ====  ================  ==================================================

Each queue is kept as ``Lanes`` linked lists. A queue's n-th packet goes to
lane ``n mod Lanes`` and its dequeues visit the lanes in the same order. A slice
accepts up to ``Lanes`` copies per cycle, each in a distinct lane, from the
streams in rotating priority. Copies for one queue in one cycle take
consecutive lanes in stream priority order. One queue can be dequeued every 2
cycles, which needs the next heads prefetched per queue. A copy waits when its
lane has no free descriptor.

Every stream has a hold register in the slice (``hold``, its own 2 copy bits,
and ``hold_desc``). While the hold is empty, the slice takes every copy of the
stream head that is meant for its ports and acknowledges it in the same cycle.
The copies go to the enqueue match at once, and those that get no lane are
kept in the hold. While the hold is not empty, the stream offers the held
copies instead of its head and acknowledges nothing, so each stream's copies
enter the match in stream order. ``stream_ack`` follows from the head and the
hold flops through two gates, and the match sees its copies through a 2:1
multiplexer whose select is the hold, so the acknowledgement never waits for
the match. A stream can so give up one head per cycle to every slice, and a
copy that loses its lane costs only its own slice a cycle.

The enqueue match (``dtm_qm_enq_arb``) decides in one cycle which offered
copies are placed in lanes. Its steps are listed in the table below.

==========  ===============================================================
Step        Function
==========  ===============================================================
Rank        Every offered copy counts the copies of its queue offered by
            streams ahead of it in the stream order. The count is its rank.
Lane        A copy of rank below ``Lanes`` wants lane ``enq_lane + rank``
            of its queue. Each lane with a free descriptor goes to the first
            copy in stream order that wants it, copy 0 of a stream before
            its copy 1.
Accept      A copy is accepted when it and every copy of its queue ahead of
            it won their lanes. The queue's ``enq_lane`` moves to the first
            lane, from ``enq_lane`` on, that the queue did not win.
==========  ===============================================================

The accepted copies clear the hold at the end of the cycle. The lane pushes are
formed in the next cycle from registers of the match (the winner of each lane
and the enqueue lane of every queue before and after the match), and the lane
pools take their descriptors then, from ``hold_desc``. That register follows
the stream head while the hold is empty, so it always holds the descriptor of
the last offer. Ranks, wanted lanes and enqueue lanes are
kept one-hot, and the ranks are counted in a tree of one-hot counts rather
than by an adder. The next enqueue lane is found from the lanes each queue
won, not from the accepted copies, because the acceptance of a copy depends on
every copy ahead of it and ends later in the cycle.

One stream takes one packet per cycle, and a copy that is turned away is
offered again from the hold in the next cycle. ``unit_qm_slice_stream_rate``
checks a lone stream at one head per cycle and, with fifteen streams sending to
one queue and one stream to the other port, every stream at no less than 0.28
heads per cycle (64-byte frames at 100 Gb/s).

The leading stream of the order moves on by one every cycle. A stream that is
turned away in every offer so leads within ``P`` cycles, and a leading copy 0
has rank 0 and wins its lane whenever the lane has a free descriptor.

Order holds for three reasons. A stream's copies reach the match in stream
order, because the head is taken only while the hold is empty. The copies
accepted in one cycle take consecutive lanes of their queue in rank order, and
copies of later cycles take the lanes after them, because ``enq_lane`` advances
by exactly the copies accepted. The lane lists are read in the same lane order.
Packets of one queue therefore leave in the order of their placement, and
packets of one ingress, egress and class in the order of their arrival. A held
copy can be placed after a later copy of another stream to the same queue,
which the interface specification, Section 4.2, leaves free.

A packet passes through its lane RAMs into the prefetch flops (3 descriptors
per queue), so ``q_ready`` of an empty queue rises 5 cycles after the
placement. While a queue holds packets, ``q_ready`` is never low for more than
16 cycles after the later of the placement of its oldest packet and the
dequeue of the packet ahead of it, because the
prefetch of a queue can wait for its lane RAM port behind other queues. A
descriptor returns to its free list when it moves into the prefetch flops.

``q_backlog`` is the OR of the queue's list count and its prefetch credit
(packets in the prefetch flops or on their way from the lane RAMs). It stays
high between a dequeue and the next head, which ``q_ready`` does not, and it
is high in every cycle in which ``q_ready`` is. The dequeue of the last
packet lowers it in the cycle after ``deq_valid``, together with ``q_ready``.

4.8 Egress scheduler (``dtm_egress_sched``, one per port)
---------------------------------------------------------

The scheduler implements Section 5 of the interface specification. Its ports
are listed in the table below.

=============================  ====  ================  ==================================================
Port                           Dir   Type              Function
=============================  ====  ================  ==================================================
``q_ready``, ``q_len``         in    ``[8]``           From the port's slice
``q_backlog``                  in    ``[8]``           From the port's slice. Queue not empty
``pause``                      in    ``[8]``           ``pause_rx`` of the port
``egr_ready``                  in    logic             The egress can take 2 more descriptors
``deq_valid``, ``deq_tc``      out   logic, class      reg. At most one every 2 cycles
``port_urgent``                out   logic             reg. Port below its minimum rate
``cfg_commit``                 in    logic             A new active configuration in this cycle
``cfg``                        in    ``rt_cfg_t``      Strict mask, quanta, shaper rates and bursts
=============================  ====  ================  ==================================================

A class is eligible when its queue is not empty (``q_backlog``), its
registered pause bit is clear, its maximum bucket is not negative (or its
maximum shaper is off) and the port's maximum bucket is not negative (or off).
Among the eligible classes, those below their minimum are chosen first, then
strict classes, each highest class first, and then the deficit round robin of
the remaining non-strict classes. An eligible class may show no head yet
because its next packet is still being fetched into the prefetch flops. The
scheduler waits for that head only where Section 5.1 of the interface
specification lets no other class go, as listed below. The wait ends when the
head arrives, which the slice bounds to 16 cycles (Section 4.7).

* The highest class below its minimum, and otherwise the highest strict
  class, holds the decision, so a backlogged class of either level is never
  overtaken.
* The round steps only onto a class that shows a head. A class without one is
  passed over without a quantum and keeps its deficit, as a paused class is,
  and is credited when the round next reaches it with a head shown.
* A class whose head disappears in the middle of its visit holds the
  decision while its deficit is not zero, because the coming head may be as
  short as one byte. With a deficit of zero its visit is over and the round
  moves on.

The pause bits are registered once, so a class can still be chosen up to 2
cycles after its pause bit rises. A class's
deficit is cleared only when ``q_backlog`` shows its queue empty. A paused
class is passed over by the round without a quantum and keeps its deficit,
which saturates at 18 bits. A quantum below 64 is raised to 64 where it is
added. After reset the round starts at class 0. Moving the round to the next
class takes one cycle, a dequeue blocks a decision in the following cycle, and
no decision is taken while ``egr_ready`` is low.

Each port has 18 token buckets (``dtm_egress_shaper``): a maximum and a
minimum bucket per class and a maximum and a minimum bucket for the port. The
length of the chosen head is registered with ``deq_tc`` and charged to the
class's two buckets and the port's two buckets in the cycle of ``deq_valid``,
so the next choice, 2 cycles after the last, sees the charged levels.
``port_urgent`` is registered from the port's minimum shaper, on and not
negative. It only marks the port's read requests, and a port requests reads
only for a packet in progress, so the requests are urgent exactly while the
port is below its minimum in the sense of Section 5.2 of the interface
specification. No queue state enters it. The heads shown by the slice are
not used, because they drop between a dequeue and the next head and would
leave the requests made in those cycles plain.

A bucket holds a signed level of whole bytes (26 bits) and a 20-bit fraction.
The fraction gains the low 20 bits of the rate every cycle and its carry is
added to the whole bytes one cycle later, together with the integer part of
the rate, so the exact fixed-point rate accumulates without rounding and each
update is one carry chain of at most 26 bits. The bucket is clipped when the
level plus its gain reaches the burst. Two limits, the burst less the integer
rate and that value less one, are registered from ``cfg`` so that the clip is
a compare of the level against one of them. The limits lag a new
configuration by one cycle, so a bucket above a lowered burst is clipped in
the cycle after ``cfg_commit`` and the same path clips every bucket at its
burst in normal operation. A shaper that is off holds its bucket at 0 and
is not charged, so a shaper turned on after traffic has passed starts from 0,
as after reset, rather than from a debt of the bytes it let through. A
minimum bucket can still be charged far below zero by a class served above
its minimum, so the level saturates at -2\ :sup:`24` bytes instead of
wrapping.

4.9 Read scheduler (``dtm_read_sched``)
---------------------------------------

The read scheduler grants each bank to at most one request per cycle and each
port at most one grant per cycle. Its ports are listed below.

=============================  ====  ================  ==================================================
Port                           Dir   Type              Function
=============================  ====  ================  ==================================================
``rd_req_valid[P][2]``,        in    ``rd_req_t``      reg at the egress. Up to two reads per port.
``rd_req[P][2]``                                       ``bank_onehot`` is zero while not valid
``rd_gnt[P][2]``               out   logic             Same cycle. At most one per port
``wk_req_valid[Banks]``,       in    ``rd_req_t``      reg at the walker. One request per bank, for
``wk_req[Banks]``                                      that bank
``wk_gnt[Banks]``              out   logic             Same cycle
``bank_rd[Banks]``             out   ``bank_rd_t``     reg. The grants of the previous cycle
``release_cell[Banks]``        out   ``release_t``     reg. With ``bank_rd``: ``buf_cell`` = ``free``,
                                                       ``queue_cell`` = not walker
=============================  ====  ================  ==================================================

Each bank serves its requests by level, and requests at one level round
robin. A port request is urgent or plain. An urgent request with ``start``
clear reads the frame being sent or due to start (Section 4.10.1) and ranks
by ``rd_req.held``, the cells of its frame whose data has arrived or whose
read has been granted, in cell times of a 100 Gb/s port, 0 to 3. The value 3
stands for 3 or more. Those holding the fewest cells go first. An urgent
request with ``start`` set reads a packet that has not started and ranks on
the Start level, below every urgent request with ``start`` clear, whatever
its ``held``. The walker gets a bank that no port requests. A walker request
that has waited 16 cycles (aged) wins its bank over plain requests, and one
that has waited 32 cycles (due) wins it over every port request. The levels
of a bank are listed below, highest first.

=========================  ====================================================================
Level                      Requests
=========================  ====================================================================
Due walker                 Walker request that has waited 32 cycles
Urgent, held 0             Port requests with ``urgent`` set, ``start`` clear and ``held`` = 0
Urgent, held 1             Port requests with ``urgent`` set, ``start`` clear and ``held`` = 1
Urgent, held 2             Port requests with ``urgent`` set, ``start`` clear and ``held`` = 2
Urgent, held 3             Port requests with ``urgent`` set, ``start`` clear and ``held`` = 3
Start                      Port requests with ``urgent`` and ``start`` set
Aged walker                Walker request that has waited 16 cycles
Plain                      Port requests with ``urgent`` clear
Walker                     Walker request on a bank no port requests
=========================  ====================================================================

The two requests of a port take turns. Request 0 goes first, but when it is
granted while request 1 waits, request 1 has the turn until it is granted.
The two requests can be at different levels, and the read of the frame
being sent is never below the other. When two banks pick the same port in
one cycle, the port keeps the request at the higher level, and the request
that has the turn only when both are at one level. The other bank stays idle
for that cycle. A request 0 granted this way gives a waiting request 1 the
turn, as any grant of request 0 does. For a walker grant,
``bank_rd.walker`` is set, ``bank_rd.tag`` carries the tag of the request (0
from the walker), and ``bank_rd.port`` and ``release_cell.dst`` are 0.

The waiting bounds that follow from these levels are given in the table
below, for ``P`` ports. A wait is counted in the cycles in which the request
is valid and not granted. The urgent bound is counted in the cycles in which
the request is urgent with ``start`` clear, no such request of its bank holds
fewer cells and the other request of its port is not at a higher level,
whatever the other ports do. The Start bound is counted in the cycles in
which no urgent request with ``start`` clear asks the bank of the request,
with the same condition on the other request of its port. The plain bound
holds while no port request is urgent. The bound of a read of a frame
holding nothing is counted over the cycles in which the read waits, belongs
to the frame being sent (or due to start, Section 4.10.1) and that frame
holds no cell. Its count restarts in any other cycle, and like the urgent
bound it holds while no request of the bank holds fewer cells, which at a
holding of 0 only another such read can.

=========================  ==============================  ==========  ==========
Request                    Most cycles waited              4 ports     16 ports
=========================  ==============================  ==========  ==========
Walker                     32                              32          32
Walker, no urgent port     16                              16          16
Urgent port request        ``2P - 1 + ceil(2P / 33)``      8           32
Start port request         ``2P - 1 + ceil(2P / 33)``      8           32
Read of a frame, held 0    ``2P + ceil(2P / 33)``          9           33
Plain port request         ``2P - 1 + ceil(2P / 16)``      8           33
=========================  ==============================  ==========  ==========

At 4 ports the walker, urgent and Start bounds are proved in the
read-scheduler deadline proof and the others in the read-scheduler proof.
The read-scheduler proof also shows that no request is granted while another
request of its bank is urgent at a higher level, and that a port whose
request at the higher level is not granted lost that bank to another port at
that level or above, or to the walker. The unit asserts every bound of the
table except that of a read of a frame holding nothing, which the egress
asserts (``a_low_wait``).

An urgent request sees each other port at most twice in the bank's round
and can lose one pick to the other request of its port, which makes ``2P``
picks at most. The due walker read adds one cycle, because a bank's walker
reads are at least 33 cycles apart while urgent requests hold the bank. The
deadline of 32 is at least ``2P`` at 16 ports, so no urgent request meets two
due walker reads of its bank, and the walker still frees at least one cell
per bank in every 33 cycles. A Start request has the same round among the
Start requests of its bank.

A request loses every port conflict with the other request of its port while
that one is at a higher level, and the egress can present a new read there
after each grant, so its count restarts in those cycles. A plain request has
no bound of its own while urgent requests compete. Every read of the frame
being sent is urgent (Section 4.10.1), so a plain request is always a read of
a packet that has not started, which cannot underrun and only loses latency
by waiting. The urgent bit and ``held`` are loaded from the state of the
FIFO, so they lag it by one cycle, and a read can lose that cycle at its
former level. This gives the bound of a read of a frame holding nothing, one
cycle above the urgent bound. An urgent request that holds more cells can
wait behind needier ones, and its wait ends at the latest when it holds the
fewest cells of its bank. A Start request waits in the same way until no
urgent request with ``start`` clear asks its bank.

The turns are needed because the egress engines take packets in turn, so
either request can carry the next cell of the frame being sent. A request
that lost every pick of its bank to the other request of its port would
leave that frame to underrun.

Each bank picks from the ``2P`` requests as one vector, with the four held
levels, the Start level and the plain level picked side by side, so the
grant of a request is an OR over the banks' picks. The grant is on a
same-cycle path from the egress request flops back into the egress, so
everything on that path that does not depend on the requests is formed from
flops. The bank match takes ``rd_req.bank_onehot``, which the egress decodes
from ``addr.bank`` and clears with the request valid, and the held levels
take ``rd_req.held_onehot``, so neither compares fields. Each bank has its
own round-robin pointer, which moves past every port it picks. The ports
that come ahead of each port in the bank's round are decoded from the
pointer, so a request is picked when no port ahead of it asks at its level.
Request 0 of a port comes before its request 1 at the same level. A request
is left out of a bank's pick when the other request of its port has the turn
and asks for the same bank at the same level.

A held level is taken when no lower held level of the bank is asked for,
the Start level when no held level is, and the plain pick when no urgent
request is. These conditions are found in parallel with the picks and gate
them afterwards, so the search for the highest level is not on the path from
``rd_req`` to ``rd_gnt``. A bank grants the same request as it would with
the level found first. The precedence between the two requests of a port is
likewise formed from the request flops in parallel with the picks and only
gates the grant of each request.

The aged and due flags of each bank are flops, loaded one cycle ahead from
the walker's age counter. A due flag hides every port request of its bank at
the bank match, so the pick itself is unchanged.

The unit asserts that the one-hot fields of a valid request match its
``addr.bank`` and ``held``, that ``bank_onehot`` is zero otherwise, that no
Start request is granted while an urgent request with ``start`` clear asks
its bank, that no urgent request with ``start`` clear is picked while
another of its bank holds fewer cells, and that a port picked by two banks
keeps the request that the rule above names. These checks compare ``urgent``,
``start`` and ``held`` directly, independently of the level picks.

4.9.1 Read lead
~~~~~~~~~~~~~~~

An egress port underruns when the output needs a cell whose data has not
arrived. The lead of a read is the number of cycles from the arrival of its
data, had it been granted at once, to the cycle in which the output needs the
cell. A read is supplied when it waits no longer than its lead. The figures
that set the lead are given in the table below, for a port at 100 Gb/s. The
MAC keeps to the credit bucket of the interface specification (Section 4.3),
which lets it take at most two beats ahead of its line rate.

===========================================  ==============
Figure                                       Value
===========================================  ==============
Cell time at 100 Gb/s (128 bytes)            5.46 cycles
Chain loop of one read engine                4 cycles
Grant to data at the egress                  5 cycles
Output FIFO                                  8 cells
Reads requested and not returned, per port   4
Reads of one bank                            1 per cycle
Due walker reads of one bank                 1 in 33 cycles
===========================================  ==============

A packet is read by one engine, and each read of its chain is requested
4 cycles after the grant of the previous one. A read that waits ``W``
cycles therefore changes the lead by ``1.46 - W`` cycles against the read
before it. A port that waits more than 1.46 cycles per read on average loses
lead whatever its rank, so the argument counts the reads of a bank rather
than bounding one wait.

Every read that can end a frame in an underrun is urgent at the ``held`` of
its frame, whatever ``EGR_LOW``, because it belongs to the frame being sent
or to the packet due to start (Section 4.10.1). These are the counted reads.
Every other read belongs to a packet that has not started and is plain or
at the start level, which lies below every urgent ``held`` level (Section
4.9). Such a read is never counted, whatever ``EGR_LOW`` and
``port_urgent``, and it never takes a bank cycle from a counted read. A
counted read at ``held`` = 3 therefore waits only behind other counted reads,
and it rises to ``held`` = 2 when its frame holds less than 3 cell times. The
rank is loaded one cycle after the FIFO state it follows, so a read whose
packet becomes due can lose that one cycle at its former level.

The leads at the reset starts are given in the table below. A stored frame
of 4 cells or more starts at the reset ``EGR_START`` of 3 when its third cell
has arrived. Its fourth cell is needed 12 beats later, about 14 cycles with
the two-beat burst, and was requested 4 cycles after the third grant, about
a cycle before the start. The packet is due from the cycle after its third
grant when it is at the head of the FIFO, so this read is urgent at
``held`` = 3 from its request. A packet queued behind the frame being sent
becomes due when the head of the FIFO reaches its first cell, which is also
the earliest cycle of its start, and a read of it still waiting then turns
urgent at ``held`` = 3 one cycle later, with a lead of about 8. A
cut-through frame at the reset ``PORT_CT_START`` of 2 requests cell ``k``
only once cell ``k+1`` is committed (Section 4.10.2), and its ingress writes
at the rate at which the port sends, so its lead does not grow past that of
its start. A complete cut-through frame that does not start whole (Section
4.10.3) is read like a stored frame but starts at 2 cells, so its third cell
has a lead of about 4, or about 3 when it starts right after another frame.

=========================================  ==========  ============
Read                                       ``held``    Lead
=========================================  ==========  ============
Fourth cell of a stored frame of 4 cells   3           about 9
or more at its start
The same, frame started right after        3           about 8
another and read still waiting
Any read of a cut-through frame            1 or 2      about 4
Third cell of a complete cut-through       2           about 3
frame started right after another
Stored frame after reads without wait      3           11 or more
=========================================  ==========  ============

Among urgent requests, those holding the fewest cells go first. ``held``
counts the cells of the request's frame, from the head up to the
first read not yet granted, in cell times of a 100 Gb/s port (Section
4.10.1). A port's deadline is set by these cells, so the order is earliest
deadline first across speeds, to within the part of the head cell already
sent. Each read takes its bank for one cycle, and earliest deadline first
then supplies every read of a bank whenever some order of its reads does.

The coverage is one budget per bank. In any window of ``L + 1`` cycles at
one bank, with ``L`` the smallest lead of the reads ready in the window, at
most ``L + 1`` reads may fall due in it. These are the counted reads whose
lead ends in the window, the due walker read, and a due release read if the
free paths add one (each at most 1 in 33 cycles). A cut-through frame that
the speed rule holds at its start (Section 4.10.3) is due while it waits for
its ingress, so its reads are counted although it cannot underrun yet. At
the reset starts ``L`` is about 4 for the reads of cut-through frames, so
five of them fit in five cycles, and about 9 for the first read after a
stored start, so ten of those fit in ten cycles. The margin of a case is
``L`` less the longest wait, with the due walker read counted.

Every cell after the first of a packet avoids the banks of the packet's
previous 7 cells in the full build (Section 4.4). A 100 Gb/s port reading
one packet therefore asks one bank for at most one read in any 43 cycles.
A port has at most one frame being sent or due to start at a time, so the
16 ports ask at most 16 counted reads of one bank in such a window. A port
moving on from a frame to the next can add one more read, and so can a
packet placed under the waiver of Section 4.4.

The distributor ranks a bank given a cut-through cell in the previous cycle
behind every other open bank, keeps cut-through reservations off the banks
that cut-through reservations claim, and holds for one cycle a cut-through
reservation whose bank a ranked cut-through cell took (Section 4.4). While
every bank holds a prefetched row, the cut-through cells of one bank are
therefore written at least 2 cycles apart. A cut-through
read becomes ready when the next cell of its frame commits, 5 or 6 cycles
after its own cell for a full cell at line rate, but only 2 to 4 cycles after
it when the next cell is a short last cell. Cells written at ``t``, ``t+2``
and ``t+4`` can thus make three reads ready in cycle ``t+6``, and no fourth
cut-through read of the bank can join them. In a longer window the writes
2 cycles apart keep the count below one read per cycle. The covered cases are
given in the table below.

=================================================  ============  ==========
Reads of one bank                                  Longest wait  Margin
=================================================  ============  ==========
Up to five 100 Gb/s ports reading consecutive      5             6 or more
stored cells after their starts, and the due
walker read
Up to eight stored starts of frames of 4 cells     8             1
or more with their fourth cells in the bank,
and the due walker read
Up to three cut-through reads ready at once, and   3             1
the due walker read
Five reads due in five cycles: cut-through reads   4             0
at a lead of about 4, the due walker read and a
due release read
=================================================  ============  ==========

Five ports at 100 Gb/s need 0.92 reads per cycle, the due walker read
included. They settle into a round of 5 cycles per cell, which still gains
0.46 cycles per read, and their reads hold 3 cells or more.

The cases in the table below are not covered, and they remain a known
weakness of the design. The distributor's rules allow each placement. The
first three exceed the budget, so no order of the reads of the bank supplies
them, and the last follows from counting the head cell whole.

=================================================  ==================================================
Placement and timing                               Result
=================================================  ==================================================
Reads of one bank above one per cycle over a long  Each port loses lead until one of them underruns.
stretch, such as six or more ports at 100 Gb/s     Six ports need 1.10 reads per cycle
reading consecutive stored cells, or five beside
a steady stream of cut-through reads
More reads due in a window than its length plus    The last read waits longer than its lead.
one, the due walker read and a due release read    Examples are nine stored starts with their fourth
counted                                            cells in the bank beside the due walker read and a
                                                   due release read, and five starts at 2 cells of
                                                   complete cut-through frames (of 4 cells or more,
                                                   or of 3 cells that their ingresses did not follow
                                                   with another packet) or of stored frames at an
                                                   ``EGR_START`` of 2, with their third cells in the
                                                   bank beside the due walker read
Cut-through cells of several frames written to     The reads become ready up to once per cycle, and
one bank in consecutive cycles, which the          the lead of about 4 is spent
distributor allows only for a ranked cell while a
bank lacks a prefetched row
A port below 100 Gb/s near the end of a part-sent  It ranks with ports holding 3 while its deadline
head cell, with no other cell of its frame held    may be nearer, up to one of its own cell times
=================================================  ==================================================

The egress output asserts that a stored frame never underruns
(``a_stored_underrun``), so a test that reaches one of the uncovered cases
fails.

4.10 Egress (``dtm_egress``, one per port)
------------------------------------------

The egress reads the cells of the packets chosen by its scheduler, puts them
back in order in a cell FIFO and sends them as frames on ``m_axis``. It is
built from a read side (``dtm_egress_read``) and an output side
(``dtm_egress_output``). Its ports are listed below.

=============================  ====  ================  ==================================================
Port                           Dir   Type              Function
=============================  ====  ================  ==================================================
``deq_desc_valid``,            in    ``desc_t``        Dequeued descriptors
``deq_desc``
``egr_ready``                  out   logic             reg. Room for 2 more descriptors
``rd_req_valid[2]``,           out   ``rd_req_t``      reg. Read requests, held until granted.
``rd_req[2]``                                          ``bank_onehot`` is zero while not valid
``rd_gnt[2]``                  in    logic             Grants
``ptr_ret``                    in    ``ptr_ret_t``     Next-cell pointers and last-cell flags
``rd_data``                    in    ``rd_data_t``     Cell data, cell tag and double-bit error flag
``progress[P]``                in    ``progress_t``    Progress of the packet each ingress is writing
``port_urgent``                in    logic             The port is below its minimum rate
``mc_done_valid``,             out   ``walk_job_t``    reg. A multicast copy has read its last cell:
``mc_done``                                            ``head``, the cells read, ``src``, ``pg``. Held
                                                       until taken
``mc_done_ready``              in    logic             The completion is taken
``m_axis_*``                   out   see interface     AXI4-Stream master of the port
``tx_event``                   out   ``port_event_t``  reg. Frame sent, ended by underrun, or dropped
``cfg``                        in    ``rt_cfg_t``      Start thresholds, low mark, speed codes
=============================  ====  ================  ==================================================

4.10.1 Reads
~~~~~~~~~~~~

Descriptors wait in a 4-entry queue. Two read engines each follow one
packet's chain, and engine ``e`` owns request slot ``e``. A read reserves the
next slot of the ``EGR_FIFO_CELLS``-cell FIFO in output order, and the slot
index is the read tag (the low bits of ``TAG_W``). Data can therefore return
out of order while beats leave in order. At most 4 reads are requested and
not yet returned. Only the older packet reserves slots while it has cells
left to request, so the younger engine starts as soon as the older one has
asked for its last cell. An engine follows its chain with a loop of 4 cycles
(grant, pointer read, ``ptr_ret``, new request).

A read sets ``free`` for a unicast packet and never for a multicast one.

The rank of a request in the read scheduler (Section 4.9) is set by the
packet of its engine. A read of the frame being sent is urgent, at the
``held`` of that frame, whatever ``EGR_LOW``. So is a read of the packet at
the head of the FIFO once every cell of its start (Section 4.10.3) has been
granted and, for a cut-through frame still being written, once it has
reached its start age. Such a packet is due to start, because it then starts
as soon as that data arrives. Every other read belongs to a packet that has
not started and cannot underrun. It is placed at the start level
(``urgent`` and ``start`` set, ``held`` = 3) while the FIFO holds fewer than
``EGR_LOW`` cells whose data has arrived, while ``port_urgent`` is high, or
while the port sends no frame and its FIFO holds no arrived cell, whatever
``EGR_LOW``. Otherwise it is plain. A read of a packet that has not started
therefore never ties with a read of a started or due frame. The rule for
each read is given in the table below.

==========================================  ==========  =========  =============
Read of                                     ``urgent``  ``start``  ``held``
==========================================  ==========  =========  =============
The frame being sent                        1           0          Of the frame
The head packet, its start cells granted    1           0          Of the packet
and its start age reached
Any other packet, FIFO below ``EGR_LOW``,   1           1          3
``port_urgent`` high, or port idle with
no arrived cell
Any other packet, otherwise                 0           0          3
==========================================  ==========  =========  =============

The engine whose packet is being sent is found from the head slot of the
FIFO, which is ``alloc_slot`` less the cells reserved (``filled_count`` plus
``flight_count``). An engine's packet has started when the output is sending
while the head slot is the packet's first slot, and the engine keeps this in
a flag until it leaves the packet. After an underrun the output is no
longer sending, so the rest of the packet is read at the rank of a packet
that has not started.

The cells held are counted from the head of the FIFO up to the packet's last
cell or to the first read not yet granted, whichever comes first, so that
cells of the next packet are never counted. The count is scaled by the port's
speed code to cell times of a 100 Gb/s port (times 1, 2, 4 and 10 for 100,
50, 25 and 10 Gb/s) and capped at 3. The ``urgent`` and ``start`` bits and
``held`` of both request registers are loaded in every cycle, for a new and a
waiting request alike, so they lag the FIFO by one cycle. A waiting read can
therefore rise to the level of its frame when its packet becomes due, and
fall back when its frame ends in an underrun. The read of the frame being
sent never ranks below the other request of its port, which is at the start
level or plain.

The read scheduler's grant is combinational from these registers (Section
4.9), so each request also carries one-hot copies of its bank and level.
``bank_onehot`` is loaded with the request and cleared with its valid, and
``held_onehot`` is loaded with ``held`` in every cycle.

A chain ends at the cell whose last-cell flag returns on ``ptr_ret``, or at the
cell count of the descriptor, whichever comes first. A cut-through frame that
was cut short at its ingress therefore ends after its last written cell.

4.10.2 Cut-through reads
~~~~~~~~~~~~~~~~~~~~~~~~

Each engine registers the ``progress`` of its packet's ingress every cycle.
The packet is complete when the registered progress shows another head,
``valid`` low or ``last_committed``, and this is latched until the engine
leaves the packet. The latch is needed because a unicast head is freed by its
read and can come back as the head of a later packet of the same ingress. A
store-and-forward packet is complete from the start.

While its packet is not complete, an engine requests cell ``k`` only when the
registered ``committed`` is at least ``k+2``. The next-cell pointer of cell
``k`` is written when cell ``k+1`` is committed, so a read never follows a
pointer that has not been written. The last cell is read only after the
packet is complete. The first cell of a cut-through packet is requested one
cycle after the descriptor reaches its engine, once its progress is known.
Once the frame is due to start or has started, every read of it is urgent
(Section 4.10.1), also at ``EGR_LOW`` 0, because its lead is set by the pace
of its ingress and not by the FIFO level.

4.10.3 Frame start
~~~~~~~~~~~~~~~~~~

A frame starts when the FIFO holds, from its first cell on, the number of
cells given in the table below, or when its last cell has arrived. The
threshold is taken from the active configuration when the descriptor enters
its read engine, which is the packet boundary of the egress. A cut-through
frame of up to 3 cells starts whole when its ingress has already begun a
later packet as its engine takes it. The engine first sees the progress of
the ingress in the cycle after it takes the frame (Section 4.10.2), which is
also the earliest cycle of the first read, and decides the start from that
look.

=========================================  ==================================================
Frame                                      Cells held before the first beat
=========================================  ==================================================
Store-and-forward, unicast, 1 to 3 cells   ``cells``
Store-and-forward, unicast, 4 cells or     ``min(cells, EGR_START)``
more
Cut-through, unicast, 1 to 3 cells, its    ``cells``
ingress on a later packet when taken
Cut-through, unicast, other                ``min(cells, PORT_CT_START[p])``
Multicast                                  ``min(cells, max(S, 4))``, ``S`` the value above
=========================================  ==================================================

Both thresholds below 2 count as 2, and values above 8 count as 8. The speed
rule is checked again with the active configuration at the start of a
cut-through frame. When the speed code of the ingress is now above that of
the port, the frame also waits until its engine has seen the packet complete.

A cut-through frame that its ingress is still writing also waits for its
start age (interface specification, Section 4.3). The first beats of such a
frame may arrive faster than the line rate of the port, for example back to
back at 25 Gb/s, while the later beats keep to the line rate counted from the
first. Started as soon as it held ``need`` cells, the frame would send them
before its later cells could be written, and it would end in an underrun
although no beat was late (Debrecen-TM Design Review, DR-54). It therefore
starts no earlier than a frame whose beats arrive at the line rate. That
frame has cell ``need`` complete at the latest ``floor((4 need + 3) B)``
cycles after its first beat, with ``B`` the beat time of the port (256 bits
at its line rate in cycles of 1,876 ps), and starts ``StartLag`` = 12 cycles
later at the earliest. Of these, 3 cycles write the cell, 2 pass before its
engine sees the commit and 7 read the cell before it.

The egress cannot see the first beat. The ingress counts the age of its
packet from the grant of the first cell (``progress.age``, Section 4.1), and
that grant follows the first beat by at least ``AGE_LEAD`` = 11 cycles. The
admission response comes at ``t+7`` (Section 3), the four beats of the first
cell drain from staging in ``t+8`` and ``t+9``, the write request is
registered at ``t+10`` and the grant at ``t+11``. The engine sees the age
``SeenLag`` = 2 cycles late, through the progress register and its own
watch register. The gate of a frame, in the age seen by its engine, is
therefore ``floor((4 need + 3) B) + StartLag - AGE_LEAD - SeenLag``.
``dtm_egress_read`` holds the gates in a constant table over the speed code
and ``need`` from 0 to 8, built by a constant function. An engine registers
the gate of its frame when it takes the descriptor, so the start adds only a
compare of two registers. The gates are given in the table below.

==========  ==========  =================================================
Speed       ``B``       Gate at ``need`` = 2, 3, 4, 5, 6, 7, 8 (cycles)
==========  ==========  =================================================
100 Gb/s    1.365       14, 19, 24, 30, 35, 41, 46
50 Gb/s     2.729       29, 39, 50, 61, 72, 83, 94
25 Gb/s     5.458       59, 80, 102, 124, 146, 168, 190
10 Gb/s     13.646      149, 203, 258, 312, 367, 422, 476
==========  ==========  =================================================

The start is held while the progress watched by the frame's engine names
the frame's packet, its last cell is not committed and the age is below the
gate. A store-and-forward frame, a complete cut-through frame and one whose
ingress has begun another packet are never held. The read side passes the
hold of each engine to the output side (``age_wait``), which matches it to
the head slot as for the speed rule. The read side counts a held frame as
not yet due, so its reads keep the rank of a packet that has not started
(Section 4.10.1). ``dtm_egress_read`` asserts that no such frame starts
below its gate (``a_ct_start_age``) and that a frame held at its start keeps
the start count its gate was taken with (``a_ct_start_need``). A short frame
made whole later takes a larger count, but its last cell is then committed,
so it is never held.

A frame whose first grant comes later than ``AGE_LEAD`` after its first beat
starts later than the gate needs, by the difference. At 100 and 50 Gb/s the
first grant of a frame at the line rate waits for the admission response, as
for an early head, so the gate is met when its start cells are held and its
start does not move. At 25 and 10 Gb/s the first cell of such a frame is
complete only about 3 beat times after the first beat, and the gate holds
its start by about 7 and 31 cycles. A gate of ``4 need + 3`` beat times less
``AGE_LEAD`` alone would start an early head about 10 cycles ahead of a
frame at the line rate, and such frames still end in an underrun at 25 and
50 Gb/s.

A frame of up to 3 cells that starts whole has no read after its first
beat, so it cannot underrun wherever its cells lie. The limit of 3 cells is
set by the reads that one bank can be asked for over a long stretch. A read
after the start of a frame started at ``S`` cells is a read of cell ``S`` or
later, counted from 0. Any 8 consecutive cells of a packet lie in different
banks in the full build (Section 4.4), so a frame of ``c`` cells has at most
``ceil((c - S) / 8)`` such reads in one bank, and a 100 Gb/s port sending
such frames back to back takes ``5.46c`` cycles per frame. The distributor
allows the same position of every frame to lie in one bank, and a cell
placed under the waiver of Section 4.4 can add one read. The figures that
Section 4.9.1 uses are given in the table below, for the 16 ports of the
full build at 100 Gb/s.

==========================================================  ================
Figure                                                      Value
==========================================================  ================
Stored or cut-through frame started whole                   1 to 3 cells
Reads after the start in one bank, frames of 3 cells        0.98 per cycle
started at 2 cells
Reads after the start in one bank, frames of 4 cells or     0.73 per cycle
more started at 2 or 3 cells
Due walker and release reads of one bank                    0.06 per cycle
Lead of the first read after a stored start at the reset    about 9 cycles
``EGR_START`` of 3
Lead of the first read after a start at 2 cells             about 4 cycles
==========================================================  ================

Frames of 3 cells started at 2 cells would ask one bank for 1.04 reads per
cycle with the walker and release reads, more than it gives, so every port
would lose lead until one underran. This holds for complete cut-through
frames as for stored ones, because both are read without waiting for their
ingress. An ingress writing such frames back to back has begun the next
packet by the time each of them is complete, so every frame of the run that
waits in a queue until then starts whole, except the last. A frame that its
ingress has not followed with another keeps its cut-through start. Starting it whole would add a chain loop (4 cycles) to
the first-beat latency of frames of 3 cells only, and widen the spread that
the interface specification (Section 4.4) bounds to 4 cycles. Frames of 4
cells or more stay below one read per cycle, because
``ceil((c - S) / 8) / c`` is largest at ``c`` = 4 for a start ``S`` of 2 or
3. Over a few cycles their reads are counted as in Section 4.9.1.

The reset ``EGR_START`` is 3. A stored start then reads its fourth cell with
a lead of about 9 cycles, which covers about eight stored starts in one bank
beside the due walker read (Section 4.9.1), at one cell time (5.46 cycles at
100 Gb/s) of latency more than a start of 2. Covering the stored starts of
all 16 ports in one short window needs more lead. The reads due at one bank
there are one per port, the due walker read and a due release read, so they
need a lead of 17 cycles, which a start of 5 cells gives (about 20 cycles).
The urgent bound of 32 cycles alone needs a start of 8. Each cell of start
adds one cell time of latency and costs throughput after short frames. A
packet's engine starts only once the engine before it has asked for its
last cell, and it follows its chain at one read in 4 cycles, so the start
of a long frame comes about 4 cycles per start cell after the read of a
short frame before it, while a 64-byte frame leaves in less than 4 cycles.
A cut-through frame of up to 3 cells that starts whole waits one chain loop
(4 cycles) longer than at a start of 2.

Once started, a frame has no idle cycle until its last beat. ``tuser.ecn`` is
the descriptor's ECN mark on every beat. The last beat carries ``tkeep`` from
the length, except for a cut-short frame, whose last cell is sent whole.

4.10.4 Errors
~~~~~~~~~~~~~

The cases below end a frame with the error flag, or drop it, as listed.

==========================================  ==============================================  =============================================
Case                                        Output                                          ``tx_event``
==========================================  ==============================================  =============================================
Double-bit error in a cell of the frame     Error flag on the last beat                     ``pkt``, ``err``
Last cell with ``tag.err``, frame started   Error flag on the last beat                     ``pkt``, ``err``
Last cell with ``tag.err`` before start     No beat, cells read and popped                  ``drop``, ``pkt`` = 0
Next cell missing inside a frame            One extra beat: ``tlast``, error flag,          ``pkt``, ``err``, ``underrun``
(underrun)                                  ``tkeep`` all ones, data zero
==========================================  ==============================================  =============================================

An underrun is expected only in a cut-through frame whose ingress stalled.
The placements of Section 4.9.1 that the reads of a bank cannot supply are a
known weakness of the design. The output side asserts that no
store-and-forward frame underruns (``a_stored_underrun``).

After an underrun the rest of the packet is still read, and its cells are
popped from the FIFO as they arrive without a beat. A packet dropped before
its start is found when its whole chain, last cell included, is in the FIFO.
The drop waits until the output register is empty, so its ``tx_event`` never
falls in the cycle of a frame's. The byte count of ``tx_event`` is summed
from the ``tkeep`` bits of the beats transferred, so a flagged frame counts
what it was sent with.

4.10.5 Multicast copies
~~~~~~~~~~~~~~~~~~~~~~~

A multicast copy reads every cell without freeing it, and each read still
returns its queue cell to admission. After the copy's last read is granted,
its engine reports ``mc_done`` with the number of cells it read and takes no
new packet until the report has moved to the output register. The reports of
the two engines are taken in turn.

4.10.6 Descriptors in flight
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The packets that have been dequeued and have not started on ``m_axis`` (in the
descriptor queue, in the read engines or waiting in the FIFO) number at most
6, counting a dequeue the scheduler may have in flight. A packet leaves this
count at its first beat or when it is dropped before its start. ``egr_ready``
is low when another dequeue could exceed the bound or fill the descriptor
queue past 2 entries. This bounds how many frames of a paused class can still
start. ``tx_event`` follows the cycle after the last beat is transferred.

4.11 Control (``dtm_control``)
------------------------------

The control unit implements Section 10 of the interface specification: the
AXI4-Lite slave, the shadow and active configuration, the counters,
watermarks, ECC log, interrupt and group-table accesses. Its ports are listed
in the table below.

=============================  ====  ================  ==================================================
Port                           Dir   Type              Function
=============================  ====  ================  ==================================================
``s_axil_*``                   -     see interface     AXI4-Lite slave
``cfg``                        out   ``rt_cfg_t``      reg. Active configuration
``cfg_commit``                 out   logic             reg. High in the cycle ``cfg`` takes a commit
``rx_event[P]``,               in    ``port_event_t``  Per-port frame events
``tx_event[P]``
``adm_event[P]``               in    ``adm_event_t``   One per decided frame, per ingress port
``stream_valid[P]``,           in    ``enq_req_t``     Enqueue streams and the copies accepted from them
``stream_head[P]``,
``stream_ack[P]``
``deq_desc_valid[P]``,         in    ``desc_t``        Dequeued descriptors
``deq_desc[P]``
``ecc_report[Banks]``          in    ``ecc_report_t``  ECC reports
``queue_cells[Queues]``        in    ``CellCountW``    Queue depths
``pg_usage[P][8]``,            in    ``pg_usage_t``    Group use and shared use, for the watermarks
``shared_used``
``free_cells``                 in    ``CellCountW``    Free cells
``gt_req_valid``, ``gt_req``   out   ``gt_req_t``      reg. Group table read or write
``gt_rsp_valid``, ``gt_rsp``   in    ``port_mask_t``   Group table read answer
``irq``                        out   logic             reg. Interrupt
=============================  ====  ================  ==================================================

The unit is split into the modules listed in the table below.

=================================  ==================================================================
Module                             Function
=================================  ==================================================================
``dtm_control``                    AXI4-Lite channels, decode, read stages, interrupt
``dtm_control_shadow``             Shadow registers, commit and the active configuration
``dtm_control_counters``           Port counters, ``PG_LOSSLESS_DROP``, ECC counters, interrupt events
``dtm_control_queue_counters``     Per-queue enqueue, dequeue, drop and ECN counters
``dtm_control_wide_counter``       One 64-bit counter in two 32-bit halves
``dtm_control_watermarks``         Queue, group, headroom and shared-pool watermarks
``dtm_control_ecc_log``            16-entry ECC error log
``dtm_control_group``              ``MC_GROUP`` accesses through ``gt_req`` and ``gt_rsp``
=================================  ==================================================================

A write fires in the cycle after AW and W have both been accepted and takes
effect one cycle later, so a read accepted in the same cycle as the write
samples the old value. B is valid 2 cycles after the later of AW and W is
accepted. A write of 1 to ``COMMIT``
bit 0 loads every field of ``cfg`` from the shadow registers in one cycle,
with ``cfg_commit`` high in that cycle, 2 cycles after the write fires.
``cfg`` changes at no other time. Reads of shadowed registers return the
shadow copy.

The flops of ``dtm_control_shadow`` take their reset from a one-stage
``dtm_reset_sync`` of their own and leave reset one cycle after the rest of
the block. Their reset tree is then driven by a flop inside the block, and
not by ``rst_n`` with the input budget of a layout cut (Section 8.2). The
earliest write or commit reaches the shadow block in the third cycle after
reset ends, one cycle after the shadow block has left reset, so the later
release cannot be seen at the ports. An assertion checks that no write or commit arrives while
the shadow block is still in reset.

A read passes through five stages after the address is accepted: decode,
sample (local registers, the shadow register word, which the shadow block
registers and gives one cycle later, and the first stage of the counter
read ports), combine, add (the queue counters' sum, and the high half of a 64-bit counter
gains its pending carry) and answer, so R is valid 6 cycles after AR is
accepted. A queue counter read that the queue counters refuse waits one cycle
in decode, and R is then valid after 7 cycles. A read of a 64-bit counter's
low word also loads the high half into a capture register, which answers
reads of any high word. The port counters lag their events by 2 cycles and
the queue counters by 3. A read samples them 2 cycles after AR, or 3 after a
refusal, so it sees every event up to 1 cycle before AR, within the 4 cycles
allowed.

Each queue sums its enqueue events over all ``P`` streams in one cycle and
registers the sum before it is added into a short accumulator per queue and
counter. The sum and the accumulation do not fit one cycle together, because
the population count of the copies and the compressor tree of the bytes
follow the input registers. The drop and ECN counters sum the ``adm_event``
of all ingress ports the same way, by reason. Each sum is written in gates,
a carry-save tree of full adders and one Sklansky prefix adder, so that its
depth is fixed by the number of streams. The ECC log and the error counters
count the bank reports of a cycle the same way. The dequeue events pass
through one more register, so every queue counter lags its events equally.
The counters themselves are kept in one ``dtm_ram_1r1w`` word per queue (452 bits). A
sweep flushes one queue per cycle in two stages. The RAM is read in stage 0,
together with a registered one-hot select of the queue and the source of the
old word. In stage 1 the accumulator is taken through an AND-OR tree under
that select and restarts from the increments of that cycle, and the sum is
formed and written back. A queue flushed in two consecutive cycles takes the
old word from the register of the previous write, because the RAM returns
the old word for a read in the cycle of a write. A word not written since
reset reads as zero, so the RAM needs no clearing. A 64-bit counter is stored
with the carry out of its low half still pending, so a flush adds the
accumulator into the low half and the pending carry into the high half in
parallel.

A read of a queue register flushes that queue in place of the sweep, with
the RAM read in the cycle the address is decoded, and answers with the word
written in stage 1, so a 64-bit counter is read whole and no event is
lost. The queue counters refuse a read in the cycle after a read, through
``rd_ready``, so the sweep keeps at least every other slot and every queue
is flushed at least once every ``2 Queues`` cycles, whatever the reads. The
read channel issues reads at least 7 cycles apart, so the refusal does not
occur in normal operation. The accumulators are sized for the largest
increments over that gap, 148 bits per queue in the full build (26 for
enqueued bytes, 22 for dequeued bytes, 13 for copies and for each drop
counter, 9 for dequeued copies), against the 452 bits of the counters.

The 32-bit counters cannot wrap within one second at line rate: the
fastest, a queue's drop counter, sees at most the 64-byte frame rate of all
``P`` ingress ports, about 2.4 x 10\ :sup:`9` per second. The port counters
stay in flops, where a 64-bit counter adds into its low half and registers
the carry, which the high half takes in the next cycle.

The watermarks compare the present queue depth, group use, headroom use and
shared use with their highest values every cycle and keep the largest value
seen. These inputs come from admission flops and are not registered again. A
write sets a watermark to the present value.

The ECC log keeps 16 entries in flops. Reports of one cycle are appended in
bank order, lowest bank first, while the log has room, and the others are
lost. The lost count saturates at 65,535, clears when an entry is popped from
a full log, and every loss sets interrupt bit 4. The losses of a cycle are
registered before they are added, so the lost count follows the log by one
cycle. ``ECC_LOG_ENTRY`` reads the
oldest entry, or zero when the log is empty.

``MC_GROUP`` accesses use ``gt_req``. A read issues ``gt_req`` 2 cycles after
AR and answers on R the cycle after ``gt_rsp_valid``, so a replicator that
answers within 12 cycles keeps the access within 16. A write whose byte
strobes cover every port bit is issued at once; with partial strobes the
entry is read first and merged. B answers 4 cycles after the write request,
and the replicator must apply a table write to lookups within those 4
cycles. At most two table reads are outstanding, one per AXI4-Lite channel,
and the replicator must answer them in request order.

The reset values that depend on the build follow the formulas of Section
10.4 of the interface specification, with ``DESC_RESERVE`` =
``min(614 P, 3 L (D - 16) / 4)``, which is 9,824 in the full build (``D`` =
2,048) and 288 in the reduced build (``D`` = 64).

5 Accounting invariants
=======================

Every row of the buffer is at every cycle either free (fresh, in a free-row
FIFO or prefetched) or allocated to exactly one packet. A row is allocated by
a write grant and freed by a read grant with ``free`` set, never twice. The
distributor asserts that free rows plus allocated rows equal banks times rows.

6 Cut-through, flow control and multicast
=========================================

The rules below were settled before these features were designed, and the
units follow them.

6.1 Cut-through
---------------

The ingress publishes, every cycle, the packet ID of the packet it is
writing, the number of its cells committed, whether its last cell is
committed and the cycles since its first cell was granted. An egress reads cell ``k`` of a cut-through packet only when cell
``k+1`` is committed or cell ``k`` is the committed last cell. A descriptor
whose packet ID differs from the one published by its ingress describes a
complete packet. The first cell of a packet cannot be reused while its
descriptor waits in a queue, so the packet ID identifies the packet for as
long as it is queued, whatever the number of later packets of its ingress.
Once the egress reads the first cell of a unicast packet the row can return
as the ID of a later packet, so the egress latches completion from the first
cycle it sees the last cell committed or another ID. This replaces a 48-bit
sequence number per descriptor, which would have cost about 6 Mbit of
descriptor RAM.

A cut-through frame may end with fewer cells than its declared length. The
link memory therefore keeps a last-cell flag per row, beside the next-cell
pointer in the link RAM, set by the commit of the last cell and cleared by
every pointer write. The flag
returns on the pointer path, and the egress and the free walker end the chain
there instead of following a pointer that was never written for this packet.

The speed rule is checked again when a cut-through frame starts. If the
ingress is now slower than the egress, the frame waits for its last cell.

6.2 Priority flow control
-------------------------

Priority group ``g`` drives ``xoff_tx[i][g]`` and is lossless when class
``g`` is lossless. A lossless frame that fits neither its minimum nor the
shared space goes into its group's headroom of ``PG_HEADROOM[g] >> speed``
cells and sets the group's XOFF in the same decision, so a dynamic threshold
below ``PG_XOFF`` cannot drop lossless frames with the headroom empty. XOFF
is cleared by level, only when the group's headroom use is zero, its shared
use is below the XON level (Section 4.3.4) and every slice has its
descriptor reserve free. Released cells are credited to headroom first, then
to shared use, then to the minimum, so a group leaves XOFF only after its
headroom has drained.

Descriptors are counted per slice and per egress port for every class.
Lossy frames are held to ``SLICE_DESC_LIMIT`` and ``PORT_DESC_LIMIT`` per
target, and lossless frames to neither. Every lossless group of every
ingress port enters XOFF while any slice has fewer free descriptors than
``DESC_RESERVE``, and not only a slice the group sends to, because lossless
multicast in flight after XOFF can otherwise exceed the free descriptors of
one slice. A slice holds ``slice_lanes x lane_descs`` descriptors, 16,384 in
the full build.

6.3 Multicast
-------------

Multicast cells are freed only by the free walker, after the last copy is
read. The walker must therefore free up to 5 cells per cycle, the worst-case
cell arrival rate. Each bank has two release chains of its own, and the banks
share a pool of one more chain per bank. The 48 release chains of the full
build free up to 12 cells per cycle of release jobs, and the walker may take
a grant from every bank in one cycle. The jobs of one bank can hold its own
chains and the whole pool, 18 chains that free 4.5 cells per cycle, so
packets whose heads gather in one bank are released as fast as they are
read. Its release-job queues are sized for that rate. A
one-cell release job skips the chains and is freed without a read through the
release queue of its bank, on the bank's read-list port in a cycle without a
read free or on its walker-list port in a cycle without a discard (Section
4.6).

The cells of one multicast packet must be spread over banks, because every
copy reads every cell. The distributor treats the banks holding the last
``min(7, Banks/2)`` cells of the packet being written as not free for that
packet, and a multicast frame starts at its egress only with enough cells in
the FIFO to cover a 16-cycle read wait.

7 RAM budget
============

The RAMs of the full build, all behind ``dtm_ram_1r1w``, are listed in the
table below. A descriptor is 49 bits (packet ID, length, cells, ingress port,
group, class and three flags), and its lane also keeps an 11-bit next pointer
and an 11-bit free-list entry per descriptor.

========================  =========  ===============  =========
RAM                       Instances  Words x bits     Total
========================  =========  ===============  =========
Cell bank                 16         2,048 x 1,162    38.1 Mbit
Links, pointer and flag   16         2,048 x 16       0.52 Mbit
Free-row FIFO             16         2,048 x 11       0.36 Mbit
Descriptor lanes          64         2,048 x 71       9.3 Mbit
Reference counts          16         2,048 x 5        0.16 Mbit
Group table               17         4,096 x 16       1.11 Mbit
Egress cell FIFO          16         8 x 1,024        0.13 Mbit
Queue counters            1          128 x 452        0.06 Mbit
========================  =========  ===============  =========

Doubling the descriptor pools to 2,048 per lane added 4.7 Mbit. A 48-bit
sequence number per descriptor would have added another 6.3 Mbit, which is
why cut-through identifies a packet by its packet ID (Section 6.1).

8 Layout
========

``make pnr`` places and routes the reduced build on the ASAP7 PDK with the
OpenROAD flow, and is not part of ``make ci``. The whole reduced build is far
larger than one flow run on the project's machine can take, so every unit is
laid out as a block of its own, and the largest units as partitions (Section
8.3). ``PNR_UNITS`` names the twelve units, or the partitions of a unit that
is cut: the read scheduler, the distributor, the reference counts, the link
memory, the queue-manager slice, the replicator, the ingress, admission,
control, the egress, the egress scheduler and the cell bank. Every block uses
the same flow configuration and the same SDC. A unit whose ports use the
build's types is wrapped by a block (``dtm_pnr_UNIT``) that takes those types
from ``dtm_pnr_pkg``, the reduced configuration's copy of ``dtm_types.svh``.
The cell bank has only integer parameters and is placed directly with 256
rows. The results of the runs are given in the Layout section of the README.

8.1 RAM macros
--------------

The flow refuses an array of more than 4,096 bits. With ``DTM_RAM_MACROS``
defined, ``dtm_ram_1r1w`` builds such a RAM from the PDK's register-file
macros in ``dtm_ram_tiles``. These have one read and one write port, like the
wrapper, and a write mask that is tied high. The macro is chosen by the depth
of the RAM: ``fakeregfile_32x46`` up to 32 words, ``fakeregfile_64x64`` up to
64 and ``fakeregfile_128x64`` above. The RAM is tiled in rows of macros, each
row enabled by its part of the address, and a row select registered with the
read picks the read data. Simulation and every other build keep the
behavioral array.

The link memory and the distributor lower the bound to 1,024 bits in the
flow configuration (``DTM_RAM_FLOP_BITS``), so that their link RAMs and
free-row lists are mapped too. The RAMs of the reduced build that are mapped
are listed below. Every other RAM holds 4,096 bits or fewer and stays in
flops.

================  =========  ============  ======================  ==============
RAM               Instances  Words x bits  Macro                   Macros per RAM
================  =========  ============  ======================  ==============
Cell bank         4          256 x 1,162   ``fakeregfile_128x64``  2 x 19 = 38
Egress cell RAM   4          8 x 1,024     ``fakeregfile_32x46``   1 x 23 = 23
Queue counters    1          32 x 452      ``fakeregfile_32x46``   1 x 10 = 10
Link RAM          4          256 x 11      ``fakeregfile_128x64``  2 x 1 = 2
Free-row lists    8          256 x 8       ``fakeregfile_128x64``  2 x 1 = 2
================  =========  ============  ======================  ==============

The macro simulation models are written for the project. Like the wrapper,
a read of the word being written returns the old word. An unknown write
enable writes X to the addressed word, and an unknown read enable or address
reads X, so a netlist that leaves an enable undecided shows X in gate-level
runs. The flow's 4,096-bit check is raised to 8,192 bits, because the
four-cell FIFOs of the cell path (4,132 bits) are kept in flops.

8.1.1 Macro placement
~~~~~~~~~~~~~~~~~~~~~

The floorplan script places the macros of every unit that has them (the
cell bank, the egress, control's queue counters, the link memory and the
distributor) in two rows along the bottom and top of
the core, and the flow's macro placer is not run. Every pin of these macros
is an M4 stub on the left edge, with read data, write data and addresses on
the lower half. The rules are listed below.

=====================  ============================================================
Item                   Rule
=====================  ============================================================
Order                  Sorted by name, the first half in the bottom row, so the two
                       tiles of one bank column face each other
Orientation            Bottom row MX, top row R0, so the read data of both rows
                       faces the logic in the middle. The pin edge stays on the left
Columns                Core width over the macros per row. Each macro stands at the
                       right of its column with 1 um behind it, too little for a
                       standard-cell row, and its channel on the pin side
Origin                 On a placement site and row, with every pin centre on an M4
                       track and an M5 track
Power straps           No M5 strap pair within 0.2 um of a pin edge. A channel that
                       keeps standard-cell rows (wider than 4 um, with the rows'
                       2 um halo on both sides) holds at least one whole strap pair
Channel                At least 6 um on the pin side, or the script stops
=====================  ============================================================

The column is moved left by placement sites until the strap rules hold. The
mirrored 128 x 64 macro has its pins half a track off the M4 grid
when its origin is on the grid, so the origin of the bottom row is chosen
for the mirrored pin positions. The power grid is the platform's (M1 and M2
rails, M5 and M6 straps every 5.4 um, macro M4 rails joined to M5). A
channel between macros whose rows no strap crosses cannot be powered, and
power-grid insertion then stops (PDN-0179).

8.2 Constraints
---------------

Every unit and partition is laid out with the same SDC, and the budgets of
a port are chosen so that the sender's output delay and the receiver's input
delay add up to one period. Both corners use the same SDC. The slow corner
(WC) is the PDK's SS library at 0.63 V and 100 C, the fast corner (BC) the FF
library at 0.77 V and 25 C. The macros have one timing view, which is used
at both. The default values are listed below.

======================  ==========================================
Item                    Value
======================  ==========================================
Clock ``clk``           1,876 ps
Input delay             469 ps maximum, 50 ps minimum
Output delay            1,407 ps maximum, -50 ps minimum
Chip output delay       938 ps maximum, -50 ps minimum
``rst_n`` input delay   469 ps maximum, 50 ps minimum
Input drive             ``BUFx2_ASAP7_75t_R``
Output load             2 fF
======================  ==========================================

Port delays are measured from the clock at one flop of the unit
(``-reference_pin``). The flops of the neighbouring units sit on the same clock
tree, so after clock tree synthesis their launch and capture move with its
insertion delay. A unit input is expected a quarter of the cycle after the
edge, which a registered output or one a few gates from its flops meets,
so a sender must deliver by 469 ps. Every
receiver is hold-repaired for an input that changes 50 ps after the edge at
the earliest, and the minimum output delay of -50 ps makes every sender hold
its outputs that long, so hold across a unit boundary is checked on both
sides.

An output that passes deeper logic shares the cycle with its receiver at a
later arrival, and an output taken straight from a flop can give its
receiver an earlier one. These split budgets are listed in the table below,
with the arrival that both sides use.

====================================================  ==============================  ===========  ==========  ============
Sender                                                Receiver                        Output (ps)  Input (ps)  Arrival (ps)
====================================================  ==============================  ===========  ==========  ============
Read scheduler ``rd_gnt``                             Egress ``rd_gnt``               776          1,100       1,100
Read scheduler ``wk_gnt``                             Link memory ``wk_gnt``          856          1,020       1,020
Link memory ``walk_ready``                            ``ingress_main``                876          1,000       1,000
Link memory ``rel_ready``                             Reference counts                876          1,000       1,000
Link memory ``rel_free_valid``                        Distributor,                    1,076        800         800
                                                      ``admission_counters``
``admission_counters`` ``slice_open``, ``port_open``  ``admission_main``              938          938         938
``admission_main`` descriptor limits (flops)          ``admission_counters``          1,576        300         300
``qm_slice_main`` ``alloc_taken``                     ``qm_slice_lanes``              1,081        795         795
``qm_slice_lanes`` ``alloc_valid``, ``alloc_idx``     ``qm_slice_main``               726          1,150       1,150
``qm_slice_main`` ``desc_wr_en``                      ``qm_slice_lanes``              1,111        765         765
``qm_slice_main`` ``link_wr_en``                      ``qm_slice_lanes``              1,106        770         770
``qm_slice_main`` ``link_wr_idx``                     ``qm_slice_lanes``              1,286        590         590
``qm_slice_main`` ``stream_ack``                      Replicator, ``control_queues``  1,291        585         585
``qm_slice_main`` ``q_backlog``                       Egress scheduler                1,376        500         500
``ingress_intake`` heads, flags, counts               ``ingress_main``                1,201        675         675
``ingress_main`` pops                                 ``ingress_intake``              626          1,250       1,250
``control_queues`` ``rd_ready`` (flop)                ``control_main``                1,576        300         300
``control_main`` ``queue_counters_rd_start``          ``control_queues``              1,301        575         575
``control_main`` ``queue_counters_rd_queue``          ``control_queues``              1,381        495         495
====================================================  ==============================  ===========  ==========  ============

The three paths that cross a cut without a flop (Section 8.3) share the
cycle between their parts. The ingress gives each of its three parts about a
third of the period, and the intake's share is 50 ps over a third, because
the cell assembly's layout takes the heads with time to spare. The admission
open flags take an even share.

The outputs of ``qm_slice_main`` in the table are due 13 to 18 ps after
the arrivals that its layout gave them after global routing at the slow
corner. ``stream_ack`` is one gate and two buffers from the replicator's
``stream_head``, which arrives at 469 ps. The pools take ``alloc_taken``
through their free lists into ``alloc_idx``, and the time that the free
lists and the enqueue match leave on that path is split evenly between the
two partitions. The read grant passes the bank picks of five urgent levels
and the port precedence, so it arrives later than the walker grant. The link
memory's ready outputs follow the job's valid and cell count in the same
cycle, and its release frees follow the read free of the same cycle. The
descriptor limits leave ``admission_main`` from flops and arrive early, to
give the counters' limit compare the time it needs before
``port_open``, and the queue counters' read ready leaves a flop and arrives
early as well. The register interface's read start and read queue follow
the AXI read handshake and are due about 20 ps after their routed arrivals.

The outputs with logic behind them were found from the coarse netlist of
every partition (``syn/pnr/port_kinds.tcl``, then
``syn/registered_outputs.py``). They are listed in the table below. An output
not in the split table has the default budget and must arrive by 469 ps.

==========================  ===============================================================
Partition                   Outputs with logic
==========================  ===============================================================
``read_sched``              ``rd_gnt``, ``wk_gnt``, ``bank_rd``, ``release_cell``
``link_memory``             ``wk_req``, ``walk_ready``, ``rel_ready``, ``rel_free``,
                            ``rel_free_valid``
``mc_refcount``             ``rel_valid``, ``rel_job``, ``mc_done_ready``
``egress``                  ``rd_req``
``replicator``              ``enq_ready``
``qm_slice_main``           ``stream_ack``, ``q_backlog`` and the pool ports of every lane
                            (``alloc_taken``, write, link, read and free ports)
``qm_slice_lanes``          ``alloc_valid``, ``alloc_idx``
``ingress_main``            ``enq_valid``, ``enq_req``, ``walk_valid``, ``walk_job`` and
                            the pops to the intake
``ingress_intake``          ``s_axis_tready`` and every port to the cell assembly
``admission_counters``      ``slice_open``, ``port_open``
``control_main``            ``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``,
                            shadow write and commit, and the queue counter read request
                            (``queue_counters_rd_start``, ``queue_counters_rd_queue``)
==========================  ===============================================================

The distributor, ``admission_main``, ``control_shadow``, ``control_queues``
and the egress scheduler have registered outputs only.

``rst_n`` is a false path until clock tree synthesis. Before placement the
asynchronous reset is one unbuffered net to every flop, so only data pins
are timed there. The exception is removed before clock tree synthesis, and
recovery and removal from ``rst_n`` are then timed against its input delay,
so the top-level reset tree from the synchronizer to a unit must arrive
within 469 ps of the edge. No data path starts at ``rst_n``, because the
ready outputs take ``ready_rst_n``, which is driven by a flop of its own
and has the default input budget.

8.3 Flow, partitions and placement
----------------------------------

``make pnr`` lints the layout blocks and then runs every name in
``PNR_UNITS`` through the whole flow, one after another. The stages and the
settings of the project for each are listed in the table below.

===========  =================================================================
Stage        Settings
===========  =================================================================
Synthesis    slang frontend with an unroll limit of 100,000, arrays of up to
             8,192 bits kept in flops (Section 8.1), the cut hook of a
             partition (``SYNTH_CANONICALIZE_TCL``)
Floorplan    Die sized by ``die_size.tcl``, core 2.16 um inside the die,
             macros placed by ``macro_place.tcl`` (Section 8.1.1), the
             platform's tap cells and power grid
Placement    Ports on every M4 and M5 track, global placement at a density of
             0.60 (0.45 in the cell bank, which has routability-driven
             placement turned off), resizing and detailed placement
Clock tree   Recovery and removal from ``rst_n`` timed from this stage on
             (``reset_timing.tcl``), macro clusters within 30 um, the macro
             tree not padded to the latency of the flops, hold repair
Routing      Global and detailed routing, fill
Sign-off     Signal nets without wire, macros placed, die area and
             utilization, worst setup and hold slack at both corners
             (``signoff.tcl``, on the routed database and its parasitics)
===========  =================================================================

``make pnr`` copies the logs and reports of each run into the unit's results
folder, prints one table of every name in ``PNR_UNITS`` with
``syn/pnr/check.sh`` and then runs ``make gate`` (Section 8.4).
``make pnr-check`` prints the table without running the flow. A unit passes
when its flow has finished with no DRC violation left by the router, no
unrouted signal net, every synthesized macro placed and no negative setup or
hold slack at either corner. A missing report, section or number fails the
unit, and a unit without logs is shown as not run and fails. A unit laid out
as partitions has a row of its own after them, which sums their cells,
macros, die area, violations and run time, takes the worst slack, the
largest peak memory and the least advanced stage, and passes only when
every partition passes. ``check.sh`` reads the kept copies when the flow's
own folders lack the unit, so results gathered from several runs into one
work folder are checked in one table. For a unit that did not finish, the
table gives its last finished stage, with die area and slack from the latest
finished stage that reports them. The stage metrics hold only the worse of
the two corners, and that value is printed in the WC column and marked. Run
time is the sum of the stage logs, and peak memory the largest stage's, in
MB of 1,048,576 bytes.

A unit of more than about 50,000 cells in the flow's synthesis is brought
under that size first. The link memory and the distributor build their link
RAMs and free-row lists from macros (Section 8.1). Admission, control, the
queue-manager slice and the ingress are cut into partitions at their own
submodule ports, the ingress between ``dtm_ingress_intake`` and
``dtm_ingress_cells``. Each partition runs through the same configuration
and SDC, so the port budgets of Section 8.2 apply at the cut. A ``*_main``
partition is synthesized from the whole-unit block, and its synthesis hook
(``admission_cut.tcl``, ``control_cut.tcl``, ``qm_slice_cut.tcl`` or
``ingress_cut.tcl``, all through ``cut_ports.tcl``) turns the cut submodules
into black boxes and their ports into partition ports. The other partitions
have blocks of their own, except ``ingress_intake``, which the ingress hook
also cuts from the whole-unit block, because the records passed between the
intake and the cell assembly are local to the ingress. The partitions are
listed in the table below.

======================  ==========================================
Partition               Contents
======================  ==========================================
``admission_counters``  Counter block
``admission_main``      Deciders, WRED, XOFF, configuration copies
``control_main``        Register interface, port counters,
                        watermarks, ECC log, group table
``control_shadow``      Shadow registers, active configuration
``control_queues``      Queue counters, 10 register-file macros
``qm_slice_main``       Enqueue match, lane lists, prefetch
``qm_slice_lanes``      Two of the eight descriptor pools, taken
                        four times
``ingress_main``        Cell assembly, write requests, enqueue,
                        discard jobs
``ingress_intake``      Beat intake, staging, decisions
======================  ==========================================

A path that cannot close within the budgets of a cut is registered at the
cut in the RTL, as the shadow read word is (Section 4.11). Three paths cross
a cut without a flop, because a flop there would change what the logic does
in a cycle:

* the counters' descriptor-limit compare that forms ``slice_open`` and
  ``port_open`` in admission;
* a pool's ``alloc_valid`` after its ``alloc_taken`` in the slice, which
  crosses the cut twice;
* the staging heads of the ingress, which pass the staging buffer's read
  select, and the stage pops that follow them in the same cycle, which also
  cross the cut twice.

Each is timed in parts through the split budgets of Section 8.2, and as a
whole, without wires, in its unit by ``make synth`` (Section 3.1).

The die is sized from the utilization and the aspect ratio of the core,
unless the ports need more. The values are listed in the table below.

===========  ===========  ============  ==================================================
Unit         Utilization  Aspect ratio  Reason
===========  ===========  ============  ==================================================
Others       40%          1
Cell bank    52%          0.23          Two macro rows along the long edges of a flat
                                        core, and no more die than the macros need,
                                        because the memory of detailed routing grows with
                                        the die area
Egress       20%          0.3           Twelve macro columns per row, each free to move
                                        left by one strap pitch and keep its channel
Distributor  40%          0.5           Eight macros per row, with a strap over the rows
                                        right of the last column
===========  ===========  ============  ==================================================

Ports are placed on every track of M4 (side edges) and M5 (top and bottom
edges), 0.048 um apart, because at every second track the ports of the
largest units set a die several times their cell area. ``die_size.tcl``
lowers the utilization until the die perimeter holds 1.1 times the ports at
that spacing. The core starts 2.16 um inside the die, a common multiple of
the site width (0.054 um), the row height (0.27 um) and the M4 and M5 track
pitch (0.048 um), so that the macro script finds origins on all of these
grids.

In the distributor the clock pin stays where a trial placement puts it, and
no other port is placed on the three tracks on each side of it
(``clock_pin.tcl``), because the router left M5 spacing violations between
the clock net and ports on the next tracks. The distributor also repairs
hold with 20 ps to spare, because a free-row list pointer otherwise missed
the 50 ps hold of its macro's input at the fast corner.

8.4 Gate-level checks
---------------------

The synthesized unit netlists are checked by ``make gate``. Each unit is cut
as for layout, from its block in ``syn/pnr/``, and synthesized on its own by
``syn/gate_synth.tcl`` with ``GATE_UNIT`` set. The mapping is that of the
whole reduced build (Debrecen-TM Verification Plan, Section 8.1): flops by
``dfflibmap`` and logic by ``abc`` from the slow-corner RVT Liberty files, with
the register-file macros as black boxes. Two netlists are written. The first
is of ASAP7 cells and runs in Icarus with the PDK's ``verilog/stdcell`` RVT
models. In the second every cell is replaced by the function of its Liberty
view, because the PDK's Verilog models use primitives that Verilator cannot
read. The link memory's and the distributor's netlists keep their small RAMs
in flops, as ``syn/gate_synth.tcl`` does not lower the RAM bound of the
layout flow (Section 8.1).

The whole reduced build as one netlist could not be built by Verilator on
the shared machine (Verification Plan, Section 8.4). The top-level tests are
therefore run with one unit's netlist at a time in place of its RTL, and
every unit takes its turn.

8.4.1 Unit netlist in the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-unit-top-UNIT`` builds the reduced top-level testbench
(``DTM_TB_REDUCED``) from the RTL file list with the unit's own source left
out. A shim generated by ``dv/gate/gate_shim.py`` takes its place. The shim
has the name, parameters and ports of the RTL module and instantiates the
plain netlist, whose ports are flat vectors. Element [i][j] of a port
declared [A][B] is placed at element offset i*B + j of the netlist vector,
which is the order of the packed port of the layout block. The elements are
assigned one at a time, because Verilator 5.052 fails in the C++ compile on
a streaming operator over a 2-D array of wide elements (``VL_PACK_W_UI``).
The shim stops elaboration when the width of a port differs from the
netlist's, because the simulation builds turn off Verilator's width
warnings. The shim is written into the build folder and is not kept in the
repository.

The layout block of a unit with one instance per port or slice fixes its
index parameter at 0, and in the egress scheduler the index selects the
port's configuration fields. Such a unit is synthesized once for each index
from a copy of its block with the index changed, and the shim selects the
netlist by its own parameter. The units of this kind in the reduced build
are listed below.

=====================  =========  ========
Unit                   Parameter  Netlists
=====================  =========  ========
Egress scheduler       PORT       4
Egress                 PORT       4
Ingress                PORT       4
Queue-manager slice    SLICE      2
=====================  =========  ========

The tests are those of ``GATE_TESTS``, ``sf_directed`` and ``mc_groups``,
run with ``+verilator+rand+reset+2`` against the reference model and
scoreboard of the RTL runs. A test passes when it exits with 0 and prints
its pass line within ``GATE_UNIT_TIME`` seconds (7,200 by default). Control
runs with the gate-level test set (Verification Plan, Section 8.2), because
the tests left out of that set read its signals by name.

To show that the netlist is the logic under test, data bit 0 of the cell
bank's plain netlist output was inverted in a copy of the build, and both
tests then failed on the scoreboard (``sf_directed`` at 81,606 ps on a
corrupted 1-byte frame). Earlier, one row bit of bank 0 in the read
scheduler's plain netlist (``bank_rd[9]``) inverted the same way stopped
both tests on the distributor's assertion that no row is freed that is not
allocated.

8.4.2 Reset from X
~~~~~~~~~~~~~~~~~~

``make gate-unit-reset-UNIT`` runs ``dv/gate/tb_gate_reset_UNIT.v`` on the
unit's ASAP7 netlist in Icarus. Every flop starts at X. The reset is pulsed
with the clock stopped, so only the asynchronous reset can clear the
checked state, and the clock starts after the release. With idle inputs,
every grant and the valid bit of every output must be known in each of the
32 cycles after reset. Every unit has a reset testbench, and the twelve
share their clock, reset and idle cycles through ``dv/gate/gate_reset.vh``.
Each run first writes a header of the netlist's port widths
(``dv/gate/gate_ports.py``), from which the testbench sizes its ports and
fields. That step fails when the testbench leaves a port of the netlist
open, because Icarus gives no warning for an open input, which floats at Z
and reaches the outputs as X.
The testbench of a per-port unit instantiates the netlist of every port,
and that of the queue-manager slice the netlist of slice 0 only, because
both slices together would take Icarus past 3 GB (slice 1 passed on a copy
of the testbench). In the egress scheduler idle inputs make the checked
outputs known one cycle after the release even without a reset, so its
check can fail only in the first cycle. The reset testbenches of the read
scheduler and the ten other units with a layout block fail with the reset
held inactive. ``make gate`` runs the reset
testbenches of the cell bank and the read scheduler on the layout flow's
netlists, and ``make gate-units`` runs every one on the unit netlists.

The cell bank has no block of its own in ``syn/pnr/``, because the layout
flow synthesizes ``dtm_buffer_bank`` directly. For its turn in the reduced
top, ``syn/gate_synth.tcl`` reads ``dtm_buffer_bank`` itself with Rows 256
and PortW 2 (``GATE_PARAMS``), and the plain netlist is renamed
``dtm_gate_buffer_bank`` so that it can sit beside the RTL. It runs with the
gate-level test set, because one test flips bits of its RAM by name. Its reset check and its
comparison beside the RTL (20,000 cycles of random writes and reads, seed
1) run on the netlist of the layout flow (``1_2_yosys.v``) under
``gate-reset-buffer_bank`` and ``gate-compare-buffer_bank``.

