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
entries in the order of `dv/tests.list` (longest CPU time first), and merges
the coverage of those runs. Last, `make mutants` runs each mutant against
the tests its row names, starting with the test that killed it in the last
recorded run, and stops at its first failing test. Every build compiles
through one ccache in the build folder, which starts empty in every CI run.

The two top-level testbenches are verilated with `--output-split-cfuncs
2000` and compiled at `-O2` (`CXX_OPT`). Without the split, GCC spends over
15 minutes at `-O2` on the single sequential-logic function of the full
build. The generated files that hold the test tasks as coroutines are
compiled at `-O0` (`TASK_OPT`), where the largest takes 46 s instead of
469 s at `-Os`. The unit testbenches are compiled at `-Os` (`UNIT_OPT`).
Mutant copies are compiled at `-O0` without coverage. An unmutated copy of
each testbench that two or more rows share is built first, so each mutant
recompiles only the files that its fault changes. The full-build
testbench, which only M44 needs, is built in that row's copy alone.

Every limit is one of CPU time, so that a crowded or 2-core machine does not
fail a run that would pass. A run past its limit fails. The test and mutant
runners both start each run through `dv/cpu_limit.sh`, which sets the soft
CPU limit and the wall-clock backstop. The limits are given in the table
below.

| Run | CPU-time limit | Variable | Wall-clock backstop |
|---|---|---|---|
| Each entry of `dv/tests.list` | 1,500 s | `TEST_CPU_LIMIT` | ten times the limit |
| Each test run of a mutant | 1,200 s | `MUTANT_CPU_LIMIT` | ten times the limit |
| Each proof, all its processes together | 600 s | `FORMAL_CPU_LIMIT` | ten times the limit (`FORMAL_WALL_LIMIT`) |

One `.ci/run` of the final tree, from a clean clone with an empty HOME on
an 8-core machine that also ran a whole `make synth` and one testbench
build, passed. Its stages are given in the table below, beside those of the
run before.

| Stage | Wall before | CPU before | Wall after | CPU after |
|---|---|---|---|---|
| Builds (lint, elaboration, proofs, eight testbenches) | 396 s | 2,675 s | 552 s | 3,950 s |
| Tests and coverage | 1,869 s | 14,561 s | 1,735 s | 11,685 s |
| Mutants | 705 s | 2,642 s | 1,004 s | 3,652 s |
| Total | 2,973 s | 19,880 s | 3,293 s | 19,290 s |

A 45 s `perf record` sample of the full-build `perf_random_64` before the
last changes put 86% of the time into the evaluation of the design. The
shares are given in the table below.

| Generated functions | Share | What they evaluate |
|---|---|---|
| `nba_comb` | 38% | Combinational logic, 21% of it in the rank loops of `dtm_qm_enq_arb` (`queue_ahead` and the `count_hot` trees) |
| `act_sequent` | 26% | Sequential logic that Verilator places in its active region |
| `nba_sequent` | 18% | The remaining sequential logic |
| `eval_sample` | 4% | Sampled values of the concurrent assertions |
| Reference model, maps and allocation | 6% | Scoreboard and the frame maps of the tests |
| Scheduler and others | 9% | Triggers, coroutines and the C library |

The rank loops are now marked for unrolling in simulation
(`/*verilator unroll_full*/`), which took the slice unit test `lane_full`
from 119.3 s to 107.5 s of CPU time, the two builds run side by side. The
other levers were measured on reduced-build `perf_perm_64` with seed 1, each
changed build beside the unchanged one on a machine at load averages between
16 and 30. They are given in the table below.

| Lever | Unchanged build | Changed build | Result |
|---|---|---|---|
| `--unroll-count 64 --unroll-stmts 30000` in place of 8 and 64 | 68.5 s, 77.7 s | 62.1 s, 70.4 s | 9% less CPU time, not taken |
| C++ at `-O3` in place of `-O2` | 71.8 s, 83.4 s | 69.5 s, 80.3 s | 3% to 4% less CPU time, not taken |
| `--no-sched-zero-delay` | 76.1 s | 80.5 s | no gain |

The larger unroll limits also unroll the loops of the testbench, and the
full build's generated C++ grew from 87 MB to 200 MB, which did not compile
within 13 minutes. The `-O3` build was not checked against the test list.
Clang, a profile-guided build and `-march=x86-64-v2` were not measured. The
measurement windows fill most of each long test. The longest stretch outside
them is the end of `shaper_max`, about 65,000 of its 173,000 cycles,
draining the queues at the shaped rates, which was kept because a shorter
drain would change the traffic of the test.

The full-build entries took 9,791 s of CPU time, against 12,441 s in the
run before, and a full-build throughput test 378 to 532 s. The builds and
the mutants took more CPU time than before, 3,950 s and 3,652 s. The
unrolled rank loops enlarge every generated build of the slice, and the
machine also ran a whole `make synth` and another testbench build, and
which of the two caused the rise was not measured. On 2 cores `make ci`
would need at least half its CPU time, about 161 minutes, so it is still
expected to exceed the CI limit of 120 minutes (Known issues, item 16).

The make targets and their place in CI are listed below.

| Target | What it does | In CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and the reduced build | yes |
| `make elab` | Yosys reads both builds and fails on a latch, a combinational loop, a multiply driven or an undriven net | yes |
| `make test` | Builds the full-build and reduced-build top-level testbenches and the six unit testbenches, and runs every entry of `dv/tests.list` | yes |
| `make coverage` | Merges the line, branch and cover-point data that the unit and reduced-build runs of `make test` write, and fails below 90% or on a cover point never hit | yes |
| `make formal` | SymbiYosys proofs of the distributor, queue-manager slice, reference counts, read scheduler and egress scheduler at small sizes, all unbounded | yes |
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
values, and come from the logs of one `.ci/run` on the final tree, except the
rows of `make synth`, `make pnr` and `make gate`, which name their runs.
The throughput tests offer every port its line rate (23.45 bytes per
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
| Lossless incast, headroom peak, 64, 129 and 9,216-byte frames | headroom set, 420 cells (150 reduced) | 270, 278, 216 | 50, 50 | `make test` (`pfc_incast_*`) |
| Shaper rates over 100,000 cycles, worst shaper | 0.1% | 0.010% | 0.000% | `make test` (`shaper_max`) |
| Frames of a paused class starting after the pause rises | at most 6 | 6 | 6 | `make test` (`pause_worst`) |
| DWRR byte shares, quanta 1:2:4:8, 64 to 9,216 bytes, worst deviation | 1 point | 0.470 | 0.472 | `make test` (`dwrr_weights`) |
| Strict classes ahead, remainder shared 3:1, worst deviation | 1 point | 0.091 | 0.070 | `make test` (`strict_priority`) |
| Minimum-rate class ahead of backlogged strict and round-robin classes, worst deviation | 1 point | 0.066 | 0.073 | `make test` (`shaper_min_strict`) |
| DWRR byte shares with frames of 64 to 127 bytes, worst deviation | 1 point | 0.131 | 0.107 | `make test` (`dwrr_weights_short`) |
| Line rate at the smallest quantum (64 bytes), 9,216-byte frames | 100% | 99.999% | 100.000% | `make test` (`dwrr_jumbo_quantum`) |
| One-beat errored frames at line rate on every port, discard jobs | pass | pass | pass | `make test` (`err_discard`) |
| Start thresholds of 2, 1, 0, 8 and 9 cells, stored and cut through, cut-through start with exactly the cells needed | pass | pass | pass | `make test` (`start_zero`) |
| Ingress frame rate with one-beat frames, paced and at line rate, no loss | pass | fails on seeds 1, 2 and 3, `s_axis_tready` low for 22,903 to 25,620 cycles in the paced errored phase and never in the paced good phase, no loss (Known issues, item 1) | pass on seeds 1, 2 and 3 | `make test` (`one_beat_ready`) |
| Every class running empty and refilling, largest lag behind the ideal switch | 48 cycles | 32 | 32 | `make test` (`class_refill`) |
| Round-robin classes running empty and refilling beside backlogged ones, worst share deviation | 1 point | 0.453 | 0.561 | `make test` (`dwrr_refill`) |
| A busy port filled to its descriptor limit, copies over the limit refused | pass | pass | pass | `make test` (`desc_limit_busy`) |
| Top-level tests | | 67 of 68 pass, the listed `one_beat_ready` fails | 65 of 68 pass, the 3 listed fail | `make test` |
| Unit tests (six units) | | | 58 of 59 pass, the listed `urgent_turn` fails | `make test` |
| Lint, Verilator `-Wall` and slang, both builds | clean | clean | clean | `make lint` |
| Elaboration, latches, loops, multiple or missing drivers | none | none | none | `make elab` |
| Formal proofs, five units at small sizes | all pass | all five unbounded, all pass, 624 s of CPU time in all | | `make formal` |
| RTL line and branch coverage, unit and reduced-build tests | 90% | | 99.44% of lines, 99.57% of branches | `make coverage` |
| Cover points of the verification plan | all hit | | 5 of 5 hit | `make coverage` |
| Mutants killed, deliberate one-line faults | 30 | 30 of 30 | | `make mutants` |
| Clock, every unit at 1,876 ps, slow corner | 533 MHz on ASAP7 | every unit meets, worst +38.5 ps (admission), whole run on the final RTL | | `make synth` |
| Read scheduler placed and routed, worst setup and hold slack, slow and fast corners | 0 or more | | 49.8 and 378.4 ps, 49.6 and 49.3 ps, second attempt, not rerun | `make pnr` |
| Cell bank placed and routed (26,401 cells, 38 macros) | routed, slack 0 or more | | floorplan, macro placement and power grid pass, global placement not finished | `make pnr` |
| Other units of the reduced build placed and routed | routed, slack 0 or more | | none routed, see Layout | `make pnr` |
| Gate-level checks of unit netlists from X and against RTL | pass | | cell bank reset and comparison (9,570 reads) pass after the layout changes, read scheduler reset not rerun | `make gate` |
| Reduced-build netlist (1,070,944 cells) from X through reset in Icarus | pass | | pass | `make gate` |
| Top-level tests on the reduced-build netlist (`sf_directed`, `mc_groups`) | pass | | not run, Verilator stopped by the kernel at 5.04 GB | `make gate` |
| Continuous integration, `.ci/run` from a clean clone with an empty HOME, 8 cores | 30 min | 54.9 min, 19,290 s of CPU time, pass (Building and testing) | | `.ci/run` |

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
the final RTL. Its synthesis took about 1,800 s with 3 jobs (the cell buffer
alone 1,324 s) and its timing about 3,650 s, 5,456 s in all, on a machine
shared with a CI run and other builds.

| Unit | Instances | Cells | Flops | Macros | Area (um2) | Worst slack (ps) | Failing endpoints | Worst path |
|---|---|---|---|---|---|---|---|---|
| buffer | 1 | 1,039,914 | 89,136 | 16 | 133,354 | +796.3 | 0 | bank read data to a bank flop |
| distributor | 1 | 48,194 | 3,969 | 16 | 6,112 | +82.6 | 0 | bank prefetch flop to a distributor flop |
| admission | 1 | 541,230 | 26,868 | 0 | 65,341 | +38.5 | 0 | `charge_ret` to a counter flop |
| qm_slice | 8 | 85,796 | 8,262 | 24 | 10,684 | +103.4 | 0 | slice flop to an enqueue-match flop |
| link_memory | 1 | 99,593 | 8,308 | 16 | 12,035 | +234.9 | 0 | `walk_job` to a one-cell skid register |
| mc_refcount | 1 | 43,075 | 4,336 | 16 | 5,300 | +102.8 | 0 | input flop to a count |
| egress | 16 | 7,655 | 1,149 | 1 | 1,010 | +628.0 | 0 | `rd_gnt` to the read engine |
| ingress | 16 | 47,235 | 9,558 | 0 | 7,055 | +86.4 | 0 | intake flop to the cell queue |
| egress_sched | 16 | 16,725 | 1,686 | 0 | 2,252 | +432.6 | 0 | scheduler flop to a maximum shaper |
| replicator | 1 | 35,221 | 7,248 | 17 | 5,065 | +960.2 | 0 | `stream_ack` to a stream flop |
| read_sched | 1 | 40,945 | 688 | 0 | 4,256 | +523.1 | 0 | `rd_req_valid` to a grant flop |
| control | 1 | 629,426 | 80,074 | 1 | 87,169 | +39.7 | 0 | queue counter flop to queue counter flop |
| top | | 4,309,806 | 485,011 | 290 | 569,167 | +38.5 | 0 | admission |

Every unit meets 1,876 ps at the slow corner with the settled port delays,
the stream holds of the queue-manager slice and the one-cell path of the
free walker included. The run before these two changes gave +199.5 ps for
the slice and +86.4 ps for the link memory, and +23.7 ps at worst (control).

The largest contributors of the three largest units are given in the table
below, as cells and flops from Yosys `stat` on the kept hierarchy with the
mapping steps of `syn/synth_unit.tcl`, on wrappers of each unit, before and
after the area changes. Full-build figures of admission's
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
| Admission, total | 91,739 / 7,167 | 63,444 / 5,920 | 684,970 / 31,494 | 541,159 / 26,868 |
| Control, queue counters | 39,534 / 7,117 | 33,365 / 4,444 | | |
| Control, shadow registers | 47,374 / 9,133 | 43,237 / 9,133 | | |
| Control, port counters | 19,475 / 3,335 | 19,364 / 3,335 | | |
| Control, watermarks | 11,194 / 2,178 | 10,038 / 1,111 | | |
| Control, ECC log | 4,292 / 514 | 4,251 / 518 | | |
| Control, total | 123,645 / 22,597 | 112,031 / 18,861 | 652,248 / 87,471 | 629,175 / 80,074 |
| Link memory, total | 74,761 / 13,544 | 75,072 / 13,692 | 259,208 / 36,868 | 76,660 / 7,172 |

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
the RTL and wired to the top level of both builds, and every verdict that
could have been a lost or corrupted frame has been traced to its cause (items
1 to 3), but the checker can still miss a dropped or duplicated copy of a
short payload in one case (item 2). The block still breaks two rules, the
ingress frame rate of the interface specification, Section 3.4, for errored
one-beat frames on the full build (item 1) and the precedence of urgent read
requests of the architecture, Section 4.9 (item 17). Its units were not
routed (item 7), and CI is expected to exceed its time limit on 2 cores
(item 16). Each line below gives an open item and its reason. The tests
named in `dv/known_failures.list` run in CI without failing it.

1. `top_one_beat_ready` fails on the full build, on seeds 1, 2 and 3, in its
   third phase, where every port sends errored one-beat frames one every
   second cycle and `s_axis_tready` falls for 24,166, 25,620 and 22,903
   cycles, against Section 3.4. No frame is lost or reordered. Each such
   frame becomes a one-cell discard job, which the free walker now takes
   straight to the slot of the cell's bank, but a walker request gets a bank
   only when no egress port reads it, and the egress ports are still
   draining the backlog of the test's second, line-rate phase. In a
   scratch copy of the test that waits for every expected frame to leave
   before the errored phase, that phase kept `s_axis_tready` high on seeds
   1, 2 and 3, so the competition for banks with the draining egress ports
   is the cause. Section 3.4 does not exempt that case, and the bank
   arbitration was not changed. The first
   phase, good frames one every second cycle, now keeps `s_axis_tready` high
   (it fell for about 1,300 cycles before the slice took stream heads into
   holds of its own, design review DR-24). The reduced build passes on seeds
   1, 2 and 3.
2. The earlier untraced verdicts of `one_beat_ready` (full build seeds 1 and
   3, frames 13411 and 14540 out of order; reduced build seeds 2 and 3, a
   counter one off and an unknown 9-byte frame) and frame 28018 were all the
   reference model's matching of equal signatures. A frame of up to 7 bytes
   shares its signature with others of the same payload, and the scoreboard
   credited a delivery to the first flow whose head fit it. In every case the
   design sent each frame once, intact and in order. The scoreboard keeps
   such a delivery open until a later delivery or the end of traffic settles
   it. Copies still undecided at the end keep the counters of a queue exact
   where every remaining pairing sends the same copies to that queue, and
   `RX_DROP` exact where every pairing drops the same frames of that ingress
   port. Elsewhere the counters are ranges, so a dropped or duplicated copy
   of such a payload can still pass unseen where the pairings differ per
   queue. The sum of `RX_DROP` and `RX_ERR` is compared with a range for the
   same reason (`short_twins` makes such an undecided pair).
3. `start_zero` on the full build stopped on a frame of 5,981 bytes (frame
   15, ingress 14, cut through to port 13) sent as 128 bytes and an error
   beat. The ingress never stalled. With one cell held at the first beat the
   next cell's data could arrive only as the last beat of the first left,
   so one cycle of read-scheduler wait cut the frame, and stored frames were
   cut the same way. Start thresholds below 2 now count as 2 (interface
   specification, Section 4.3, design review DR-23), and `start_zero` passes
   on both builds with seeds 1, 2 and 3. That a start of 2 cells never
   underruns rests on these runs, because the read scheduler gives no bound
   on its wait.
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
6. Timing is met unit by unit. The whole `make synth` run on the final RTL
   meets 1,876 ps in every unit (worst +38.5 ps, admission), with each
   unit's inputs starting at the settled arrivals of the units that drive
   them plus 50 ps. The slice's `stream_ack` now passes two gates from its
   hold flops into the replicator, and that path is timed only this way,
   not in one flat netlist or after placement.
7. `make pnr` passes for the read scheduler only, from the second attempt.
   In the third attempt no unit finished detailed routing on a machine
   shared with other builds. The cell bank and the egress pass floorplan and
   power-grid insertion. The egress's detailed routing stood at 10% of its
   first pass with 3,287 violations at 8.1 GB, and the reference counts' at
   70% with 1,805 violations at 5.6 GB, when both were stopped. The Layout
   section gives every unit's last stage and figures. No layout was run
   after the third attempt.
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
10. `make formal` proves all five units unbounded. The queue-manager slice
    is proved by k-induction with helper invariants only at 2 streams, 4
    lanes of 2 descriptors and two classes (four queues). With all 16 queues
    the invariant run did not finish within the limit, and at 2 descriptors a
    lane's ready FIFO never fills, so that case is checked in the unit tests
    only (verification plan, Section 6.4). The slice's bound of 16 cycles
    until a queued packet is shown (`a_head_shown`) is checked in simulation
    only, and by reasoning a head can wait up to 15 cycles for its lane's
    refill turn and 3 for the read, which the random seeds never came near
    (worst 8 cycles). `unit_qm_slice_random` failed with seed 4 because its
    testbench counted the wait from the acknowledgement of a packet still
    behind others. It now counts from the later of the placement and the
    dequeue ahead, and seeds 1 to 20 pass.
11. The scheduler does not hold its round-robin choice for a class whose head
    is not shown. The highest class below its minimum and the highest strict
    class still hold the decision until their head arrives, at most 16
    cycles per class. `class_refill` (largest lag 32 cycles against 48) and
    `dwrr_refill` pass, but neither sees a deficit lost while a head is
    fetched. A scratch copy of the RTL that clears a backlogged class's
    deficit whenever its head is not shown passed both on the reduced build
    (worst share deviation 0.240 points, against 0.561 on the design).
12. The model's allowances. A threshold is checked exactly only for frames
    sent one at a time into paused queues. `adm_edge` fills a queue and a
    group threshold one cell at a time, and fails with either compare off by
    one in a scratch copy of the RTL, which `adm_drop` missed for the queue
    threshold. In busy traffic a frame near a saturated threshold is still
    counted as a loose charge, because whether the design admitted it shows
    only when it or a later frame of its flow leaves, and the cells an
    egress port has read ahead are not seen at the ports, so an admission a
    few cells over the threshold cannot be told from a correct one. The
    descriptor check at delivery skips copies that might have used their
    group minimum, because that rule bypasses the descriptor limits and
    nothing at the ports bounds the minimum in use, and at a busy port it
    cannot see an overshoot below 7 descriptors, because the chosen packets
    not yet started do not show on the wire. In a paused queue the limit is
    exact (`adm_drop` fails with the limit raised by 3 in a scratch copy).
    Under ECC injection a flagged copy with a corrupted head is still
    matched by its length, because the interface specification (Section
    4.4) leaves every byte of such a copy undefined.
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
16. CI time is not within its limit on 2 cores, after two attempts. The
    best run, the `.ci/run` of the final tree on 8 cores, took 3,293 s and
    19,290 s of CPU time, so on 2 cores it would need about 161 minutes
    against the limit of 120. The full-build tests fell from 12,441 s to
    9,791 s of CPU time with the rank loops of the enqueue match unrolled
    in simulation, but they still take half the total, and 86% of a
    full-build run is the evaluation of the design. Shorter full-build tests
    or fewer of them would drop checks, and were not made.
17. The read scheduler breaks the rule that urgent requests win over others
    (architecture, Section 4.9) when two banks pick the same port in one
    cycle: the port's turn then decides between its two requests without
    looking at urgency. `unit_read_sched_urgent_turn` fails on it (port 9
    granted its plain request 1 over its urgent request 0 on bank 7) and is
    listed. A change that let the urgent request go first passed every read
    scheduler unit test, the unbounded read-scheduler proof and timing
    alone (+542.7 ps), but `perf_random_64` on the full build fell to
    99.960% and 99.967% on seeds 1 and 2, below its margin of 99.974%, so it
    was taken back. A request is made urgent when it is created with the
    output FIFO low, or later by `port_urgent`, but not when the FIFO runs
    low while it waits, which would let a plain request carrying the next
    cell of the frame in progress lose several picks. That this causes the
    loss was found by reasoning and not tried.
18. The free walker frees at most one cell per bank and cycle, and gets a
    bank only when no egress port reads it there. Sixteen ports of errored
    one-beat frames at one every second cycle offer 8 discard jobs per
    cycle, and multicast releases add up to 5 cells per cycle in bursts, so
    both at once with the egress ports busy cannot be served at that rate
    (architecture, Section 4.6). The unit test `discard_pace` offers the
    first with release bursts beside it, with every walker request granted
    at once.
