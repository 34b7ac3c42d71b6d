=========================================
Debrecen-TM Verification Plan
=========================================

1 Testbench
===========

The top-level testbench ``dtm_tb`` drives ``dtm_top`` in the full build (16
ports, 16 banks of 2,048 rows) through bus-functional models on every port and
compares what leaves the block with a transaction-level reference model. It is
module-based SystemVerilog. Traffic comes from ``$urandom`` on a fixed seed
(``+seed=N``, default 1), and flops and RAMs start from random values
(``--x-initial unique`` and ``+verilator+rand+reset+2``). Assertions are
enabled. A test is chosen with ``+test=<name>`` and ends with exactly one line
``TEST <name> PASS`` or ``TEST <name> FAIL: <reason>``. A failure exits with a
non-zero code. A performance test also prints ``RESULT <name> <figure> target
<target>``.

The files of the testbench are listed in the table below.

============================  ===================================================
File                          Contents
============================  ===================================================
``dtm_tb_pkg.sv``             Frame type, payload and signature, reference model
                              and scoreboard
``dtm_src_bfm.sv``            Upstream pipeline source, one per ingress port
``dtm_mac_bfm.sv``            MAC sink with pacing, stalls and pause, one per
                              egress port
``dtm_axil_bfm.sv``           AXI4-Lite master
``dtm_tb.sv``                 Harness, reset and port rules, common tasks
``dtm_tb_tests.svh``          Functional, multicast, cut-through and performance
                              tests
``dtm_tb_tests_qos.svh``      Flow-control, shaper, register, counter and ECC
                              tests
``dtm_tb_tests_sched.svh``    Class scheduling and minimum shaper tests
``dtm_tb_tests_mutant.svh``   Counter carry test
``dtm_tb_tests_control.svh``  Queue counter flush test
``dtm_tb_tests_egress.svh``   Egress delivery-order tests
``dtm_tb_tests_walker.svh``   Free walker tests under urgent egress reads
``dtm_tb_tests_release.svh``  Multicast write rate and lossless XON tests
``dtm_tb_tests_lead.svh``     Read lead and free paths at one bank
``dtm_tb_tests_spread.svh``   Multicast spread and crowded stored reads
``dtm_tb_tests_crowd.svh``    Stored placement and read crowds at one bank
``dtm_tb_tests_place.svh``    Crowds built from the placement rule
``dtm_tb_tests_start.svh``    First-cell crowds and packet start waits
``dtm_tb_tests_starts.svh``   Crowded starts of short stored and cut-through
                              frames
``dtm_tb_tests_ctplace.svh``  Cut-through write gaps and placement checks
``dtm_tb_tests_rank.svh``     Start reads ranked beside started frames
``dtm_tb_tests_early.svh``    Cut-through frames with an early head
``dtm_tb_tests_wait.svh``     Write waits of crowded cut-through cells
``dtm_tb_tests_lanes.svh``    Chain jobs of one port beside held walker jobs
``dtm_tb_tests_source.svh``   Walker jobs of each ingress and release source
``dtm_sched_model.svh``       Deficit round robin reference of one port
``dtm_regs_dpi.c``            Register table of ``sw/dtm_regs.h`` through DPI-C
``tb.f``                      File list, paths relative to the repository root
============================  ===================================================

The testbench is built from the repository root with Verilator 5.052 through
the Makefile, which compiles the full build (about four minutes), and a test is
run from the build folder:

.. code-block:: text

   make <build>/tb/Vdtm_tb BUILD=<build> JOBS=4
   <build>/tb/Vdtm_tb +test=<name> +seed=<n> +verilator+rand+reset+2 +verilator+seed+<n>

``make test`` builds the top-level and unit testbenches and runs every line of
``dv/tests.list`` through ``dv/run_tests.sh``, which prints the result and
wall time of each run. A run named in ``dv/known_failures.list`` is reported
but does not fail the suite. ``make test-extended`` runs
``dv/tests_extended.list`` in the same way: the full-build entries of the
longer throughput, scheduling, shaping, line-rate, flow-control, crowd, start,
release, placement and multicast tests, whose reduced-build runs stay in
``make test``, the full-build tests of the read rank, the starts and the
cut-through write gap, both entries of ``perf_perm_three_cells``, and the
further seeds of the full-build crowd and release tests. ``make ci`` leaves
them out to keep within its time on a 2-core machine. Each list keeps its own
results in the build folder, named after the list (``logs/times_tests.txt``
and ``coverage_tests/`` for ``dv/tests.list``,
``logs/times_tests_extended.txt`` and ``coverage_tests_extended/`` for the
other), and ``make coverage`` merges those of ``dv/tests.list``. The four-port
build (``<build>/tb_reduced/Vdtm_tb``) is the same testbench compiled with
``+define+DTM_TB_REDUCED`` and with coverage. Every test scales its traffic to
the number of ports and the buffer size and runs on both builds, except
``start_latency_crowd``, ``start_crowd_4`` and ``short_spread_crowd_4``, which
run on the full build only.

The results of the test lists, with the figure of every test that measures
one, are given in the README under Measured results.

2 Models
========

2.1 Source
----------

The source sends frames in the beat format of the Debrecen-TM Interface
Specification, Section 3.1, with the sideband on the first beat and ``err`` on
the last. Beats are paced to the line rate of the port by a byte credit
bucket. A beat may leave when the bucket is not negative, and it costs its
bytes, plus 20 bytes of preamble and gap on the first beat of a frame. The
bucket gains the rate of the speed committed in ``PORT_CFG``, listed in the
table below, scaled by a load factor that a test can lower.

=====  =============  ===================
Code   Speed          Bytes per cycle
=====  =============  ===================
0      100 Gb/s       23.452
1      50 Gb/s        11.726
2      25 Gb/s        5.863
3      10 Gb/s        2.345
=====  =============  ===================

Tests can add idle gaps before a frame, random idle cycles inside a frame, one
long stall before a chosen beat, random sideband bits on beats where the block
must ignore them, errored frames and frames shorter or longer than their
``len``. Pacing at the line rate is not a stall, but a cycle paced below it
by a lowered load factor is an idle cycle. An idle cycle inside a frame, the
long stall and a beat held off by ``s_axis_tready`` are reported to the
scoreboard, which then allows the frame to end in an underrun where it is cut
through. The payload of every beat is a hash of the frame number and beat
index, and unused byte lanes of the last beat carry random bytes. The source counts cycles in
which it holds a beat that is not accepted. A frame cut by a reset is
abandoned, and the source goes on with its next frame.

2.2 MAC sink
------------

The sink raises ``tready`` only while its credit bucket (the rate of its
port's speed, capped at two beats) holds a full beat, and it can add random
stalls or hold ``tready`` low for long periods. It checks every beat against
Interface Specification Section 4.1:

* ``tvalid`` stays high from the first beat of a frame to its last;
* a beat that is not taken is held unchanged;
* every beat but the last has ``tkeep`` all ones and no error flag;
* the last beat has ``tkeep`` of the form ``2**n - 1``;
* ECN is constant over a frame.

A frame without the error flag is folded into a 64-bit signature and handed
to the scoreboard with its byte count, its ECN bit, the cycle in which its
first beat was first presented and the cycle in which it was transferred. A
frame with the error flag is handed over with its byte count only, because its
bytes are not defined. The sink drives ``pause_rx`` from a per-port plan, each
change applied after a configurable response delay, and when two changes fall
due in one cycle only the later one reaches the pin. ``pause_rx`` is not reset
with the block, because it belongs to the MAC.

2.3 AXI4-Lite master
--------------------

The master has ``read`` and ``write`` tasks that return the response code, and
checked forms that fail the test on any response other than OKAY. A write
raises ``AWVALID`` and ``WVALID`` together or one before the other, chosen at
random. Every access has a timeout of 200 cycles. The harness reads a 64-bit
counter low word first (Interface Specification Section 10.2).

Configuration tasks write a register and its copy in the model. A shadowed
register (Section 10.3) reaches the model's active copy only in ``commit``,
which writes ``COMMIT`` and waits 6 cycles, and which also sets the source and
sink rates of every port from its committed speed. ``MC_GROUP`` entries are
not shadowed, and the model takes a new entry at the write response. A frame
whose first beat falls within 8 cycles before the response of a write to its
group could use either entry, so the model fails the test on such a write as a
fault of the stimulus.

2.4 Reference model
-------------------

The reference model is an ideal output-queued switch with FIFO queues and the
admission rules of the block, fed with every frame at its first and last beat.
At the first beat it finds the target set (the bitmap masked to the ports, or
the group entry for a multicast frame), applies the drop rules of Interface
Specification Section 3.3 and the admission rules of Section 6.2 to its own
counters, and decides whether the frame is cut through (Section 4.4, every
pair of the target set). Its counters are ``min_used``, ``shared_used``,
``headroom_used``, ``shared_total``, ``queue_cells``, ``slice_descs`` and
``port_descs``. A frame charges its group once and every admitted target its
queue and descriptors. The copy charges are returned as each copy leaves the
block, and the group charge with the last copy, headroom first, then shared
use, then minimum.

Section 6 allows a decision near a threshold to go either way. The model
therefore evaluates the rules three times: with its counters, with every
counter raised by a band and with every counter lowered by it. The verdict for
each target is given in the table below.

==============================================  ===============================
Result                                          Verdict
==============================================  ===============================
Admitted with counters raised by the band       Must be admitted
Refused with counters lowered by the band       Must be refused
Otherwise                                       Either way
==============================================  ===============================

The band is the sum of the following, so it is zero for frames sent one at a
time into paused queues:

* the cells of frames whose first beats fell within the previous 4 cycles,
  because the counters lag by up to two cycles and decisions in one cycle do
  not see each other, and one descriptor for each of their copies;
* 16 cells for every egress port that holds unpaused traffic, because an
  egress port reads up to its FIFO of 8 cells and its reads in flight ahead
  of the beats the sink sees, and 4 descriptors for each such port in the
  descriptor checks of that port and of its slice only;
* the cells of frames discarded within the previous 2,048 cycles, because
  the free walker returns their cells at a time the testbench cannot see;
* the cells and descriptors of errored cut-through copies not yet flagged or
  discarded at their egress.

In the lowered view an egress port that holds unpaused traffic counts 10
descriptors in place of 4, but never more than the copies it still has to
send, again only in the checks of its own port and slice. ``port_descs``
counts the descriptors queued for a port (Interface Specification, Section
6.1), and a packet leaves its queue when the scheduler chooses it. The block therefore returns the descriptor at
that choice, while the model returns it when the sink has taken the last
beat. A port holds up to 6 chosen packets that have not started besides the
frame in progress (Interface Specification, Section 5.3). The block decides
a frame 6 or 7 cycles after its first beat (Debrecen-TM Architecture,
Section 3), and in that time the port can choose 3 more packets, one every
two cycles, whose descriptors the decision already sees returned.

A lossy copy that only the shared rule could admit is checked again when it
is delivered, because the delivery proves it was admitted. The copies of its
port decided at least 4 cycles before it, taken by the block (delivered, or
certain by their verdict) and not ended on the wire 8 cycles after its first
beat, less those the port may have chosen by the decision, must stay below
``PORT_DESC_LIMIT``, and those of the two ports of its slice below
``SLICE_DESC_LIMIT``. A port starts its chosen packets in the order it chose
them, so a packet chosen by the decision is the frame then in progress or
one of the first frames to start after it. Only the counted copies that
started no later than the eighth frame to start from 6 cycles after the
first beat are taken off, at most 7, and a stored copy only when its last
beat had arrived by the decision. A copy that might have used its group
minimum is not checked this way, because the minimum rule skips the
descriptor limits. Where the port keeps 6 chosen packets waiting, an
overshoot of fewer than 7 descriptors is still not seen, because those
packets do not show on the wire before they start. It is seen in a paused
queue, where no packet is chosen and the verdicts at the first beat are
certain (``adm_drop``).

A threshold is checked exactly only where the band is zero and no open
frame is unsure, that is, for frames sent one at a time into paused queues.
There a frame one cell over a queue or group threshold must be refused, and
``adm_edge`` saturates both thresholds with one-cell frames so that such a
frame is always offered. In busy traffic a decision near a saturated
threshold stays either way. Whether the design admitted a copy shows only
when it or a later copy of its flow leaves, and the cells an egress port has
read ahead (up to 16) are not seen at the ports, so an admission one or a
few cells over the threshold cannot be told from a correct one.

The model's own counters follow its nominal view, but the design's follow
the decisions it took, and Interface Specification Section 6.2 lets every
decision near a threshold go either way. The two views are therefore widened
by what the design may hold and the model does not:

* the lowered view leaves out the cells and descriptors of every open frame
  that the model charged but that has no certain copy, because the design
  may have refused it;
* the raised view adds, counter by counter, the cells and descriptors of
  every open either-way copy and frame that the nominal view refused,
  because the design may have admitted it. Its queue, port and slice
  charges go to the counters of its own target, and its group charge to the
  group counters of its ingress port and to ``shared_total``. The group
  charge of a frame whose raised and lowered views take different rules is
  added the same way, because the design may have charged it to another
  group counter than the model did (shared use in place of headroom, for
  example).

Without the second rule a saturated queue fails the test wrongly. In a
lossy incast the design's queue fills with copies the model refused, while
the model's counter holds copies the design refused. Those are resolved
only when a later frame of the same ingress port leaves the block, so the
model's counter can fall by dozens at once while the design's queue stays
full, and the next frame would be taken as one that must be admitted.

The model keeps these charges as running sums, updated as a frame or copy is
charged, gains a certain copy or closes, so a decision costs the same with
thousands of frames in flight.

WRED is applied in the raised view only. A queue whose depth in the model
never reached ``WRED_MIN`` since reset passes for certain, because the average
never exceeds the largest depth, and every other WRED test goes either way.
An ECN mark is accepted only on a copy whose class has ECN enabled and whose
queue may have passed ``WRED_MIN``. Every copy of a marked frame must carry
the mark. A refused target is expected in the ``Q_DROP_*`` counter of the
first check it failed. The counters of the checks lag independently, so each
check is taken on its own as possibly failing when it fails in the raised
view and certainly failing when it fails in the lowered view. Every check that
may fail while all earlier checks may pass is allowed, with the sum of the
counters exact.

At the last beat the outcome of every copy is settled, as given in the table
below.

=======================================  ==================================================
Frame                                    Expected at each admitted target
=======================================  ==================================================
Good                                     Sent once, with the same bytes, in order
Errored, short or long, stored           Nothing. ``RX_ERR`` once per frame
Errored, short or long, cut through      Sent with the error flag (``TX_ERR``) or
                                         discarded (``TX_DISCARD``), in order
Good, cut through, source stalled        Sent intact, or ended by an underrun with the
                                         error flag (``TX_UNDERRUN``, ``TX_ERR``)
=======================================  ==================================================

An underrun may end a copy before the frame's last beat has arrived, and so
may a frame longer than ``len``, whose copies end at ``len`` once the ingress
has stopped writing it. The model therefore also looks for a flagged copy
among the cut-through frames still arriving, at the lengths of interface
specification Section 4.4. For throughput the model also runs the ideal switch itself. Its
buffer is unbounded, so it drops nothing: every copy of a good frame, refused
by the block or not, starts on its egress wire at its last beat, or when the
previous frame on that port has finished, and takes its bytes plus 20 at the
line rate of its egress port. A frame is held in the ideal switch from its last
beat until it has left the wire, and the largest number of cells held at once
is reported as the buffer the ideal switch needed.

2.5 Scoreboard
--------------

The scoreboard keeps one FIFO of expected copies per ingress port, egress port
and class, across unicast and multicast and stored and cut-through frames. A
delivered frame is looked up by its signature and must be found on its own
egress port. Only either-way copies and errored cut-through copies may be
skipped ahead of it, and a skipped copy is counted as refused or discarded. A
frame that matches nothing is reported as delivered twice, delivered on the
wrong port, delivered out of order or corrupted. After traffic has drained, a
copy that had to be admitted and was not delivered fails the test. A good
frame none of whose copies was delivered counts as dropped at the first beat.

A frame of up to 7 bytes shares its signature with every frame of the same
payload, so a delivery can fit the heads of several FIFOs of its port. Such a
delivery is kept open as a flagged frame is (below), with every fitting copy
as a candidate, until later deliveries, a drop count or the end of traffic
settle it. A copy that had to be admitted may be passed over only when an
open delivery takes it, and after traffic has drained every such copy among
the candidates must be taken. A flagged copy under 4 bytes must carry the
bytes of the head it is matched to, except while ECC errors are injected.

Deliveries still open at the end of traffic are settled by pairings. A
pairing gives every open delivery of a port its own candidate, keeps FIFO
order and takes every candidate that had to be admitted. Equal frames carry
no other identity on the wire (Interface Specification, Section 4.1), and
the order of different ingress ports in one queue is free (Section 4.2), so
the model cannot tell which pairing the design followed. Each distinct
pairing is played out on a trial copy of the model, which applies every rule
of the model to it and yields exact counters for it. Pairings that differ
only in which of two equal deliveries takes a copy count as one. A pairing
that breaks a rule of the model is left out, and the test fails when every
pairing breaks one. The pairings of all ports are combined, and so are
those of the drains of one test. The counters read at the end must equal
those of one combination, every counter of the table below at once. A
settlement with more than 64 combinations, or a test with more than 256
kept, fails. The model itself settles the open deliveries by their first
pairing, and every kept combination is stored as the offsets of its
counters from those of the first.

Two things stay ranges within a pairing. The split of a queue's refused
copies between the ``Q_DROP_*`` reasons is a range, because the admission
counters lag (Interface Specification, Section 6.2) and the first check a
copy failed is not known, while the sum is exact. Errored cut-through
copies keep their ranges of ``TX_DISCARD``, ``TX_UNDERRUN`` and the queue
packet counts, because the egress may send them flagged or discard them.
Every end-of-test check of the harness makes this joint comparison on the
counters it reads, so it costs no register reads of its own. A dropped or
duplicated copy of a short payload therefore fails wherever its counters
fit no single pairing, also when each counter alone lies within the bounds
of some pairing.

A flagged frame has no signature, because the bytes of an errored frame are
not defined (Interface Specification, Section 4.4), but its first cell is
read from the buffer as the ingress wrote it. The harness therefore takes the
first word of every egress frame at the falling edge before its first beat
is transferred. When that word is the head word of a frame whose copies may
be flagged (a cut-through frame, or any frame while ECC errors are injected)
and that frame has at least 4 bytes, the flagged frame is that frame's copy
on its port. Only that copy may fit, and if it is no longer open, or may not
end at that length, the test fails, so a second flagged copy of one frame or
a flagged copy out of FIFO order is found whatever other copies share its
length. A head word that names no such frame, such as one corrupted by a
double-bit error, leaves the flagged frame to be matched by its byte count
alone as follows. Such a frame has no other identity on the wire, because
the first cell of a copy with an uncorrectable error carries undefined bytes
and so do its other cells (Interface Specification, Section 4.4). A
duplicated flagged copy of that length can therefore pass where another copy
of the same length was discarded.

The head word also finds the underruns that the specification rules out.
When it names an open good frame (no error flag, byte count equal to
``len``) and the sink of that port runs no faster than the port's line rate,
a flag on that frame can only come from an underrun, because the other
causes are an uncorrectable ECC error and an errored frame (Debrecen-TM
Architecture, Section 4.10.4). The test then fails if the frame is stored
and forwarded (Interface Specification, Section 4.3), or if it is cut
through and its ingress never stalled (Section 4.4). Whether a frame is
cut through is the model's decision at its first beat. While ECC errors are
injected, only a flagged frame of the underrun length, ``128 k + 32`` bytes
and not ``len``, is judged. The check runs in every top-level test.

A flagged frame matched by its byte count can fit copies of several queues
that share that count. Copies of errored cut-through frames
fit when their length is one that Interface Specification Section 4.4
allows. A copy fits in its FIFO only when every copy ahead of it may be
skipped. When only such copies fit and more than one does, the choice is
left open, and the flagged frame keeps every fitting copy as a candidate.
Later deliveries settle it. A frame delivered from a FIFO rules out the
candidates behind it, and passes over those ahead of it, which stay
candidates. Each flagged frame needs a copy of its own.

The open flagged frames of a port must at every delivery have at least one
assignment to distinct candidates in which two frames taken from one FIFO
keep its order, or the test fails. A length that no copy allows, more
flagged frames than fitting copies, or an order that no FIFO allows therefore
still fails. A candidate
that is in no assignment is dropped, and a passed-over copy that is no
frame's candidate any more counts as discarded. A frame left with one
candidate is tied to it, and the copies ahead of it count as discarded. When
every assignment uses the same copies, the first one is taken, because the
counters then agree whatever the pairing. After traffic has drained, the
first assignment is taken in any case. A copy that is sent in one assignment
and discarded in another then raises only the upper bounds of
``TX_DISCARD``, ``Q_ENQ_PKTS`` and ``Q_DEQ_PKTS`` in the table below.

When a copy of a good frame whose ingress stalled fits, or a copy still
arriving, or any copy while ECC errors are injected, the flagged frame is
tied at once to the fitting copy with the fewest copies ahead of it in its
FIFO, and the oldest of those on a tie. Every skipped copy must then have
been discarded. The pause bound of Section 3.1 counts a flagged frame once it
is tied to a copy, in that copy's class. It is not applied to a frame tied by
the first assignment while another pairing remained.

At the end of every functional test the counters below are read over
AXI4-Lite and compared with the model, all of them against one kept pairing
at a time. Each either-way copy widens the accepted range of the counters it
may land in. The sum of ``RX_DROP`` and ``RX_ERR`` of a port is compared
with a range of its own, which is exact within each pairing unless a frame
of that port was either way.
``Q_DEPTH``, ``FREE_CELLS`` and the ECC counters are compared on their own.

==========================  ============================================================
Register                    Expected
==========================  ============================================================
``RX_PKTS[p]``              Frames sent by the source of port ``p``
``RX_BYTES[p]``             Bytes sent by that source
``RX_DROP[p]``              Frames dropped at the first beat (Section 3.3)
``RX_ERR[p]``               Admitted frames errored, short or long
``TX_PKTS[p]``              Frames seen by the sink of port ``p``, flagged or not
``TX_BYTES[p]``             Their bytes. A flagged frame may count one beat less
``TX_ERR[p]``               Frames seen with the error flag
``TX_UNDERRUN[p]``          Flagged frames that can only be underruns, up to every
                            flagged cut-through frame
``TX_DISCARD[p]``           Errored cut-through copies never seen
``Q_DEPTH[q]``              0 at the end. While queues are paused, the model queue
                            cells less its charged either-way copies, up to the model
                            queue cells plus the either-way copies it left out
``Q_ENQ_PKTS[q]``,          Copies delivered, and the errored cut-through copies
``Q_DEQ_PKTS[q]``           as a range
``Q_ENQ_BYTES[q]``,         ``len`` of those copies
``Q_DEQ_BYTES[q]``
``Q_DROP_*[q]``             Refused copies by reason, and their sum
``Q_ECN_MARKED[q]``         Copies seen with the ECN mark
``PG_LOSSLESS_DROP[p][g]``  Lossless frames refused at the headroom
``FREE_CELLS``              Banks times rows at the end, less the held cells while
                            paused, widened by the group charges of open either-way
                            frames
``ECC_SBE_COUNT``,          0
``ECC_DBE_COUNT``
==========================  ============================================================

2.6 Port rules checked every cycle
----------------------------------

The harness checks Interface Specification Section 9 at every rising edge.
While ``rst_n`` is low and at the first two rising edges after its release,
``s_axis_tready``, the AXI4-Lite ready signals, ``m_axis_tvalid``,
``s_axil_bvalid``, ``s_axil_rvalid``, ``xoff_tx`` and ``irq`` must be low. At
the third edge every ``s_axis_tready`` must be high, and a pending AXI4-Lite
read or write must be accepted. Outside reset no control output may be
unknown, ``xoff_tx`` of a group whose class is lossy in the committed
``CLASS_CFG`` must be low from 20 cycles after the commit (Section 6.3), and
``irq`` must stay low while no interrupt is enabled. A cycle watchdog set by each test fails the
test when it expires.

3 Functional tests
==================

The functional tests are listed in the table below. Each runs on seed 1 by
default, starts from random flop and RAM contents and ends with the counter
comparison of Section 2.5.

=====================  =========================================================  ===========================
Test                   Stimulus and checks                                        Specification
=====================  =========================================================  ===========================
``sf_directed``        Every port sends 19 single frames of 1, 2, 31, 32, 33,     3.1, 3.3, 4.1, 4.3
                       63, 64, 65, 127, 128, 129, 255, 256, 257, 1,500, 1,518,
                       4,096, 9,215 and 9,216 bytes, each length once to every
                       egress port, at random classes and groups
``uc_random``          100 frames per port of random length, target, class and    3, 4, 5
                       group, with random gaps, idle cycles inside frames,
                       random sideband bits on later beats and 20% MAC stalls
``mac_backpressure``   80 frames per port, MAC stalls of 40 to 90%, and 12 MAC    4.1, 4.3
                       holds of 200 to 1,700 cycles on random ports
``err_frames``         90 frames per port, 30% with ``err`` on the last beat      3.3, 8
``len_mismatch``       40 frames per port, three quarters shorter or longer       3.3, 8
                       than ``len`` (within and across cell boundaries, and
                       beyond 9,216 bytes), the rest good
``err_discard``        3,000 one-beat errored frames (1 to 32 bytes) per port     3.3, 8
                       back to back at line rate, stored, then 1,500 per port
                       with a quarter good frames of any length among them.
                       Every errored frame becomes a discard job, and the
                       frames come faster than a port writes cells, so
                       ``s_axis_tready`` also falls at times. Checks: no
                       errored frame sent, every good frame intact and in
                       order, ``RX_ERR`` and ``FREE_CELLS`` at the end
``one_beat_ready``     One-beat frames (1 to 32 bytes) to random ports and        3.4, 4.2
                       classes, 2,000 per port in each of three phases: good
                       frames with first beats 2 cycles apart or more (line
                       rate from 27 bytes), good frames back to back at line
                       rate, and errored frames paced as in the first phase.
                       Checks: ``s_axis_tready`` never low in the paced
                       phases, every frame that must be admitted sent once
                       and in order, no errored frame sent
``walker_mix``         Even ports send 10,000 errored one-beat frames (1 to 32     3.4, 4.2, 11
                       bytes) each, first beats 2 cycles apart. Odd ports send
                       129-byte frames at line rate to two ports each, so every
                       egress port runs at line rate and every frame leaves a
                       two-cell release. Checks: ``s_axis_tready`` never low on
                       any port, every good copy sent once and in order,
                       ``FREE_CELLS`` equal to the buffer after the drain
``urgent_read``        The low ports (4 full, 2 reduced) send frames at line      4.3, 4.4, 8
                       rate to their own egress port, cut through at starts of
                       2 (written as 0) and 3, then stored with ``EGR_START``
                       written as 1, while the other ports send 8 to 26-byte
                       one-beat frames every second cycle to one or two of the
                       low ports. Checks: ``TX_UNDERRUN`` and ``TX_ERR`` zero,
                       no flagged frame, no frame started before its start
                       cells arrived, at least one started before its last beat
``urgent_hold``        Three rounds. Each fills paused queues (classes 0 to 6)    3.4, 4.1, 4.3, 8
                       with frames of 1,519 to 9,216 bytes, about 150 cells per
                       egress port, then lifts the pause while every ingress
                       sends errored one-beat frames (1 to 32 bytes, class and
                       group 7) with first beats 2 cycles apart. The first
                       round writes ``EGR_START`` 2 and ``EGR_LOW`` 3, the
                       others ``EGR_LOW`` 15 so that every read is urgent.
                       Checks: ``s_axis_tready`` high in every cycle, no
                       flagged frame and no underrun beat, ``TX_UNDERRUN``,
                       ``TX_ERR`` and ``INT_STATUS`` bit 3 zero after each
                       round, egress at 80% of line rate or more while the
                       backlogs drain, every good frame intact and in order
``discard_fill``       Six rounds. Ingress 0 fills paused queues with one-beat    3.4, 4.1, 7, 8
                       frames to every port (48 copies per port at the reset
                       values, then 150 with ``SLICE_DESC_LIMIT`` 320 and
                       ``PORT_DESC_LIMIT`` 160), then the pause is lifted
                       while every ingress sends errored one-beat frames as in
                       ``urgent_hold``. The four ports read each cell in turn
                       with urgent reads, which hold the bank read ports while
                       the walker frees the one-cell discard jobs. Checks
                       as in ``urgent_hold`` but the rate, and ``FREE_CELLS``
                       equal to the buffer at the end
``chain_fill``         Eight rounds with the backlog of ``discard_fill`` at 150   3.4, 8
                       copies per port, with ``EGR_CFG`` written as
                       ``EGR_START`` 2 and ``EGR_LOW`` 15. While it drains,
                       every fourth port (ports ``k``, ``k+4``, ... with ``k``
                       the round number) sends in the first four rounds, and
                       every port in the last four, 60 errored frames of 129 to
                       160 bytes at line rate to random ports, so every discard
                       job is a chain of two cells. Checks as in
                       ``discard_fill`` but the ready checks, because the cells
                       of these frames wait for reads of their banks. The
                       discard-job count of each ingress, taken from
                       ``wr_gnt_valid``, ``cell_data.tag`` and the walk
                       handshake at the ingress, must agree with ``walk_valid``
                       in every cycle and be zero at the end. The low cycles of
                       ``s_axis_tready`` and the cycles in which a queue holds 2
                       jobs are reported. With mutant M44 the walk FIFO overflow
                       assertion of an ingress fires in the full build
``urgent_crowd``       Four rounds. Even rounds fill paused queues through one    3.4, 4.1, 8
                       ingress at half rate, so that every frame starts in
                       bank 0, and release every port in one cycle beside
                       errored two-cell frames. Odd rounds empty bank 0
                       below a paused backlog and send cut-through frames at
                       line rate with start threshold 0, whose cells go
                       mostly to bank 0, with an errored two-cell frame
                       after every fourth. A probe at the ingress write
                       grants counts the cells placed as intended and fails
                       below three quarters. Checks: no flagged frame and no
                       underrun, no ingress held off in the cut-through
                       rounds, every frame intact and in order
``release_meet``       Four rounds. Bank 0 is filled with one-cell copy pairs     3.4, 8
                       below a paused backlog in the other banks, and the
                       pairs are released while every ingress sends errored
                       one-cell frames at line rate, whose cells go mostly to
                       bank 0. Checks: ``s_axis_tready`` high in every cycle,
                       every frame intact and in order. The low cycles, the
                       longest low run and the discard-job queue peaks are
                       reported
``stored_crowd``       Bank 0 is emptied below a paused backlog in the other      4.1, 4.3
                       banks, as in the cut-through rounds of
                       ``urgent_crowd``, and four rounds follow. In each,
                       ingress 0 writes at half rate, into paused queues of
                       class 6, one frame of 16 cells and then short frames
                       of two cells (two per port full, four reduced) to
                       every port, and about 90% of their cells land in
                       bank 0. Class 6 is released on every port in one
                       cycle, with the MACs at 100 Gb/s and ``EGR_CFG`` at
                       its reset value. Checks: every frame of the round
                       sent once, no flagged frame and no underrun beat,
                       ``TX_UNDERRUN``, ``TX_ERR`` and ``INT_STATUS`` bit 3
                       zero after each round, every frame intact and in
                       order. The share of the cells in bank 0 is reported
``mixed_speed_start``  Bank 0 is emptied as in ``stored_crowd``, and ports 2 to   4.3, DR-30
                       7 (2 and 3 reduced) run at 10 Gb/s. Four rounds follow.
                       In each, ingress 0 writes at half rate, into paused
                       queues, two stored frames for port 1 at 100 Gb/s (257 to
                       384 bytes, then 257 to 640) and two of 257 to 768 bytes
                       for each slower port, in rising port order in even rounds
                       and falling in odd ones. The class is released on every
                       port in one cycle. Checks as in ``stored_crowd``, and the
                       share of the cells in bank 0 is reported
``start_walker``       Bank 0 is emptied as in ``stored_crowd`` and four rounds   4.3, DR-31
                       follow. In each, ingress 0 writes at half rate, into
                       paused queues, 12 stored frames of 257 to 384 bytes for
                       each of ports 1 to 5 (8 for every port reduced), of one
                       length across the ports at each position. Every ingress
                       then sends errored two-cell frames of 129 to 256 bytes to
                       port ``p+2`` with gaps of up to 8 cycles, and 20 cycles
                       later the class is released on every port in one cycle.
                       Checks as in ``stored_crowd``, and the shares of the
                       cells written to bank 0 are reported
``jumbo_allowance``    Bank 0 is emptied as in ``stored_crowd`` and three rounds  4.3, DR-35
                       follow, which write one, two and three 9,216-byte stored
                       frames, each for its own port, at half rate into paused
                       queues (one such frame and a 20-cell frame for another
                       port reduced). The MAC sinks are idle during the write,
                       so each bucket holds its two beats. Every ingress sends
                       errored two-cell frames, and 20 cycles later the class is
                       released on every port in one cycle. Checks as in
                       ``stored_crowd``
``release_meet_max``   Bank 0 is emptied as in ``stored_crowd`` and four          3.4, 8
                       rounds follow. In each, ingress 0 writes one-cell copy
                       pairs (120 reduced, 256 full) to every port into
                       paused queues, and they land in bank 0. The pairs are
                       released on every port in one cycle while every
                       ingress sends errored one-beat frames of 27 to 32
                       bytes, one every second cycle, whose cells go mostly
                       to bank 0. Every egress port dequeues a copy every
                       second cycle as far as bank 0 allows. Checks:
                       ``s_axis_tready`` high in every cycle, every copy
                       sent once, no flagged frame, every frame intact and
                       in order. The low cycles of ``s_axis_tready`` are
                       reported
``release_starve``     Three rounds with ``SLICE_DESC_LIMIT`` 320,                3.4, 11, DR-33
                       ``PORT_DESC_LIMIT`` 160 and bank 0 emptied as in
                       ``stored_crowd``. In each, ingress 0 writes at half rate,
                       into paused queues, 64 one-cell copy pairs among ports 1
                       to 5 (24 among every port reduced) and then 12 stored
                       frames of three cells for each of those ports (6
                       reduced). The class is released while ingresses 0 to 13
                       (0 to 2 reduced) send errored one-beat frames of 27 to 32
                       bytes every second cycle and the other ingresses errored
                       two-cell frames. Checks: every frame of the round sent
                       once, ``s_axis_tready`` high and no beat held off on the
                       one-beat senders, no flagged frame and no underrun beat,
                       ``TX_UNDERRUN``, ``TX_ERR`` and ``INT_STATUS`` bit 3
                       zero, ``FREE_CELLS`` equal to the buffer after the last
                       drain. The time the class takes to drain is reported
``short_crowd``        Banks 0 to 2 are emptied below a paused backlog, and four  4.1, 4.3
                       rounds follow. In each, ingress 0 writes at a quarter of
                       its line rate, into paused queues of class 6, eight
                       stored frames of exactly three cells (257 to 320 bytes)
                       to every port, so that cell k of every frame lies in bank
                       k. A probe at the write grants fails the round when fewer
                       than three quarters of the last cells lie in bank 2.
                       Class 6 is released on every port in one cycle with the
                       MACs at 100 Gb/s. Checks as in ``stored_crowd``
``short_beside_long``  Bank 0 is emptied as in ``stored_crowd`` and three rounds  4.1, 4.3, DR-40
                       follow. In each, ingress 0 writes, paused, one stored
                       frame of 24 cells (16 reduced) to each of five ports (two
                       reduced) and then one-cell frames of 97 to 128 bytes to
                       every other port, ten per port (16 reduced), all mostly
                       in bank 0. The class is released on every port in one
                       cycle while every ingress sends six errored two-cell
                       frames. Checks as in ``stored_crowd``
``ct_low_mark``        Three rounds with ``EGR_LOW`` 0, 1 and 2. In each, bank 0  4.3, 4.4, 10.4, DR-41
                       is emptied below a paused backlog, and every port sends
                       24 frames (40 reduced) of 257 to 1,518 bytes at line
                       rate, cut through to the next port at ``PORT_CT_START``
                       2, mostly into bank 0. Checks: ``s_axis_tready`` high and
                       no beat held off on every port, no flagged frame and no
                       underrun beat, ``TX_UNDERRUN``, ``TX_ERR`` and
                       ``INT_STATUS`` bit 3 zero, every frame intact and in
                       order
``ct_low_mark_crowd``  Three rounds with ``EGR_START`` 2 and ``EGR_LOW`` 0, 1     4.4, DR-41
                       and 2 in turn. Bank 0 is emptied below a paused backlog,
                       and ingress 0 writes at half rate, into paused queues, 24
                       one-cell frames of 97 to 128 bytes (20 reduced) for each
                       of ports 12 to 15 (2 and 3 reduced). Ingresses 1 to 8 (1
                       and 2 reduced) then send 8 frames each (16 reduced) of
                       257 to 1,518 bytes at line rate, cut through to ports 0
                       to 7 (0 and 1), and the one-cell frames are released 120
                       cycles later. The round fails unless three quarters of
                       the one-cell frames lie in bank 0 and bank 0 takes at
                       least twice as many cut-through cells as there are
                       writers. Checks: no writer held off, then as in
                       ``stored_crowd``. The cut-through cells in bank 0 are
                       reported
``ct_short_tails``     Bank 0 is emptied as in ``stored_crowd``. Ports 0 to       4.4, DR-34
                       ``P-2`` cut through to the next of them and send, in four
                       rounds, 16 frames each (24 reduced) at line rate, with
                       one full cell in the first round and one more in each
                       later round, and a last cell of 1 to 32 bytes. The length
                       at each position is equal across the ports. The ports
                       start in three groups 2 cycles apart, so that the short
                       last cells of the groups can reach bank 0 at t, t + 2 and
                       t + 4. Port ``P-1`` sends errored two-cell frames to
                       itself. A probe at the write grants counts the last cells
                       in bank 0 that follow two others within 4 cycles and
                       fails at zero. Checks: ``s_axis_tready`` high and no beat
                       held off on the senders, no flagged frame and no underrun
                       beat, ``TX_UNDERRUN``, ``TX_ERR`` and ``INT_STATUS`` bit
                       3 zero after each round, every frame intact and in order
``ct_paused_crowd``    Bank 0 is emptied below a paused backlog, and three        4.4, DR-42
                       rounds follow. In each, ingress 0 sends 8-cell frames at
                       line rate, cut through to every port, into paused queues
                       of class 6 (one per port full, two reduced), and the
                       round fails unless half the cells lie in bank 0. Class 6
                       is released on every port in one cycle. Checks: ingress 0
                       never held off, then as in ``stored_crowd``
``stored_beat_ready``  Bank 0 is emptied 160 cells (40 reduced) below a paused    3.4, DR-44
                       backlog. Every ingress then writes two 9,216-byte stored
                       frames (three of 2,048 bytes reduced) at one beat per
                       cycle into paused queues, then, in a second phase, every
                       third port sends multicast frames to two ports and every
                       third port cut-through frames, all at one beat per cycle.
                       Checks: ``s_axis_tready`` high in every cycle on every
                       port, no frame dropped, then after the release no flagged
                       frame or underrun, every frame intact and in order
``mc_broadcast``       Ingress 0 sends stored frames to every port of an idle     4.3, 7, DR-38
                       block at line rate, four 9,216-byte frames (two reduced)
                       and then 24 frames (12 reduced) of 5 to 8 cells, so the
                       copies of each frame read every cell from one bank in
                       step. Checks: every copy sent once, no flagged frame and
                       no underrun beat, ``TX_UNDERRUN``, ``TX_ERR`` and
                       ``INT_STATUS`` bit 3 zero, every frame intact and in
                       order
``adm_edge``           One-cell frames spaced into paused queues with             6.2
                       ``SHARED_SIZE`` 160, until the queue threshold
                       (``QUEUE_DT`` 2) and then the group threshold
                       (``PG_DT`` 2) hold 32 cells. Every verdict must be
                       certain and the first frame over each threshold is
                       refused
``short_twins``        Two one-byte frames of equal payload from two ingress      6.2, 10.4
                       ports into a paused queue with room for one cell, three
                       cycles apart and both either way. The design refuses
                       the second, and the one delivery fits both. A second
                       pair goes to two classes of that port with one cell
                       left in the shared pool (``SHARED_SIZE`` 1), so its
                       pairings differ per queue. Every counter must match
                       one pairing of each pair
``one_byte_same_sig``  Port 0 has class 2 paused while ingress ``P-1`` sends it   4.2, 5.3
                       a one-byte frame of class 2. Ingress 1 then sends a
                       one-byte frame of class 1 with the same payload byte and
                       a 32-byte frame behind it, which leave while the first
                       frame waits. Every frame must be credited to its own flow
``adm_drop``           Spaced frames into paused queues with lowered thresholds,  6
                       in four phases: queue threshold (``SHARED_SIZE`` 400,
                       ``QUEUE_DT`` 2), group threshold of a lossless class
                       (``PG_DT`` 2), minimum only (``SHARED_SIZE`` 0,
                       ``PG_MIN`` 40 and 0) and slice descriptors
                       (``SLICE_DESC_LIMIT`` 10), port descriptors
                       (``PORT_DESC_LIMIT`` 6). The lossless phase lowers
                       ``PG_HEADROOM`` to 96 so that frames go to headroom and
                       then drop. Every phase is committed. ``Q_DEPTH`` and
                       ``FREE_CELLS`` are compared exactly in each phase, then
                       the queues drain and the defaults are restored
``desc_limit_busy``    Every ingress but port 0 sends 400 lossy 64-byte frames    6.1, 6.2
                       (200 reduced) of class 0 back to back to port 0, with
                       ``PG_MIN`` of group 0 at 0, so that its queue holds
                       ``PORT_DESC_LIMIT`` descriptors while the port sends at
                       line rate. Checks: every copy within the descriptor
                       limits at its delivery (Section 2.4), ``Q_DROP_DESC`` of
                       queue 0 above zero
``reset_traffic``      Reset at a random point of a cycle in random traffic,      9
                       and again soon after. Traffic after the resets must pass
                       and the counters match the traffic after the last reset
``reset_full``         All classes paused, queues filled and checked, reset,      9, 11
                       counters and occupancy checked at zero, then traffic
``reset_first_cycle``  Three resets, each with a frame on every ingress port      9
                       and an AXI4-Lite read, a write, or both, pending when
                       reset ends
``pause``              Three egress ports oversubscribed in classes 0 to 3,       5
                       random ``pause_rx`` patterns with a MAC response delay
                       of 0 to 11 cycles
``pause_worst``        Frames of one class queued for one port behind a MAC       4.2, 5
                       holding ``tready`` low, then the class paused and
                       ``tready`` released, in the rounds of Section 3.1
``regs``               Register walk of Section 10.2 and the header table         10
``counter_carry``      The low half of ``RX_PKTS[0]`` is preloaded one short of   10.2
                       its wrap before each frame, and 64-bit reads run back
                       to back from a random phase until four low-word reads
                       fall in the cycle of the carry. Every read must return
                       the count before or after the frame. The counter
                       comparison is skipped
=====================  =========================================================  ===========================

The tests of the walker's job sources are listed in the table below. In each,
errored frames of two cells or more become chain jobs of their ingress, and at
every ingress the test watches, the discard-job count of the probe of
``chain_fill`` must agree with ``walk_valid`` in every cycle. The tests that
drain a backlog from bank 0 fail on any low cycle of ``s_axis_tready`` at a
watched ingress before its first cell in a bank that an egress port read in
the window.

===========================  ======================================================  ===============
Test                         Stimulus and checks                                     Specification
===========================  ======================================================  ===============
``walk_source_rate``         Every ingress sends 300 errored frames of two cells     3.4, 8
                             (129 to 160 bytes), then 300 of three cells (257 to
                             288 bytes), at one beat per cycle to random ports of
                             an empty block. Checks in each phase:
                             ``s_axis_tready`` high in every cycle and no beat held
                             off, every frame sent and counted in ``RX_ERR`` with
                             ``RX_DROP`` unchanged, no frame at any egress port,
                             ``FREE_CELLS`` equal to the buffer within 1,000 cycles
                             of the last frame. After both phases no flagged frame
                             and no underrun beat, and ``TX_UNDERRUN``, ``TX_ERR``
                             and ``INT_STATUS`` bit 3 zero. The discard-job queue
                             peak and the cycles with two jobs queued are reported
``walk_source_lengths``      Nine runs per sender of errored frames at one beat per  3.4, 8, DR-59
                             cycle to the next port, each frame the shortest of its
                             cell count (``128(n-1) + 1`` bytes). A run holds
                             frames of 41, 21, 11, 6, 3, 2 and 2 cells. The fourth
                             run follows a 9,216-byte frame, and the seventh ends
                             in 24 two-cell frames in place of its last two. One
                             ingress drawn from the seed sends alone, then every
                             ingress. Checks as in ``walk_source_rate``, and no
                             discard job left queued after each phase
``walk_lane_block``          Full build at the reset values. Ingress 0 writes into   3.4, DR-55
                             paused queues 200 one-cell copies in bank 0 for ports
                             1 to 9 and 40 one-cell spacers, each beside a frame
                             over banks 1 to 4 and one over banks 5 to 15. The
                             spacers and the frames over banks 1 to 4 are then
                             sent, which empties banks 1 to 4 and leaves bank 0
                             below banks 5 to 15. The fill fails unless every copy
                             lies in bank 0 and the levels are 20 cells apart. Once
                             the copies are released, ingresses 8 and 12 send 40
                             errored five-cell frames (513 to 640 bytes) each, and
                             the test fails unless both hold ``s_axis_tready`` low
                             within 5,000 cycles. Ingress 4 then sends 24 errored
                             two-cell frames (129 to 160 bytes). In the reduced
                             build the backlog starts with 20 two-cell copies for
                             ports 0 and 1, and ingress 0 sends once those copies
                             have left and their release jobs wait for bank 0.
                             ``SHARED_SIZE``, the queue shift of the class and both
                             descriptor limits are raised there to hold the
                             backlog. Checks: every chain job of the watched
                             ingress handed over, at least 4 of its cells written
                             before its first in a read bank. The reads and the
                             cells of every sender per bank are reported
``walk_lane_block_many``     The full-build backlog of ``walk_lane_block``, without  3.4, DR-55
                             two-cell copies. Ingresses 0, 8 and 12 send 40 errored
                             five-cell frames each at one beat per cycle, and the
                             test fails unless each of them holds ``s_axis_tready``
                             low within 5,000 cycles. Ingress 4 then sends 24
                             errored two-cell frames. In the reduced build
                             ingresses 1 to 3 send three-cell frames (257 to 384
                             bytes) and ingress 0 sends 16 two-cell frames, with
                             136 copies and 24 spacers, banks 1 and 2 emptied, bank
                             3 kept above bank 0 and the limits raised as in
                             ``walk_lane_block``. Checks: bank 0 read by egress
                             ports in at least three quarters of the window's
                             cycles, a cell of every blocking ingress in bank 0, at
                             least 4 cells of the watched ingress before its first
                             in a read bank, no flagged frame or underrun on any
                             port after the drain. The low cycles of the blocking
                             ingresses are reported
``walk_release_block``       ``EGR_CFG`` written as ``EGR_START`` 2 and ``EGR_LOW``  3.4, DR-55
                             15, so every egress read is urgent. The fill of
                             ``walk_lane_block`` is preceded by 90 two-cell copies
                             for ports 1 and 2, with their first cells in bank 0,
                             and empties banks 1 to 7. Ports 1 and 2 must send
                             those copies within 5,000 cycles of the release, and
                             their release jobs then wait for bank 0 while
                             ingresses 0, 4, 8 and 12 send 16 errored two-cell
                             frames (129 to 256 bytes) each. In the reduced build
                             every port reads, ports 0 and 1 take 20 two-cell
                             copies, banks 1 to 3 are emptied and ingresses 0 and 1
                             send, with the limits raised as in
                             ``walk_lane_block``. Checks: at least 8 cells of every
                             sending ingress before its first in a read bank, bank
                             0 read by egress ports in three quarters of the
                             window's cycles, at least one release job still
                             waiting at the end of the window (the two-cell packets
                             less the cycles without an egress read of bank 0 since
                             its first), no flagged frame or underrun on any port
                             after the drain
===========================  ======================================================  ===============

The multicast, cut-through and speed tests are listed in the table below.
The design-review findings they cover are named in the last column.

======================  ========================================================  ===============
Test                    Stimulus and checks                                       Specification
======================  ========================================================  ===============
``mc_groups``           Groups of all ports, of single ports, of random sets      3.3, 7
                        with the source port, an empty group and group indexes
                        above the table size, bitmaps with several targets,
                        empty bitmaps, ``len`` of 0 and above 9,216. Then a
                        group is rewritten while frames of it wait in a paused
                        class and a 9,216-byte frame of it is arriving, and
                        later frames use the new entry
``mc_pause``            One port has the class of multicast frames paused. The    5.3, 7
                        copies at every other port must leave within 20,000
                        cycles, then the paused port drains. Three rounds
``mc_err``              Errored, short and long multicast frames to lossy         3.3, 4.4, DR-10
                        queues, stored, then all cut through. After each phase
                        ``Q_DEPTH`` and ``FREE_CELLS`` are compared, and
                        ``PORT_DESC_LIMIT`` 4 with ``PG_MIN`` 0 must admit
                        exactly 4 of 5 probe frames per port
``mc_reset``            Paused queues full of multicast copies, reset, and a      9, 11
                        multicast bitmap frame on every ingress in the first
                        cycle after reset, twice
``mc_jumbo``            A third of the buffer held in paused queues, the even     4.3, DR-18
                        ports released, then four 9,216-byte multicast frames
                        to every port. No copy may carry the error flag
``mc_link_conflict``    Eight rounds. Every fourth ingress sends bitmap frames    3.4, 4.2,
                        to the next two ports (2 cells, then up to 4, 8 and 12    DR-37
                        cells, twice), and the other ingress ports send
                        unicast frames of 2 to 12 cells, all at one beat per
                        cycle and about 96 cells per sender and round (48
                        reduced). The last four rounds move the multicast
                        senders by two ports. A probe at the ingress write
                        requests counts the cycles in which a waiting spread
                        request saw another port granted a cell with its link
                        bank, and fails at zero. Checks: ``s_axis_tready``
                        high in every cycle, no frame dropped or flagged,
                        every frame intact and in order
``mc_spread_ready``     Ingress 1 sends 12 group frames of 2,048 bytes to ports   3.4, 7, DR-37
                        1 and 2 at one beat per cycle. Then every ingress ``p``
                        sends such frames to ports ``p+1`` and ``p+2`` in class
                        ``p`` mod 8 at one beat per cycle, one frame fewer than
                        the reset thresholds admit for certain and at most 12.
                        Checks: ``s_axis_tready`` of every sender high in every
                        cycle, no copy dropped
``mc_group_b2b``        Every port sends bursts of 2 to 6 frames with no idle      3.3, 7
                        cycle between them: group frames of one beat (1 to 32
                        bytes) and of two beats (33 to 64 bytes) and unicast
                        frames, over eight groups of pairs, single ports,
                        random sets and all ports. A group frame of one beat is
                        thus followed directly by another group frame of the
                        same port pair. The bursts are spaced so that at least
                        95% of the copies are certain of admission, and every
                        copy is checked by the reference model
``ct_latency``          Four pairs, each an ingress cutting through to an idle    4.4, DR-1,
                        egress port with 250 probes of 256 to 1,518 bytes,        DR-50
                        beside random traffic of 64 to 1,518 bytes at 90% load
                        between the other ports (Section 4). Checks: every probe
                        cut through, first-beat latency at most 48 cycles and
                        spread at most 4
``ct_link_conflict``    All pairs cut through, even ports at 100 Gb/s and odd     4.4, DR-4
                        ports at 50, 25 and 10 Gb/s, every port sending 129 to
                        256 bytes, then up to 1,518 bytes, to random targets
``ct_speed_up``         9,216-byte cut-through frames between two ports of one    4.4, DR-9
                        lower speed queue in a paused class, the egress is
                        raised to 100 Gb/s while one frame is still arriving,
                        then released. No frame may carry the error flag
``ct_early_head``       Ingress 0 cuts through to port 1 at 25, 10, 50 and 100    4.3, 4.4, DR-54
                        Gb/s in turn, with ports 0, 1 and 2 at the same speed.
                        In each phase 10 frames of 1,518 bytes send their first
                        12 beats back to back and every later beat ``n`` at
                        ``n`` beat times of the line rate after the first beat,
                        rounded down. They start into an idle port, and at 50
                        Gb/s while port 1 still has 1 to 16 beats of a stored
                        frame of ingress 2 to send. Checks: every frame cut
                        through, every beat on its schedule and none held off,
                        every frame intact, ``TX_UNDERRUN`` and ``TX_ERR`` zero
                        on every port. The first-beat latencies of each phase
                        are reported
``ct_short``            A cut-through frame declaring 10 cells ends after 5       4.4, DR-13
                        (or 4.75), its class paused while its ingress sends
                        30 more frames. The frame must be flagged or discarded
                        and every other frame intact. Then the same frame into
                        an idle port
``ct_seq_wrap``         A complete 10-cell cut-through frame paused while its     4.4, DR-15
                        ingress sends 66,000 frames of 64 bytes to the other
                        ports. It must leave within 5,000 cycles of the resume
``ct_underrun``         Six cut-through frames whose source stalls 300 cycles     4.4, 8
                        after 12 to 37 beats, the last also errored. Each must
                        end with the error flag, ``INT_STATUS`` bit 3 and
                        ``irq`` must rise and clear
``ct_mixed``            One egress port fed by cut-through unicast and stored     4.2, 4.4
                        multicast from one ingress, a stored ingress and a
                        25 Gb/s ingress forced to store and forward
``speeds``              Ports at 100, 50, 25 and 10 Gb/s in turn, all pairs       4.4
                        allowed to cut through, random traffic, then four
                        speed changes on ports with traffic paused in them
``start_zero``          Both starts at 0 on every port, even ports cut through    4.3, 4.4, 10.4
                        to all ports, random traffic with 10% bitmap multicast
                        and 20% MAC stalls, all intact and in order. Then
                        isolated probes of 257 to 1,528 bytes, stored with
                        ``EGR_START`` 2, 1, 0, 8 and 9, then cut through with
                        ``PORT_CT_START`` of the egress at the same values,
                        the same lengths at each setting, twice. The source
                        of a cut-through probe at effective start ``S`` is
                        stalled for 60 cycles right after cell
                        ``min(cells, S + 1)`` in one pass, and one cell
                        earlier in the other. The first probe must start in
                        the stall with exactly that many cells arrived, and
                        the second must not start before that cell. Each
                        value must read back as written, the probes at 1 and
                        0 must start on average within one cycle of those at
                        2, and those at 9 within one cycle of those at 8.
                        Stored probes are enqueued whole, so only their mean
                        latencies are compared
======================  ========================================================  ===============

The tests that crowd the stored reads of every port on one bank, round after
round, are listed in the table below. Every round is checked as in
``stored_crowd``: every frame of the round sent once, no flagged frame and no
underrun beat, ``TX_UNDERRUN``, ``TX_ERR`` and ``INT_STATUS`` bit 3 zero
after the round, and every frame intact and in order.

=========================  ======================================================  ===============
Test                       Stimulus and checks                                     Specification
=========================  ======================================================  ===============
``stored_crowd_repeat``    Bank 0 is emptied as in ``stored_crowd`` (20 cells per  4.1, 4.3
                           port full, 24 reduced) and six rounds follow. In each,
                           ingress 0 writes at half rate into paused queues of
                           class 6 a shuffled mix of frames for every port,
                           interleaved across the ports: one frame of 8 to 16
                           cells or two of 6 to 9, and frames of 1 to 3 cells
                           for the rest. Class 6 is released on every port in
                           one cycle, with the MACs at 100 Gb/s and ``EGR_CFG``
                           at its reset value
``mc_jumbo_all``           Five rounds into an empty block with every port at      4.3, DR-38
                           100 Gb/s. Each sends one stored 9,216-byte bitmap
                           frame to every port, and the last round two back to
                           back, so that the copies read each cell of one bank
                           in step. Every copy must be certain of admission, and
                           ``FREE_CELLS`` must equal the buffer before each round
=========================  ======================================================  ===============

The tests of the rank of unstarted reads, the stored and cut-through starts,
the placement of cells and the write gap and write wait of cut-through cells
are listed in the table below. Each probes that the placement it builds was
reached and fails otherwise, and every round is checked as in
``stored_crowd``.

===========================  ======================================================  ===============
Test                         Stimulus and checks                                     Specification
===========================  ======================================================  ===============
``start_beside_short``       Three rounds. Ingress 0 shapes the bank levels with     4.3, DR-45
                             filler frames so that six stored frames of 24 cells
                             (full build) have cells 0 to 2 outside bank 0, no
                             cell index of two of them in one bank, and cell 3 in
                             bank 0, beside ten one-cell frames in bank 0 for
                             each other port and errored two-cell frames. The
                             paused class is released on every port at once. Run
                             at ``EGR_LOW`` 3 and 0 (``+egr_low``). No underrun
``low_mark_min_rate``        ``EGR_LOW`` 0, ports 7 to 15 at a minimum rate of 80    4.3, DR-47
                             Gb/s, 32 one-cell frames each in bank 0 and one
                             frame for idle port 1, released together. Port 1's
                             read is granted within ``2P + ceil(2P / 33)``
                             cycles and its frame leaves within that bound plus
                             the pause, choice and first-beat times
``plain_start_wait``         Bank 0 emptied below a paused backlog. Three rounds,    4.3
                             in each of which ingress 0 writes at half rate, into
                             paused queues, one stored frame of 40 cells (24
                             reduced) for every port but port 1, then 12 stored
                             frames of 2 to 6 cells (8 reduced) for port 1. Written
                             alone, a long frame has at most one cell in every
                             ``S + 1`` in bank 0. The round fails unless bank 0
                             holds three quarters of the long-frame cells the rule
                             allows there and every first cell of port 1. After the
                             release every start read of port 1 must be granted
                             within the plain bound ``2P - 1 + ceil(2P / 16)``,
                             widened by the bank 0 reads that the other ports and
                             the due walker read can bring into the wait (81 cycles
                             full, 15 reduced). The longest wait and the longest
                             gap before a frame of port 1 are reported
``start_latency_crowd``      Ports 1 to 15 at 90% load of 24-cell stored frames      4.4, DR-50
                             meeting bank 0, idle port 0 receiving cut-through
                             probes whose first cell lies in bank 0. First beat
                             within 48 cycles, spread within 4, and a probe that
                             at least one probe met the crowd (full build only)
``start_crowd_4``            Six stored frames of 4 cells with cells 0 and 1 in      4.3, DR-51
                             distinct banks and cell 2 in bank 2, released in one
                             cycle beside errored two-cell frames, at the reset
                             ``EGR_START`` (full build only)
``short_spread_crowd``       Banks 0 to 2 emptied equally below a paused backlog.    4.3, DR-51
                             Three rounds, in each of which ingress 0 writes at a
                             quarter of its line rate, into paused queues, 6 stored
                             frames of exactly 3 cells (257 to 320 bytes) for every
                             port (8 reduced). The round fails unless three
                             quarters of the third cells lie in one bank. Released
                             on every port in one cycle
``short_spread_crowd_4``     ``short_spread_crowd`` with stored frames of 4 cells,   4.3, DR-51
                             positions 2 and 3 probed (full build only)
``ct_short_spread_crowd``    ``short_spread_crowd`` with cut-through frames of       4.4, DR-53
                             exactly 3 cells from ingress 0 at line rate, which
                             must never be held off
``ct_paused_spread_crowd``   Banks 0 to 7 (0 to 2 reduced) emptied equally and       4.4, DR-53
                             every pair allowed to cut through. Three rounds, in
                             each of which every ingress in turn sends cut-through
                             frames of exactly 8 cells (3 reduced) at line rate
                             into paused queues, one frame at a time, 2 per ingress
                             (4 reduced) to ports that move on with each frame. The
                             round fails unless three quarters of the third cells
                             lie in one bank and no ingress was held off. Released
                             on every port in one cycle
``perf_perm_three_cells``    Permutation rounds with 257 to 384-byte stored frames   4.3, DR-52
                             to port 0 beside long stored frames of the same wire
                             time to the other ports. Port 0 against the ideal
                             switch, margin 99.967%, and a probe that a read of
                             port 0 waited while its bank served another port
``ct_reserve_crowd``         Bank 0 emptied below a paused backlog, every ingress    4.4, DR-46
                             sending cut-through frames of 513 to 768 bytes at
                             line rate to the next port. No bank takes cut-through
                             cells in consecutive cycles while a bank is left
                             unwritten, and no underrun
``ct_write_wait_crowd``      Three rounds, each with bank 0 emptied below a paused   4.4, DR-56
                             backlog. Ingresses 0 to ``P-2`` send 32 frames each
                             (48 reduced) of 513 to 768 bytes at line rate, cut
                             through to the next of them and started 2 cycles
                             apart, and ingress ``P-1`` sends errored two-cell
                             frames to itself. The test fails unless at least one
                             crowd of cut-through cells of three ingresses written
                             to bank 0 at t, t + 2 and t + 4 had a next cell
                             granted 3 or more request cycles after its first
                             request. No writer may be held off. The write waits,
                             the crowds reached and the smallest read leads,
                             overall and at crowded cells, are reported
``least_occupied_stored``    Bank 0 emptied below a paused backlog, with the cells   DR-43
                             of every bank counted from the grants of the fill.
                             Ingress 0 alone writes 6 stored frames of 40 cells (3
                             reduced) at line rate into a paused queue of port 1.
                             Each cell must lie in a bank holding no more than the
                             least-occupied bank it may use, the banks of its
                             packet's previous ``S`` cells left out, and at least
                             half of them must find bank 0 two cells or more below
                             bank 1
``least_occupied_two``       Banks 9 and 10 filled lowest, two stored 40-cell        4.4, DR-49
                             frames with first beats in one cycle. Each cell in
                             the least-occupied allowed bank, or in a bank the
                             stated departure of a second withheld cell allows
``ct_paused_crowd_fill``     Banks 0 to 7 emptied equally, complete cut-through      4.4, DR-42
                             frames of 8 cells for every port in paused queues,
                             cell ``k`` of every frame in bank ``k``, released
                             together. No underrun
``ct_paused_spread_crowd2``  Bank 0 emptied below a paused backlog and every pair    4.4, DR-42
                             allowed to cut through. Three rounds, in each of which
                             every ingress in turn sends cut-through frames at line
                             rate into paused queues, one frame at a time, first a
                             frame of ``S + 2`` cells (9, reduced 4) for each port
                             and then 3 two-cell frames per port (6 reduced). The
                             round fails unless three quarters of the first cells
                             lie in bank 0 and no ingress was held off. The share
                             of the long frames' last cells in bank 0 is reported.
                             Released on every port in one cycle
===========================  ======================================================  ===============

3.1 Pause
---------

The pause bound of Interface Specification Section 5 is checked on every
delivered frame in every test. The scoreboard records each interval in which
``pause_rx[p][c]`` is high at the MAC pin, from the clock edge after which the
pin is high (the rise) to the edge after which it is low again (the fall). A
frame of class ``c`` on port ``p`` is a late start when its first beat is
transferred at an edge after the rise and no later than the fall. A frame
whose first beat was transferred at or before the rise is the frame in
progress and is not counted, nor is a frame that starts after the fall. At
most 6 late starts are allowed in each interval, one for each packet that a
port may hold chosen and not yet started.

``pause_worst`` builds the case in which the port holds all 6. The MAC holds
``tready`` low while one source sends frames of one class to one port, and
after the last frame has been received and 300 more cycles have passed, the
class is paused and ``tready`` released. The MAC response delay is zero. Every
frame of a round must be certain of admission, so the scoreboard requires
every frame to arrive in order. The pause is held for
``(8 + n) x (t + 4) + 500`` cycles, where ``t`` is the wire time of one frame
in cycles, rounded up, and ``n`` the frames of a second class (0 when there is
none). Once the
pause falls, the rest of the class must be delivered within
``(frames + 2) x (t + 4) + 2,000`` cycles. The rounds are listed in the table
below. Port and class are drawn from the seed for every round, and the release
offset is the number of cycles from the rise of ``pause_rx`` to the release of
``tready`` (negative when ``tready`` is released first).

=======  ======  ==========  ==============================  ==================
Frames   Bytes   Rounds      Release offset (cycles)         Second class
=======  ======  ==========  ==============================  ==================
24       64      10          0, 1, 2, 3, 4, 6, 10, -1, -2,   None
                             -5
24       64      2           0, 1                            24 frames, from
                                                             the next ingress
16       1,500   3           0, 5, -30                       None
10       9,216   1           0                               None
=======  ======  ==========  ==============================  ==================

The frames of a round are cut to the number the build admits for certain,
counting the descriptor limit of the port, the queue threshold and the band of
Section 2.4 on top, and a round of which not one frame fits is left out. In the
reduced build this gives 18 frames per class with a second class, 3 frames of
1,500 bytes and no 9,216-byte round.

In the rounds with a second class, that class must be fully delivered while
the first is still paused, because it stays eligible. The number of late
starts of every round is printed.

3.2 Registers
-------------

The register test reads every register of the build at its reset value,
writes a random value to every read-write register and reads it back through
the field mask, repeats with random byte strobes, and restores the reset
value. A write to a read-only register must answer OKAY and change nothing,
and writing ones to ``INT_STATUS`` must leave it at zero. Nineteen unmapped
addresses and twelve misaligned ones must answer SLVERR with zero read data,
and the writes must change no register. A read and a write of ``XON_HYST``
accepted in the same cycle must return the old value. Every entry of the
table in ``sw/dtm_regs.h`` must agree with the register map in offset, access
type, reset value and writable mask.

4 Performance tests
===================

Every performance test runs all ports at 100 Gb/s, store-and-forward, with
default registers. After a warm-up of 5,000 cycles it measures a window of
200,000 cycles, then stops the sources, drains and compares the counters. For
each port two figures are taken over the window:

* ingress, the bytes plus 20 per frame accepted from the source, against
  23.452 bytes per cycle;
* egress, the bytes taken by the sink, against the bytes the ideal
  output-queued switch delivers on that port in the same window.

The test figure is the smallest of these over the measured ports, and the
target is 100% with no frame dropped. A correct block falls short of 100%
only by what the edges of the window explain. The block starts a frame at
most ``L`` = 48 cycles after the ideal switch would, which is the first-beat
latency bound of Interface Specification Section 4.4 and covers the 8 cycles
to the enqueue of a stored frame (Section 12) and its choice and read. At the
end of the window the block can therefore still hold the bytes of its last
``L`` cycles. A
frame in progress at an edge adds at most the wire time of the longest frame
of the traffic, ``(len_max + 20) / 23.452`` cycles. The pass margin of a test
is therefore

.. code-block:: text

   margin = (48 + (len_max + 20) / 23.452) / 200,000

and the figure is met at 100% less the margin. The margins of the traffic
profiles are given in the table below.

===========================================  ===========  =======  =======
Tests                                        ``len_max``  Margin   Met at
===========================================  ===========  =======  =======
``perf_random_64``, ``perf_perm_64``,        64           0.026%   99.974%
``perf_perm_one_class``, ``perf_incast``
``perf_write_sf``, ``perf_write_ct``,        129          0.027%   99.973%
``mc_line_rate``
``perf_random_mixed``, ``perf_perm_mixed``,  9,216        0.221%   99.779%
``perf_perm_jumbo``
===========================================  ===========  =======  =======

In the uniform random tests (``perf_random_*``) every port draws the egress
port of each frame uniformly from all ``P`` ports and its length from the
profile, independently of the other ports and of its own earlier frames, and
sends at 100% of its line rate. Every egress queue is then a random walk
with no drift, so the ideal switch builds queues of its own. The egress
figure compares with what the ideal switch delivers, and any frame dropped
by the block fails the test. The test also prints the largest number of
cells the ideal switch held at once. Where that exceeds the buffer of the
build, no design can meet the target in that build.

In the permutation tests (``perf_perm_*``) the egress ports of every round
are a random permutation of the ports and all ports send one length, so no
two ports contend for an egress port and every egress port is offered
exactly its line rate. They measure the block without queueing of its own.

The performance tests are listed in the table below. The profile ``mixed``
is 50% 64 bytes, 10% 65 to 256, 25% 576 to 1,518 and 15% 1,519 to 9,216,
each range uniform.

=========================  =================================================================  ======
Test                       Traffic                                                            Target
=========================  =================================================================  ======
``perf_random_64``         Uniform random, 64-byte frames, random classes                     100%
``perf_random_mixed``      Uniform random, mixed profile, a new length for every frame        100%
``perf_perm_64``           Permutation rounds, 64-byte frames, random classes                 100%
``perf_perm_mixed``        Permutation rounds, mixed profile, one length per round            100%
``perf_perm_one_class``    Permutation rounds, 64-byte frames, all traffic of egress port     100%
                           ``p`` in class ``p`` mod 8
``perf_perm_jumbo``        Permutation rounds, 9,216-byte frames                              100%
``perf_incast``            Ports 1 to 15 send 64-byte frames, half to port 0 and half to      100%
                           ports 2 to 15 at random. Port 1 receives nothing, because it
                           shares the slice descriptor limit with port 0
``perf_write_sf``          129-byte frames, the highest cell write rate                       100%
``perf_write_ct``          129-byte frames, every pair cut through                            100%
``mc_line_rate``           Every port at 50% load of 129-byte multicast frames, each to two   100%
                           ports (``MC_GROUP`` entries of every pair), so every egress port
                           is offered its line rate in copies (DR-16). Egress figure only
=========================  =================================================================  ======

These tests also fail when any frame is dropped (except toward port 0 in the
incast) or when any source is held off by ``s_axis_tready``. ``mc_line_rate``
ends with ``FREE_CELLS`` compared with the whole buffer, as every test does.

``ct_latency`` measures the first-beat latency of Interface Specification
Section 4.4. One ingress port sends frames of 256 to 1,518 bytes, cut through
to one egress port, each into an empty queue of an idle port, while every
other ingress port sends frames of 64 to 1,518 bytes at 90% load to a random
matching of the other egress ports. Four such pairs take 250 probes each. The
test prints ``RESULT ct_latency`` with the largest latency against 48 cycles
and ``RESULT ct_latency_spread`` with the largest less the smallest against 4.
Frames of at least 256 bytes are used because the start threshold of 2 cells
is then reached at the same beat for every length. In the incast,
the ingress figure covers the 15 senders and the egress figure covers port 0,
whose ideal queue is always backlogged, and ports 2 to 15.

5 Flow control, shaping, ECC and register tests
===============================================

Most of these tests are in ``dtm_tb_tests_qos.svh``. They use the harness, the
models and the scoreboard of Section 2, and add monitors of their own at the
pins of the block. Every frame a test builds is known at the egress by the
first word of its payload, which the payload hash makes unique per frame
number. Each test ends with the counter comparison of Section 2.5 unless
stated otherwise.

5.1 Pin monitors and the upstream MAC
-------------------------------------

The egress monitor records, for every frame taken by the MAC sink, its first
beat cycle, byte count, class, ECN mark and error flag. It fails a test when
the ECN mark changes inside a frame. A frame is counted delivered or flagged
per egress port and class, and marked when its ECN bit is set.

Traffic of these tests comes from streams. An ingress port has up to three
streams, each with a class, a length, a set of egress ports, a share of
bitmap multicast and an optional limit on the frames outstanding. A frame is
handed to the source only while the source is idle, so a stream stops at a
frame boundary. The upstream MAC of ingress port ``i`` stops starting frames of
group ``g`` while ``xoff_tx[i][g]`` was high a fixed number of cycles earlier
(the pause response). The pause response is 1,024 cycles in the full build.

5.2 XOFF timing
---------------

In the lossless incast tests the testbench keeps its own count of the cells
admitted per ingress port and group, applying the rules of Interface
Specification Section 6.2 at every first beat. Cells are returned, headroom
first, as the egress takes the first beat of each cell. A frame that the count
places in headroom, or a group whose shared use reaches the XOFF point
``min(PG_XOFF, free >> PG_DT)``, requires ``xoff_tx`` high within 16 cycles
of the decision, which is taken 7 cycles after the first beat.

The block frees a cell when it reads it, and an egress port may read up to
``EGRESS_AHEAD_CELLS`` cells ahead of the beats the sink sees. The count may
therefore be high by that many cells, and a crossing is claimed only when it
holds with every count lowered by that margin and one frame. Frames that
leave late only lower the count, which delays a claim and cannot make one
false. The largest delay from a claimed crossing to ``xoff_tx`` high is
printed as a result.

5.3 Tests
---------

The tests are listed in the table below. Names give the ``+test=`` argument.

===========================  ================================================================  ==============
Test                         Stimulus and checks                                               Specification
===========================  ================================================================  ==============
``pfc_incast_64``,           Ports 1 to ``P-1`` send class 3 (lossless) to port 0 at line      5.3, 6.2, 6.3
``pfc_incast_129``,          rate, port 0 sends 64-byte lossy frames to port 1.
``pfc_incast_jumbo``         ``PG_DT`` is set so that the dynamic threshold is below
                             ``PG_XOFF``. ``SHARED_SIZE`` is lowered by the headroom of
                             every sender. Checks: XOFF within 16 cycles of every
                             crossing, every sender paused at least once, no lossless
                             drop (``PG_LOSSLESS_DROP``, ``Q_DROP_*``), port 1 at 99% or
                             more of its offered load, and the headroom peak of
                             ``PG_HR_WATERMARK`` at most ``PG_HEADROOM``
``pfc_slice_incast``         Ports 0 and 1 paused for class 3. Every other port sends          6.2, 6.3, 7
                             lossless 64-byte frames into the slice, half of them
                             multicast to both ports, and lossy frames to the ports
                             outside it. Checks: no source held off by ``tready``, every
                             lossy frame delivered while the slice is paused, every
                             sender in XOFF, no lossless drop
``pfc_hysteresis``           Ten 10-cell frames and one 72-cell frame into a paused            6.1, 6.3
                             queue, ``SHARED_SIZE`` 260, ``PG_DT`` 0, ``PG_MIN`` 0, XOFF
                             point 150. Rounds with ``XON_HYST`` 20 and 60
``xoff_release``             ``SHARED_SIZE`` 42 and class 3 lossless. Port 0 is paused in      6.3, DR-39
                             every class, and ingress 1 sends it 64-byte frames of class 3
                             every 28 cycles until ``xoff_tx`` of group 3 rises, which must
                             happen within 200 frames. After the last frame the model must
                             still hold the group in XOFF and ``xoff_tx`` must stay high.
                             Once the pause is lifted and the queue drained, ``FREE_CELLS``
                             must return to the buffer within 2,000 cycles, and from 20
                             cycles later ``xoff_tx`` must stay low for 3,000 cycles. Then
                             class 2 is made lossless and ``PG_DT`` of group 2 is set to 6,
                             so its XOFF point rounds to 0, and its ``xoff_tx`` must stay low
                             on every port for 3,000 cycles with no frame sent to it.
                             Throughout, ``xoff_tx`` of every lossless group must fall within
                             20 cycles of the model placing the group below its XON level,
                             and no lossless frame may be dropped
``pfc_mixed``                Classes 5 and 3 lossless and class 1 lossy, all into port 0.      6.3, 10.3
                             Class 3 is switched to lossy and back and the XOFF points
                             are changed, each by a commit under traffic. Checks: no drop
                             in class 5, no lossless drop, ``xoff_tx`` of class 3 low
                             within 20 cycles of the commit that makes it lossy, and all
                             ``xoff_tx`` low after draining
``lossy_incast_partner``     Ports 2 to ``P-1`` send 64-byte lossy frames to port 0,           6.2
                             port 0 sends to port 1 at line rate. Checks: no frame to port
                             1 dropped, no source held off, and in the full build
                             ``Q_DROP_DESC`` of port 0 above zero
``lossless_drop``            One-cell lossless frames into a paused queue with the             6.2, 8
                             upstream ignoring XOFF, ``SHARED_SIZE`` 64, ``PG_DT`` 0,
                             ``PG_HEADROOM`` 8. Of 100 frames 56 are admitted (16
                             minimum, 32 shared, 8 headroom). Checks: 44 in
                             ``PG_LOSSLESS_DROP`` and ``Q_DROP_LOSSLESS``, the watermarks,
                             interrupt bit 2 and ``irq``
``wred_ecn``                 Probes against a queue held at 60 cells (Section 6.4 below)       6.4
``shaper_max``               Every port sends to itself at its own speed (speed code           5.2
                             ``p mod 4``), one class shaped on even ports and the port
                             shaped on odd ports, 31%, 57% or 83% of the payload rate,
                             frames of 64, 256, 1,500 or 9,216 bytes
``shaper_min``               Class 6 with a minimum rate and a quantum of 64 against           5.1, 5.2
                             class 2 with a quantum of 16,384, both sent by the same
                             ingress ports, so class 2 is not always backlogged. Then a
                             port minimum on port 0 while every port reads 64-byte
                             frames at line rate. Checks: class 6 and port 0 at their
                             minimum or above
``shaper_min_backlogged``    Egress port ``e`` below ``P/2`` is sent class 6 by ingress        5.1, 5.2
                             ``e`` and class 2 by ingress ``e + P/2``, 1,500-byte frames,
                             both backlogged. Class 6 has a minimum of 20% to 35% of the
                             port and a quantum of 64, class 2 a quantum of 16,384. Then
                             class 7 is strict and backlogged and class 2 has a minimum
                             of 15%. Checks: every class with a minimum within 0.1%
                             below and 5% of the port rate above it, the port at line
                             rate
``shaper_min_strict``        Class 2 with a minimum of 15% to 30% of the port and a quantum    5.1, 5.2
                             of 64, strict class 6, round-robin classes 4 and 1 with
                             quanta of 3,072 and 1,024, each from its own ingress port.
                             First class 6 is backlogged: class 2 at its minimum, no
                             round-robin frame. Then class 6 is offered 20% of the line:
                             class 2 at its minimum, class 6 sends what it is offered
                             within 1%, classes 4 and 1 share the rest as the reference
                             model does. The port at line rate in both phases
``dwrr_weights``             Round-robin classes 6, 1, 4 and 3 with quanta of 512,             5.1
                             1,024, 2,048 and 4,096 bytes, each sent at line rate by its
                             own ingress port with frames of 64 to 9,216 bytes. Checks:
                             every byte share within 1% of the reference model and of
                             the quantum share, the port at line rate
``dwrr_weights_short``       As ``dwrr_weights`` with frames of 64 to 127 bytes, so every      5.1
                             class sends many frames per visit and its next head is
                             fetched between them
``strict_priority``          Strict classes 6 and 3 sent at 20% and 15% of the line,           5.1
                             round-robin classes 4 and 1 with quanta of 3,072 and 1,024
                             backlogged. Checks: each strict class sends what it is
                             offered within 1%, classes 4 and 1 share the rest as the
                             reference model does, the port at line rate. Then classes
                             6 and 3 are both backlogged and only class 6 may start a
                             frame, and once class 6 has drained only class 3
``dwrr_jumbo_quantum``       Every ``QUANTUM`` at 64 bytes, the smallest allowed, and          5.1, 10.4
                             9,216-byte frames, first one class sent by two ingress
                             ports, then four classes, then four classes with
                             ``QUANTUM`` written as 1, which counts as 64. Checks: the
                             port at line rate in every phase
``class_refill``             Every ingress port sends 300 bursts of 1 to 6 frames of 64        5.1
                             bytes at line rate to the measured port of its group, each
                             burst of one class, ingress ``4e + k`` classes ``2k`` and
                             ``2k + 1``, spaced for 95% load at the egress. Classes 7
                             and 6 are strict, classes 5 to 0 round robin with quanta of
                             128, 256 and 384 bytes. Every queue runs empty and refills.
                             Checks: start lag behind the ideal switch, strict order and
                             round-robin visits, each within 48 cycles (Section 5.5)
``dwrr_refill``              Round-robin classes 6 and 2 (quanta 4,096 and 2,048 bytes)        5.1
                             arrive in bursts of 1 to 6 frames of 64 to 1,518 bytes,
                             offered 40% and 18% of the line, and run empty between
                             bursts. Classes 4 and 1 (quanta 1,024 and 512 bytes) are
                             backlogged by feeds. Checks over a 14,000-cycle window: each
                             refill class sends the bytes it was offered, classes 4 and 1
                             split the rest as the reference model does within 1% of the
                             round-robin bytes, the port at line rate (Section 5.5)
``dwrr_fetch``               Round-robin class 1 (quantum 8,192 bytes) paced at 80% of the     5.1
                             line with frames of 32 to 47 bytes, classes 4 and 6 (quanta
                             256 and 512 bytes) backlogged by feeds of 64 to 127-byte
                             frames. Class 1 sends most of each visit as its frames
                             arrive, each next head still being fetched. Checks over a
                             40,000-cycle window that opens at a class 1 visit: every
                             byte share within 1% of the reference model and of the
                             quantum share (Section 5.5)
``shaper_change``            A backlogged class from 4.0 to 9.5 bytes per cycle by a           5.2, 10.3
                             commit, then its burst cut from 16,384 to 1,000 bytes while
                             it is paused with a full bucket
``commit_line_rate``         Every port at line rate with classes 5, 6 and 7 backlogged.       5.1, 10.3
                             24 commits swap which of classes 5 and 6 is strict, with
                             their quanta
``ecc``                      Bit flips in the buffer RAM model while frames are held           8, 10.4
                             (Section 5.6)
``counters``                 Counters and watermarks (Section 5.7)                             10.2, 10.4
``counter_flush``            Queue counters read beside the counter sweep under line-rate      10.2
                             traffic (Section 5.7). The other queues of the egress port must
                             count nothing
``regs``                     Register map walk and the software header (Section 3.2)           10
===========================  ================================================================  ==============

5.4 WRED and ECN
----------------

A queue of class 4 is paused with 60 cells in it, and its average is given 200
updates to settle. Probes of 64 bytes with ``err`` set are then sent to it, 4,000
per setting, from a group with ``PG_MIN`` 0, so every probe meets the shared
rule. A probe is discarded at its last beat whether it was admitted or not, so
the depth and its average do not move, and only the first-beat verdict is
counted in ``Q_DROP_WRED`` or ``Q_ECN_MARKED``.

The settings are listed in the table below, with ``WRED_SLOPE`` 410 unless
stated.

=====================  ==========  ==========  ===  =====================
Setting                WRED_MIN    WRED_MAX    ECN  Expected fraction
=====================  ==========  ==========  ===  =====================
Drop                   20          200         off  0.25 dropped
Mark                   20          200         on   0.25 marked, 0 dropped
Below minimum          100         200         on   0
Above maximum          20          50          on   1 dropped
Clipped, slope 3,000   20          200         off  65,535/65,536 dropped
=====================  ==========  ==========  ===  =====================

The integer part of the average settles at the depth or one cell below it,
because the update ``(depth - avg) >> 4`` is zero within 16/256 of a cell,
and a probe in flight adds one cell. The expected count is therefore taken
between ``N p(d - 1)`` and ``N p(d + 1)``, where ``p(a) = (a - WRED_MIN) x
WRED_SLOPE / 65536`` and ``N`` is 4,000, widened by 4.5 standard deviations of
a binomial count, ``4.5 sqrt(N / 4)`` or 142 probes. A correct design fails
this bound with a probability below 10\ :sup:`-5` per setting. For the drop and
mark settings the accepted range is 834 to 1,168 against a nominal 1,000.

Ten frames are then sent and delivered with the clipped probability and ECN
on, four of them also to an empty queue of another port. All ten must carry
the ECN mark on every beat, and so must the four copies on the other port.

5.5 Shapers and class scheduling
--------------------------------

A stream keeps a fixed number of frames outstanding, enough to cover the
latency of the block at the shaped rate, so a shaped class stays backlogged
without filling the buffer. Frames are timed by their first beat at the MAC
sink and counted whole at that beat.

The rate is measured over the 100,000 cycles that follow a warm-up of 5,000,
from the first frame start in the window to the last, as the bytes of every
frame but the last divided by the cycles between the two starts. It must be
within 0.1% of the configured rate (the register value divided by
2\ :sup:`20`). Measuring between frame starts removes the quantization of a
frame at each end. What remains is the jitter of a start against the choice
that caused it, a few cycles against a span of over 90,000, below 0.01%.

The burst bound of Interface Specification Section 5.2 is checked over every
interval between two frame starts from the beginning of the test: the bytes
started in the interval must not exceed the rate times its length plus the
burst plus one frame. Counting a frame whole at its first beat makes this
check stricter than the wire.

The minimum-rate checks accept from 0.1% below the minimum. Where every other
class of the port is backlogged (``shaper_min_backlogged`` and
``shaper_min_strict``), they also accept
no more than 5% of the port rate above it, because the class then earns only a
small share by its quantum. Elsewhere a class above its minimum may take by
Interface Specification Section 5.1 whatever the other classes leave, so no
upper bound applies.

The scheduling tests send each class of a measured port from an ingress port
of its own, through a class feed. A feed keeps a bounded number of frames and
cells outstanding until the MAC sink takes them, so its class stays backlogged
without filling the buffer, and it may be paced to a rate of its own. Egress
port ``e`` is fed by ingress ports ``4e`` to ``4e + 3``, so the full build
measures four ports and the reduced build one. Every fed frame must leave,
because a frame that is dropped would leave its class without backlog. The
cycles of the window in which a class had no frame received whole and not yet
started are counted and printed with its share, since such a class cannot
have been backlogged.

A class's share is the bytes of its frames that start in the window, over the
bytes of all round-robin classes of the port. The reference is a deficit round
robin written from Interface Specification Section 5.1 and kept apart from the
scoreboard. It serves the frames of each class in the order in which they left
the port, starting from the window, until it has sent the same number of bytes.
The feeds keep running for 20,000 cycles after the window, so the model also
finds the frames of a class that the port served less than its share.
Every share must be within 1% of the model's share and of the quantum share.
Section 5.1 bounds the error by one maximum frame per class, 0.4% of the
bytes of a window at 100 Gb/s. A measured port must also run at 99.5% of its
line rate or more, counting 20 bytes of preamble and gap per frame, from its
first to its last frame start in the window.

In ``class_refill`` every queue runs empty and refills, so the classes are
not held backlogged and shares over a window are not fixed by Interface
Specification Section 5.1. The test checks instead what the rules fix for
each frame, with one tolerance of ``L`` = 48 cycles. A frame is enqueued
within 8 cycles of its last beat (Section 12). A chosen packet starts behind
at most 6 packets chosen before it and the frame in progress (Section 5.3),
7 frames of 3.58 cycles at 64 bytes, plus 10 cycles from its choice to its
first beat, 35 cycles, and 5 cycles of room for read conflicts, 40 in all.
A frame whose last beat arrived by ``t - 48`` was therefore eligible when
the frame starting at ``t`` was chosen. The checks on each measured port
are:

* the ``k``-th frame start is at most 48 cycles after the ``k``-th start of
  the ideal output-queued switch, which starts a frame at its last beat or
  when its wire is free. With frames of one length every work-conserving
  order gives the same starts, so the bound holds whatever class is chosen;
* no frame of a lower class, or of a round-robin class, starts while a
  strict class has had a frame waiting for 48 cycles;
* while a round-robin class has had a frame waiting for 48 cycles, each other
  round-robin class starts at most two visits of frames, ``2 QUANTUM / 64``,
  because the round reaches every class within one round and a class in
  its visit when the frame arrives finishes that visit first.

The test prints the largest lag behind the ideal switch as its figure.

In ``dwrr_refill`` the refill classes are offered less than their quantum
shares (53% and 27%), so by Interface Specification Section 5.1 each of them
is served everything it is offered while it is backlogged. No burst arrives
during the 2,000 cycles before either end of the window, so a correct design
holds no refill frame at either end, and the bytes of a refill class that
start in the window must equal the bytes whose first beat arrived in it. The
backlogged classes share the rest in proportion to their quanta, and the
reference model serves their frames in departure order over the bytes they
sent. The test prints the longest time a refill frame took from its first
beat in to its first beat out.

In ``dwrr_fetch`` the frames of class 1 arrive at most 4 cycles apart (a
47-byte frame at 80% of 100 Gb/s takes 3.57 cycles), and a packet placed in
an empty queue is shown 5 cycles later (Debrecen-TM Architecture, Section
4.7). Once a visit has sent what arrived during the other visits, most
dequeues of class 1 leave its next packet placed but not yet shown, and the
queue never runs empty. By Interface Specification Section 5.1 the class
keeps its deficit and its turn while that head is fetched, so the port runs
below its line rate and the three classes still share it by their quanta.
The window opens at the first frame of a class 1 visit, where the reference
model also starts its round. A design that drops the deficit of a class
whose head is not shown ends each class 1 visit once the class has caught
up with its arrivals. A scratch copy of the RTL with that fault gave class 1
76.4% to 76.5% of the round-robin bytes on the reduced build with seeds 1 to
3, against its quantum share of 91.4%, while the design's worst deviation
was 0.101 to 0.122 points on the reduced build with seeds 1 to 8 and 0.118
to 0.125 points on the full build with seeds 1 to 3. The test relies on that fetch time,
because with heads shown sooner than the frames arrive the queue would run
empty between frames and lose its deficit by rule. With class 1 paced at
65% the design still passed (reduced build, seed 3), and at 50%, with frames
up to 5.7 cycles apart, class 1 took 48.4%, as expected of a queue that runs
empty between frames. It prints the visits of
class 1 and how many of its frames left within 40 cycles of their first
beat in.

In ``strict_priority`` the bytes of a strict class that start in the window
must equal, within 1% of the port's bytes, the bytes of that class whose first
beats were accepted at the ingress in the same window, because a strict class
below the line rate never waits for another class.

In ``commit_line_rate`` only the strict class may start a frame under either
configuration, because every class is backlogged. A half-applied commit
leaves both or neither class strict for at least one choice. Neither strict
lets class 7 start, and an early quantum or strict change that lets the old
class win after the new one has started shows as a return to the old class.
Counted from the rising edge at which the commit write is accepted, up to 8
frames of the old class may still start (Interface Specification Section
10.3), all within 200 cycles, and a frame of the new class may not start
before that edge.

5.6 ECC
-------

The testbench inverts bits of the behavioral RAM of every bank, in every row,
while the frames are held in paused queues. Bank ``b`` uses its own word
(1 to 15) and bit: a check bit on even banks, whose syndrome is a single one,
and a data bit on odd banks, whose Hsiao syndrome has an odd weight of 3 or
more. Word 0 is never touched, so the first word that identifies a frame
stays intact. Rows that are not in use are written before they are read, so
only the held cells see the errors.

The phases are listed in the table below. Every held cell carries one error,
so the counts are exact.

===================  ================================================  ============================================
Phase                Frames                                            Checks
===================  ================================================  ============================================
Single errors        6 frames of 256 bytes (12 cells)                  Data intact, ``ECC_SBE_COUNT`` 12, 12 log
                                                                       entries with bank, word and syndrome, bit 0
                                                                       and ``irq``
Log overflow         10 frames of 256 bytes (20 cells)                 16 entries and 4 lost, the lost count cleared
                                                                       by the first pop, bit 4
Double errors        4 frames of 384 bytes (12 cells)                  4 frames flagged, ``TX_ERR`` 4,
                                                                       ``ECC_DBE_COUNT`` 12, bit 1
Multicast            One 128-byte frame to ``P-1`` ports               Every copy flagged, one count and one log
                                                                       entry per copy, ``FREE_CELLS`` full after
===================  ================================================  ============================================

Interrupts are checked with ``INT_ENABLE`` clear (``irq`` low), then set for the
bit (``irq`` high within 8 cycles), and after the bit is cleared by a write of
one (``irq`` low).

5.7 Counters and watermarks
---------------------------

Every class of every port is paused and ``8 P`` frames of 64 to 963 bytes are
sent spaced by 30 cycles, so the model's counters are exact. ``Q_DEPTH``,
``FREE_CELLS``, ``Q_WATERMARK``, ``PG_WATERMARK`` (minimum, shared and headroom
use), ``PG_HR_WATERMARK`` (zero, the groups being lossy), ``SHARED_WATERMARK``,
``RX_PKTS`` and ``RX_BYTES`` are compared exactly. After the queues drain the
watermarks must still hold their peaks, and a write must set each to the
present value, zero. Random traffic with 5% errored frames follows, and the
counters are compared with the model at the end.

The 64-bit counters are read low word first. The high words stay zero in any
test of practical length (2\ :sup:`32` bytes take 183 million cycles at line
rate), so the capture of the high half by the low-word read is not exercised.

In ``counter_flush`` one source sends to one queue at line rate while the
queue's four enqueue and dequeue counters are read back to back from a random
phase, so that reads fall next to the cycles in which the counter sweep
reaches the queue. The testbench counts the queue's events at the control
unit's inputs, and every low-word read must include every event up to 4
cycles before its address was accepted and none after its answer (interface
specification, Section 10.2). At the end each counter must equal the frames
and bytes sent. The test watches the sweep inside the control unit and fails unless
at least 8 flushes of the queue follow a flush of the same queue in the cycle
before, so it is left out of the gate-level build.

5.8 Reduced build
-----------------

The reduced build runs its tests (Section 1) with the same checks. The
figures that depend on the build are listed in the table below.

===========================  ========================================  ==========================================
Test                         Full build                                Reduced build
===========================  ========================================  ==========================================
``pfc_incast_*``             15 senders, pause response 1,024,         3 senders, pause response 256 (600 for
                             ``PG_HEADROOM`` 420, ``PG_DT`` 4,          9,216 bytes), ``PG_HEADROOM`` 150 (200 for
                             ``PG_XOFF`` 1,024                          9,216 bytes), ``PG_DT`` 1, ``PG_XOFF`` 200
``pfc_slice_incast``         14 senders, pause response 1,024          2 senders, pause response 100, because the
                                                                       reserve of 288 descriptors covers about
                                                                       350 cycles of two senders
``pfc_mixed``                ``PG_HEADROOM`` 420                        ``PG_HEADROOM`` 80, ``SHARED_SIZE`` 200
``lossy_incast_partner``     ``Q_DROP_DESC`` of port 0 above zero      Not checked: the queue threshold is met
                                                                       before the descriptor limit
``shaper_max``               Frames up to 9,216 bytes, 8,192 bytes     Frames up to 1,500 bytes, 2,048 bytes
                             outstanding per stream                    outstanding per stream
``dwrr_weights``             Four ports measured, feeds of 32 to 64    One port, feeds of 16 to 64 frames and
                             frames and 300 to 900 cells, larger for   96 to 320 cells
                             a larger quantum
``dwrr_weights_short``       Four ports measured, feeds of 48 frames   One port, feeds of 32 frames
``strict_priority``          Four ports measured, feeds of 24 frames   One port, feeds of 11 frames and 88 cells
                             and 200 cells
``shaper_min_strict``        Four ports measured, feeds of 24 frames   One port, feeds of 11 frames and 88 cells
                             and 200 cells
``dwrr_jumbo_quantum``       Four ports measured, feeds of 6 frames    One port, feeds of 3 frames, 2 with four
                                                                       classes
``shaper_min_backlogged``    Eight ports measured, feeds of 16 frames  Two ports, feeds of 7 frames
``mc_group_b2b``             Bursts 160 cycles apart                   Bursts 100 cycles apart, ``SHARED_SIZE``
                                                                       900, ``SLICE_DESC_LIMIT`` 400,
                                                                       ``PORT_DESC_LIMIT`` 200, ``PG_DT`` and
                                                                       ``QUEUE_DT`` 0
===========================  ========================================  ==========================================

The headroom of the full build covers 1,024 cycles of pause response and the
block's latency at 0.315 cells per cycle. The reduced buffer of 1,024 cells
cannot hold that for three senders, so the pause response is shortened to
keep the same margin.

The performance tests run on the reduced build with its own reset values
(Interface Specification Section 10.4). The permutation tests fit them. The
uniform random tests do not, because the ideal switch of the reduced build
holds more than the block can at the same load. Its peaks for seed 1 are
given in the table below against what the reduced build holds.

=====================  =================================  ==========================================
Test                   Ideal switch, largest backlog      Reduced build
=====================  =================================  ==========================================
``perf_random_64``     727 cells, 341 frames for one      1,024 cells, ``PORT_DESC_LIMIT`` 48, and
                       port                               at most ``8 x (64 - 16) = 384`` lossy
                                                          descriptors per slice
``perf_random_mixed``  4,660 cells                        1,024 cells
=====================  =================================  ==========================================

Every 64-byte frame takes one descriptor, so ``perf_random_64`` drops at the
port descriptor limit as soon as one egress port lags by 48 frames. The
mixed profile needs more than four times the reduced buffer, whatever the
registers. Both tests stay listed, and their figures are those of a buffer
smaller than the ideal switch needs. In the full build the ideal switch
held 2,920 cells for 64-byte frames and 14,010 cells for the mixed profile,
within its 32,768 cells and descriptor limits.

In both builds ``pfc_incast_*`` also lowers ``SHARED_SIZE`` until the
senders meet the dynamic threshold while slice 0 still has half of its
descriptors above ``DESC_RESERVE``. Otherwise short frames raise XOFF through
the descriptor reserve alone and never reach headroom. ``commit_line_rate``
copies every frame to ports ``p`` and ``p+1`` so that every class is
backlogged, with windows of 32 frames for classes 5 and 6 so that the strict
class never runs empty at either port. In the reduced build it raises
``SHARED_SIZE`` to 900, ``SLICE_DESC_LIMIT`` to 320 and ``PORT_DESC_LIMIT`` to
160 with ``DESC_RESERVE`` 0, because no class of that test is lossless.

The scheduling tests (``dwrr_weights``, ``dwrr_weights_short``,
``strict_priority``, ``dwrr_jumbo_quantum``, ``shaper_min_backlogged`` and
``shaper_min_strict``) keep at most 736 cells
outstanding in the reduced build, its 1,024 cells less the guard of ``P``
maximum frames. The feeds bound the occupancy, so these tests raise
``SHARED_SIZE`` to 8,192, ``SLICE_DESC_LIMIT`` to 320 and ``PORT_DESC_LIMIT``
to 160 with ``DESC_RESERVE`` 0, and every fed frame is admitted. With the
default pool the queue test of the class with the largest share fails while
the other classes hold their cells. The frames of every feed are spread over
the eight priority groups. In ``mc_group_b2b`` the cells of every group frame stay
in the band of Section 2.4 for 2,048 cycles, because the free walker returns
them, so the reduced build raises its limits to leave nearly every copy
certain of admission.

6 Formal proofs
===============

``make formal`` runs SymbiYosys on five units at small sizes. Each unit is
placed in a harness in ``dv/formal/<unit>/`` that drives its inputs freely
under the assumptions of Section 6.1, keeps its own record of what the unit
was given and checks the properties of Section 6.2 as immediate assertions.
The Yosys frontend reads neither SVA implications nor sequences, so the
history a property needs is held in flops of the harness. The RTL is read with
``SYNTHESIS`` defined, which leaves out the assertion blocks of the units.
Every property is also a concurrent assertion in the assertion block of its
unit, so the unit and top-level tests check it at the sizes of both builds.

Two modules give Verilator a word-wide form of their logic in place of the
bit-wise form that synthesis reads: the enqueue match (``dtm_qm_enq_arb``)
and the SECDED decoder (``dtm_secded_dec``), because the bit-wise forms took
most of the full-build simulation time. ``make sim-forms`` proves with Yosys
(``equiv_make``, ``equiv_simple``, ``equiv_induct``) that each word-wide form
equals its synthesis form, the match for both build configurations, and
fails on any unproven cell. It runs in CI, so every simulation checks the
function that is synthesized.

Every proof is unbounded and uses either the PDR engine of ABC or k-induction
(SymbiYosys ``smtbmc``). A k-induction proof adds helper invariants to the
harness, which tie the state of the unit together and make the properties
inductive. Each helper invariant is a property of the unit in its harness, not
a further assumption on its inputs, so it is proved like the properties of
Section 6.2. It is also a concurrent assertion in simulation, except for the
few slice invariants named in Section 6.2. A cover run shows that a harness
reaches the cases of interest within the depth of that run. A failed,
undecided or erroneous run fails the target, and so does a proof that uses
more than 900 seconds of CPU time. The limit counts the user and system time
of all processes of one proof, not wall time, so a loaded machine or one with
2 cores does not make a correct proof fail. Every process of a proof also runs
under ``ulimit -t`` with the same figure, and a proof still running after ten
times the figure in wall time is stopped as hung. ``FORMAL_CPU_LIMIT`` and
``FORMAL_WALL_LIMIT`` change the two figures, and ``FORMAL_UNITS`` limits a
run to the named harness folders.

6.1 Harnesses
-------------

The sizes and the assumptions on the inputs of each harness are given in the
table below.

================  ==========================================  ====================================================
Unit              Size                                        Assumptions
================  ==========================================  ====================================================
Read scheduler    4 ports, 4 banks                            Port and walker requests held until granted, with
                                                              the urgency and held cells of a port request free
                                                              in every cycle, a walker request names its own
                                                              bank
Egress scheduler  Port 0 of a 2-port build, all 18 shapers    None
Distributor       2 ports, 2 banks of 8 rows                  Write requests held until granted, a free names an
                                                              allocated row, and a walker free names an allocated
                                                              row of its own bank that the read free of the same
                                                              cycle does not name. Release frees are held low
Reference counts  3 ports, 1 bank of 2 rows, jobs holding     A set names a row without a live packet and carries
                  only the packet ID                          2 or 3 copies. A completion names a live packet,
                                                              never one more than its copies, and is held until
                                                              taken. A packet is live from its set until its
                                                              release job is taken
Queue manager     One slice, 2 streams, 4 lanes of 2          Stream heads held until every copy is acknowledged,
slice             descriptors, classes 0 and 7 only (queues   acknowledged copies removed from the target mask in
                  0, 7, 8 and 15), descriptors holding        the next cycle. A stream head carries class 0 or 7.
                  class, a 1-bit length and a watch mark      A port dequeues only a class with a head, at most
                                                              every 2 cycles. Two packets (A and B) of one target
                                                              each are marked, each once
================  ==========================================  ====================================================

The completion ports of the reference-count harness are wide enough to name a
bank the 1-bank build lacks. Such a completion is not counted as a copy and
stays in its input FIFO, so the assumptions on copies apply only to packets of
bank 0.

The marks of the queue manager harness are free inputs, so any two packets of
a queue can be the pair, and the proof covers every pair.

The slice harness keeps the mechanisms of the slice at the smallest sizes the
RTL accepts, with one exception given below. Two streams give both stream orders, a lane clash between
them and the two copies of one stream. Four lanes is the smallest lane count
the slice accepts. Two descriptors per lane give lane lists of two
entries linked through the next-descriptor RAM, and the free list is read
after the first two allocations of a lane. Classes 0 and 7 on both ports give
four queues, two per port, so a port still chooses between classes, and queue
15 is the last input of every refill arbiter, so the arbiter pointers wrap.
With four queues in use, a full turn of a refill arbiter is four grants. The
exception is the ready FIFO of a lane pool, which holds 4 entries and so never
fills when the lane has 2 descriptors. Its full case (no fetch) is therefore
not proved, and it is checked in the unit tests only (``a_ready_no_overflow``),
where the pools hold 2,048 descriptors.

6.2 Properties
--------------

The properties are listed in the table below with the concurrent assertions
that check them in simulation.

================  =============================================================  ==========================
Unit              Property                                                       Assertions
================  =============================================================  ==========================
Read scheduler    At most one read per bank per cycle, and ``bank_rd`` follows   ``a_one_per_bank``,
                  the grants of the previous cycle                               ``a_bank_rd_follows``
                  At most one grant per port, only to a valid request            ``a_one_per_port``,
                                                                                 ``a_grant_valid``
                  While no port request is urgent, each request of a port        ``a_first_wait``,
                  waits at most ``2P - 1 + ceil(2P / 16)`` cycles (8 at 4        ``a_second_wait``,
                  ports, 33 at 16) and a walker request at most 16               ``a_walker_wait``
                  A plain request of a port is granted while its other request   ``a_port_urgent_first``
                  is urgent only when another port asks for that bank urgently
                  or a due walker request takes it
                  No request is granted while another port asks for its bank     ``a_neediest_first``,
                  at a higher level: a frame read holding fewer cells, a frame   ``a_urgent_first``,
                  read against a Start read, or an urgent read against a plain   ``a_frame_first``,
                  one                                                            ``a_start_after_frame``
                  A port picked by two banks keeps its request at the higher     ``a_port_level``,
                  level, and the request with the turn at one level              ``a_turn_order``
                  A port request waits at most ``2P - 1 + ceil(2P / 33)``        ``a_first_urgent_wait``,
                  cycles while it stays urgent, no request of its bank is at a   ``a_second_urgent_wait``
                  higher level and the other request of its port is not at a
                  higher level (8 at 4 ports, 32 at 16)
                  A walker request waits at most 32 cycles whatever the          ``a_walker_due_wait``,
                  urgency of the port requests, and a request whose due flag     ``a_walk_due``
                  is set is granted in that cycle
Egress read       A read of the frame being sent, or of the packet due to        ``a_frame_rank``,
                  start, is urgent at the cells its frame held in the previous   ``a_later_rank``,
                  cycle, arrived or granted up to the first read not granted,    ``a_held_level``,
                  scaled to 100 Gb/s cell times and capped at 3. Any other read  ``a_held_follows``,
                  carries 3, with ``start`` set and urgent only while the FIFO   ``a_held_range``,
                  held fewer than ``EGR_LOW`` cells of arrived data,             ``a_urgent_low_0``,
                  ``port_urgent`` was high or the port sent nothing and held no  ``a_urgent_low_1``,
                  arrived cell, and plain otherwise. A read of such a frame      ``a_later_start``,
                  holding no cell waits at most ``2P + ceil(2P / 33)`` cycles    ``a_start_level_0``,
                  (9 at 4 ports, 33 at 16). A complete cut-through frame of up   ``a_start_level_1``,
                  to 3 cells whose ingress began a later packet starts whole     ``a_low_wait``, ``a_ct_whole``
Egress output     No store-and-forward frame ends in an underrun                 ``a_stored_underrun``
Egress scheduler  A class whose ``pause`` is high in cycle ``t`` is not           ``a_pause_bound``
                  dequeued in cycle ``t+2``
                  Dequeues at least 2 cycles apart, each of a class that had a   ``a_spacing``,
                  head while the egress was ready                                ``a_deq_eligible``
Distributor       No row is granted while it is allocated                        ``a_no_double_alloc``
                  ``free_cells`` plus the allocated rows equals the buffer       ``a_conservation``
                  In every bank, the free rows (fresh, listed, being read from   ``a_row_conservation``
                  the list, prefetched) plus the row being written plus the
                  allocated rows equal the rows of the bank
                  Every grant matches the write of its bank, and ports granted   ``a_one_write_per_bank``
                  together get distinct banks
Reference counts  A release job names its own bank and a live packet all of      ``a_release_at_last``,
                  whose copies have been taken, so every set is released once    ``a_decrement_armed``
                  and after its last copy
Queue manager     A dequeued descriptor is of the class dequeued                 ``a_queue_order``
slice             A marked packet leaves its own queue once and after its        ``a_queue_order``
                  acknowledgement. Packet B, acknowledged to A's queue in a
                  later cycle, leaves after A
================  =============================================================  ==========================

The egress read side has no harness, so its row is checked in simulation only,
by the top-level tests of both builds.

The helper invariants of the three k-induction proofs are listed in the table
below. The simulation checks the count of a live packet only at the rows held
by the read and modify stages, because a check of all 2,048 rows of every bank
in every cycle would slow the tests too much. The harness keeps its own
allocation map and live flags, and the RTL keeps equivalent ones in its
assertion block (``row_allocated``, ``live``, ``copies_left``).

================  =============================================================  ==========================
Unit              Helper invariant                                               Assertions
================  =============================================================  ==========================
Distributor       Every row of a bank is in exactly one place: allocated, being  ``a_rows_placed``,
                  written, prefetched, read from the list, listed or fresh       ``a_free_rows_once``
                  The write pointers of the free-row list and the prefetch       ``a_list_pointers``,
                  FIFO equal the read pointer plus the count                     ``a_prefetch_pointers``
                  The list count is at most the rows of the bank, a list read    ``a_list_bound``,
                  is in flight only after the fresh rows are used up, and the    ``a_list_after_fresh``,
                  prefetch has room for it                                       ``a_prefetch_room``
                  The bank order and the port order are strict, the bank order   ``a_bank_order``,
                  once a bank holds a prefetched row                             ``a_port_order``
                  The offer rotation holds one bit, every reservation names one  ``a_offer_onehot``,
                  bank that holds a row, no two ports reserve one bank, and the  ``a_resv_onehot``,
                  claimed banks are exactly the reserved ones                    ``a_claim_has_row``,
                                                                                 ``a_resv_distinct``,
                                                                                 ``a_claim_reserved``
Reference counts  The count of a live packet plus its completions taken equals   ``a_read_count``,
                  its copies plus the decrements still queued for it in the      ``a_mod_count``
                  input FIFOs and the read and modify stages
                  The modify stage works on the stored count of its row          ``a_mod_old``
                  Queued completions and both stages name live packets, and      ``a_queued_live``,
                  each stage holds a nonzero amount and the packet ID of its     ``a_read_stage``,
                  row                                                            ``a_mod_stage``
                  Release jobs name distinct live packets of their bank with a   ``a_release_slots``
                  count of zero
                  The write pointer of every FIFO equals the read pointer plus   ``a_in_pointers``,
                  the count, and an input FIFO holds at most 2 completions       ``a_release_pointers``,
                                                                                 ``a_in_count``
Queue manager     Every descriptor of a lane is in exactly one place: fresh,     ``a_fv_places``
                  on the free list, fetched, ready, listed or being read
slice             A lane list ends at its stored tail, and every listed, read,   ``a_fv_lists``,
                  returned, pushed or prefetched descriptor is of the class of   ``a_fv_refill``,
                  its queue                                                      ``a_fv_push``,
                                                                                 ``a_fv_queue``
                  The free-list and ready-half pointers equal the read           ``a_fv_pool``
                  pointer plus the count, the halves differ by at most the
                  entry pushed last, at most one fetch is in flight, and a
                  push takes the head of the half being popped
                  A refill in its read or return stage has moved its queue to    ``a_fv_refill``
                  the next lane, ``rd_more`` and ``ret_more`` agree with the
                  lane list, and no queue has two refills in one stage
                  A push lands in lane ``ref_lane + list_count + rank`` with     ``a_fv_push``,
                  a rank below the push count of its queue, the pushes of a      ``a_fv_queue``
                  queue equal its push count, and every acknowledged copy is
                  pushed in exactly one lane
                  The enqueue lane, binary and one-hot, is ``ref_lane`` plus     ``a_lane_pointers``,
                  ``list_count`` plus the push count, ``enq_last`` holds the     ``a_enq_hot``,
                  lane before the pushes, a push run names its queue, and the    ``a_fv_match``
                  stream order is a rotation from ``lead``
                  The credit of a queue equals its prefetched and in-flight      ``a_credit``, ``a_packed``
                  descriptors, and the prefetch entries are packed
                  A queue that has taken no copy is empty                        ``a_fv_queue``
                  A dequeued descriptor follows its request by one cycle and     ``a_fv_deq_out``
                  is of the class asked for
                  A stream with a copy being pushed or acknowledged still        ``a_head_held``,
                  shows the same head                                            ``a_ack_offered``
                  A marked packet is in exactly one place of its own queue       None
                  from its acknowledgement until it is dequeued, and packet
                  B stays further from the front than packet A
================  =============================================================  ==========================

The slice invariants are proved in a run of their own (``qm_slice_lists``) and
assumed by the run of the properties (``qm_slice``). This is sound because the
first run assumes nothing beyond Section 6.1. In the harness, a queue that has
taken no copy is a queue of a class the streams never carry. The assertions
named ``a_fv_*`` are bound into the slice by
``dv/formal/qm_slice/fv_qm_slice_bind.sv``, which walks every lane list
through the next-descriptor RAM in every cycle. The mark invariant has no
assertion of its own, because the unit tests carry no marks. The order model of
the slice (``a_queue_order``) checks the same order there. The unit testbench
build of ``make test`` does not compile the bind file yet, and the results
with it compiled in are given in Section 6.4.

The port bound counts two picks of every other port, one pick lost to the
other request of the port and one aged walker read for every 16 cycles. It is
exact at 4 ports, where PDR finds a trace of 8 cycles. The urgent bound counts
the same picks and one due walker read, because the due reads of a bank are at
least 33 cycles apart.

The read scheduler has two proofs of one harness. The deadline proof
(``read_sched_deadline``) defines ``FV_DEADLINE`` and asserts only the urgent
and walker bounds of the last two read-scheduler rows, and ``read_sched``
asserts the other rows. The walker bound holds in every cycle, so it also
covers what ``a_walk_due`` checks in simulation, where the due flag is
visible.

``a_head_shown`` (a queue holding packets shows a head within 16 cycles) is
checked in simulation only, because the slice harness keeps no count of
cycles. ``a_copies_expected`` checks in simulation what the reference-count
harness assumes, that no completion exceeds the copies of its set.

6.3 Cover points of the proofs
------------------------------

The cover runs must reach every point in the table below within the depth of
the run.

================  ==============================================================
Unit              Cover point
================  ==============================================================
Distributor       The last free row of a bank granted in the cycle a row is
                  freed, a row read back from each free-row list, and a read
                  free and a walker free on one bank in one cycle
Reference counts  A packet of 3 copies released, and a released row set again
Queue manager     Packets A and B through one queue in order, both
slice             acknowledged to one queue in one cycle, and a full turn of
                  every refill arbiter (each lane grants all four queues in
                  use)
================  ==============================================================

6.4 Results
-----------

The results of ``make formal FORMAL_JOBS=1`` within the CI run on two cores
(``taskset -c 0,1``) are given in the table below. Every run passed.
The CPU column is the user and system time of all processes of the proof, as
``dv/formal/run_formal.sh`` reports it, and is the figure the CPU limit of
Section 6 applies to. For a k-induction proof the depth column gives the
induction length, and every property holds in any state that satisfies all
properties and assumptions one cycle earlier.

================  ===============================  =====  =======  ========
Unit              Proof                            Depth  CPU (s)  Wall (s)
================  ===============================  =====  =======  ========
Read scheduler    Unbounded (PDR)                         265      264
                  Unbounded, deadline (PDR)               208      206
Egress scheduler  Unbounded (PDR)                         15       14
Distributor       Unbounded (k-induction,          1      600      603
                  ``bitwuzla``)
                  Cover                            18     60       84
Reference counts  Unbounded (k-induction,          1      6        5
                  ``yices``)
                  Cover                            16     4        3
Queue manager     Unbounded, invariants            1      98       94
slice             (k-induction, ``bitwuzla``)
                  Unbounded, properties            1      85       80
                  (k-induction, ``bitwuzla``)
                  Cover                            18     319      314
================  ===============================  =====  =======  ========

In the timed CI run of this tree the target used 845 seconds of CPU time in
all on one core beside the builds. The distributor proof took 312 seconds
with the cut-through reservations held for the write gap, and the
read-scheduler proofs 137 and 130 with the Start level and the port
precedence, well under the limit per proof (Section 6). The distributor harness also proves the spreading rule: the
rank order with banks given a cut-through cell in the previous cycle placed
last is strict, a ranked write goes to such a bank only when every other open
bank is written too, and a bank so marked was written. The marks are taken
from the design, so that they follow the cut-through grants is checked in the
distributor unit test, whose model marks the banks of its own cut-through
grants. Its release frees (``rel_free``) are held low. With them driven
freely, as a separate free or as the read free of the same row, the induction
ran past the limit of that time, then 600 seconds, in both forms tried, so the
release path into the read list is checked in simulation only, by
``unit_distributor_walker_free`` and the unit's assertions
``a_release_free_alone`` and ``a_no_bad_free``.

The queue manager slice is proved unbounded at the sizes of Section 6.1, so no
depth has to cover its pipelines or arbiters. Their lengths at these sizes are
still counted here, from the RTL and the cover run. A stream head shown in
cycle t is acknowledged and pushed in t+1, listed in t+2, where its refill can
be granted, read in t+3 and returned in t+4. Its descriptor can then be
dequeued in t+5 and leaves on ``deq_desc`` in t+6. The lane pools offer their
first descriptors in step 3 after reset, so the first descriptor can leave in
step 9, and a freed descriptor is offered again 3 cycles after its read. A full
turn of a refill arbiter is four grants, one for each queue in use. A queue
holds at most three prefetch credits, so its fourth refill waits for a
dequeue, and the last grant of a turn falls in step 12 on lane 0, step 13 on
lane 1, step 14 on lane 2 and step 16 on lane 3. The cover run reaches all
four turns within depth 18. A bounded proof to that depth was out of reach:
ABC ``bmc3`` on the same harness took 10 seconds for step 12, 56 seconds for
step 13 and had not finished step 14 after 150 seconds.

The harness offers two classes because the invariant run with all 16 queues in
use was stopped undecided after 623 seconds of CPU time, and because a turn of
a refill arbiter would then be 16 grants. The invariant that a queue which has
taken no copy is empty is part of the harness for the same reason: without it,
the invariant run at four queues had not finished when it was stopped after 3
minutes.

With the bind file added to the file list of the slice unit testbench
(``FULL_CFG``, 8 lanes of 2,048 descriptors), the nine ``unit_qm_slice``
entries of ``dv/tests.list`` pass. ``lane_full``, the longest, took 63 seconds
of user time with the bind file and 50 seconds without it, run one after the
other on the same machine.

Each helper invariant of the distributor and the reference counts was checked
for its power to fail. A one-line fault was planted in a scratch copy of the
RTL for each of them, and a bounded run of the harness (SymbiYosys ``smtbmc``,
depth 10 to 16) found a counterexample to that invariant every time. Where
another assertion failed in an earlier cycle, the run was repeated with that
invariant as the only assertion. The same faults, selected by plusargs in one
scratch build, made every new concurrent assertion fire in the unit tests
(``random``, ``exhaust`` or ``last_row``).

The slice proofs were run on five scratch copies of the RTL, each with one
fault, which are listed in the table below. The run of the properties passes
on every copy, because it assumes the invariants, so the invariant run is the
one that must fail. A bounded run of the whole harness (depth 14, every
invariant and property asserted) was added where it could give a trace.

=========================================================  ==================  ==================
Fault                                                      Invariant run       Bounded run
=========================================================  ==================  ==================
``rd_more`` set when the lane list empties                 Fails (induction)   None by step 10
A fourth prefetch credit                                   Fails (induction)   Trace, step 9
The second copy of a stream ignores the lane of the first  Fails (induction)   Trace, step 4
A free-list read while fresh descriptors remain            Fails (induction)   None by step 10
A fetch allowed into a full ready FIFO                     Passes              Not run
=========================================================  ==================  ==================

The last two faults cannot act at two descriptors per lane. A lane fetches its
two fresh descriptors in the first two cycles after reset, before any
descriptor is freed, and it never holds more descriptors than its ready FIFO.
The invariant run still fails on the first of them, because its induction step
starts from states the unit cannot reach. On it and on the ``rd_more`` fault
the bounded run found no trace within its 400 seconds of CPU time, in which it
reached step 10. Faults selected by plusargs in one scratch build of the
slice unit testbench with the bind file made ``a_fv_places``, ``a_fv_lists``,
``a_fv_pool``, ``a_fv_refill``, ``a_fv_queue``, ``a_fv_push`` and
``a_fv_match`` fire in ``random``, ``same_cycle``, ``lane_clash`` or
``all_streams``. ``a_fv_deq_out`` was not seen to fire, because with its
fault (the descriptor of the neighbouring queue dequeued) the testbench's own
check stops every test first.

7 Coverage
==========

``make coverage`` builds the six unit testbenches and the reduced-build
top-level testbench with Verilator line and branch coverage and with cover
properties (``--coverage-line --coverage-user``). It runs every entry of
``dv/tests.list`` for those binaries, each writing its own data file, merges
the files with ``verilator_coverage`` and checks the figures of the files
under ``rtl/``. The testbench is not counted. Verilator counts a line at every
statement block and a branch at every arm of an ``if``, ``case`` or ``?:``,
and the figures are read from the merged data file. The full build is not
run with coverage, because the reduced build compiles the same source files.

Lines and branches inside ``ifndef SYNTHESIS`` blocks are excluded, because
these blocks hold only assertions and the models they use. Any other
exclusion must be listed with its reason in ``dv/coverage/exclusions.list``.
The run fails when any of the following holds:

* line or branch coverage over all RTL is below 90%;
* a test fails that is not listed in ``dv/known_failures.list``;
* a run writes no data file;
* a cover point of the table below is never hit.

The cover points of the plan are listed in the table below. Other cover
properties of the RTL are reported but do not fail the run.

====================  ========================  ==============================================
Unit                  Cover point               Event
====================  ========================  ==============================================
Distributor bank      ``c_last_row_swap``       The last free row is granted in the cycle a
                                                row is freed
                      ``c_two_frees``           A read free and a walker free reach one bank
                                                in one cycle
Reference counts      ``c_merged_release``      A count reaches zero by one decrement of more
                                                than one completion
Queue manager slice   ``c_same_queue_burst``    Two streams acknowledged to one queue in one
                                                cycle
Read scheduler        ``c_walker_aged``         An aged walker request wins its bank over a
                                                plain port request
                      ``c_walker_due``          A due walker request wins its bank over an
                                                urgent port request
                      ``c_urgent_crowded``      An urgent port request has waited ``P``
                                                cycles or more
Egress scheduler      ``c_pause_late_choice``   A class dequeued one cycle into its pause
Egress read           ``c_low_turned_urgent``   A request that waited as plain with its FIFO
                                                low is granted as urgent
                      ``c_low_wait_half``       A request has waited half the urgent bound
                                                or more since its FIFO was low
====================  ========================  ==============================================

The coverage figures and the cover points hit are given in the README under
Measured results.

7.1 Cost of coverage
--------------------

The coverage binaries give the same verdicts as the plain ones, so the unit
and reduced-build entries of ``make test`` can run on them. The
reduced-build testbench of an earlier tree was built both ways on a shared
machine under heavy load, and four tests were run on both binaries side by
side. The times are given in the table below.

==============================  ==========  ==========
Measurement                     Plain       Coverage
==============================  ==========  ==========
Build, reduced-build testbench  1,401 s     1,476 s
``uc_random``                   1.8 s       2.2 s
``mc_groups``                   2.7 s       2.7 s
``ct_mixed``                    12.1 s      14.0 s
``perf_perm_64``                79.3 s      87.5 s
==============================  ==========  ==========

The plain build ran with 2 compile jobs and the coverage build with 3, at a
load average near 30 on 8 cores. An earlier coverage build with 2 jobs at a
lighter load took 604 s. Coverage adds up to about a quarter to the run time
of a test. At the time, the 48 reduced-build tests took 1,320 s with coverage, three at a
time, and the 44 tests of five unit testbenches 534 s, two at a time.

8 Gate-level simulation
=======================

``make gate`` runs the synthesized netlists. The whole reduced build is
synthesized as one netlist, which runs top-level tests in the testbench of
Section 1 and is taken from X through reset in Icarus. ``make gate-units``,
which ``make gate`` calls, runs the tests of ``GATE_TESTS`` with one unit's
netlist at a time in place of its RTL (Debrecen-TM Architecture, Section
8.4). The units placed by
``make pnr`` keep their own checks (Debrecen-TM Architecture, Section 8.4).

8.1 Netlist
-----------

``syn/gate_synth.tcl`` reads ``dtm_top_reduced`` with ``DTM_RAM_MACROS``, so
every RAM over 4,096 bits is built from the register-file macros, which stay
black boxes. Identical instances share one module. Yosys maps the flops to
ASAP7 RVT cells with ``dfflibmap`` and the logic with ``abc`` from the slow
corner Liberty files, and writes two netlists. The first is of ASAP7 cells
for Icarus. In the second every cell is replaced by the function of its
Liberty view, because the PDK's Verilog models use primitives that Verilator
cannot read. The hierarchy of the units is kept in both, because the
flattened design took three times as long to synthesize and its plain form
could not be written in the memory left on a shared machine. In simulation
the macros are the project's own models, which read and write X on an
unknown enable or address.

8.2 Top-level tests on the netlist
----------------------------------

The testbench is built with ``DTM_TB_REDUCED`` and ``DTM_TB_GATE``, which puts
the plain netlist in place of ``dtm_top``. The large units are compiled as
Verilator hierarchical blocks (``dv/gate/hier_blocks.vlt``). The ports,
bus-functional models, reference model, scoreboard and port rules of Section
2 are those of the RTL runs. Two tests reach inside the design and are left
out of this build, where they fail at once:

* ``ecc`` flips bits of the cell RAM model by name;
* ``counter_carry`` presets a port counter and watches its carry inside the
  control unit.

No other check is dropped. The tests run are named by ``GATE_TESTS``, by
default ``sf_directed`` (frames of every length from every port, unicast) and
``mc_groups`` (multicast groups and first-beat drops).

8.3 Reset from X
----------------

``dv/gate/tb_gate_top_reset.v`` runs the ASAP7 netlist in Icarus with the
PDK's cell models, so every flop starts at X, and every macro word starts at X
in its model. ``rst_n`` is asserted at time zero with the clock stopped and
released after 10 half periods, and the clock then starts, so only the
asynchronous resets can clear the control state. The traffic inputs are idle
and every ``m_axis_tready`` is high. At the end of reset and at every falling
edge of the 64 cycles that follow, ``s_axis_tready``, ``m_axis_tvalid``,
``xoff_tx``, the AXI4-Lite ready and response valid signals and ``irq`` must
each be 0 or 1. Three register reads follow (``ID``, ``INT_STATUS`` and
``FREE_CELLS``). Each must be answered within 64 cycles with ``OKAY`` and
known data, ``ID`` must read 0x44544D02, and the control outputs are checked
again for 8 cycles.

8.4 Results
-----------

The netlist figures of ``make gate`` are given in the table below. They are
of an earlier tree, before the walker's one-cell frees, and were not measured
again. The synthesis ran on a shared machine, so its times are wall-clock
times under load.

=====================================  ======================================
Figure                                 Value
=====================================  ======================================
Cells, hierarchy counted in full       1,070,944, of which 254 macros
Cells, flattened netlist               1,021,284
Flops, flattened netlist               192,642
Cell area without macros               1.6E+05 square microns
Synthesis, hierarchy kept              360 s, 1.2 GB (1,101 s and 3.4 GB with
                                       the plain netlist, under load)
Synthesis, flattened                   944 s, 3.7 GB
=====================================  ======================================

The results of the gate-level runs are given in the table below.

=====================================  ======================================
Run                                    Result
=====================================  ======================================
Reset from X, Icarus                   PASS, 407 s with compilation, 11.6 GB
``sf_directed`` on the netlist         Not run
``mc_groups`` on the netlist           Not run
=====================================  ======================================

Verilator could not build the netlist testbench on the shared machine. With
about 5 GB free it was stopped by the system at 6.8 GB with the netlist of
ASAP7 cells and at 5.7 GB with the plain netlist. The hierarchical build
passed its first run at 6.2 GB and was stopped in its block runs, which take
about 4 GB each because every run reads the whole netlist. With 18 GB free the
flat build of the plain netlist passed its front end at a peak of 12.8 GB and
wrote 1.5 GB of C++, whose compilation had finished 9 of 702 files after 7
minutes and was stopped, because it would have run for hours. The top-level
runs need a split of the plain netlist into one file for each block or a
longer run on a larger machine, and they are listed as not run until then.
Icarus compiled the ASAP7 netlist to a 1.1 GB image at a peak of 11.6 GB.
With ``rst_n`` held high in a copy of the reset testbench, every checked
output of the netlist stayed X through the idle cycles, so the check fails
without the reset.
