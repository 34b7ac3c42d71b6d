=========================================
Debrecen-TM Design Review
=========================================

1 Findings
==========

The architecture was reviewed before design work by reviews that had only the
requirements and the architecture. Each finding below was shown with a concrete case
and fixed in the architecture before the RTL was written. The column "Covered
by" names the test that covers the fix, as a ``make test`` test name, or says
that the feature is not built yet. Findings whose test fails are also in the
known-issues list of the README.

The findings of the first review are listed in the table below. All are of
high severity, because each loses lossless frames, corrupts the buffer or
misses a throughput target.

======  ==================================================  ==================================================  ==========================================
ID      Failing case                                        Fix                                                 Covered by
======  ==================================================  ==================================================  ==========================================
DR-1    A port follows a cell chain one cell per 7 cycles,  The next-cell pointer returns on its own path 2     ``top_perf_perm_jumbo`` (9,216-byte frames at
        78 Gb/s, so a 1,500-byte cut-through frame runs     cycles after the bank read. The loop from grant to  100 Gb/s on all ports), ``top_ct_latency``
        dry and a jumbo frame takes 497 cycles against 394  grant is 4 cycles, and a read is urgent when the    (cut-through frames up to 1,518 bytes
        on the wire.                                        egress FIFO is low.                                 under 90% load).
DR-2    A lossless group whose XOFF threshold lies above    A lossless frame that fits neither minimum nor      ``top_pfc_incast_64`` (dynamic threshold
        its dynamic threshold is dropped with its headroom  shared space goes to headroom and sets XOFF in the  below the XOFF point).
        empty.                                              same decision.
DR-3    Headroom sized from 64-byte frames is too small     Headroom of about 1,100 cycles at 0.315 cells per   ``top_pfc_incast_129``,
        for 129-byte frames.                                cycle plus one maximum frame, scaled by speed.      ``top_pfc_incast_jumbo``.
DR-4    A cut-through egress follows the pointer of a last  The ingress publishes "last cell committed". Cell   ``top_ct_link_conflict``.
        cell whose write lost link-bank arbitration, and    ``k`` is read only when cell ``k+1`` is committed
        frees a row still in use.                           or ``k`` is the committed last cell.
DR-5    A lossless incast of 64-byte frames empties a       Descriptors are counted per slice for every class,  ``top_pfc_slice_incast``,
        slice's descriptor pool and stalls all senders.     and lossless groups enter XOFF on the descriptor    ``unit_admission_desc_reserve``.
                                                            reserve. Lossy frames drop at the slice limit.
DR-6    One queue dequeued every 4 cycles gives 89.6% of    The next heads and their lengths are prefetched     ``top_perf_perm_one_class``
        64-byte line rate with one class per port.          per queue, so a queue is dequeued every 2 cycles.
DR-7    One enqueue per slice per cycle holds a 15-to-1     Each queue is 8 linked lists in 8 lanes with their  ``top_perf_incast`` (lossy),
        incast's senders at 24% of line rate.               own descriptor pools, so a slice takes 8 enqueues   ``top_pfc_incast_64`` (lossless).
                                                            per cycle.
DR-8    A sideband length that disagrees with the frame     The ingress never writes more cells than reserved,  ``top_len_mismatch``, ``top_ct_short``
        leaks reservation or overfills the buffer.          cuts a long frame, marks it errored and returns     (cut-through).
                                                            unused reservation at the last beat.
DR-9    A port's speed rises while a cut-through frame      The speed rule is checked again when the frame      ``top_ct_speed_up``.
        from a slower port waits, and the frame underruns.  starts.
DR-10   A frame discarded at its last beat never returns    The ingress returns queue and slice charges         ``top_err_frames``, ``top_adm_drop``
        its queue and slice charges.                        directly when it discards a frame.                  (unicast), ``top_mc_err`` (multicast).
======  ==================================================  ==================================================  ==========================================

Two moderate findings of the first review are listed below.

======  ==================================================  ==================================================  ==========================================
ID      Failing case                                        Fix or reason for none                              Covered by
======  ==================================================  ==================================================  ==========================================
DR-11   The free walker followed one chain at a time and    The walker keeps 32 chains in four lanes (see       Superseded by DR-16: the walker now keeps
        freed 0.14 cells per cycle.                         DR-16).                                             more chains (Section 9). ``unit_free_walker_rate``.
DR-12   Group-table reads have no margin at the AXI burst   Superseded by DR-20: every port has its own         ``top_mc_line_rate``,
        rate (8 per cycle against 8).                       replica, so reads have 16 slots against 8 needed.   ``top_mc_group_b2b``.
======  ==================================================  ==================================================  ==========================================

2 Second review
===============

A second review of the architecture, also by reading only, reported the six cases
below. Each held for the architecture, and the rule was settled in the
Debrecen-TM Architecture (Section 6) before the feature was built. All six are
of high severity.

======  ==================================================  ==================================================  ==========================================
ID      Failing case                                        Fix                                                 Covered by
======  ==================================================  ==================================================  ==========================================
DR-13   A short cut-through frame leaves its descriptor     A last-cell flag per row, kept in the link word     ``top_ct_short``,
        with a larger cell count. The egress follows a      beside the next-cell pointer. The last cell's       ``unit_free_walker_short_count``,
        stale pointer and frees another packet's cell.      commit sets it, every other pointer write clears    ``unit_free_walker_link_flags``.
                                                            it, and it returns with the pointer to end the
                                                            chain.
DR-14   XOFF clears at once after a frame goes to headroom  XOFF clears by level only with headroom empty,      ``top_pfc_hysteresis``,
        while shared use is below the clear level, so       shared use below the clear level and descriptors    ``unit_admission_xon_hysteresis``.
        headroom overflows.                                 recovered. Releases credit headroom first.
DR-15   A 16-bit packet sequence number wraps while an      Packets are identified by their packet ID, which    ``top_ct_seq_wrap``.
        older cut-through packet waits paused, so it looks  cannot return while the descriptor is queued, and
        unfinished and its port hangs.                      the egress latches completion once it reads the
                                                            first cell. The 48-bit sequence number is not
                                                            needed.
DR-16   The free walker frees one multicast cell per cycle  The walker keeps at least 32 chains and may take a  ``top_mc_line_rate``,
        against 2.5 arriving, so the buffer fills with      grant from every bank per cycle.                    ``unit_free_walker_rate``,
        dead cells.                                                                                             ``unit_free_walker_peak``.
DR-17   Lossless multicast in flight after XOFF needs more  Every lossless group enters XOFF when any slice     ``top_pfc_slice_incast`` (multicast
        descriptors than one slice has.                     falls below the descriptor reserve.                 phase), ``unit_admission_desc_reserve``.
DR-18   A multicast frame written into one bank gives each  The banks holding a multicast packet's last seven   ``top_mc_jumbo``,
        copy one read per 16 cycles, so every copy          cells are not free for it, and a multicast frame    ``unit_distributor_mcast_spread``.
        underruns.                                          starts with a 16-cycle read wait covered.
======  ==================================================  ==================================================  ==========================================

3 Later findings
================

Eleven more faults were found when the landed design was read against the plan
or traced from a failing test. All are of high severity and are listed below.

=========  ==================================================  ==================================================  ==========================================
ID         Failing case                                        Fix                                                 Covered by
=========  ==================================================  ==================================================  ==========================================
DR-17      Sixteen ports send lossless 64-byte multicast to    16,384 descriptors per slice (2,048 per lane) and   ``top_pfc_slice_incast``,
budget     both ports of one slice with both paused. About     a reserve of 9,824 by default.                      ``unit_admission_desc_reserve``
           1,100 cycles of arrivals need 9,824 descriptors,
           more than a slice of 8,192 holds at any reserve.
DR-19      A port alone on its link has nothing to take a      A port below its minimum rate has its reads marked  ``top_shaper_min``
           minimum rate from, so the port minimum shaper       urgent in the read scheduler, where ports share
           had no meaning.                                     the bank read ports.
DR-20      A one-beat group frame followed directly by         One group-table replica per port, so every header   ``top_mc_group_b2b``,
           another group frame on the other port of its pair   is read two cycles after it arrives. An assertion   ``top_r_mc_group_b2b``.
           finds no read slot in the pair's shared replica,    checks that no header is resolved without its
           is resolved to no targets and is lost.              table read.
DR-21      A backlogged class's deficit is cleared in every    The slice shows a backlog flag per queue, and a     ``top_dwrr_weights``,
           cycle in which its next head is not shown yet, so   deficit is cleared only when its queue is empty.    ``top_strict_priority``,
           the port is shared by frames, not bytes.            Quanta below 64 bytes count as 64, so a port keeps  ``top_dwrr_jumbo_quantum``.
                                                               line rate at the smallest quantum.
DR-22      The slice ranks 32 candidates within their queues,  Ranks are counted by one-hot count trees, a copy    ``make synth`` (qm_slice row),
match      adds each queue's next lane, resolves 8 lanes and   is accepted when it and every copy of its queue     ``unit_qm_slice_lane_clash``,
timing     accepts a prefix per queue in one cycle, and        ahead of it won their lanes, the next enqueue lane  ``unit_qm_slice_stream_rate``,
           misses 1,876 ps by 860.9 ps when synthesized        follows from the lanes won, and the lane pushes     the slice proof,
           alone, so the block would run near 365 MHz.         and pool takes move one cycle later from flops.     ``top_pfc_slice_incast``,
                                                                                                                   ``top_pfc_incast_64``.
DR-23      A frame that starts with one cell held needs its    Start thresholds below 2 count as 2 (interface      ``top_start_zero``,
start      second cell's data by the time the first cell's     specification, Section 4.3), which leaves the read  ``top_r_start_zero``.
lead       last beat leaves, so one cycle of read-scheduler    one cell of lead.
           wait cuts it in an underrun although its ingress
           never stalled. Stored frames were cut the same
           way.
DR-24      One-beat frames paced at one every second cycle     Each slice takes a stream head's copies for its     ``top_one_beat_ready`` (paced good
stream     per port hold ``s_axis_tready`` low for over        ports in the cycle it sees them and acknowledges    phase), ``unit_qm_slice_stream_rate``,
cadence    1,200 cycles on the full build. A stream head was   them at once, without waiting for the match.        ``unit_qm_slice_lane_clash``,
           accepted at most every second cycle, because the    Copies that find no lane wait in a hold register    the slice proof.
           acknowledgement left a register one cycle           per stream, which the stream offers before its
           after the match. Every copy that lost its lane to   head. The match sees the hold or the head through
           another queue cost its stream an offer for good,    a 2:1 multiplexer selected by the hold.
           and the staging buffers filled.
DR-25      Paced errored one-beat frames after a line-rate     One-cell jobs wait for their bank in a 16-entry     ``top_one_beat_ready``,
walker     phase hold ``s_axis_tready`` low for over 22,000    FIFO per bank, whose room depends only on its own   ``top_walker_mix``,
skid       cycles on the full build. The egress ports drain    count. Urgent port reads still win over the         ``unit_free_walker_discard_busy``.
           the backlog with urgent reads, which win the banks  walker.
           in runs, so a bank's 2-entry skid register of
           one-cell walker jobs fills, and every later job of
           the port waits behind the one that found it full.
DR-26      A read request kept the urgency it was created      Both requests of a port take their urgency from     ``unit_read_sched_urgent_turn``,
read       with, so a plain request carrying the next cell of  the output FIFO level in every cycle, so they are   the read-scheduler proof,
urgency    a frame could wait behind an urgent later request   always at one level, and a port picked by two       ``top_perf_random_64``.
           of its port. Letting urgent requests win when two   banks keeps its urgent request.
           banks pick one port then cost 0.02% of full-build
           64-byte throughput.
DR-27      Urgent egress reads held a bank from the walker     A walker request that has waited 32 cycles takes    ``unit_read_sched_walker_age``
walker     without bound. The bank's one-cell FIFO filled,     its bank for one cycle over urgent reads, from a    (due grants over urgent ports),
deadline   the discard-job queue of the port whose next job    registered due flag that hides the bank's port      ``unit_read_sched_fairness``
           lay in that bank filled, and ``s_axis_tready``      requests. Urgent requests are bounded to            (urgent bound reached), the
           fell with no bound on how long. The cells waiting   ``2P - 1 + ceil(2P / 33)`` cycles (32 at 16         read-scheduler deadline proof. No
           to be freed were lost buffer meanwhile.             ports), and the depths are sized from the walker    top-level test reaches a due grant.
                                                               bound (architecture, Section 4.6).
DR-28      One read port per bank carried the egress reads     A one-cell job leaves the read path. Each bank of   ``top_discard_fill``,
one-cell   and every free of the walker, and it was            the walker has a one-cell arbiter that offers one   ``top_r_discard_fill``,
frees      oversubscribed at the largest rates of the          free per cycle on ``wk_free``, taken in that        ``top_walker_mix``,
           interface specification. Sixteen ports of errored   cycle by the distributor, which keeps a second      ``top_one_beat_ready``,
           one-beat frames give 8 one-cell discard jobs per    free-row list per bank, and by admission, which     ``top_urgent_hold``,
           cycle, egress ports draining one-cell copies read   returns one buffer cell. A bank so frees up to two  ``unit_free_walker_one_cell_rate``
           up to 8 cells per cycle and releases add about      rows per cycle. Chains keep the walker slot and     (one-cell frees at one per cycle with
           0.5, which is 16.5 bank cycles per cycle on 16      its 32-cycle deadline, and the one-cell FIFO of     every walker grant held low).
           banks (4.5 on 4 in the reduced build). No walker    DR-25 is removed.
           priority or FIFO depth fits that, so
           ``s_axis_tready`` fell in ``discard_fill``.
DR-29      Urgent reads of a bank were served round robin, so  Urgent requests carry the cells of the frame being  ``unit_read_sched_held_order``, the
read       a port about to run dry waited behind every other   sent that their port holds, arrived or granted up   read-scheduler proofs (fewest held
lead       urgent port of the bank, up to 32 cycles at 16      to the first read not granted, in cell times of a   first, urgent bound among the
           ports. A cut-through frame at a start of 2 has      100 Gb/s port and capped at 3. Each bank serves     neediest), ``top_r_urgent_crowd``
           about 4 cycles of lead per read, and in             those holding the fewest first, then round robin.   (seeds 1 to 5), ``top_urgent_crowd``
           ``urgent_crowd`` one read waited 6 or 7 cycles and  The egress output asserts that no stored frame      (seeds 1 to 10, with the distributor's
           ended its frame in an underrun. One engine gains    underruns. The read lead is one budget per bank,    spreading rule). No top-level test
           only 1.46 cycles per cell at 100 Gb/s, so a bound   and the placements beyond it are a known weakness   starts stored frames of mixed speeds
           on one wait does not keep a long frame supplied.    (architecture, Section 4.9.1).                      in one bank yet.
=========  ==================================================  ==================================================  ==========================================

4 Review of the separate free paths and the read lead
=====================================================

A review of the separate free paths for one-cell discards and releases, the
spreading rule and the ordering of urgent reads by the cells each port holds
(Debrecen-TM Architecture, Sections 4.4, 4.6, 4.9 and 4.9.1, and Interface
Specification, Sections 3.4 and 4.3) reported the cases below. It read the
documents only. Four findings are of high severity, because each ends a frame
in an underrun where the specification promises none, or holds egress ports
with no bound. They are listed in the table below.

=========  ==================================================  ==================================================  ==========================================
ID         Failing case                                        Fix                                                 Covered by
=========  ==================================================  ==================================================  ==========================================
DR-30      A 100 Gb/s port and six 10 Gb/s ports start stored  Count ``held`` in cell times of a 100 Gb/s port,    New ``top_mixed_speed_start`` (one 100
           frames at once at a start of 2, their third cells   scaled by the speed code before the cap of 3, and   Gb/s and six 10 Gb/s ports, full build),
           in one bank. All seven reads are urgent with        count only the cells of the frame being sent up to  new ``unit_read_sched_held_order``.
           ``held`` = 2 and are served round robin, so the     the first cell not yet granted. The claim that
           100 Gb/s read can be granted last and wait 6        ordering by ``held`` is earliest deadline first
           cycles against a lead of about 4, and its frame     then holds across speeds.
           underruns. Granting it first meets every deadline,
           because a 10 Gb/s port needs its third cell about
           100 cycles after its start, and only one 100 Gb/s
           port reads the bank. ``held`` also counts the
           cells of the next packet. Once the younger
           engine's first read is granted, the last read of a
           3-cell stored frame ranks at ``held`` = 3, for
           which the read-lead argument assumes about 11
           cycles of lead, while it has about 4.
DR-31      Five 100 Gb/s ports start stored frames at once at  State the coverage as one budget per bank, the      New ``top_start_walker`` (five starts and
           a start of 2 with their third cells in one bank,    reads of urgent ports and the due walker read       cut-through reads in bank 0, beside
           while a cut-through read of another port holding 1  within any window of the smallest lead, list the    errored two-cell frames in bank 0 that age
           cell waits there and the bank's walker request is   combinations beyond it as uncovered, and state the  the walker request).
           due. The due walker read and the cut-through read   margin. Raising the reset ``EGR_START`` to 3 would
           go first, so the fifth start waits 6 cycles         give the stored starts one cell of margin.
           against a lead of about 4 (about 5.5 at line rate
           with the two-beat burst) and underruns. In the
           same way a cut-through read holding 2 cells ties
           with four such starts and can wait 5 cycles behind
           them and the due walker read. The read-lead
           section covers each of these cases alone, no
           combination is in its table of uncovered cases,
           and the interface specification (Section 4.3)
           promises supply while at most five 100 Gb/s ports
           read one bank.
DR-32      Six 100 Gb/s ports start stored frames at once at   The interface specification states the placements   ``top_urgent_crowd`` (stored rounds, with
           a start of 2 with their third cells in one bank, a  and rates under which a frame, stored or cut        a six-port start added and the check taken
           placement the distributor allows. The architecture  through, may end in an underrun and how it is       from the interface specification).
           (Section 4.9.1) lets the sixth underrun, and        counted. ``a_stored_underrun`` is then kept only
           ``a_stored_underrun`` then fires. The interface     in tests that stay within that rule. Otherwise the
           specification (Section 4.3) says that no stored     design must prevent the placement.
           frame underruns while the MAC keeps to line rate,
           and its Section 4.4 names only a stalled ingress
           as a cause of an underrun. The sentence that
           allowed underruns when many ports below the mark
           read one bank was removed. A verifier following
           the interface specification fails the design where
           the architecture intends the underrun.
DR-33      Five 100 Gb/s ports drain unicast backlogs placed   Let a release take either free port of its bank,    New ``top_release_starve``, and an
           in one bank (0.92 reads per cycle, which the        the walker list in a cycle without a discard, and   assertion in the reference counts that a
           read-lead section covers), and the walker reads     give the head of the release queue a due flag       one-cell release job waits at most the due
           the cells of errored two-cell frames in that bank   after 32 cycles that hides the bank's port          bound.
           in the remaining cycles. Every cycle of the bank    requests for one cycle, as for the walker. Add
           then has a read free, so ``rel_free`` is never      that cycle to the read-lead budget.
           offered. The reference counts still hold
           completions of one-cell copy pairs read from the
           bank just before, because many ports completed
           copies of that bank at once (architecture, Section
           4.2.1), and their releases fill its release queue
           and the reference counts' release FIFO of the
           bank, the decrement stage of the bank holds,
           ``mc_done_ready`` falls at every port whose next
           completion names the bank, and those egress ports
           take no new packet until the backlogs are drained
           (about 800 cycles at 150 cells per port). The
           released cells stay charged meanwhile. The bound
           in the architecture (Section 4.6) counts reads
           without ``free`` during the stretch, but none need
           occur in it.
=========  ==================================================  ==================================================  ==========================================

Two findings of moderate severity, where the documents disagree with each
other and a verifier cannot tell which rule to check, are listed below.

=========  ==================================================  ==================================================  ==========================================
ID         Failing case                                        Fix                                                 Covered by
=========  ==================================================  ==================================================  ==========================================
DR-34      The distributor (architecture, Section 4.4) ranks   Quote the one-cycle rule in the read-lead section,  ``unit_distributor_random``, new
           behind the others only a bank written in the        count the short last cells and state the margin of  ``top_ct_short_tails`` (cut-through frames
           previous cycle, so one bank can be written in       1 cycle. The distributor unit test checks the rule  with short last cells written mostly into
           cycles t, t+2 and t+4 while other banks are open.   as the architecture (Section 4.4) gives it.         one bank).
           The read-lead section instead takes banks written
           in the last two cycles as not free and cells of
           one bank as at least 3 cycles apart. Its second
           premise, that cut-through reads of one bank become
           ready at least 2 cycles apart, fails as well. A
           read becomes ready when the next cell of its frame
           commits, which is 5 or 6 cycles later for a full
           cell at line rate but 2 to 4 cycles for a short
           last cell. Writes at t, t+2 and t+4 whose next
           cells commit 6, 4 and 2 cycles later make three
           reads ready in cycle t+6, so a read waits for two
           others and the due walker read, 3 cycles against a
           lead of about 4, not 2.
DR-35      The interface specification (Section 4.3) bounds    The interface specification gives the MAC rule as   ``top_urgent_read`` with a jumbo stored
           the MAC only to one beat per cycle at an average    a bucket filled at line rate and holding at most    frame started with the sink's bucket full,
           no faster than line rate, with no window, while     two beats, as the MAC sink of the verification      and the MAC sink as it is.
           the read-lead section takes that rule to be a       plan (Section 2.2) already models it.
           burst of at most two beats. A MAC idle for 400
           cycles that then takes a 9,216-byte stored frame
           at one beat per cycle keeps to the stated rule
           (288 beats in 688 cycles, 0.42 per cycle against
           0.73). A cell then leaves every 4 cycles, as fast
           as the read loop, so the lead of about 4 cycles at
           the start never grows, and 5 cycles of wait over
           the 72 reads (due walker reads or one other urgent
           port in a bank) end the stored frame in an
           underrun.
=========  ==================================================  ==================================================  ==========================================

The fixes taken after the review are given in the table below.

=========  ==========================================================================  ==========================================
ID         Fix taken                                                                   Covered by
=========  ==========================================================================  ==========================================
DR-30      ``held`` counts only the cells of the frame being sent, up to its last      ``unit_read_sched_held_order`` (the
           cell or the first read not granted, capped at 3, scaled by the speed code   order only), ``a_held_scaled``.
           (1, 2, 4 and 10 for 100, 50, 25 and 10 Gb/s) and capped at 3 again.         ``top_mixed_speed_start``.
DR-31      Section 4.9.1 is one budget per bank over the smallest lead, with the due   ``top_urgent_crowd`` (seeds 1 to 10).
           walker read counted, and lists every combination beyond it as not           ``top_start_walker`` (full build fails
                                                                                       and is listed).
           covered. The reset ``EGR_START`` stays at 2.
DR-32      The interface specification keeps that no stored frame underruns. The       ``top_stored_crowd`` (full build, fails
           placements that no read order can supply stay a known weakness of the       and is listed).
           design, and the distributor does not yet prevent them.
DR-33      A release also leaves on the walker list in a cycle without a discard of    ``unit_free_walker_release_starve``,
           its bank, so its queue head waits at most the bank's rows (2,048 cycles     ``a_release_head_wait``.
           in the full build), while the bank has a read free and a discard in every   ``top_release_starve`` (full build fails
                                                                                       and is listed).
           cycle. No due flag was added, so that bound stays long.
DR-34      Section 4.9.1 quotes the one-cycle spreading rule of Section 4.4, which     ``unit_distributor_random`` (its model
           now marks only banks given a cut-through cell, counts short last cells      marks the banks of its cut-through
           and gives a margin of 1 cycle for three reads ready at once.                grants), ``top_ct_short_tails``.
DR-35      The interface specification (Section 4.3) gives the MAC rule as a bucket    The MAC sink of the testbench. The
           filled at line rate and holding at most two beats.                          jumbo start of ``top_jumbo_allowance``.
=========  ==========================================================================  ==========================================

5 Review of the spread rule of stored cells and the XON level
==============================================================

A review of the spread rule applied to stored and multicast cells, the offers
of ``Banks/2`` banks per cycle by levels, the read demand of a crowd of stored
frames (Debrecen-TM Architecture, Sections 4.4 and 4.9.1) and of the XOFF
point and XON level (Interface Specification, Section 6.3) reported the cases
below. It read the documents only. Two findings are of high severity, because
one departs from the placement that the statement of work requires and the
other breaks a bound that an assertion checks. They are listed in the table
below.

=========  ==================================================  ==================================================  ==========================================
ID         Failing case                                        Fix                                                 Covered by
=========  ==================================================  ==================================================  ==========================================
DR-36      Full build, bank 9 holds 100 rows and every other   None is given by this review that keeps the offers  ``unit_distributor_least_occupied`` (one
           bank 1,900 after a drain. Port 0 alone receives a   free of collisions. Spread cells must either be     bank emptied below full ones, one port
           stored 40-cell frame at one beat per cycle, so      placed by occupancy among their allowed banks,      writing stored frames, the bank of every
           each later cell requests in a cycle 4 after the     which needs a match with exclusion masks in place   stored cell checked against the
           one before, and the first such cycle is even. All   of the fixed level order, or the departure from     least-occupied allowed bank).
           offers of port 0 in even cycles are the even banks  the statement of work must be stated in the
           (0 + t + 2k) mod 16. With 7 of them excluded,       architecture and in the README known issues. The
           exactly one is allowed and reserved, so all 39      reference model must then not assume least-
           spread cells go to the 8 even banks and bank 9      occupied placement for these cells. Offers that
           gets none, where the least-occupied rule gives it   alternate parity between the cells of one frame
           every eighth cell. With all ports in the same       would at least remove the one-parity case.
           phase (p + t even for odd and even ports alike)
           the spread cells of every port fill 8 banks at
           twice the rate of the others. Because every stored
           cell after the first is now a spread request, most
           of the buffer is no longer placed in the least-
           occupied bank that is free in its cycle, which the
           statement of work requires of every arriving cell.
           The architecture (Section 4.4) says the cells are
           placed rather than by occupancy, but lists no
           deviation.
DR-37      Reduced build (4 ports, 4 banks, S = 2), cycle t a  Let a reservation that loses its link bank keep     A unit test of the case above on the
           multiple of 4. Ports 0 and 2 each hold a spread     its bank into the next cycle and win its link bank  reduced build with ``a_spread_pace``
           request whose latest two cells lie in banks 0 and   there, so a request reserves once per cell, or      enabled was not written. New
           1, port 2 with its previous cell in bank 1. In      state the bound as 4 cycles plus the link-bank      ``top_stored_beat_ready`` (stored frames
           cycle t port 0 is offered bank 0 (excluded) and     waits of the port and show that the interface       at one beat per cycle on every port beside
           bank 2 at level 1, while port 2 is offered bank 2   specification (Section 3.4) still holds at one      cut-through ports whose cells share link
           at level 0 and reserves it. In cycle t+1 a cut-     beat per cycle. State the outcome of a lost         banks, ``s_axis_tready`` checked against
           through request of port 3, previous cell also in    reservation and say in the definition of an open    Section 3.4).
           bank 1, wins link bank 1, so port 2 is not granted  bank that every spread reservation closes it.
           and reserves again, now bank 3 at level 0, which
           is the level-1 offer of port 0, while its level-0
           offer (bank 1) is excluded. Port 0 reserves only
           in t+2 (bank 2 at level 0) and is granted in t+3.
           With its previous grant in t-2, that is 5 cycles,
           and ``a_spread_pace`` fires, because port 0 did
           not reserve in t or t+1 although every bank held
           two prefetched rows. The architecture (Section
           4.4) argues that the other port offered the same
           banks reserves at most once in two cycles, which
           fails once a reservation loses its link bank. A
           request that loses its own link bank after
           reserving is late in the same way. In the full
           build the 7 ports that share the offers of port 0
           can block at most 7 of its 9 allowed banks while
           each reserves once, but 14 once each reserves
           twice. The outcome of a reservation whose request
           loses its link bank (bank left unwritten, kept, or
           returned to the match) is not given, and the
           definition of an open bank still names only
           multicast reservations.
=========  ==================================================  ==================================================  ==========================================

Two findings of moderate severity, where the documents leave a case out or
give a rule that a verifier cannot check without choosing a reading, are
listed below.

=========  ==================================================  ==================================================  ==========================================
ID         Failing case                                        Fix                                                 Covered by
=========  ==================================================  ==================================================  ==========================================
DR-38      A 9,216-byte stored multicast frame goes to all 16  Restrict the demand table to ports reading          New ``top_mc_broadcast`` (16 copies of one
           ports while their queues are empty. The spread      distinct packets and add copies of one stored       jumbo stored frame, ``a_stored_underrun``
           rule places each of its cells in one bank, and      multicast packet read in step to the table of       enabled, listed as a known failure if it
           every copy reads that same cell, so 16 reads of     uncovered cases, or stagger the copies of one       underruns).
           one bank fall due within one cell time at each      packet at their starts.
           cell of the frame, starting with the third cell at
           a lead of about 4. The read-lead section (Section
           4.9.1) bounds a crowd of stored frames at 0.40
           reads per cycle of one bank for the long frames of
           every port, which holds only when the ports read
           distinct packets, and its table of uncovered cases
           names no copies of one packet.
DR-39      Reduced build at the reset values (``PG_DT`` = 1,   State the rise as a level, within 16 cycles of any  ``top_pfc_hysteresis``. A test of a group
           ``XON_HYST`` = 32). A lossless group holds          cycle in which ``shared_used`` is at or above the   held below its point while other ports
           ``shared_used`` = 40 with the pool nearly empty,    XOFF point, whichever of the two moved.             fill the pool was not written.
           so its XOFF point is 128. Other ports then fill
           the pool to ``free`` = 78, and the point falls to
           39 while ``shared_used`` stays at 40. The
           interface specification (Section 6.3) raises XOFF
           when ``shared_used`` reaches the XOFF point, which
           can be read as the rise of ``shared_used`` only. A
           verifier cannot tell whether ``xoff_tx`` must rise
           within 16 cycles of the fall of ``free``.
=========  ==================================================  ==================================================  ==========================================

The fixes taken after the review are given in the table below.

=========  ==========================================================================  ==========================================
ID         Fix taken                                                                   Covered by
=========  ==========================================================================  ==========================================
DR-36      The spread rule of stored cells was withdrawn. Stored cells keep the rank   ``unit_distributor_least_occupied``.
           match and the least-occupied placement, and only multicast cells after the  ``top_stored_crowd`` passes on both
           first are spread. A crowd of stored frames on one bank is again a known     builds.
           fault of the design.
DR-37      Not fixed. The 4-cycle bound of a spread request holds only over cycles in  ``top_mc_spread_ready``,
           which every reservation was granted, and ``a_spread_pace`` checks it over   ``a_spread_pace``. No test of a lost
           those cycles only. A lost reservation is made again in a later cycle, and   reservation beside spread requests.
           the bank it held returns to the match.
DR-38      Not fixed. With the stored rule withdrawn the demand table left the         ``top_mc_broadcast`` and
           architecture, and copies of one multicast packet read in step are the       ``top_mc_jumbo_all`` pass. No bound
           case of six or more reads due within five cycles that Section 4.9.1 lists   covers the case.
           as not covered.
DR-39      The interface specification (Section 6.3) states the rise as a level,       ``top_pfc_hysteresis``,
           within 16 cycles of any cycle in which ``shared_used`` is at or above the   ``top_xoff_release``. No test of a point
           XOFF point.                                                                 falling below a held use.
=========  ==========================================================================  ==========================================

6 Review of the stored placement rule and the stored start
==========================================================

A review of the rule that keeps the cells of a stored packet out of the banks
of its previous cells, the stored start of 6 cells and the count per bank of
the read lead (Debrecen-TM Architecture, Sections 4.4, 4.9, 4.9.1 and 4.10,
and Interface Specification, Sections 3.4 and 4.3) reported the cases below.
It read the documents only. Three findings are of high severity, because each
ends a frame in an underrun that the interface specification does not allow.
They are listed in the table below.

=========  ==================================================  ==================================================  ==========================================
ID         Failing case                                        Fix                                                 Covered by
=========  ==================================================  ==================================================  ==========================================
DR-40      Full build at the reset values. Bank 0 is emptied   Rank each request by its own packet, not by its     New ``top_short_beside_long`` and
           far below the other banks. Ingress 0 writes into a  port. A request of a packet that has not started,   ``top_r_short_beside_long`` (the case
           paused class, at half its line rate, a stored       or of a frame that holds all its cells, is placed   above, two long frames in the reduced
           frame of 24 cells for each of ports 1 to 5 and      on a level below every read of a frame that still   build, three rounds, ``a_stored_underrun``
           then ten one-cell frames of 97 to 128 bytes for     reads, plain reads included. The count of Section   and the underrun checks of the testbench).
           each other port. Every one-cell frame lies in bank  4.9.1 then holds, because the reads at risk are
           0, and so do cells 1, 9 and 17 of each long frame,  the cells after the start of the frame being sent,
           because bank 0 stays the least occupied and the     at most one per port in any 43 cycles at one bank.
           packet history restarts at each first cell          A packet starts later when its bank is busy, which
           (architecture, Section 4.4). The class is released  costs latency only.
           on every port in one cycle, while errored two-cell
           frames on every ingress keep a walker read of bank
           0 waiting.
           The 11 short ports want about 2 reads per cycle of
           bank 0, and their FIFOs stay below ``EGR_LOW``, so
           both their requests wait there as urgent reads at
           ``held`` = 3. None of them can end a frame in an
           underrun. A long frame holds 6 cells at its start,
           so its read of cell 9 is plain and loses bank 0 to
           every urgent read until its FIFO holds 2 cells of
           arrived data. It then turns urgent at ``held`` = 2
           with about 8 cycles before the cell is needed (two
           cells less the MAC allowance), 6 of which the
           urgent lag and the data take, so it can wait about
           2 cycles. Five long frames, the due walker read
           and a due release read compete at bank 0 on that
           level, and a third of them arriving within those 2
           cycles ends a frame in an underrun. The count of
           Section 4.9.1 takes at most one read per other
           port into a wait, but first cells and reads of
           packets that cannot underrun are bounded by no
           rule, and their urgent level ranks them ahead of a
           plain read at risk. Even with long frames on every
           port, a port crossing into its next packet asks a
           bank once for the end of one packet and once for
           the start of the next, so the 15 other ports can
           bring 30 reads into a wait of a read with a lead
           of 25. Section 4.9.1 lists short packets beside a
           longer frame as not covered, while the interface
           specification (Section 4.3) allows no stored
           underrun, and long frames among short ones are
           ordinary traffic.
DR-41      ``EGR_CFG`` written as 0x20 (``EGR_LOW`` 0,         Make every read of a cut-through frame that has     New ``top_ct_low_mark`` and
           ``EGR_START`` 2), which the register map allows.    started urgent, whatever the low mark, because its  ``top_r_ct_low_mark`` (the case above at
           Bank 0 is emptied below a paused backlog, and       lead is set by its ingress and not by the FIFO      ``EGR_LOW`` 0, 1 and 2, no ingress held
           every port sends frames of 257 to 1,518 bytes at    level. Otherwise give ``EGR_LOW`` an effective      off, no flagged frame or underrun beat).
           line rate, cut through to the next port at          lowest value of 3 in the interface specification
           ``PORT_CT_START`` 2, whose cells go mostly to bank  (Section 4.3), as for the start thresholds, and
           0 as in ``urgent_crowd``. At a low mark of 0 no     state that a cut-through start above 2 needs a
           read is ever urgent, so a cut-through read with     matching low mark.
           its lead of about 4 cycles waits in the plain
           round robin of its bank behind the reads of every
           other port and every aged walker read, up to 33
           cycles, and the frame ends in an underrun although
           its ingress never stalled. The interface
           specification (Section 4.4) allows that only for a
           stalled ingress. At ``EGR_LOW`` 1 a frame turns
           urgent only with no cell arrived, and at 2 a cut-
           through frame holding its two start cells is
           plain. The read-lead section (Section 4.9.1) takes
           every cut-through read to be urgent, and the
           interface specification (Section 4.3) gives no
           lowest value of ``EGR_LOW``.
DR-42      Bank 0 is emptied below a paused backlog. Ingress   Keep the cells after the first of every packet,     New ``top_ct_paused_crowd`` and
           0 sends frames of 8 cells at line rate, cut         cut-through ones included, out of the banks of the  ``top_r_ct_paused_crowd`` (the case above,
           through to every port, into paused queues. Its      packet's previous ``S`` cells. The spreading rule   three rounds, ingress 0 never held off).
           cells come one cell time apart, so the spreading    then only orders the open banks. A cut-through
           rule never marks bank 0 when the next cell asks,    frame that is complete when its engine takes it
           and nearly every cell lands in bank 0, which the    may also be started at the stored start of Section
           rules allow because a unicast cut-through cell has  4.10.3.
           no excluded bank (architecture, Section 4.4). The
           class is released on every port in one cycle.
           Every port now reads a complete cut-through frame
           from bank 0 at a start of 2 cells with a lead of
           about 4 cycles, 16 ports in the full build, and
           the frames underrun although no ingress stalled.
           The read-lead section assumes that cut-through
           reads follow their writes, which fails for a frame
           that waits in a paused queue, behind a busy port
           or for the speed rule.
=========  ==================================================  ==================================================  ==========================================

Two findings of moderate severity, where a rule departs from the statement of
work or rests on a bound that is neither proved nor checked over every cycle,
are listed below.

=========  ==================================================  ==================================================  ==========================================
ID         Failing case                                        Fix                                                 Covered by
=========  ==================================================  ==================================================  ==========================================
DR-43      Full build, bank 9 holds 100 rows and every other   Let a withheld request take the least-occupied      None at the top level.
           bank 1,900, as in DR-36. Port 0 alone receives a    allowed open bank that the ranked grants of the     ``unit_distributor_least_occupied`` with
           stored frame of 40 cells. Its request always ranks  cycle leave, from the same bank order and its       one bank emptied below the others and one
           first and is given bank 9. Cell 0 takes it, cells   mask, or state the departure in the architecture    port writing stored frames of 40 cells
           1 to 7 find it excluded, are withheld and fall      and in the README known issues, so that the         would check the bank of every grant
           back to the offers (architecture, Section 4.4),     reference model and the occupancy unit test accept  against the least-occupied allowed bank.
           and cell 8 takes bank 9 again. Seven of every       it.
           eight cells are then placed by the offer order of
           their cycle, not in the least-occupied bank they
           may use, whenever one bank stands below the rest,
           which is the normal state after a bank drains. The
           departure from the statement of work that DR-36
           withdrew returns for stored traffic, and the
           architecture states it only as a fallback. A bank
           left at the rank of a withheld request is also
           written by no other request in that cycle.
DR-44      Reduced build, the case of DR-37 with withheld      Keep a reservation that loses its link bank into    New ``top_stored_beat_ready`` and
           stored cells in place of multicast cells: ports 0   the next cycle, as DR-37 proposed, so that a        ``top_r_stored_beat_ready`` (every ingress
           and 2 each hold a withheld stored cell whose        request reserves once per cell, and check           at one beat per cycle into an emptied
           packet's latest two cells lie in banks 0 and 1,     ``a_withheld_pace`` in every cycle.                 bank, stored, then stored, multicast and
           and a cut-through cell of port 3 wins link bank 1                                                       cut-through writers mixed,
           in the cycle after port 2 reserved. Port 2                                                              ``s_axis_tready`` high in every cycle).
           reserves again and takes the level-1 offer of port
           0, so port 0 is granted 4 cycles after its
           withhold, against the 3 that Section 4.4 gives.
           Both assertions leave out the cycles of a lost
           reservation, and the offers now carry stored
           traffic of every port, not only multicast. An
           ingress receiving one beat per cycle needs a grant
           every 4 cycles, and its staging buffer and cell
           queue hold 6 cells, so the interface specification
           (Section 3.4) rests on a bound that is neither
           proved nor checked over these cycles.
=========  ==================================================  ==================================================  ==========================================

Two new tests cover cases that the reviewed read-lead section counted as
covered. ``short_crowd`` starts stored frames of three cells on every port
with their last cells in one bank, and ``mc_broadcast`` sends stored jumbo
and 5-to-8-cell multicast frames to every port of an idle block, the case of
copies read in step (DR-38).

The stored start of 6 cells was withdrawn before it was built into the
block, because ``perf_random_mixed`` fell below its margin on the full build
and ``perf_perm_mixed`` dropped frames on the reduced build with it. The
rule of Section 4.4 was built with the start of 2, and then extended to the
cells of cut-through packets (DR-42), with a ranked cell reserving an offer
beside its rank (DR-44). The state of each finding on that RTL, seed 1, is
given in the table below.

=========  ==========================================================================  ==========================================
ID         State                                                                       Covered by
=========  ==========================================================================  ==========================================
DR-40      Open in the text. Both tests pass, because the long frames' cells are no    ``top_short_beside_long``,
           longer in one bank. No rule ranks reads that cannot underrun below those    ``top_r_short_beside_long``.
           of a frame still reading.
DR-41      Open. Both tests pass, but neither reaches the case. A stimulus that        ``top_ct_low_mark``,
           crowds cut-through reads at a low mark of 0 has not been found.             ``top_r_ct_low_mark``.
DR-42      Fixed as proposed. Both tests now fail before their release, because the    ``top_ct_paused_crowd``,
           cells of the paused cut-through frames are kept apart and only 16 (full)    ``top_r_ct_paused_crowd``.
           and 24 (reduced) of them land in bank 0, so the tests no longer reach the
           case. On the RTL before the fix the full-build test ended a frame in an
           underrun at egress 7.
DR-43      Open. A withheld cell is placed through the offers, which Section 4.4       none
           states as a departure from placement by occupancy.
DR-44      A ranked cell reserves an offer beside its rank, so a withheld cell is      ``top_stored_beat_ready``,
           granted at most 4 cycles after its port's previous grant. The cycles of a   ``top_r_stored_beat_ready``.
           lost reservation are still left out of the assertions. Both tests pass.
=========  ==========================================================================  ==========================================

``top_mc_broadcast`` and ``top_r_mc_broadcast`` pass on that RTL, and so does
``top_r_short_crowd``. ``top_short_crowd`` fails before its release, because
its probe finds none of the 128 last cells in bank 2, so the full build does
not reach the crowded case.

7 Review of the read rank, the withheld-cell fill and the stored start
=======================================================================

A review of the rank of reads by the frame they belong to, of the fill of a
withheld cell and of the stored start reported the cases below. It read the
documents only, not the RTL or the testbench, and took what the existing tests
send from the verification plan (Section 3) and the test lists. For the read
rank it read Debrecen-TM Architecture, Sections 4.9, 4.9.1 and 4.10.1, and
Interface Specification, Section 4.3, in the text that ranks every read of a
started or due frame urgent at its held level. For the fill it read
Architecture Section 4.4 in the text, committed with its RTL, that places the
first withheld cell of a cycle by occupancy. For the stored start it read
Architecture Section 4.10.3 and Interface Specification Section 4.3 in the
text that starts a stored frame of up to 3 cells only when all its cells are
held. Interface Specification, Section 3.4, and Architecture, Sections 4.6 and
4.10.2, were read as they stand, and the README known issues only where a
finding cites them. Reads are counted per bank as Section 4.9.1 counts them,
with every port at 100 Gb/s unless a case says otherwise. Five findings are of
high severity, because each ends a frame in an underrun that the interface
specification does not allow or holds a read without bound. They are listed in
the table below.

=========  ==================================================  ==================================================  ==========================================
ID         Failing case                                        Fix                                                 Covered by
=========  ==================================================  ==================================================  ==========================================
DR-45      Full build at the reset values (``EGR_CFG`` 0x23).  Rank a read of a packet that has not started, made  None. ``top_short_beside_long`` keeps the
           Bank 0 is emptied below a paused backlog, and       urgent by a low FIFO or ``port_urgent``, on a       one-cell reads in bank 0 but has no
           paused class 6 holds a stored frame of 24 cells     level of its own below urgent ``held`` = 3 and      aligned starts of long frames. New
           for each of ports 1 to 6 and ten one-cell frames    above the aged walker, so that a read of a started  ``top_start_beside_short`` and
           for each of ports 0 and 7 to 15. The one-cell       or due frame never waits for an uncounted read.     ``top_r_start_beside_short`` (the case
           frames lie in bank 0. Cells 0 to 2 of the six long  The count of Section 4.9.1 then holds with the      above, with a probe for the placement,
           frames lie outside bank 0, no bank holding the      leads at the request. The interface specification   ``EGR_LOW`` 3 and 0).
           same cell index of two of them, and cell 3 of each  (Section 4.3) then places the reads of a port that
           lies in bank 0, placements the distributor allows.  has run dry behind every read of a started frame
           An ingress sends errored two-cell frames into bank  and ahead of plain reads.
           0, so a walker read of bank 0 can fall due in the
           window. The class is released on every port in one
           cycle. The six long frames read their first cells
           in parallel and start in one cycle s. Their reads
           of cell 3 are requested at about s + 2 at
           ``held`` = 3 and must be granted by about s + 9.
           The ten short ports keep 20 reads of packets that
           have not started at bank 0, urgent at ``held`` = 3
           because their FIFOs are below ``EGR_LOW``, level
           with the long reads. With the bank's pointer at
           port 7 they take bank 0 until the long frames rise
           to ``held`` = 2 at about s + 5. The six reads, and
           the due walker read, then need 6 or 7 cycles
           against a lead of about 4.4, so one long frame
           underruns, two with the due walker read. Without
           the short reads the six are granted from s + 2,
           all in time. The same holds at ``EGR_LOW`` 0 with
           the short ports below their minimum rate, and at
           every stored start below 8, because the round
           robin at ``held`` = 3 can hold a read 2P - 1 = 31
           cycles, more than five cell times, so a larger
           stored start does not help. Section 4.9.1 counts a
           read that has waited at ``held`` = 3 from the
           cycle it rises to ``held`` = 2, so reads it does
           not count decide which counted reads meet there.
           The six fit the budget at their leads at the
           request (about 7) and fail it after the delay. The
           interface specification (Section 4.3) says
           ``EGR_LOW`` changes the rank of no read that can
           end a frame in an underrun, while this case fails
           at the reset mark and passes at 0.
DR-46      Full build at the reset values, every port at 100   Keep the cut-through writes of a bank 2 cycles      None. ``top_ct_short_tails`` writes short
           Gb/s. Bank 0 is emptied below a paused backlog,     apart on every path. A cut-through request is not   last cells into one bank, but no test
           and every ingress sends cut-through frames of 513   offered a bank that a cut-through cell is filled    counts cut-through writes of one bank in
           to 768 bytes at line rate to the next port, so      into or granted by reservation in that cycle, and   consecutive cycles. New
           that cell 4 is full in some frames and a short      a bank that a cut-through request reserves leaves   ``unit_distributor_ct_reserve``
           last cell in others. Cell 3 of five frames is       the rank match of that cycle. Both come from flops  (cut-through reservations beside ranked
           written to bank 0 in cycles t to t + 4: at t by     and the offers, not from the request ranks.         cut-through grants, the gap between writes
           rank, and at t + 1 to t + 4 by the reservations of  Otherwise state in Section 4.9.1 that reservations  of one bank checked) and
           withheld cells that were not the first withheld     can write one bank in consecutive cycles and list   ``top_ct_reserve_crowd``.
           cell of their cycle, each made in the cycle before  the case as not covered.
           with bank 0 as the lowest allowed offer of its
           port. Section 4.4 lets a request reserve its offer
           whenever the bank is allowed, holds two prefetched
           rows and is not taken at a lower level. The offers
           never read the cut-through flops of the spreading
           rule, which only the ranks and the new fill
           follow, and nothing stops a bank that a
           reservation writes in a cycle from being reserved
           again in that cycle. Bank 0 keeps its 4 prefetched
           rows, because it is refilled in every cycle in
           which it is written. The cells 4 of the five
           frames, two full and three short last cells,
           commit 6, 5, 4, 3 and 2 cycles after the five
           writes, so five reads at ``held`` 1 or 2 become
           ready at t + 6. With the due walker read the last
           waits 5 cycles against a lead of about 4, and that
           frame ends with the underrun beat although no
           ingress stalled. Section 4.9.1 counts at most
           three such reads, because it takes the cut-through
           cells of one bank to be written at least 2 cycles
           apart while another bank is open, and lists
           consecutive writes only when no other bank is
           open.
DR-47      Full build, ``EGR_CFG`` 0x20 (``EGR_LOW`` 0,        Make a read of a packet that has not started        None. ``top_ct_low_mark`` runs ``EGR_LOW``
           ``EGR_START`` 2), which the register map allows.    urgent, on the level proposed in DR-45, while its   0 without minimum shapers. New
           ``PORT_MIN_RATE`` of ports 7 to 15 is set to 80     port sends no frame and its FIFO holds no arrived   ``top_low_mark_min_rate`` (the case above,
           Gb/s (about 18.8 bytes per cycle). Bank 0 is        cell, whatever ``EGR_LOW``. Its wait is then        every frame of port 1 sent within a
           emptied below a paused backlog, and paused class 6  bounded by the round robin of that level, 2P - 1    bound).
           holds 200 one-cell frames for each of ports 7 to    picks. Otherwise give a plain request an age flag
           15, all in bank 0. Paused class 5 holds one         after 32 cycles, as the walker has, and state the
           one-cell frame in bank 0 for port 1, which has no   bound.
           minimum. Both classes are released. Ports 7 to 15
           share bank 0 at about 61 Gb/s each, below their
           minimum, so ``port_urgent`` stays high and their
           reads are urgent at ``held`` = 3, up to 18 at bank
           0 in every cycle. Port 1 sends no frame, so its
           read belongs to a packet that has not started, and
           at ``EGR_LOW`` 0 it stays plain (Section 4.10.1).
           A plain read takes a bank only in a cycle with no
           urgent request, and bank 0 has none for about
           1,800 cycles, and never while ingress ports keep
           writing one-cell frames for ports 7 to 15 into
           bank 0 at one per cycle. Port 1 sends nothing.
           Section 4.9 gives a plain request no bound while
           urgent ones compete, and the interface
           specification (Section 4.3) allows ``EGR_LOW`` 0
           and says that a plain read only loses latency.
DR-51      Full build at the reset values (``EGR_START`` 2),   Raise the reset ``EGR_START`` to 3, which gives     None. ``top_start_walker`` builds five
           with stored frames of 1 to 3 cells started whole.   the third cell of a stored start a lead of about 9  stored starts beside the due walker read
           Paused class 6 holds a stored frame of four cells   (Section 4.9.1) and covers about eight aligned      and passes, so its starts do not meet in
           (385 to 512 bytes) for each of ports 1 to 6. Cells  starts beside the due walker read, with DR-45       one window. New
           0 and 1 of the six frames lie outside bank 2, no    fixed so that the reads after the start are not     ``top_short_spread_crowd_4``
           bank holding the same cell index of two of them,    held at ``held`` = 3. A start of 5, which would     (``short_spread_crowd`` with frames of
           and cell 2 of each lies in bank 2, placements the   cover 16, costs throughput after short frames       four cells) and ``top_start_crowd_4`` (the
           distributor allows. Errored two-cell frames keep a  (Section 4.10.3). Then state in the interface       case above, with a probe for the
           walker read of bank 2 waiting. The class is         specification (Section 4.3) the placements beyond   placement).
           released on every port in one cycle. The six        that under which a stored frame of 4 cells or more
           frames start in one cycle at 2 cells, and their     can underrun, as DR-32 proposed, and keep
           reads of cell 2 are due at ``held`` = 2 from about  ``a_stored_underrun`` only in tests within them.
           a cycle before the start, with a lead of about 4.
           With the due walker read the last of them waits 6
           cycles, and one or two frames end in an underrun,
           which ``a_stored_underrun`` reports. The new text
           of Section 4.10.3 takes only frames of up to 3
           cells out of the budget and keeps the reset
           ``EGR_START`` of 2, and Section 4.9.1 lists this
           case as not covered, while the interface
           specification (Section 4.3) still says that no
           store-and-forward frame ends in an underrun while
           the MAC keeps to its rule. The same crowd also
           forms from the placement rules alone: a port
           writing alone places cell k of every frame in bank
           k when banks 0 to 3 are emptied equally (DR-49),
           as ``short_spread_crowd`` builds it for frames of
           three cells.
DR-53      Full build at the reset values (``PORT_CT_START``   Start a cut-through frame of up to 3 cells whole    ``top_ct_paused_spread_crowd`` fails at
           2). Banks 0 to 2 are emptied equally below a        when it is complete as its engine takes it, as      its probe on this tree (6 to 9 of 32 third
           paused backlog. Ingress 0 sends at line rate, into  stored frames of up to 3 cells now start, or start  cells in one bank) and may reach the crowd
           paused class 6, cut-through frames of exactly       every complete cut-through frame at the stored      with the fill. New
           three cells (257 to 384 bytes) to every port,       start of Section 4.10.3, as DR-42 proposed. A       ``top_ct_short_spread_crowd``
           eight per port, as ``short_spread_crowd`` does      frame still being written keeps its cut-through     (``short_spread_crowd`` with cut-through
           with stored frames. Its cells come one cell time    start.                                              frames of three cells, ingress 0 never
           apart, so the spreading rule never marks a bank                                                         held off).
           when the next cell asks, and writing alone it
           places cell k of every frame in bank k through the
           fill (DR-49), so all 128 last cells lie in bank 2.
           Class 6 is released on every port in one cycle
           beside errored two-cell frames in bank 2. Every
           frame is complete and starts at 2 cells, and its
           last read follows the start with a lead of about
           4, so bank 2 is asked for one read per port per
           16.4 cycles, 0.98 per cycle and more than one with
           the due walker read. This is the case that the new
           Section 4.10.3 gives for starting stored frames of
           up to 3 cells whole, and that ended stored frames
           of ``short_spread_crowd`` in an underrun on seeds
           2 and 3 before that start. A cut-through frame
           that waits in a paused queue is read like a stored
           frame (Section 4.4) but keeps ``min(cells,
           PORT_CT_START)``, so predicted: a cut-through
           frame ends in an underrun with its ingress never
           stalled, which the interface specification
           (Section 4.4) does not allow.
=========  ==================================================  ==================================================  ==========================================

Four findings of moderate severity, where a rule is left open, a stated
departure from the statement of work remains or a latency or throughput target
is put at risk, are listed below.

=========  ==================================================  ==================================================  ==========================================
ID         Failing case                                        Fix                                                 Covered by
=========  ==================================================  ==================================================  ==========================================
DR-48      Port 3 sends a cut-through frame carried by         State that a port keeps the request at the lower    ``unit_read_sched_urgent_turn`` checks the
           request 1, whose last read waits for bank 2 at      ``held`` level, and the request with the turn only  turn at one level only. New
           ``held`` = 1, while request 0 asks bank 5 for the   when both are at one urgent ``held`` level or both  ``unit_read_sched_port_levels``.
           first cell of the next packet, urgent at            plain. Check it in the read-scheduler proof with
           ``held`` = 3 because the FIFO is below              the two levels of a port left free.
           ``EGR_LOW``. Request 0 has the turn, because it
           was not granted while request 1 waited. Banks 2
           and 5 pick port 3 in one cycle. Section 4.9 keeps
           the urgent request over a plain one and the
           request with the turn when both are at the same
           level. The new text of Section 4.10.1 says only
           that the read of the frame being sent never ranks
           below the other request, which does not decide a
           port conflict. If the turn decides, the frame's
           read loses the cycle and bank 2 stays idle. In the
           case of three cut-through reads ready at once
           beside the due walker read (margin 1), two such
           conflicts in bank 2 in successive picks make the
           last read wait 5 cycles against about 4.
DR-49      Full build, bank 9 holds 100 rows, bank 10 holds    State the departure for the second and later        ``top_least_occupied_stored`` and
           500 and every other bank 1,900. Ports 0 and 1 each  withheld cells of a cycle in Section 4.4 and the    ``unit_distributor_least_occupied`` reach
           receive a stored 40-cell frame at one beat per      README known issues, with the share of cells it     it if two writers overlap.
           cycle, first beats in one cycle. The first cell of  moves on ``perf_random_mixed``, and let the
           port 0 takes bank 9 and that of port 1 bank 10. In  reference model and the occupancy tests accept a
           the request cycle of their second cells, with port  withheld cell that is not the first of its cycle.
           0 first in port order, both are withheld, port 0
           at rank 0 (bank 9 excluded) and port 1 at rank 1
           (bank 10 excluded). In the next cycle only the
           first of them in port order is filled, and the
           other takes its reservation, the first allowed
           bank in the offer order of its cycle. That is a
           bank of 1,900 rows whenever the order puts one
           ahead of banks 9 and 10, while bank 9 or 10 is the
           least-occupied bank it may use. With two or more
           writers most withheld cells are still placed by
           the offers. The statement of work places every
           cell in the least-occupied bank free in its cycle,
           and the README known issues (item 18) and DR-43
           describe the departure as it was before the fill.
DR-50      Full build at the reset values. Ports 1 to 15       Measure the spread of ``ct_latency`` with the new   ``top_ct_latency`` (random 90% load,
           carry 90% load of stored frames of 24 cells, each   rank and state the latency bound with the reads of  seldom aligned).
           with every eighth cell in bank 0, and reach that    started frames ahead of a start, or rank the start
           bank at ``held`` = 3 in the same few cycles. Idle   reads of an idle port ahead of reads holding 3
           port 0 takes a cut-through frame whose cell 0 lies  cells or more.
           in bank 0. Its first reads belong to a packet that
           has not started and are urgent at ``held`` = 3,
           because its FIFO is empty. Before the change the
           reads of ports holding 3 cells or more were plain
           at the reset mark and port 0 went first. Now they
           are urgent at the same level, and the round robin
           can put up to 15 of them ahead of each of the two
           start reads of port 0, about 30 cycles against the
           first-beat latency of at most 48 cycles with a
           spread of at most 4 that the interface
           specification (Section 4.4) gives at 90% load. The
           fix of DR-45 lowers these reads further.
DR-52      Full build at the reset values, with stored frames  Measure the rate of back-to-back frames of 3 cells  None. New ``top_perf_perm_three_cells``
           of 1 to 3 cells started whole. Port 0 sends stored  beside long frames with the read rank and the       (permutation rounds of 257 to 384-byte
           frames of 257 to 384 bytes back to back at line     whole start in one tree. If it falls below line     stored frames beside ports draining long
           rate, while ports 1 to 15 send long stored frames   rate, let the reads of the next packet turn urgent  frames from the same banks, rate checked
           at line rate whose reads fall in the same banks.    at ``held`` = 3 once the frame being sent holds     as in ``perf_perm_mixed``).
           The reads of the next frame of port 0 are plain     fewer than 3 cells, which the fix of DR-45 must
           whenever its FIFO holds 3 cells of arrived data,    then rank and count, because the two pull in
           which it does in the first cell time of each frame  opposite directions.
           and again once the next frame's first cell has
           arrived. Every read of the long frames is now
           urgent, at ``held`` = 3, so each plain read of
           port 0 waits until no read of a started frame asks
           its bank, where before both were plain and shared
           the round robin. The next frame holds its three
           cells about 15 cycles after the last read of the
           frame being sent, while that frame ends about 19
           cycles after the read, so more than about 4 cycles
           of wait over the three plain reads leaves an idle
           gap on ``m_axis``. Predicted: port 0 below line
           rate with frames of 3 cells, which no performance
           test measures, because the mixed profile has no
           frames of 3 or 4 cells.
=========  ==================================================  ==================================================  ==========================================

The fill changes what two existing tests reach. A port writing alone now
places cell ``k`` of every three-cell frame in bank ``k`` when banks 0 to 2
are emptied equally, which is the placement that ``short_crowd`` probes for
and that the full build did not reach. ``top_short_crowd`` should therefore
pass its probe and reach the crowded case, and its entry in the known
failures no longer holds for the reason given. ``top_least_occupied_stored``
should find fewer cells placed elsewhere, all of them withheld in a cycle with
an earlier withheld cell (DR-49).

The fill was then built in a different form, because the one reviewed here
missed the cycle. A waiting stored or cut-through cell reserves the
least-occupied bank it may use from flops and is granted it in the next
cycle, unless that bank was another port's offer or a waiting port ahead
wanted it (Debrecen-TM Architecture, Section 4.4). The findings were then
taken up as follows. A read of a packet that has not started is ranked on a
Start level of its own, below every read of a started or due frame and above
the aged walker, while its port's FIFO is below ``EGR_LOW``, ``port_urgent``
is high or the port is idle with no arrived cell, and plain otherwise
(Architecture, Sections 4.9 and 4.10.1). A port whose two requests are picked
by two banks keeps the one at the higher level. The reset ``EGR_START`` is 3.
A cut-through frame of up to 3 cells starts whole when its ingress has begun
a later packet by the time its engine takes it, because starting every
complete short cut-through frame whole spread ``ct_latency`` to 5 cycles on
the reduced build (Architecture, Section 4.10.3). A cut-through reservation
is kept off the banks that cut-through reservations claim, and one whose
bank a ranked cut-through cell took in the cycle it was made is held for one
cycle (Architecture, Section 4.4). The state of each finding is given in the
table below, with results of seed 1 unless named.

=========  ==========================================================================  ==========================================
ID         State                                                                       Covered by
=========  ==========================================================================  ==========================================
DR-43      Fixed. Every cell of the 40-cell frames is placed in the least-occupied     ``top_least_occupied_stored``,
           bank it may use, seeds 1 to 3 on both builds.                               ``top_r_least_occupied_stored``
DR-45      Fixed. On the RTL before the Start level a long frame of port 6             ``top_start_beside_short``,
           underran in round 2 at ``EGR_LOW`` 3 and in round 0 at ``EGR_LOW`` 0.       ``top_start_beside_short_low0``,
           Now no frame underruns in three rounds at either mark, with the             ``top_r_start_beside_short``
           placement probed in every round.
DR-46      Fixed while every bank holds a prefetched row. On the RTL before, one bank  ``top_ct_reserve_crowd``,
           took cut-through cells in up to 5 consecutive cycles (187 such cells,       ``top_r_ct_reserve_crowd``,
           full build), and now in none. A ranked cell can still follow one in the     ``unit_distributor_ct_reserve``
           previous cycle while a bank lacks a prefetched row, which Architecture
           Section 4.9.1 lists as not covered.
DR-47      Fixed. The idle port's read waited 288 cycles before against a bound of     ``top_low_mark_min_rate``,
           33, and now waits at most 9 (full) and 1 (reduced, bound 9).                ``top_r_low_mark_min_rate``
DR-48      Fixed. The port keeps its request at the higher level, proved at 4 ports.   ``unit_read_sched_port_levels``,
                                                                                       read-scheduler proofs
DR-49      Stated in Section 4.4. With two writers 72 of 240 cells of the full build   ``top_r_least_occupied_two``,
           and 13 of 240 of the reduced build went elsewhere than the least-occupied   ``top_least_occupied_two``
           allowed bank, each by the stated departure, most of them withheld beside
           the other writer at the offers.
DR-50      ``ct_latency`` gives at most 38 cycles, spread 2 (39 and 3 reduced).        ``top_ct_latency``, ``top_r_ct_latency``,
           ``top_start_latency_crowd`` does not reach its crowd (at most 2 other       ``top_start_latency_crowd``
           bank 0 requests met a probe read) and fails, so the finding is not
           measured in the case it describes.
DR-51      Reset ``EGR_START`` 3. The aligned 4-cell starts pass, without a probe      ``top_start_crowd_4``,
           that the walker read of the bank was due at the release.                    ``top_short_spread_crowd_4``
DR-52      Measured: port 0 at 99.996% (full) and 99.998% (reduced) against a margin   ``top_perf_perm_three_cells``,
           of 99.967%.                                                                 ``top_r_perf_perm_three_cells``
DR-53      Fixed for every frame that its ingress follows with another. A last         ``top_ct_short_spread_crowd``,
           short frame of an ingress keeps its cut-through start and is listed in      ``top_r_ct_short_spread_crowd``
           Architecture Section 4.9.1 as not covered. The crowd test passes with
           128 of 128 last cells in bank 2.
=========  ==========================================================================  ==========================================

8 Review of the read lead at every port speed and of the walker lanes
=====================================================================

A review of the read lead at every port speed, of the walker's job lanes and
of the write wait of withheld cut-through cells was made on the documents of
this tree after the changes of Section 7. It read the Interface
Specification, Debrecen-TM Architecture Sections 4.4, 4.6, 4.9, 4.9.1 and
4.10, the earlier sections of this review and the README known issues, and
not the RTL or the testbench. Each case below was predicted from the text and
checked against the placement, start, rank and walker rules before any
test of it was written. Three findings are of high severity, because each ends a frame in
an underrun or holds ``s_axis_tready`` low where the interface specification
does not allow it. They are listed in the table below.

=========  ==================================================  ==================================================  ==========================================
ID         Failing case                                        Fix                                                 Covered by
=========  ==================================================  ==================================================  ==========================================
DR-54      Any build at the reset values. Ports 0 and 1 run    Start a cut-through frame that is still being       ``top_ct_early_head``,
           at 25 Gb/s (``PORT_CFG`` code 2, 5.46 cycles a      written no earlier than a frame whose beats keep    ``top_r_ct_early_head``
           beat) and bit 1 of ``PORT_CT[0]`` is set. Ingress   to the egress port's line rate could start,
           0 sends a 1,518-byte frame to an idle port 1,       floor((4S + 3) B) + 12 cycles after its first beat
           beats 0 to 11 in consecutive cycles from t0 and     (Interface Specification, Section 4.3). The
           beat n from 12 on at t0 + floor(5.46 n), so that    ingress adds the age of its packet since the grant
           no beat arrives later than the line rate allows     of its first cell to its progress, and the egress
           counted from the first beat (Interface              compares it with a gate per port speed and start,
           Specification, Section 4.4). Cell 2 is written at   less the 11 cycles that at least pass from the
           about t0 + 13, so the frame starts at about t0 +    first beat to that grant (Architecture, Section
           30 with cells 0 and 1 held. The MAC, with a full    4.10.3).
           credit bucket, needs beat 8 at about t0 + 68,
           while cell 2 can be read only once cell 3 is
           written at about t0 + 83. The copy ends in an
           underrun after 288 bytes. At 10 Gb/s the same
           frame misses by about 60 cycles, and at 100 Gb/s a
           head sent at one beat per cycle takes about 1.5
           cycles off the lead of Architecture Section 4.9.1.
DR-55      Full build at the reset values. Bank 0 is emptied   Give every port source of a lane a chain and a job  ``top_walk_lane_block``,
           and a paused class holds 200 one-cell frames in     entry of its own, or give release jobs lanes of     ``top_r_walk_lane_block`` (both fail and
           bank 0 for each of nine egress ports. When it is    their own, so that a port waits only for reads of   are listed)
           released, bank 0 serves Start-level reads in        its own cells (Architecture, Section 4.6).
           almost every cycle for about 1,800 cycles, and its
           walker slot is granted only when due, once in 33
           cycles. Ingresses 8 and 12 send errored two-cell
           frames at line rate whose cells fall into bank 0,
           which fills the 8 chains and the 8-entry job FIFO
           of walker lane 0. Ingress 4, also of lane 0, then
           sends errored two-cell frames whose cells lie in
           banks that no egress port reads. Its chain jobs
           wait for the lane, its walk FIFO fills and
           ``s_axis_tready[4]`` falls for several hundred
           cycles, although no job of port 4 waits for a bank
           read of its own cells (Interface Specification,
           Section 3.4).
DR-56      Full build at the reset values, every port at 100   Count the write wait of a withheld and held cell    ``top_ct_write_wait_crowd``,
           Gb/s. Cell k of several cut-through frames lies in  in the read lead of Architecture Section 4.9.1,     ``top_r_ct_write_wait_crowd``
           bank 0, written at t, t + 2 and t + 4 (DR-34).      for example by starting a cut-through frame still
           Cell k + 1 of frame X is withheld in its first      being written only once S + 2 cells are written,
           request cycle r, its reservation is made at r + 1   or by holding the ranked cut-through cell instead
           and held for a cycle because a ranked cut-through   of the reservation.
           cell took that bank (DR-46), and it is granted at
           r + 3. The read of cell k of X then has a lead of
           about 1 cycle against about 4. With a second frame
           of the crowd in the same state and a due walker
           read of bank 0, the second of the two waits 2
           cycles and underruns while no ingress stalled.
=========  ==================================================  ==================================================  ==========================================

DR-54 is fixed. ``ct_early_head`` ended every frame with an early head at 25
and 10 Gb/s in an underrun before the fix (5 to 10 of 10 at 50 Gb/s, none at
100 Gb/s, seeds 1 and 2 on both builds), and none after it. The gate delays a
frame whose beats keep to the line rate by up to 7 cycles at 25 Gb/s and 31
cycles at 10 Gb/s, because its first grant comes later than the 11 cycles the
gate assumes, and leaves 100 and 50 Gb/s unchanged. DR-55 is fixed. Before
the fix ``walk_lane_block`` held ``s_axis_tready[4]`` low for about 1,100 of
1,290 cycles on the full build and ``s_axis_tready[0]`` for about 180 of 335
on the reduced build, while none of that port's cells lay in a bank that an
egress port reads. Every job source now owns its walker chains
(Architecture, Section 4.6), and the test holds ``s_axis_tready`` high on
both builds. The change was reviewed again from the documents (Section 9). DR-56 was not reproduced.
``ct_write_wait_crowd`` reaches the crowd with a late next cell 34 to 53 times
on full seeds 1 to 3 on the RTL before DR-54 was fixed, and the smallest read
lead it measures there is 7 cycles, with no underrun, so the case the review
predicted has not been shown.

The review also found that the first-beat latency of Interface
Specification Section 4.4 cannot be met below 100 Gb/s, because at 25 Gb/s
the third cell of a frame arrives about 60 cycles after its first beat. The
bound is a target of a 100 Gb/s switch, so Section 4.4 now states it for
ingress and egress ports at 100 Gb/s.

9 Review of the walker job sources
==================================

A review of the job handling of the free walker was made on the documents of
this tree after the change that gives every ingress port 7 chains and every
bank 2, with walker pointers returned per bank. It read Interface
Specification Sections 3, 4.3 and 4.4, Debrecen-TM Architecture Sections 3,
4.1, 4.2.1, 4.4, 4.6, 4.9, 4.9.1, 4.10, 6.3 and 8.2, the earlier sections of
this review and the last three revisions of the architecture, and not the RTL
or the testbench. The case of DR-55 is mended in the text, because ingress 4
now waits only for its own chains, whose cells lie in banks that no egress
port reads. No traffic within the rule of Interface Specification Section 3.4
was found that lowers ``s_axis_tready`` while no chain of the port waits for a
bank read. The decision delay of a short frame and the 2-cycle grant spacing
delay the hand-over of the later, shorter jobs of a falling series, so they
lengthen the series rather than shorten it (DR-59). Admission decides at the
first beat and never ends a frame midway. A frame cut at its reservation hands
over its job with its last written cell, and its tail only widens the gap to
the next job. A cut-through frame ended errored leaves no walk job, and an
errored stored multicast frame is a discard job of its port like a unicast
one. The release queues and the release FIFOs of the reference counts hold
release jobs only, so no ingress waits on them, and the walker bound of
Section 4.9 still applies to one slot per bank, so Section 4.9.1 still counts
one due walker read per bank in 33 cycles. A held release never ends a frame
in an underrun, because an engine waits for its report only before it takes
its next packet. The chain counts of both builds, the 32 release chains of
Section 6.3, the tag 0 of walker reads and the budgets of Section 8.2 for the
ready outputs of the link memory agree across the Interface Specification, the
Architecture and the verification plan.

No finding is of high severity. Four findings of moderate severity, where a
stated rule does not hold or a throughput target is put at risk, are listed in
the table below. Lossless classes on the egress ports named in DR-57 and DR-58
slow or stop with those ports and raise XOFF for as long as they are held, but
lose no frame.

=========  ==================================================  ==================================================  ==========================================
ID         Failing case                                        Fix                                                 Covered by
=========  ==================================================  ==================================================  ==========================================
DR-57      Full build at the reset values, stored frames.      Let a release job take any idle chain of a pool     ``unit_free_walker_release_pool``
           Bank 0 is emptied below a paused backlog of about   shared by the banks, for example the 32 release     (unit level only)
           500 cells in every other bank. Ingresses 0 to 3     chains with a round robin over the banks' offers,
           send 1,024-byte multicast frames (8 cells) to two   and keep the 7 chains of every port its own, so
           ports each, 4 and 5, 6 and 7, 8 and 9, 10 and 11,   that the pool never holds an ingress.
           with the first beat of ingress p in cycles 48k +    ``rel_ready`` then follows that round robin, and
           p, below line rate. Cells after the first of a      its budget in Section 8.2 must be checked again.
           multicast packet are not ranked and the first       Otherwise state in Sections 4.6 and 6.3 that the
           cells of the four ingresses request in different    packets whose heads lie in one bank are released
           cycles, so every head is the only ranked request    at no more than 0.5 cells per cycle, and list the
           of its cycle and takes bank 0 as the                case as not covered.
           least-occupied open bank, and cells 1 to 7 avoid
           it (Architecture Section 4.4). Every release job
           then belongs to bank 0, 0.083 per cycle, and each
           holds one of its 2 chains for about 31 cycles, so
           they free 0.065 per cycle with every read granted
           at once. The release FIFO of bank 0 in the
           reference counts fills within a few hundred cycles
           and its decrements stop, so every completion of
           ports 4 to 11 waits behind one of bank 0. Their
           engines take no new packet until their reports
           move, and each port sends about one copy in 62
           cycles against one in 48 offered. Predicted: the
           eight ports at about three quarters of the offered
           rate, their queues full and copies dropped at
           admission, where the ideal output-queued switch
           sends every frame. Section 6.3 requires the walker
           to free up to 5 cells per cycle, and Section 4.6
           finds 2 chains per bank enough only for heads
           spread evenly over the banks, while the first
           cells of packets have no excluded bank and gather
           in the emptiest.
DR-58      Full build at the reset values. As in DR-55, bank   Refill each bank slot round robin over the sources  ``unit_free_walker_slot_fair``
           0 serves Start-level reads in almost every cycle    first and then over the chains of the chosen        (unit level only)
           for about 1,800 cycles, and its walker slot is      source, so that every source with a chain waiting
           granted only when due, once in 33 cycles.           at a bank gets one of every 32 walker grants of
           Ingresses 8 and 12 send errored two-cell frames at  that bank, at least one in about 1,060 cycles
           line rate with a cell of each in bank 0, so up to   while port reads hold the bank. State that bound
           14 of their chains wait at the slot of bank 0 and   in Section 4.6 and in Interface Specification
           their walk FIFOs keep them there. Ingress 1 sends   Section 3.4, and say there that chain reads of
           a two-cell multicast frame to ports 2 and 3,        other ports can go ahead of a port's chain read.
           outside the nine draining ports, every 100 cycles,
           with its head in bank 5 and its second cell in
           bank 0, placements the distributor allows. The
           slot is refilled round robin over all chains whose
           current cell lies in the bank (Architecture
           Section 4.6), so a release chain of bank 5 gets
           one grant in 16 and waits about 530 cycles for its
           cell in bank 0. Both chains of bank 5 wait so, its
           release FIFO fills, and the completions of ports 2
           and 3 stop behind one of bank 5. Predicted: ports
           2 and 3 send about two frames in 530 cycles,
           unicast included, for as long as bank 0 stays
           busy. In the same way an ingress whose chain cells
           lie in bank 0 has each of them read about once in
           530 cycles instead of 33. Section 4.6 states that
           a source's chains wait only for the slots of its
           own cells, whose grants the read scheduler bounds,
           and Interface Specification Section 3.4 names only
           urgent egress reads as going ahead of a chain
           read, for up to 32 cycles at a time, while here
           the discard reads of other ports go ahead for
           hundreds of cycles.
DR-59      Any build, one ingress at one beat per cycle. An    Give the spacing in Section 4.6 from the last       ``top_walk_source_lengths``,
           errored 129-byte frame (5 beats, 2 cells) arrives   beats of the jobs and the range of the lag from     ``top_r_walk_source_lengths``
           from t and an errored 513-byte frame (17 beats, 5   the last beat to the hand-over, and derive the
           cells) from t + 5, with decisions at t + 7 and t +  number of running jobs from them. State the lag of
           12 (Architecture Section 3). The cells of the       the write-grant waits of Section 4.4 that the 7
           short frame wait for its decision, so its last      chains and the 2 entries of the walk FIFO cover.
           cell is granted at about t + 13. The beats of the
           long frame staged meanwhile drain two per cycle,
           and its last cell is granted at about t + 25. The
           jobs are handed over 12 cycles apart, against at
           least 4n - 3 = 17 in Section 4.6, from which the
           count of at most 7 running jobs is built.
           Predicted: nothing fails in this case, because the
           late hand-over is the earlier one, but a checker
           of the stated spacing fails on it. Counted from
           the last beats, which are at least 4n - 3 cycles
           apart, a job is handed over from about 3 cycles
           after its last beat, when its first cell was
           granted before that beat, to about 10 for a
           two-cell frame, so the short later jobs of a
           falling series come late and 7 jobs at once need a
           longer series than 2, 2, 3, 6, 11, 21 and 41
           cells. An eighth needs every earlier hand-over to
           lag its last beat by a few cycles more than the
           last one's, which only write-grant waits (Section
           4.4) can add, and the walk FIFO then holds it.
DR-60      Any build. Six chains of ingress 4 wait for bank 0  Allow the fall in Interface Specification Section   No test checks the new condition
           while Start-level reads hold it, as in DR-58, and   3.4 only while the port's walk FIFO holds two
           its seventh chain walks errored 129-byte frames     chain jobs and a chain of the port waits for such
           (two cells) in unread banks that arrive at line     a bank read, every other chain of the port being
           rate, one job in 6.35 cycles against one freed in   busy with its own jobs, and state the same
           7 cycles by one chain. The walk FIFO gains a job    condition in Architecture Section 4.6.
           about every 70 cycles and fills, and
           ``s_axis_tready[4]`` falls while the first job of
           the FIFO waits for a chain and the seventh chain
           runs without a wait. Interface Specification
           Section 3.4 allows the fall only while the first
           of two waiting chain jobs waits for a bank read,
           which no waiting job of the new walker does,
           because jobs wait for chains and only chains wait
           for reads. Architecture Section 4.6 allows it
           while the port's chains wait for bank reads of its
           own cells. Predicted: every such fall breaks a
           check built on the interface text, and this one
           also breaks a check built on the architecture
           text, because one chain does not wait.
=========  ==================================================  ==================================================  ==========================================

Architecture Section 4.6 said that the walker has no arbitration between
sources, which the round robin of its bank slots contradicts. It now says that
jobs are taken without a queue and without arbitration between sources.

All four are fixed. A bank's release job that finds its own 2 chains busy
takes a chain of a pool of one per bank, so one bank's release jobs can hold
18 chains while every other bank keeps its own 2 (DR-57). Each bank slot is
refilled round robin over the chain owners (ports, banks and the pool) and
then over the chains of the chosen owner, so an owner waits at most 32 refills
of other owners in the full build (DR-58). Architecture Section 4.6 gives the
spacing of jobs from the last beats of their frames with the lag to the
hand-over (DR-59), and Interface Specification Section 3.4 allows the fall of
``s_axis_tready`` only while the walk FIFO holds two chain jobs and a chain
of the port waits for a bank read of its own cells (DR-60). The pool and the
owner round robin are checked by unit tests only. No top-level test gathers
release heads in one bank as DR-57 describes.
