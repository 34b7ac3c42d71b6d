=========================================
Debrecen-TM Design Review
=========================================

1 Findings
==========

The architecture was reviewed before design work by reviews that had only the
requirements and the architecture. Each finding below was shown with a concrete case
and fixed in the architecture before the RTL was written. The column "Covered
by" names the test that covers the fix, as a ``make test`` test name, or says
that the feature is not built yet. Findings whose test cannot run yet are also
in the known-issues list of the README.

The findings of the first review are listed in the table below. All are of
high severity, because each loses lossless frames, corrupts the buffer or
misses a throughput target.

======  ==================================================  ==================================================  ==========================================
ID      Failing case                                        Fix                                                 Covered by
======  ==================================================  ==================================================  ==========================================
DR-1    A port follows a cell chain one cell per 7 cycles,  The next-cell pointer returns on its own path 2     ``top_perf_jumbo`` (9,216-byte frames at
        78 Gb/s, so a 1,500-byte cut-through frame runs     cycles after the bank read. The loop from grant to  100 Gb/s on all ports). The cut-through
        dry and a jumbo frame takes 497 cycles against      grant is 4 cycles, and a read is urgent when the    part is not built yet.
        394 on the wire.                                    egress FIFO is low.
DR-2    A lossless group whose XOFF threshold lies above    A lossless frame that fits neither minimum nor      Not built yet (priority flow control).
        its dynamic threshold is dropped with its headroom  shared space goes to headroom and sets XOFF in the
        empty.                                              same decision.
DR-3    Headroom sized from 64-byte frames is too small     Headroom of about 1,100 cycles at 0.315 cells per   Not built yet (priority flow control).
        for 129-byte frames.                                cycle plus one maximum frame, scaled by speed.
DR-4    A cut-through egress follows the pointer of a last  The ingress publishes "last cell committed". Cell   Not built yet (cut-through).
        cell whose write lost link-bank arbitration, and    ``k`` is read only when cell ``k+1`` is committed
        frees a row still in use.                           or ``k`` is the committed last cell.
DR-5    A lossless incast of 64-byte frames empties a       Descriptors are counted per slice for every class,  Not built yet (priority flow control).
        slice's descriptor pool and stalls all senders.     and lossless groups enter XOFF on the descriptor
                                                            reserve. Lossy frames drop at the slice limit.
DR-6    One queue dequeued every 4 cycles gives 89.6% of    The next heads and their lengths are prefetched     ``top_perf_one_class``
        64-byte line rate with one class per port.          per queue, so a queue is dequeued every 2 cycles.
DR-7    One enqueue per slice per cycle holds a 15-to-1     Each queue is 8 linked lists in 8 lanes with        ``top_perf_incast`` (lossy). The lossless part
        incast's senders at 24% of line rate.               their own descriptor pools, so a slice takes 8      is not built yet.
                                                            enqueues per cycle.
DR-8    A sideband length that disagrees with the frame     The ingress never writes more cells than reserved,  ``top_len_mismatch``
        leaks reservation or overfills the buffer.          cuts a long frame, marks it errored and returns
                                                            unused reservation at the last beat.
DR-9    A port's speed rises while a cut-through frame      The speed rule is checked again when the frame      Not built yet (cut-through).
        from a slower port waits, and the frame underruns.  starts.
DR-10   A frame discarded at its last beat never returns    The ingress returns queue and slice charges         ``top_err_frames``, ``top_adm_drop`` (unicast).
        its queue and slice charges.                        directly when it discards a frame.                  The multicast part is not built yet.
======  ==================================================  ==================================================  ==========================================

Two moderate findings of the first review are listed below.

======  ==================================================  ==================================================  ==========================================
ID      Failing case                                        Fix or reason for none                              Covered by
======  ==================================================  ==================================================  ==========================================
DR-11   The free walker followed one chain at a time and    The walker keeps up to 4 chains in flight.          ``top_err_frames``
        freed 0.14 cells per cycle.
DR-12   Group-table reads have no margin at the AXI burst   Accepted. A start-of-packet pair in one cycle       Not built yet (multicast).
        rate (8 per cycle against 8).                       costs one cycle of the 8-cycle admission budget.
======  ==================================================  ==================================================  ==========================================

2 Second review
===============

A second review of the architecture, also by reading only, reported the six cases
below. Each held for the architecture. None of them touches a feature that is built
now, so the rule was settled in the Debrecen-TM Architecture (Section 6) and
the case was entered in the test plan. All six are of high severity.

======  ==================================================  ==================================================  ==========================================
ID      Failing case                                        Fix                                                 Covered by
======  ==================================================  ==================================================  ==========================================
DR-13   A short cut-through frame leaves its descriptor     A last-cell flag per row, written with the data     Not built yet (cut-through).
        with a larger cell count. The egress follows a      row and returned with the pointer, ends the chain.
        stale pointer and frees another packet's cell.
DR-14   XOFF clears at once after a frame goes to headroom  XOFF clears by level only with headroom empty,      Not built yet (priority flow control).
        while shared use is below the clear level, so       shared use below the clear level and descriptors
        headroom overflows.                                 recovered. Releases credit headroom first.
DR-15   A 16-bit packet sequence number wraps while an      Sequence numbers are 48 bits wide (``SEQ_W``).      Not built yet (cut-through). The width is
        older cut-through packet waits paused, so it looks                                                      in the descriptor now.
        unfinished and its port hangs.
DR-16   The free walker frees one multicast cell per cycle  The walker keeps at least 32 chains and may take a  Not built yet (multicast).
        against 2.5 arriving, so the buffer fills with      grant from every bank per cycle.
        dead cells.
DR-17   Lossless multicast in flight after XOFF needs more  Every lossless group enters XOFF when any slice     Not built yet (priority flow control and
        descriptors than one slice has.                     falls below the descriptor reserve.                 multicast).
DR-18   A multicast frame written into one bank gives each  The banks holding a multicast packet's last seven   Not built yet (multicast).
        copy one read per 16 cycles, so every copy          cells are not free for it, and a multicast frame
        underruns.                                          starts with a 16-cycle read wait covered.
======  ==================================================  ==================================================  ==========================================
