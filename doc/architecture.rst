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
and the synchronized reset drives the asynchronous reset of every flop.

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
``lane_descs``              1,024       64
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
                       ``T``.
``dtm_skid``           Valid and ready register slice with one skid entry.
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
First beat accepted at ``t``         ``hdr_valid`` at ``t+1``, ``adm_req_valid`` at ``t+3``,
                                     ``adm_rsp_valid`` at ``t+7``
Write grant (``wr_gnt``) at ``t``    ``bank_wr`` and ``link_wr`` at ``t``. The buffer samples
                                     the port's ``cell_data`` at ``t``. The row is written in
                                     ``t+2`` and the pointer in ``t`` or ``t+1``. The cell
                                     counts as committed from ``t``.
Read grant (``rd_gnt``) at ``t``     ``bank_rd`` at ``t+1``. Pointer at the egress
                                     (``ptr_ret``) at ``t+3``. Data at the egress
                                     (``rd_data``) at ``t+5``. A freed row reaches the
                                     distributor with ``bank_rd`` at ``t+1``.
Dequeue (``deq_valid``) at ``t``     ``deq_desc_valid`` at ``t+1``. ``q_ready`` and
                                     ``q_len`` describe the new head from ``t+1``.
===================================  ========================================================

A cell committed at ``t`` may be read from a read grant at ``t+2`` on, because
its row is written in ``t+2`` and a read granted at ``t+2`` reads the RAM in
``t+3``. A row freed by a read grant at ``t`` cannot be written again before
``t+4``, after its read. A read of a packet follows its chain with a loop of
4 cycles: grant at ``t``, ``bank_rd`` at ``t+1``, pointer RAM read, ``ptr_ret``
at ``t+3``, new request registered at ``t+4`` and granted in that cycle.

4 Units
=======

Every unit takes ``clk``, ``rst_n`` (the synchronized reset), the parameter
``CFG`` and the type parameters it needs, named as in ``dtm_types.svh``.
Arrays are unpacked and indexed by port, bank, slice or lane. In the tables,
"reg" marks an output that comes straight from a flop.

4.1 Ingress (``dtm_ingress``, one per port)
-------------------------------------------

The ingress takes frames from its AXI4-Stream port, asks for an admission
decision at the first beat, assembles admitted beats into cells, writes them
through the distributor, links them into a chain and enqueues the packet into
its ordered enqueue stream after its last cell is committed.

============================  ====  ================== ==================================================
Port                          Dir   Type               Function
============================  ====  ================== ==================================================
``s_axis_*``                  in    see interface      AXI4-Stream slave of the port
``hdr_valid``, ``hdr``        out   ``hdr_req_t``      reg. One per frame, the cycle after its first beat
``adm_rsp_valid``,            in    ``adm_rsp_t``      Decision, one per ``hdr_valid``, in order, exactly
``adm_rsp``                                            6 cycles after it
``wr_req_valid``, ``wr_req``  out   ``wr_req_t``       reg. Head cell wants a row. Held until granted
``cell_data``                 out   ``cell_t``         reg. Head cell data and tag, stable while requested
``wr_gnt_valid``,             in    ``cell_id_t``      Grant of one row for the head cell
``wr_gnt_cell``
``progress``                  out   ``progress_t``     reg. Cut-through progress of the current packet
``enq_valid``, ``enq_req``,   out,  ``enq_req_t``      Enqueue stream toward the replicator
``enq_ready``                 in
``walk_valid``,               out,  ``walk_job_t``     Discard job toward the free walker
``walk_job``, ``walk_ready``  in
``charge_ret``                out   ``charge_ret_t``   reg. Returns to admission
``rx_event``                  out   ``port_event_t``   reg. Frame received, per frame at its last beat
``cfg``                       in    ``rt_cfg_t``       Run-time configuration
============================  ====  ================== ==================================================

The sideband is captured at the first beat and sent as ``hdr``. Beats wait in a
staging buffer of at least 16 beats until their frame's decision arrives, so
``s_axis_tready`` stays high at back-to-back 64-byte frames. A dropped frame's
beats are popped and discarded at one per cycle. An admitted frame's beats are
packed four to a cell (the last cell partial, unused bytes undefined). Cells
wait in a cell queue of at least 2 cells for their grant.

A write request carries the previous cell of the same packet (``prev``) when
there is one, so the distributor can write that cell's next-cell pointer with
the grant. The ingress never requests more cells than ``n = ceil(len/128)``.
A frame longer than ``len`` is cut at ``n`` cells and treated as errored.

At the last beat the ingress knows the frame's outcome:

* good: when its last cell has been granted, one ``enq_req`` with the
  descriptor (``head`` the first cell, ``cells`` the cells written, ``len``,
  ``src``, ``pg``, ``tc``, ``ecn`` from the decision, ``seq`` its sequence
  number) and the decision's target mask. If it wrote fewer cells than
  reserved, a ``charge_ret`` with ``buf_cells`` = ``queue_cells`` = reserved
  less written and ``desc`` = 0;
* errored (``err``, byte count differs from ``len``, or cut): no enqueue. If
  any cell was written, a ``walk_job`` for the written cells. A ``charge_ret``
  with ``buf_cells`` = reserved less written, ``queue_cells`` = reserved and
  ``desc`` = 1.

The sequence number counts admitted frames of the port. ``progress`` gives
the sequence number of the packet whose cells are being written, the number of
its cells committed and whether its last cell is committed.

4.2 Multicast replicator (``dtm_replicator``)
---------------------------------------------

The replicator resolves targets and keeps one ordered enqueue stream per
ingress port. The group table, reference counts and copy completions are not
built, and a multicast frame or a bitmap with more than one bit gets an empty
target set plus ``mcast`` = 1 in its admission request.

==============================  ====  ===============  ==================================================
Port                            Dir   Type             Function
==============================  ====  ===============  ==================================================
``hdr_valid[P]``, ``hdr[P]``    in    ``hdr_req_t``    Headers from the ingresses
``adm_req_valid[P]``,           out   ``adm_req_t``    reg. Exactly 2 cycles after ``hdr_valid``.
``adm_req[P]``                                         ``targets`` = bitmap masked to ``P`` ports;
                                                       ``bad_len`` when ``len`` is 0 or above 9,216
``enq_valid[P]``,               in,   ``enq_req_t``    Enqueue streams from the ingresses. ``enq_ready``
``enq_req[P]``,                 out                    is high while the stream FIFO (at least 4 deep)
``enq_ready[P]``                                       has room
``stream_valid[P]``,            out   ``enq_req_t``    reg. Head of each stream with the targets whose
``stream_head[P]``                                     copies are still to be accepted
``stream_ack[P]``               in    ``port_mask_t``  Copies accepted this cycle, one bit per target
                                                       port, from the slices
``cfg``                         in    ``rt_cfg_t``     Run-time configuration
==============================  ====  ===============  ==================================================

A stream's head stays until every copy has been acknowledged. Its remaining
target mask is updated in the cycle after an acknowledgement, so a slice
never sees a copy it has acknowledged.

4.3 Admission (``dtm_admission``)
---------------------------------

Admission implements Section 6 of the interface specification with 16
parallel deciders, one per ingress port.

=============================  ====  ================  ==================================================
Port                           Dir   Type              Function
=============================  ====  ================  ==================================================
``adm_req_valid[P]``,          in    ``adm_req_t``     Requests from the replicator
``adm_req[P]``
``adm_rsp_valid[P]``,          out   ``adm_rsp_t``     reg. Exactly 4 cycles after the request.
``adm_rsp[P]``                                         ``targets`` = the admitted targets
``release_cell[Banks]``        in    ``release_t``     One freed or read cell per bank and cycle
``charge_ret[P]``              in    ``charge_ret_t``  Returns from the ingresses
``deq_valid[P]``               in    logic             A descriptor left a queue of port ``p``
``drop_event[P]``              out   ``drop_event_t``  reg. One per dropped frame, with reason
``queue_cells[Queues]``        out   ``CellCountW``    reg. Per-queue cell counters
``xoff``                       out   ``[P][8]``        reg. Held low (not built)
``cfg``                        in    ``rt_cfg_t``      Run-time configuration
=============================  ====  ================  ==================================================

A drop with reason ``DROP_LENGTH``, ``DROP_EMPTY`` or ``DROP_MCAST`` is
decided from the request alone. An admitted frame charges ``cells`` to its
group (minimum or shared), to every target queue, and one descriptor to every
target port's slice. A ``release_cell`` with ``buf_cell`` returns one cell to the
group of ``src`` and ``pg``, shared use first. A ``release_cell`` with ``queue_cell``
returns one cell to queue ``8 dst + tc``. A ``charge_ret`` returns
``buf_cells`` to the group, ``queue_cells`` to every target queue and, with
``desc``, one descriptor to every target slice. ``deq_valid[p]`` returns one
descriptor to the slice of port ``p``. Counters are updated from all sources
with a pipeline of at most 2 cycles.

4.4 Distributor (``dtm_distributor``)
-------------------------------------

=============================  ====  ================  ==================================================
Port                           Dir   Type              Function
=============================  ====  ================  ==================================================
``wr_req_valid[P]``,           in    ``wr_req_t``      Held by each ingress until granted
``wr_req[P]``
``wr_gnt_valid[P]``,           out   ``cell_id_t``     reg. Row granted to the port's head cell
``wr_gnt_cell[P]``
``bank_wr[Banks]``             out   ``bank_wr_t``     reg. Same cycle as the grants: port and row per
                                                       bank
``link_wr[Banks]``             out   ``link_wr_t``     reg. Same cycle: pointer write per link bank,
                                                       the previous cell's row and the new cell
``bank_rd[Banks]``             in    ``bank_rd_t``     Read grants. ``valid`` and ``free`` return
                                                       ``row`` to bank's free list
``free_cells``                 out   ``CellCountW``    reg. Free rows over all banks
=============================  ====  ================  ==================================================

Each bank has a fresh-row counter that hands out rows 0 to ``Rows-1`` after
reset, a free-row FIFO in a ``dtm_ram_1r1w``, a few prefetched free rows in
flops and an occupancy count. Banks are ranked by occupancy from counts at most
two cycles old. Requests are taken in rotating port order and the k-th request
gets the k-th least-occupied bank that has a prefetched row. A bank is written
at most once per cycle. A request whose previous cell lies in link bank ``b``
competes, round robin, with other such requests for link bank ``b``, and one
of them waits. Grants to one port are at least 2 cycles apart. In a cycle in
which all ports request, have no link-bank conflict and every bank has a free
row, all are granted. A request may wait only because of a link-bank conflict
or because fewer banks than requests have a free row.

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

=============================  ====  ================  ==================================================
Port                           Dir   Type              Function
=============================  ====  ================  ==================================================
``link_wr[Banks]``             in    ``link_wr_t``     Next-cell pointer writes
``bank_rd[Banks]``             in    ``bank_rd_t``     Pointer reads for egress and walker grants
``ptr_ret[P]``                 out   ``ptr_ret_t``     reg. 2 cycles after ``bank_rd``, ``tag`` copied
``walk_valid[P]``,             in,   ``walk_job_t``    Discard jobs from the ingresses
``walk_job[P]``,               out
``walk_ready[P]``
``wk_req_valid[4]``,           out   ``rd_req_t``      reg. Chain heads offered to the read scheduler,
``wk_req[4]``                                          ``free`` = 1
``wk_gnt[4]``                  in    logic             Grant of a walker request in the same cycle
=============================  ====  ================  ==================================================

The next-cell RAM of each bank holds ``Rows`` pointers. It is written only
through ``link_wr`` and read only through ``bank_rd``. The free walker keeps
up to 4 chains in flight, frees one cell per grant and follows the returned
pointer until the job's cell count is reached.

The walker reads a pointer through the same ``bank_rd`` grants. The read
scheduler copies the walker request's ``tag`` (the chain index) into
``bank_rd.tag``, and the pointer reaches the chain the cycle after
``bank_rd``, so a chain loops from grant to grant in 3 cycles. A chain waits
for the pointer of its last cell to pass before it takes a new job. The
walker's own ports are listed below.

=============================  ====  ================  ==================================================
Port                           Dir   Type              Function
=============================  ====  ================  ==================================================
``walk_valid[P]``,             in,   ``walk_job_t``    Discard jobs, taken round robin into a 4-entry
``walk_job[P]``,               out                     job FIFO
``walk_ready[P]``
``wk_req_valid[4]``,           out   ``rd_req_t``      reg. Current cell of each chain
``wk_req[4]``
``wk_gnt[4]``                  in    logic             Grant in the same cycle
``ptr_valid[4]``,              in    ``cell_id_t``     Next cell of each chain from the pointer RAMs
``ptr_next[4]``
=============================  ====  ================  ==================================================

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
``alloc_take``                 in    logic             The offered index is taken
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

4.7 Queue manager (``dtm_qm_slice``, one per slice)
---------------------------------------------------

=============================  ====  ================  ==================================================
Port                           Dir   Type              Function
=============================  ====  ================  ==================================================
``stream_valid[P]``,           in    ``enq_req_t``     Heads of all enqueue streams
``stream_head[P]``
``stream_ack[P]``              out   ``logic [1:0]``   Copies accepted: bit 0 for port ``2s``, bit 1
                                                       for ``2s+1``. May depend on the inputs in the
                                                       same cycle
``q_ready[2]``                 out   ``[8]``           reg. Queue of class ``c`` has a head
``q_len[2]``                   out   ``[8][LEN_W]``    reg. Its head packet's length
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

The choice of copies is registered, so ``stream_ack`` follows one cycle after
a copy is first offered, and copies being acknowledged are masked out of the
next choice. A packet passes through its lane RAMs into the prefetch flops (3
descriptors per queue), so ``q_ready`` rises 4 cycles after ``stream_ack``. A
descriptor returns to its free list when it moves into the prefetch flops.

4.8 Egress scheduler (``dtm_egress_sched``, one per port)
---------------------------------------------------------

=============================  ====  ================  ==================================================
Port                           Dir   Type              Function
=============================  ====  ================  ==================================================
``q_ready``, ``q_len``         in    ``[8]``           From the port's slice
``pause``                      in    ``[8]``           ``pause_rx`` of the port
``egr_ready``                  in    logic             The egress can take 2 more descriptors
``deq_valid``, ``deq_tc``      out   logic, class      reg. At most one every 2 cycles
``cfg``                        in    ``rt_cfg_t``      Strict mask and quanta
=============================  ====  ================  ==================================================

The scheduler implements Section 5 of the interface specification. The
pause bits are registered once, so a class can still be chosen up to 2 cycles
after its pause bit rises. A class's deficit is cleared whenever its queue has
no head, and a paused class keeps its deficit, which saturates at 18 bits.
After reset the round starts at class 0. Moving the round to the next class
takes one cycle, a dequeue blocks a decision in the following cycle, and no
decision is taken while ``egr_ready`` is low.

4.9 Read scheduler (``dtm_read_sched``)
---------------------------------------

=============================  ====  ================  ==================================================
Port                           Dir   Type              Function
=============================  ====  ================  ==================================================
``rd_req_valid[P][2]``,        in    ``rd_req_t``      reg at the egress. Up to two reads per port
``rd_req[P][2]``
``rd_gnt[P][2]``               out   logic             Same cycle. At most one per port
``wk_req_valid[4]``,           in    ``rd_req_t``      Walker chain heads
``wk_req[4]``
``wk_gnt[4]``                  out   logic             Same cycle
``bank_rd[Banks]``             out   ``bank_rd_t``     reg. The grants of the previous cycle
``release_cell[Banks]``        out   ``release_t``     reg. With ``bank_rd``: ``buf_cell`` = ``free``,
                                                       ``queue_cell`` = not walker
=============================  ====  ================  ==================================================

Each bank grants at most one request per cycle, and each port gets at most one
grant per cycle. Urgent requests win over others. Among requests of equal
urgency ports are served round robin, request 0 of a port ahead of its request
1. The walker gets banks that no port requests, and a walker request that has
waited 16 cycles wins its bank over non-urgent ports.

Each bank has its own round-robin pointer, which moves past every port it
picks. When two banks pick the same port in one cycle, the port keeps its
request 0 and the other bank stays idle for that cycle. Among walker chains on
one bank, aged chains go first, then the lowest index. For a walker grant,
``bank_rd.port`` and ``release_cell.dst`` carry the chain index and
``bank_rd.tag`` is copied from the walker request.

4.10 Egress (``dtm_egress``, one per port)
------------------------------------------

=============================  ====  ================  ==================================================
Port                           Dir   Type              Function
=============================  ====  ================  ==================================================
``deq_desc_valid``,            in    ``desc_t``        Dequeued descriptors
``deq_desc``
``egr_ready``                  out   logic             reg. Room for 2 more descriptors
``rd_req_valid[2]``,           out   ``rd_req_t``      reg. Read requests
``rd_req[2]``
``rd_gnt[2]``                  in    logic             Grants
``ptr_ret``                    in    ``ptr_ret_t``     Next-cell pointers
``rd_data``                    in    ``rd_data_t``     Cell data
``progress[P]``                in    ``progress_t``    Ingress progress (cut-through, not used yet)
``m_axis_*``                   out   see interface     AXI4-Stream master of the port
``tx_event``                   out   ``port_event_t``  reg. Frame sent, at its last beat
``cfg``                        in    ``rt_cfg_t``      Start threshold, low mark
=============================  ====  ================  ==================================================

The egress keeps up to two dequeued packets whose reads are in progress and up
to four reads in flight, each tagged with a reserved cell slot of its
``EGR_FIFO_CELLS``-cell FIFO, so data can return out of order and beats leave in
order. A request is urgent when the FIFO holds fewer than ``EGR_LOW`` cells
whose data has arrived, judged when the request is registered. A unicast read
sets ``free``. Request slot ``e`` belongs to read engine ``e``, and at most 4
reads are requested and not yet returned. The packets that have been
dequeued and have not started on ``m_axis`` (in the descriptor queue, in the
read engines or waiting in the FIFO) number at most 6, counting a dequeue the
scheduler may have in flight, and ``egr_ready`` is low when another dequeue
could exceed that. This bounds how many frames of a paused class can still
start. ``EGR_START`` of 0 counts as 1 and values above the FIFO size count as
the FIFO size. ``tx_event`` follows the cycle after the last beat is
transferred.

4.11 Control (``dtm_control``)
------------------------------

=============================  ====  ================  ==================================================
Port                           Dir   Type              Function
=============================  ====  ================  ==================================================
``s_axil_*``                   -     see interface     AXI4-Lite slave
``cfg``                        out   ``rt_cfg_t``      reg. Run-time configuration
``rx_event[P]``,               in    ``port_event_t``  Per-port frame events
``tx_event[P]``
``drop_event[P]``              in    ``drop_event_t``  Admission drops
``ecc_report[Banks]``          in    ``ecc_report_t``  ECC reports
``queue_cells[Queues]``        in    ``CellCountW``    Queue depths
``free_cells``                 in    ``CellCountW``    Free cells
``irq``                        out   logic             reg. Interrupt
=============================  ====  ================  ==================================================

The control unit implements Section 10 of the interface specification. An
``rx_event`` or ``tx_event`` counts when its ``pkt`` bit is set. With ``drop``
it also counts in ``RX_DROP``, with ``err`` in ``RX_ERR`` or ``TX_ERR``.
``Q_DROP`` counts the admission refusals (``DROP_SHARED``, ``DROP_QUEUE``,
``DROP_DESC`` and ``DROP_LOSSLESS``), and not the drops decided from the
request alone. The AXI4-Lite ready outputs are gated by the synchronized
reset, so they are low in reset and high in the first cycle after it. B
answers 2 cycles after AW and W are both held, R 3 cycles after AR, and
``cfg`` changes 1 cycle after B. Counters lag their events by 2 to 3 cycles.

5 Accounting invariants
=======================

Every row of the buffer is at every cycle either free (fresh, in a free-row
FIFO or prefetched) or allocated to exactly one packet. A row is allocated by
a write grant and freed by a read grant with ``free`` set, never twice. The
distributor asserts that free rows plus allocated rows equal banks times rows.

6 Rules fixed for features not yet built
========================================

Cut-through, priority flow control and multicast are not built. The rules
below were settled before their design, so that the units built now leave room
for them. Each has a case in the test plan that will run once the feature is
built.

6.1 Cut-through
---------------

The ingress publishes, every cycle, the sequence number of the packet it is
writing, the number of its cells committed and whether its last cell is
committed. An egress reads cell ``k`` of a cut-through packet only when cell
``k+1`` is committed or cell ``k`` is the committed last cell. Sequence numbers
are 48 bits wide (``SEQ_W``), so a number cannot return while an older packet
with the same number still waits in a paused queue. A descriptor whose
sequence number differs from the one published by its ingress describes a
complete packet.

A cut-through frame may end with fewer cells than its declared length. The
link memory therefore keeps a last-cell flag per row, in a small RAM per bank
written with the data row and read with the next-cell pointer. The flag
returns on the pointer path, and the egress ends the chain there instead of
following a pointer that was never written for this packet.

The speed rule is checked again when a cut-through frame starts. If the
ingress is now slower than the egress, the frame waits for its last cell.

6.2 Priority flow control
-------------------------

A lossless packet that fits neither the minimum nor the shared space goes into
its group's headroom and sets the group's XOFF in the same decision. XOFF is
cleared by level, only when the group's headroom use is zero, its shared use
is below the XOFF point less ``XON_HYST`` and every slice it sends to has
recovered its descriptor reserve. Released cells are credited to headroom
first, then to shared use, then to the minimum. A lossless group enters XOFF
when any slice has fewer free descriptors than the descriptor reserve, and not
only a slice that the group already sends to, because lossless multicast in
flight after XOFF can otherwise exceed the free descriptors of one slice.

6.3 Multicast
-------------

Multicast cells are freed only by the free walker, after the last copy is
read. The walker must therefore free up to 5 cells per cycle, the worst-case
cell arrival rate, so it keeps at least 32 chains in flight and may take a
grant from every bank in one cycle. Its release-job queue is sized for that
rate.

The cells of one multicast packet must be spread over banks, because every
copy reads every cell. The distributor treats the banks holding the last seven
cells of the packet being written as not free for that packet, and a
multicast frame starts at its egress only with enough cells in the FIFO to
cover a 16-cycle read wait.
