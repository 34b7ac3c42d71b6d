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

=========================  ===================================================
File                       Contents
=========================  ===================================================
``dtm_tb_pkg.sv``          Frame type, payload and signature, reference model
                           and scoreboard
``dtm_src_bfm.sv``         Upstream pipeline source, one per ingress port
``dtm_mac_bfm.sv``         MAC sink with pacing, stalls and pause, one per
                           egress port
``dtm_axil_bfm.sv``        AXI4-Lite master
``dtm_tb.sv``              Harness, reset and port rules, common tasks
``dtm_tb_tests.svh``       Tests
``dtm_regs_dpi.c``         Register table of ``sw/dtm_regs.h`` through DPI-C
``tb.f``                   File list, paths relative to the repository root
=========================  ===================================================

The testbench is built from the repository root with Verilator 5.052 through
the Makefile, which compiles the full build (about four minutes), and a test is
run from the build folder:

.. code-block:: text

   make <build>/tb/Vdtm_tb BUILD=<build> JOBS=4
   <build>/tb/Vdtm_tb +test=<name> +seed=<n> +verilator+rand+reset+2 +verilator+seed+<n>

``make test`` builds the top-level and unit testbenches and runs every line of
``dv/tests.list`` through ``dv/run_tests.sh``, which prints the result and wall
time of each run. A run named in ``dv/known_failures.list`` is reported but does
not fail the suite. The four-port build is compiled by hand with
``+define+DTM_TB_REDUCED`` and ``-f rtl/dtm_reduced.f`` in place of
``rtl/dtm_full.f``.

2 Models
========

2.1 Source
----------

The source sends frames in the beat format of the Debrecen-TM Interface
Specification, Section 3.1, with the sideband on the first beat and ``err`` on
the last. Frames are paced to the port line rate by a byte credit bucket. A
frame costs its bytes plus 20 bytes of preamble and gap, and the bucket gains
23.452 bytes per cycle, which is 100 Gb/s at 533 MHz. A frame may start when
the bucket is not negative, and its beats then leave at one per cycle. Tests
can add idle gaps before a frame, idle cycles inside a frame, random sideband
bits on beats where the block must ignore them, errored frames and frames
shorter or longer than their ``len``. The payload of every beat is a hash of
the frame number and beat index, and unused byte lanes of the last beat carry
random bytes. The source counts cycles in which it holds a beat that is not
accepted. A frame cut by a reset is abandoned, and the source goes on with its
next frame.

2.2 MAC sink
------------

The sink raises ``tready`` only while its credit bucket (same rate, capped at
two beats) holds a full beat, and it can add random stalls or hold ``tready``
low for long periods. It checks every beat against Interface Specification
Section 4.1:

* ``tvalid`` stays high from the first beat of a frame to its last;
* a beat that is not taken is held unchanged;
* every beat but the last has ``tkeep`` all ones and no error flag;
* the last beat has ``tkeep`` of the form ``2**n - 1``;
* ECN is constant over a frame and zero, because marking is not built;
* no frame carries the error flag, because no test provokes an underrun or an
  ECC error.

The sink folds the kept bytes of a frame into a 64-bit signature and hands it
to the scoreboard with the byte count and the cycle in which the first beat was
transferred. It drives ``pause_rx`` from a per-port plan, each change applied
after a configurable response delay, and when two changes fall due in one
cycle only the later one reaches the pin. ``pause_rx`` is not reset with the
block, because it belongs to the MAC.

2.3 AXI4-Lite master
--------------------

The master has ``read`` and ``write`` tasks that return the response code, and
checked forms that fail the test on any response other than OKAY. A write
raises ``AWVALID`` and ``WVALID`` together or one before the other, chosen at
random. Every access has a timeout of 200 cycles.

2.4 Reference model
-------------------

The reference model is an ideal output-queued switch with FIFO queues, fed
with every frame at its first and last beat. At the first beat it applies the
drop rules of Interface Specification Section 3.3 and the admission rules of
Section 6 to its own counters (``min_used``, ``shared_used``, ``shared_total``,
``queue_cells``, ``slice_descs``), which are charged at the first beat and
returned when the frame leaves the block or is discarded. The model mirrors
every configuration write that a test makes.

Section 6 allows a decision near a threshold to go either way. The model
therefore evaluates each rule three times: with its counters, with every
counter raised by a band and with every counter lowered by it. The verdict is
given in the table below.

==============================================  ===============================
Result                                          Verdict
==============================================  ===============================
Fits with counters raised by the band           Must be admitted
Does not fit with counters lowered by the band  Must be dropped
Otherwise                                       Either way
==============================================  ===============================

The band is the sum of the following, so it is zero for frames sent one at a
time into paused queues:

* the cells of frames whose first beats fell within the previous 4 cycles,
  because the counters lag by up to two cycles and decisions in one cycle do
  not see each other;
* 16 cells and 4 descriptors for every egress port that holds unpaused
  traffic, because an egress port reads up to its FIFO of 8 cells and its
  reads in flight ahead of the beats the sink sees;
* the cells of frames discarded within the previous 2,048 cycles, because
  the free walker returns their cells at a time the testbench cannot see.

An admitted frame whose ``err`` is set or whose byte count differs from
``len`` is expected to be discarded. Every other admitted frame is expected
once on its target port with the same bytes. For throughput the model also
runs the ideal switch itself: every frame that may be delivered starts on its
egress wire at its last beat, or when the previous frame on that port has
finished, and takes its bytes plus 20 at the line rate.

2.5 Scoreboard
--------------

The scoreboard keeps one FIFO of expected frames per ingress port, egress
port and class. A delivered frame is looked up by its signature and must be
found on its own egress port. Only frames with an either-way verdict may be
skipped ahead of it, and a skipped frame is counted as dropped. A frame that
matches nothing is reported as delivered twice, delivered on the wrong port,
delivered out of order or corrupted. After traffic has drained, a frame that
had to be admitted and was not delivered fails the test, and either-way frames
still missing are counted as dropped.

At the end of every functional test the counters below are read over
AXI4-Lite and compared with the model. Each either-way frame widens the
accepted range of the counters it may land in, and ``RX_DROP`` plus
``RX_ERR`` must still equal the model total exactly.

=====================  ============================================================
Register               Expected
=====================  ============================================================
``RX_PKTS[p]``         Frames sent by the source of port ``p``
``RX_BYTES[p]``        Bytes sent by that source, modulo 2**32
``RX_DROP[p]``         Frames dropped at the first beat (Section 3.3)
``RX_ERR[p]``          Admitted frames discarded at the last beat
``TX_PKTS[p]``         Frames delivered on port ``p``
``TX_BYTES[p]``        Their bytes
``TX_ERR[p]``          0
``Q_DROP[q]``          Admission drops with queue ``q`` as target
``Q_DEPTH[q]``         0 at the end, the model queue cells while queues are paused
``FREE_CELLS``         Banks times rows at the end, less the held cells while paused
``ECC_SBE_COUNT``,     0
``ECC_DBE_COUNT``
=====================  ============================================================

2.6 Port rules checked every cycle
----------------------------------

The harness checks Interface Specification Section 9 at every rising edge.
While ``rst_n`` is low and at the first two rising edges after its release,
``s_axis_tready``, the AXI4-Lite ready signals, ``m_axis_tvalid``,
``s_axil_bvalid``, ``s_axil_rvalid``, ``xoff_tx`` and ``irq`` must be low. At
the third edge every ``s_axis_tready`` must be high, and a pending AXI4-Lite
read or write must be accepted. Outside reset no control output may be
unknown, ``xoff_tx`` must stay low (Section 13) and ``irq`` must stay low
while no interrupt is enabled. A cycle watchdog set by each test fails the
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
``mcast_drop``         Multicast frames, bitmaps with several targets, empty      3.3, 7
                       bitmaps, ``len`` of 0 and above 9,216, among good frames
``adm_drop``           Spaced frames into paused queues with lowered thresholds,  6
                       in four phases: queue threshold (``SHARED_SIZE`` 400,
                       ``QUEUE_DT`` 2), group threshold of a lossless class
                       (``PG_DT`` 2), minimum only (``SHARED_SIZE`` 0,
                       ``PG_MIN`` 40 and 0) and slice descriptors
                       (``SLICE_DESC_LIMIT`` 10). ``Q_DEPTH`` and
                       ``FREE_CELLS`` are compared exactly in each phase, then
                       the queues drain and the defaults are restored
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
=====================  =========================================================  ===========================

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
target is 100%. It is met at 99.5% or more. The tolerance covers the latency
of the block against the ideal switch (a fixed latency of ``L`` cycles costs
``L / 200,000`` of the window, 0.05% at 100 cycles) and one frame at each end
of the window (0.2% for a 9,216-byte frame against 4.69 MB per port).

Destinations are drawn as a random permutation of the ports in every round,
and in each round all ports send the same length, so every egress port is
offered exactly its line rate. An independent draw at 100% load makes every
egress queue a random walk with no drift, whose backlog after 200,000 cycles
of 9,216-byte frames can exceed the shared pool in the ideal switch as well.

The performance tests are listed in the table below.

====================  ======================================================================  ======
Test                  Traffic                                                                 Target
====================  ======================================================================  ======
``perf_uniform_64``   64-byte frames, random classes                                          100%
``perf_mixed``        50% 64 bytes, 10% 65 to 256, 25% 576 to 1,518, 15% 1,519 to 9,216       100%
``perf_one_class``    64-byte frames, all traffic of egress port ``p`` in class ``p``         100%
                      mod 8
``perf_jumbo``        9,216-byte frames                                                       100%
``perf_incast``       Ports 1 to 15 send 64-byte frames, half to port 0 and half to           100%
                      ports 2 to 15 at random. Port 1 receives nothing, because it
                      shares the slice descriptor limit with port 0
====================  ======================================================================  ======

These tests also fail when any frame is dropped (except toward port 0 in the
incast) or when any source is held off by ``s_axis_tready``. In the incast,
the ingress figure covers the 15 senders and the egress figure covers port 0,
whose ideal queue is always backlogged, and ports 2 to 15.

5 Planned tests
===============

The tests below cover features that are not built yet, and the design-review
cases that need them. Each will be added when its feature is built, and none
of them runs now.

============  ======================================================================
Case          Planned test
============  ======================================================================
DR-4          Cut-through at equal and slower ingress speeds with forced link-bank
              conflicts on the last cell. Free plus allocated cells checked every
              cycle.
DR-9          A port's speed raised while cut-through frames from a slower port
              wait in its queue. No underrun and no error flag.
DR-13         A cut-through frame declaring 10 cells that ends after 5, its class
              paused while its ingress goes on. After the pause the frame ends
              with the error flag and no other packet's cell is read or freed.
DR-15         A complete 10-cell cut-through packet held paused while its ingress
              sends more than 65,536 further packets, then resumed with the
              ingress idle. The packet is read as complete and the port does not
              hang.
DR-2, DR-3    Lossless 15-to-1 incast of 64, 129 and 9,216-byte frames, with the
              dynamic threshold below the XOFF point, MAC pause response of 1,024
              cycles. Zero lossless drops, XOFF within 16 cycles of the crossing,
              headroom peak reported.
DR-5, DR-17   Lossless 64-byte unicast and multicast incast into a paused slice.
              No stall of other traffic from the senders, zero lossless drops.
DR-14         A lossless group with 100 cells of shared use, XOFF point 150 and
              hysteresis 20 takes a 72-cell frame into headroom. XOFF stays set
              until headroom is empty and shared use is below the clear level.
DR-10         Errored multicast frames to lossy queues. All counters return to
              zero.
DR-16         All ports at 50% load of 129-byte frames, each to two ports, for
              100,000 cycles. No drops and the buffer occupancy stays bounded.
DR-18         One 72-cell stored multicast frame to 16 idle ports after the banks
              were left unbalanced. No underrun on any copy.
============  ======================================================================

6 Results
=========

The tests were run on the full build with seed 1, four simulations at a time
on a shared machine. The results are listed in the table below.

=====================  ======  =========  ==============================
Test                   Result  Wall time  Figure
=====================  ======  =========  ==============================
``sf_directed``        PASS    3 s
``uc_random``          PASS    5 s
``mac_backpressure``   PASS    9 s
``err_frames``         PASS    4 s
``len_mismatch``       PASS    3 s
``mcast_drop``         PASS    2 s
``adm_drop``           PASS    8 s
``reset_traffic``      PASS    5 s
``reset_full``         PASS    6 s
``reset_first_cycle``  PASS    4 s
``pause``              PASS    25 s       6 late starts at most
``pause_worst``        PASS    14 s       6 late starts at most
``regs``               PASS    5 s
``perf_uniform_64``    PASS    113 s      100.00%
``perf_mixed``         PASS    105 s      99.98%
``perf_one_class``     PASS    113 s      100.00%
``perf_jumbo``         PASS    102 s      99.99%
``perf_incast``        PASS    105 s      99.99%
=====================  ======  =========  ==============================

``pause``, ``pause_worst``, ``sf_directed``, ``uc_random`` and ``reset_full``
also passed with seeds 2 and 3. In both pause tests the largest number of late
starts in one interval was 6 on every seed. In ``pause_worst`` the rounds of
64-byte frames with ``tready`` held at the rise reached 6, the rounds of 1,500
and 9,216-byte frames reached 5, and the rounds with a second class reached 2
to 4.
