# Debrecen-TM

Debrecen-TM is a shared-buffer traffic manager for a 16-port 100GbE switch
ASIC. Frames from 16 AXI4-Stream ingress ports are cut into 128-byte cells and
stored in a 4 MiB buffer of 16 banks, queued in 128 per-port, per-class queues
and scheduled per port toward 16 AXI4-Stream egress ports. The buffer is the
quasi-shared output buffer of "Quasi-Shared Output Buffer Switch" (Section 2):
every ingress port has its own write path, a distributor places each cell in
the least-occupied free bank, and the schedulers see only packet descriptors.
The design is hand-written SystemVerilog for one 533 MHz clock on ASAP7.

## Block diagram

```
 s_axis[16] -> ingress[16] --header--> replicator --request--> admission --> xoff_tx
                 |   ^                 (group table)                |
                 |   +------------- decision -----------------------+
                 | cells                   | enqueue streams
                 v                         v
            distributor --rows--> buffer   queue manager[8 slices x 8 lanes]
                 ^  \--pointers--> link memory (next-cell and last-cell RAMs,
                 |                  free walker) <-- release -- reference counts
                 | frees                   |  heads, dequeue            ^
                 |                         v                            | copies done
            read scheduler <--reads-- egress[16] <-- egress scheduler[16] (shapers)
                                           |
                                           +--> m_axis[16]        control (AXI4-Lite)
```

## Features

- 16 ingress and 16 egress AXI4-Stream ports of 256 bits, sideband on the
  first beat, error flag on the last, ECN mark on every egress beat;
- store-and-forward and cut-through per ingress-egress pair, with
  store-and-forward forced from a slower port to a faster one and ports at
  100, 50, 25 or 10 Gb/s;
- bank distribution by occupancy with per-bank free lists and fresh-row
  counters, so no RAM is initialized after reset, and multicast cells spread
  over banks;
- SECDED (72,64) on every buffer word and on the cell tag, with a 16-entry
  error log;
- multicast by descriptor through a 4,096-entry group table with one replica
  per ingress port and one for register reads, reference counts per packet
  and a 32-chain free walker;
- shared-pool admission with per-group minimums, dynamic shared and queue
  thresholds, descriptor limits per slice and per port, lossless headroom
  with XOFF and XON for priority flow control, WRED and ECN marking;
- 128 queues kept as 8 lane lists each, accepting 8 enqueues per slice and
  cycle and one dequeue per queue every 2 cycles;
- per-port scheduling with minimum shapers first, strict priority and
  deficit weighted round robin by bytes, class and port maximum shapers, and
  pause honoring;
- conflict-free bank reads with urgent priority for low FIFOs and for ports
  below their minimum rate;
- AXI4-Lite registers with shadow copies and a commit, 64-bit counters read
  atomically, per-queue counters held in a RAM, watermarks and an interrupt,
  with a C register header in `sw/dtm_regs.h`.

## Repository

| Path | Contents |
|---|---|
| `rtl/` | RTL, `dtm_full.f` and `dtm_reduced.f` file lists, lint waivers |
| `dv/tb/` | Top-level testbench, bus-functional models, reference model, scheduling model |
| `dv/unit/` | Unit testbenches of the distributor, admission, queue manager slice, read scheduler, free walker and reference counts |
| `dv/formal/` | Formal harnesses and SymbiYosys scripts |
| `dv/coverage/` | Coverage limits, exclusions and cover points |
| `dv/gate/` | Gate-level testbenches of the unit netlists and of the whole reduced build |
| `dv/mutants/` | Mutant table and scripts |
| `doc/` | Interface specification, architecture, design review, verification plan |
| `syn/` | Elaboration checks, unit synthesis and timing, place-and-route flow (`syn/pnr/`) |
| `sw/` | C register header |

## Building and testing

The test command is `make ci`. `.ci/run` installs ccache where it is
missing, checks the tools and calls it. The tools are Verilator 5.052, slang
11, Yosys 0.69 with its slang frontend, SymbiYosys with Yices, Python 3, and,
outside CI, OpenSTA, Icarus Verilog 13 and OpenROAD-flow-scripts with the
ASAP7 platform.

`make ci` runs three stages and prints the wall and CPU time of each. First
lint, elaboration, the proofs and the eight testbench builds share one
parallel make with as many jobs as `nproc` reports. Each testbench is
verilated and then compiled by a sub-make that takes its jobs from that
make, so builds side by side never run more compile jobs than there are
cores. Then `make coverage` runs `make test` on every core, starting the
entries in the order of `dv/tests.list` (longest first), and merges the
coverage of those runs. Last, `make mutants` runs each mutant against the
tests its row names. Every build compiles through one ccache in the build
folder, which starts empty in every CI run. The Verilator runtime is then
compiled once for the unit and reduced-build testbenches, and each mutant
copy, built without optimization after an unmutated copy, recompiles only the
generated files that its fault changes.

The CPU times below (user plus system) were measured one step at a time on
the shared 8-core machine at a load average near 50, so their wall times
mean little. One `.ci/run` after these changes, from a clean clone with an
empty HOME on that machine at a load of 13 to 27, finished its first stage
(lint, elaboration, the eight proofs and the eight testbench builds) in
3,491 s of wall time and 4,232 s of CPU time, and then failed: the read
scheduler proof ran past its limit of 540 s of wall time on the loaded
machine. The test and mutant stages of that run did not start, so the total
of `make ci` after these changes was not measured on 8 cores, and `.ci/run`
was not run on 2 cores, where it is neither measured nor computed.

| Step | CPU time | Target |
|---|---|---|
| Reduced-build testbench with coverage, `-Os` | 13.0 min, 0.4 of it verilation | `make sim` |
| Its largest compile unit, the test-selection process (10.4 MB of C++) | over 8 min at `-Os` | `make sim` |
| Distributor unit testbench | 2.4 min | `make sim` |
| Largest compile unit at `-O0` with coverage, near the mutant builds | 40 s user, 148 s system | `make mutants` |
| Mutant M12 on a filled cache, copy, build and tests (built with `-Os` and coverage) | 0.4 min, 1 of 19 files recompiled | `make mutants` |
| Reduced-build line-rate tests (six measured) | 0.9 to 1.4 min each | `make test` |
| Reduced-build `perf_random_mixed`, a known failure, stopped before its end | over 2.4 min | `make test` |
| Other reduced-build tests (18 measured) | under 8 s each | `make test` |

The make targets and their place in CI are listed below.

| Target | What it does | In CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and the reduced build | yes |
| `make elab` | Yosys reads both builds and fails on a latch, a combinational loop, a multiply driven or an undriven net | yes |
| `make test` | Builds the full-build and reduced-build top-level testbenches and the six unit testbenches, and runs every entry of `dv/tests.list` | yes |
| `make coverage` | Merges the line, branch and cover-point data that the unit and reduced-build runs of `make test` write, and fails below 90% or on a cover point never hit | yes |
| `make formal` | SymbiYosys proofs of the distributor, queue-manager slice, reference counts, read scheduler and egress scheduler at small sizes, four of them unbounded | yes |
| `make mutants` | Applies each of the 30 mutants to a copy of the RTL and runs its tests, on the reduced build except M44, whose test needs the full build | yes |
| `make synth` | Synthesizes every unit of the full build on its own on ASAP7 and times it with OpenSTA at 1,876 ps, slow corner | no |
| `make pnr` | Places and routes the twelve units of the reduced build one at a time with the OpenROAD flow on ASAP7 at both corners, then runs `make gate` | no |
| `make gate` | Synthesizes the whole reduced build to one ASAP7 netlist, starts it and the unit netlists from X through reset in Icarus, runs the cell-bank netlist beside its RTL, and runs top-level tests on the reduced-build netlist in Verilator | no |

The top-level tests run on both builds, full (`top_*`) and reduced (`top_r_*`,
4 ports, 4 banks of 256 rows). The unit and reduced-build testbenches are
built with coverage, so one run serves `make test` and `make coverage`. A
test listed in `dv/known_failures.list` runs and is reported, but does not
fail CI. Each such test has a line and a reason under Known issues.

## Measured results

All figures are from seed 1, with flops and RAMs starting from random
values. The rows of the permutation, uniform random, lossy incast,
multicast line-rate, latency, pause, start, frame-rate and refill tests were
measured on the final RTL on both builds. The PFC, shaper and
scheduling-share rows are from the run before this release's changes. Their
tests pass on the final RTL on the reduced build, and on the full build some
had not finished when this table was written. The throughput tests offer every port its line rate (23.45 bytes per
cycle at 100 Gb/s and 533 MHz, 20 bytes of preamble and gap per frame) and
measure a window of 200,000 cycles against the ideal output-queued switch of
the reference model. A figure counts as met within a margin per test that
the verification plan (Section 4) derives from the block's latency and one
maximum frame of the profile at the window's edges: 99.974% for 64-byte
traffic, 99.973% for 129-byte traffic and 99.779% with 9,216-byte frames. In the uniform random tests every port
draws each frame's destination and length independently. In the permutation
tests every port sends to a different output in each round.

| Measurement | Target | Full build | Reduced build | Make target |
|---|---|---|---|---|
| Uniform random unicast, 64-byte frames, no drops | 100% | 99.99% | 99.30%, fails | `make test` (`perf_random_64`) |
| Uniform random unicast, mixed sizes, no drops | 100% | 99.98% | 91.24%, fails | `make test` (`perf_random_mixed`) |
| Permutation rounds, 64-byte frames | 100% | 100.00% | 100.00% | `make test` (`perf_perm_64`) |
| Permutation rounds, mixed sizes | 100% | 100.00% | 99.99% | `make test` (`perf_perm_mixed`) |
| Permutation rounds, each port's traffic in one class | 100% | 100.00% | 100.00% | `make test` (`perf_perm_one_class`) |
| Permutation rounds, 9,216-byte frames | 100% | 100.00% | 100.00% | `make test` (`perf_perm_jumbo`) |
| Worst-case write rate, 129-byte frames, store-and-forward | 100% | 100.00% | 100.00% | `make test` (`perf_write_sf`) |
| The same, cut-through | 100% | 100.00% | 100.00% | `make test` (`perf_write_ct`) |
| 15-to-1 lossy incast of 64-byte frames | 100% | 99.99% | 99.99% | `make test` (`perf_incast`) |
| Line-rate multicast, 129-byte frames at 50% load to two ports | 100% | 100.00% | 100.00% | `make test` (`mc_line_rate`) |
| Cut-through first-beat latency, maximum over 1,000 probes at 90% load | 48 cycles | 37 | 37 | `make test` (`ct_latency`) |
| Its spread | 4 cycles | 1 | 1 | `make test` (`ct_latency`) |
| Lossless incast, XOFF delay after a threshold crossing | 16 cycles | 0 | 0 | `make test` (`pfc_incast_64`, `pfc_incast_129`) |
| Lossless incast, lossless drops | 0 | 0 | 0, the 9,216-byte test fails | `make test` (`pfc_incast_64`, `pfc_incast_129`, `pfc_incast_jumbo`) |
| Lossless incast, headroom peak, 64, 129 and 9,216-byte frames | headroom set, 420 cells (150 reduced) | 270, 278, 216 | 50, 51 | `make test` (`pfc_incast_*`) |
| Shaper rates over 100,000 cycles, worst shaper | 0.1% | 0.010% | 0.000% | `make test` (`shaper_max`) |
| Frames of a paused class starting after the pause rises | at most 6 | 6 | 6 | `make test` (`pause_worst`) |
| DWRR byte shares, quanta 1:2:4:8, 64 to 9,216 bytes, worst deviation | 1 point | 0.414 | 0.655 | `make test` (`dwrr_weights`) |
| Strict classes ahead, remainder shared 3:1, worst deviation | 1 point | 0.127 | 0.070 | `make test` (`strict_priority`) |
| Minimum-rate class ahead of backlogged strict and round-robin classes, worst deviation | 1 point | 0.096 | 0.024 | `make test` (`shaper_min_strict`) |
| DWRR byte shares with frames of 64 to 127 bytes, worst deviation | 1 point | 0.112 | 0.105 | `make test` (`dwrr_weights_short`) |
| Line rate at the smallest quantum (64 bytes), 9,216-byte frames | 100% | 99.999% | 100.000% | `make test` (`dwrr_jumbo_quantum`) |
| One-beat errored frames at line rate on every port, discard jobs | pass | pass | pass | `make test` (`err_discard`) |
| Start thresholds of 0, 1, 2, 8 and 9 cells, stored and cut through | pass | fails, a flagged frame of 160 bytes (Known issues, item 3) | pass | `make test` (`start_zero`) |
| Ingress frame rate with one-beat frames, paced and at line rate, no loss | pass | fails on seed 1 (Known issues, items 1 and 2) | pass on seed 1, fails on seeds 2 and 3 | `make test` (`one_beat_ready`) |
| Every class running empty and refilling, largest lag behind the ideal switch | 48 cycles | 32 | 32 | `make test` (`class_refill`) |
| Top-level tests | | 54 of 64 pass, the 3 listed fail, 7 not finished when this was written | 59 of 63 pass, the 4 listed fail | `make test` |
| Unit tests (six units) | | distributor, reference counts and slice 25 of 25 pass on the final RTL, the others pass on their own changes | | `make test` |
| Lint, Verilator `-Wall` and slang, both builds | clean | clean | clean | `make lint` |
| Elaboration, latches, loops, multiple or missing drivers | none | none | none | `make elab` |
| Formal proofs, five units at small sizes | all pass | distributor and reference counts unbounded, run alone; the others passed before, and the read scheduler proof once ran past its 540 s limit on a heavily loaded machine | | `make formal` |
| RTL line and branch coverage, unit and reduced-build tests | 90% | | 99.27% of lines, 99.37% of branches | `make coverage` |
| Cover points of the verification plan | all hit | | 5 of 5 hit | `make coverage` |
| Mutants killed, deliberate one-line faults | 30 | 30 of 30 before this release's changes, the run on the final RTL not finished when this was written | | `make mutants` |
| Clock, every unit at 1,876 ps, slow corner | 533 MHz on ASAP7 | slice -860.9 ps, control +53.6 ps alone, whole run on the final RTL not finished (see Synthesis) | | `make synth` |
| Read scheduler placed and routed, worst setup and hold slack, slow and fast corners | 0 or more | | 49.8 and 378.4 ps, 49.6 and 49.3 ps, second attempt, not rerun | `make pnr` |
| Cell bank placed and routed (26,401 cells, 38 macros) | routed, slack 0 or more | | floorplan, macro placement and power grid pass, global placement not finished | `make pnr` |
| Other units of the reduced build placed and routed | routed, slack 0 or more | | none routed, see Layout | `make pnr` |
| Gate-level checks of unit netlists from X and against RTL | pass | | cell bank reset and comparison (9,570 reads) pass after the layout changes, read scheduler reset not rerun | `make gate` |
| Reduced-build netlist (1,070,944 cells) from X through reset in Icarus | pass | | pass | `make gate` |
| Top-level tests on the reduced-build netlist (`sf_directed`, `mc_groups`) | pass | | not run, Verilator stopped by the kernel at 5.04 GB | `make gate` |
| Continuous integration, `.ci/run` from a clean clone with an empty HOME, 8 cores | 30 min | not measured after the changes, first stage 3,491 s on a loaded machine (Building and testing) | | `.ci/run` |

## Synthesis

`make synth` cuts every unit from the full-build elaboration and synthesizes
it alone with Yosys on ASAP7 RVT cells, hierarchy kept, and times it with
OpenSTA at 1,876 ps at the slow corner with 50 ps of clock uncertainty. RAMs
over 4,096 bits are black boxes with 218 ps clock-to-output and 50 ps setup,
the figures of the ASAP7 fakeram libraries, which have one corner only. An
input starts at the measured arrival of the unit output that drives it plus
50 ps, iterated until the arrivals settle (architecture, Section 3.1). Chip
inputs start at 150 ps and chip outputs are due at 938 ps. The top is the sum
of its units. The table below comes from one whole run of `make synth` on
the RTL of this release before the start-threshold change of the egress read
engine (two comparisons, not synthesized again). Its synthesis took 3,370 s
with 4 jobs (the queue-manager slice alone 3,250 s). Its timing was stopped
once by the end of a working session and then restarted from the same
netlists, and took 6,914 s with 2 jobs on a machine shared with other builds.

| Unit | Instances | Cells | Flops | Macros | Area (um2) | Worst slack (ps) | Failing endpoints | Worst path |
|---|---|---|---|---|---|---|---|---|
| buffer | 1 | 1,039,914 | 89,136 | 16 | 133,354 | +796.3 | 0 | bank read data to a bank flop |
| distributor | 1 | 48,360 | 3,969 | 16 | 6,121 | +89.8 | 0 | `wr_req` to a bank flop |
| admission | 1 | 541,221 | 26,868 | 0 | 65,335 | +36.5 | 0 | counter flop to counter flop |
| qm_slice | 8 | 74,297 | 7,064 | 24 | 9,098 | -726.8 | 252 | enqueue arbiter to a lane's ready FIFO |
| link_memory | 1 | 77,092 | 7,172 | 16 | 9,669 | +272.8 | 0 | free walker flop to free walker flop |
| mc_refcount | 1 | 43,075 | 4,336 | 16 | 5,300 | +102.8 | 0 | input flop to a count |
| egress | 16 | 7,646 | 1,149 | 1 | 1,009 | +586.2 | 0 | `rd_gnt` to the read engine |
| ingress | 16 | 47,235 | 9,558 | 0 | 7,055 | +86.4 | 0 | intake flop to the cell queue |
| egress_sched | 16 | 16,725 | 1,686 | 0 | 2,252 | +432.6 | 0 | scheduler flop to a maximum shaper |
| replicator | 1 | 35,221 | 7,248 | 17 | 5,065 | +1,107.7 | 0 | `stream_ack` to a stream flop |
| read_sched | 1 | 40,804 | 688 | 0 | 4,245 | +516.6 | 0 | `rd_req_valid` to a grant flop |
| control | 1 | 629,346 | 80,074 | 1 | 87,164 | +53.6 | 0 | queue counter flop to queue counter flop |
| top | | 4,195,105 | 474,291 | 290 | 554,083 | -726.8 | | qm_slice |

Every unit but the queue-manager slice meets 1,876 ps at the slow corner
with the settled port delays. The slice misses by 726.8 ps in its enqueue
match (Known issues, item 6).

The largest contributors of the three largest units are given in the table
below, as cells and flops from Yosys `stat` on the kept hierarchy with the
mapping steps of `syn/synth_unit.tcl`, on wrappers of each unit, before and
after the area changes of this release. Full-build figures of admission's
submodules were not obtained, because its synthesis before the change was
stopped by the kernel; its total after the change is from the whole run.
The full-build control figures before the change are its whole-unit total
from the earlier whole run.

| Unit and part | Reduced before | Reduced after | Full before | Full after |
|---|---|---|---|---|
| Admission, counters | 39,666 / 3,046 | 32,500 / 2,386 | | |
| Admission, WRED | 28,137 / 1,971 | 8,509 / 1,384 | | |
| Admission, four deciders | 14,468 / 552 | 14,429 / 552 | | |
| Admission, top and XOFF | 9,468 / 1,598 | 8,006 / 1,598 | | |
| Admission, total | 91,739 / 7,167 | 63,444 / 5,920 | 684,970 / 31,494 | 541,221 / 26,868 |
| Control, queue counters | 39,534 / 7,117 | 33,365 / 4,444 | | |
| Control, shadow registers | 47,374 / 9,133 | 43,237 / 9,133 | | |
| Control, port counters | 19,475 / 3,335 | 19,364 / 3,335 | | |
| Control, watermarks | 11,194 / 2,178 | 10,038 / 1,111 | | |
| Control, ECC log | 4,292 / 514 | 4,251 / 518 | | |
| Control, total | 123,645 / 22,597 | 112,031 / 18,861 | 652,248 / 87,471 | 629,346 / 80,074 |
| Link memory, total | 74,761 / 13,544 | 75,072 / 13,692 | 259,208 / 36,868 | 77,092 / 7,172 |

The reduced control "after" column was measured before the queue counter
sums were registered again, which adds 7,072 flops in the full build (its
"after" figures include them) and was not measured on the reduced build. The reduced link memory barely
changes, because its link RAMs are under 4,096 bits and stay flops either
way. In the full build the last-cell flags now sit in the link RAM word
beside the next-cell pointer, which removes 32,768 flops.

## Layout

`make pnr` places and routes the reduced build unit by unit with one
configuration and one SDC for the OpenROAD flow on ASAP7 (`syn/pnr/`),
because the whole reduced build synthesizes to 1,021,284 cells with 254
register-file macros (flattened netlist of `make gate`), about 25 times what
one flow run takes here. `PNR_UNITS` holds all twelve units, each run on two
cores (`PNR_CORES`). The RAM wrapper builds RAMs over 4,096 bits from the
platform's register-file macros (`DTM_RAM_MACROS`), and the project's own
models of those macros serve the gate-level runs. The SDC has the 1,876 ps
clock, input delays of 469 ps maximum and 50 ps minimum and output delays of
750 ps maximum and 0 ps minimum, measured from a flop's clock pin. The reset
is a false path until clock tree synthesis, because it is unbuffered before
then.

The die of a unit with many ports is grown until its perimeter holds them,
which applies to the six units with 4,708 to 6,520 ports. The macros of the cell bank, the egress and control
are placed by the floorplan script in two rows with their read data towards
the middle, with every pin on the M4 and M5 track grids and the M5 power
straps clear of the pin edges. The architecture (Section 8) describes the
flow and the placement rules.

`syn/pnr/check.sh` reads each unit's reports and prints its row of the table
below. A missing report, section or number fails the unit. Run time is the
sum of the stage logs' elapsed times and peak memory the largest stage's.
For a unit that did not finish, the figures are those of its last finished
stage, and a single slack is the worse of the two corners. The runs shared
the machine with other builds at a load of 25 to 60 on 8 cores, and no run of
this attempt finished detailed routing.

| Unit | Cells | Macros | Die (um²) | Setup slack WC / BC (ps) | Hold slack WC / BC (ps) | DRC | Run time | Peak memory | Result |
|---|---|---|---|---|---|---|---|---|---|
| Read scheduler | 2,227 | 0 |  | 49.8 / 378.4 | 49.6 / 49.3 | 0 | 886 s | not recorded | pass in the second attempt, not rerun |
| Distributor | 50,347 | 0 | 18,057 | 394.2 after detailed placement | 38.9 after detailed placement |  | 1,828 s to detailed placement | 958 MB | not finished, stopped in clock tree synthesis to free its run slot for the cell bank |
| Reference counts | 23,122 | 0 | 8,392 | 573.3 after global routing | 44.9 after global routing |  | 4,132 s to global routing | 815 MB | not finished, stopped in detailed routing at the end of the attempt (1,805 violations at 70% of the first pass, 5.6 GB) |
| Replicator | 18,826 | 0 |  |  |  |  | 151 s to pin placement | 409 MB | fail in pin placement (PPL-0024), run before the die was sized from the ports |
| Cell bank | 26,401 | 38 | 50,453 |  |  |  | 1,251 s to pin placement | 438 MB | not finished, floorplan, macro placement and power grid pass, global placement stopped after 78 min |
| Egress | 7,066 | 23 | 19,026 | 359.1 after global routing | 8.7 after global routing |  | 3,399 s to global routing | 840 MB | not finished, power grid now passes, stopped in detailed routing at the end of the attempt (3,287 violations at 10% of the first pass, 8.1 GB) |
| Ingress, admission, control, link memory, queue-manager slice, egress scheduler |  |  |  |  |  |  |  |  | not run |

The cell bank now passes floorplan, macro placement and power-grid
insertion. Its 38 macros stand on a 405.1 by 124.6 um die with channels of
at least 11.66 um, and every pin lies on the M4 and M5 track grids. Its
global placement in routability mode reverted and inflated the cells 24
times in 78 minutes while the weighted congestion fell only from 1.36 to
1.21, and was stopped. The bank now places by density (0.45) instead, and
that run has not been made, so whether detailed routing reaches the
read-data pins, and within 16 GB, is still open.

The egress passes power-grid insertion, which stopped it before (PDN-0179),
on a die of 246.8 by 77.1 um set by its 6,125 ports. It placed, built its
clock tree and routed globally without overflow. Its detailed routing was
stopped at the end of the attempt, at 10% of the first pass with 3,287
violations and 8.1 GB, and no pin access error had been reported.

The replicator and the reference counts ran in a separate clone with the
previous configuration (core margin 2 um, die not sized from the ports), and
the distributor started before the core margin changed. The replicator
stopped in pin placement with 5,280 ports for 3,288 positions. With the die
sized from its ports (139.4 um square) the pin placer finds 5,744
positions, which was checked on its synthesized netlist outside the flow.
Admission, control, the link memory, the queue-manager slice, the egress
scheduler and the read scheduler were reworked during this attempt and
landed too late to be run, and the ingress waited for a free run slot.
Admission and control synthesized to 684,970 and 652,248 cells before the
rework, far beyond one flow run on this machine.

## Known issues

This is not a release. Every feature of the interface specification is in
the RTL and wired to the top level of both builds, but two verdicts that
could be lost or corrupted frames are not traced (items 2 and 3), the clock
is not closed in the queue-manager slice (item 6), and no unit of the
reduced build was routed in the last layout attempt (item 7). Each line
below gives an open item and its reason. The tests named in
`dv/known_failures.list` run in CI without failing it.

1. `top_one_beat_ready` fails, and `top_r_one_beat_ready` passes on seed 1
   but fails on seeds 2 and 3 (item 2), so both are listed. The interface
   specification, Section 3.4, now states the frame rate of an ingress port
   (one frame every second cycle, so 27 bytes is the shortest frame carried
   at 100 Gb/s line rate with `s_axis_tready` high) and that shorter frames
   see back-pressure and are never lost or reordered. The test checks that
   rule in three phases. On the full build, seed 1, it now stops on frame
   13411 (ingress 2, class 1, to port 10), overtaken by a later frame of its
   flow. That verdict was not traced. One of the same kind, frame 28018 of
   the earlier test (seed 1, one byte to port 5), was traced to the cycle
   and came from the reference model's matching, not from the design. The
   frame left port 5 at cycle 4,665, and the scoreboard credited it to
   frame 23498 of ingress 9, which carries the same one-byte payload and so
   the same signature. A frame of up to 7 bytes shares its signature with
   others, and the scoreboard credits a delivery to the first flow whose
   head fits it, so it can fail a correct design. `top_one_byte_same_sig`
   and `top_r_one_byte_same_sig` reproduce this with two one-byte frames of
   equal payload on one port and fail for the same reason. The model is
   not yet fixed (a delivery that fits the heads of several flows has to
   stay open until a later delivery settles it, as flagged copies are).
2. Two verdicts of `one_beat_ready` remain untraced and may be design
   faults. On the full build, seed 3, `s_axis_tready` fell for 1,369 cycles
   in the paced phase, where Section 3.4 keeps it high. On the reduced
   build, seed 2, port 0 sent a 12-byte frame whose bytes match no frame
   sent, expected, refused or delivered, which the signature weakness of
   item 1 does not explain for a 12-byte frame. Seed 3 of the reduced build
   read `RX_DROP[0]` one below the model's range.
3. `top_start_zero` fails on the full build. The interface specification,
   Section 4.3, now gives the effective start: both registers keep the value
   written, 0 counts as 1 and values above 8 count as 8, and a cut-through
   frame still being written starts only once one cell more than the table
   gives has arrived, or the whole frame, because cell `k` is read only once
   cell `k+1` is committed. The test now sets the egress port's
   `PORT_CT_START`, which the egress applies, and passes on the reduced
   build. On the full build it stops where port 13 sends a frame of 160
   bytes with the error flag and the head word of frame 15, at a length the
   model allows no copy of that frame to end at. This was not traced, so it
   is either a model fault or a malformed flagged copy.
4. `top_r_perf_random_64` and `top_r_perf_random_mixed` fail on the reduced
   build (99.30% and 91.24%). The ideal output-queued switch itself holds 341
   frames for one port, against a reduced `PORT_DESC_LIMIT` of 48, and 4,660
   cells, against a buffer of 1,024. This is a limit of the reduced build
   (verification plan, Section 5.8).
5. `top_r_pfc_incast_jumbo` fails on the reduced build (port 1 at 97.86% of
   its offered load, no lossless drop). Three jumbo lossless senders need 432
   cells of headroom in a buffer of 1,024 cells (interface specification,
   Section 6.5). The reduced `pfc_incast` tests give the lossy stream's
   group a 16-cell minimum, because at the reduced reset of 2 cells that
   stream is starved by the lossless traffic.
6. Timing is not closed after the third attempt, and the miss is listed with
   its best figure. The queue-manager slice in the product still matches
   enqueues in one cycle and misses 1,876 ps by 860.9 ps. A two-stage match
   with registered results met the clock in a single-unit run (+183.8 ps,
   82,938 cells), but it offers an accepted stream head again only every
   third cycle, and with it `top_pfc_slice_incast` held ingress 6 off for 13
   cycles and `top_pfc_incast_64` lost 6 of 8,374 lossy frames, both of
   which pass with the one-cycle match. It was taken back. Its rework found
   that the earlier rework's proof failure came from a size cast of a
   signed difference used as an index, which yosys-slang leaves undefined
   when negative and Verilator wraps, and `unit_qm_slice_lane_clash` now
   covers the case. Control meets 1,876 ps alone (+53.6 ps, 629,346 cells,
   first pass of the port delays) after its queue counter sums were
   registered again. Admission's pool-sum path was timed alone at +130.2
   ps (a path-only run), but the reworked admission was not synthesized
   whole. See Synthesis for the whole run.
7. `make pnr` passes for the read scheduler only, from the second attempt.
   In the third attempt no unit finished detailed routing on a machine
   shared with other builds. The cell bank and the egress now pass
   floorplan and power-grid insertion. The egress's detailed routing stood
   at 10% of its first pass with 3,287 violations at 8.1 GB, and the
   reference counts' at 70% with 1,805 violations at 5.6 GB, when both were
   stopped at the end of the attempt. The Layout section gives every
   unit's last stage and figures.
8. Admission and control remain far larger than one layout run here. On the
   reduced build admission fell from 91,739 to 63,444 cells (one WRED
   multiplier in the sweep, narrower counter updates) and control from
   123,645 to 112,031 cells. The active and shadow register copies alone
   take about 43,000 cells of the reduced control, because a commit copies
   every register in one cycle, and the port counters (2,968 flops reduced)
   stay in flops because `counter_carry` presets them by name.
9. No top-level test has run on the reduced-build netlist. The netlist
   (1,064,780 cells) synthesized in 6,721 s, and Verilator with the unit
   netlists as hierarchical blocks was stopped by the kernel at 5.04 GB on
   the shared machine. Icarus cannot run the testbench, which uses classes
   and DPI. The reset check from X on the same netlist passes.
10. `make formal` proves the read scheduler, egress scheduler, distributor
    and reference-count properties unbounded, the last two by k-induction
    with helper invariants. The queue-manager slice proof stays bounded at
    depth 12, which covers the shortest in-order enqueue and dequeue of two
    packets through one queue (11 steps) but not a full turn of the
    16-queue refill arbiters, and depth 18 did not finish within the time
    limit. An urgent read request 0 can lose one pick to a plain request 1
    that has the turn.
11. The scheduler no longer holds its round-robin choice for a class whose
    head is not shown: the round passes over such a class, which keeps its
    deficit, and a class in the middle of its visit waits for its next head
    only while it has credit. The highest class below its minimum and the
    highest strict class still hold the decision until their head arrives,
    at most 16 cycles per class, so a port can choose nothing for longer
    when such waits follow one another. `class_refill` passes on the reduced
    build with a largest lag of 31 cycles, within its 48-cycle tolerance,
    and does not expose that hold. `dwrr_weights_short` does not catch a
    deficit cleared while a head is fetched, because deep queues keep their
    heads ready.
12. The model still counts frames near a saturated threshold as loose
    charges, because whether the design admitted such a frame shows at the
    ports only when it or a later frame of its flow leaves, and in a
    saturated queue most stay unknown. Its check that a copy must be
    refused allows 10 descriptors per egress port for packets chosen but not
    yet sent. A per-port count from the egress ports was written but not
    landed, because the model charges only copies it admits under the limit,
    so its count never exceeds the limit and the check could not fire under
    traffic. Flagged multicast copies are now tied to their frame by the
    head word of the first beat, and a duplicated flagged copy fails
    `mc_err` (shown with a scratch fault), except for frames under 4 bytes or
    with a corrupted head, which are still matched by length.
13. On the reduced build the distributor keeps a multicast packet's last
    `min(7, Banks/2)` = 2 cells out of its grants rather than 7, because four
    banks cannot hold seven distinct cells.
14. A multicast frame discarded at its last beat has its reference count set
    at its first cell and never decremented, because its cells go through the
    ingress discard job. The rule that every reference count reaches zero
    exactly once applies to enqueued packets.
15. The link memory keeps a last-cell flag that meets a pointer write in the
    same bank and cycle in one of P pending slots. The slots cannot
    overflow while only each port's previous cell can owe a pointer write,
    which holds for the distributor as built and is checked by an assertion,
    not by back-pressure.
16. CI time is not within its aim. The run before the latest changes took
    67 minutes on 8 cores and 275 CPU-minutes, so on 2 cores it would need
    at least 138 minutes against CI's limit of 120. The builds now share
    the make's job slots and one compiler cache, the proofs run beside the
    builds and the test list starts the longest tests first, but the total
    after these changes was not measured (Building and testing). The
    critical path of every top-level build is one 10.4 MB C++ file holding
    the test-selection process with every test task inlined. Verilator's
    `no_inline_task` cannot split it, because it refuses a task that is not
    inlined when the task waits on a clock of the module (IMPURE), so the
    dispatch would have to be split over several processes. The proofs'
    and tests' time limits are wall-clock limits, so a heavily loaded
    machine can turn a slow run into a failure.
