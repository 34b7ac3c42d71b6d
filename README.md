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
Flops start from random values (`--x-initial unique` and
`+verilator+rand+reset+2`), while X assignments get fixed values
(`--x-assign fast`), because random X values made the start values of the
assertions' `$past` registers into scheduling triggers. Every mutant copy
is built as `make sim` builds its testbench, with the same Verilator flags
and C++ options, so the generated files that its fault does not reach are
byte-identical to those of the main build and come from its ccache entries.
Mutants run one per core (`MUTANT_JOBS`, default `nproc`), each copy
compiling with one job, and each result line gives the number of generated
files that the fault changed.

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

One `.ci/run` of this tree, from a clean clone with an empty HOME,
restricted to 2 cores with `taskset` (cores 0 and 1, where `nproc` gives
2), ran in 6,980 s (116.3 minutes) and 13,230 s of CPU time,
over the aim of 100 minutes (Known issues, item 25). Every test passed or
was a listed failure (261 passed, the 8 listed failed), and coverage
reached every plan cover point. `make mutants` killed 41 of the 42
rows and failed the run on M48, whose line the read scheduler's change had
removed. M48 then left the table, and the run was not repeated, so no 2-core
run of the final table has passed. Layout runs used four of
the other six cores during the builds and the first 50 minutes of the tests,
and were then stopped for the rest of the run. The stages are given in the
table below, beside the previous tree's 2-core run, whose mutants stage
was not reached.

| Stage | Wall, 2 cores, previous tree | CPU, previous | Wall, 2 cores, this tree | CPU, this tree |
|---|---|---|---|---|
| Builds (lint, elaboration, simulation forms, proofs, eight testbenches) | 1,442 s | 1,938 s | 1,763 s | 2,819 s |
| Tests and coverage | 3,209 s | 6,410 s | 4,154 s | 8,300 s |
| Mutants | not reached | | 1,061 s | 2,111 s |
| Total | 4,655 s up to a coverage failure | 8,348 s | 6,980 s | 13,230 s |

This tree adds 16 entries: `mc_spread_ready`, `xoff_release`,
`mixed_speed_start`, `start_walker`, `release_starve`, `ct_short_tails` and
`jumbo_allowance` on both builds, and two admission unit tests.

## Measured results

All figures are from seed 1 unless a row names its seeds, with flops and
RAMs starting from random values. The test and coverage figures come from
the logs of one 2-core `.ci/run` of this tree, which differs from the final
tree only in the definition of two cover points (Building and testing). The
rows of `make synth`, `make pnr` and `make gate` name their runs, and the
gate-level rows are of earlier trees and were not rerun.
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
| Uniform random unicast, 64-byte frames, no drops | 100% | 100.00% (99.997%) | 99.30%, fails | `make test` (`perf_random_64`) |
| Uniform random unicast, mixed sizes, no drops | 100% | 99.97% | 91.41%, fails | `make test` (`perf_random_mixed`) |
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
| Lossless incast, headroom peak, 64, 129 and 9,216-byte frames | headroom set, 420 cells (150 reduced) | 270, 278, 216 | 51, 50 | `make test` (`pfc_incast_*`) |
| Shaper rates over 100,000 cycles, worst shaper | 0.1% | 0.010% | 0.000% | `make test` (`shaper_max`) |
| Frames of a paused class starting after the pause rises | at most 6 | 6 | 6 | `make test` (`pause_worst`) |
| DWRR byte shares, quanta 1:2:4:8, 64 to 9,216 bytes, worst deviation | 1 point | 0.470 | 0.472 | `make test` (`dwrr_weights`) |
| Strict classes ahead, remainder shared 3:1, worst deviation | 1 point | 0.091 | 0.070 | `make test` (`strict_priority`) |
| Minimum-rate class ahead of backlogged strict and round-robin classes, worst deviation | 1 point | 0.066 | 0.073 | `make test` (`shaper_min_strict`) |
| DWRR byte shares with frames of 64 to 127 bytes, worst deviation | 1 point | 0.131 | 0.107 | `make test` (`dwrr_weights_short`) |
| Line rate at the smallest quantum (64 bytes), 9,216-byte frames | 100% | 99.999% | 100.000% | `make test` (`dwrr_jumbo_quantum`) |
| One-beat errored frames at line rate on every port, discard jobs | pass | pass | pass | `make test` (`err_discard`) |
| Start thresholds of 2, 1, 0, 8 and 9 cells, stored and cut through, cut-through start with exactly the cells needed | pass | pass | pass | `make test` (`start_zero`) |
| Ingress frame rate with one-beat frames, paced and at line rate, no loss | pass | pass on seeds 1, 2 and 3, `s_axis_tready` never low in the paced phases | pass on seeds 1, 2 and 3 | `make test` (`one_beat_ready`) |
| Errored one-beat frames every second cycle beside line-rate multicast, `s_axis_tready` high, no loss | pass | pass on seeds 1, 2 and 3 | pass on seeds 1, 2 and 3 | `make test` (`walker_mix`) |
| Cut-through and stored starts while other ports load the banks, no underrun | pass | pass | pass | `make test` (`urgent_read`) |
| Every class running empty and refilling, largest lag behind the ideal switch | 48 cycles | 32 | 32 | `make test` (`class_refill`) |
| Round-robin classes running empty and refilling beside backlogged ones, worst share deviation | 1 point | 0.453 | 0.561 | `make test` (`dwrr_refill`) |
| Round-robin class sending each frame as its head is fetched, worst share deviation | 1 point | 0.118 | 0.118 | `make test` (`dwrr_fetch`) |
| A busy port filled to its descriptor limit, copies over the limit refused | pass | pass | pass | `make test` (`desc_limit_busy`) |
| Large-frame backlogs drained with urgent reads beside errored one-beat frames on every port, `s_axis_tready` high, no underrun | pass | pass on seeds 1, 2 and 3 | pass on seeds 1, 2 and 3, egress at 99.2% to 99.7% of line rate while draining | `make test` (`urgent_hold`) |
| One-cell multicast copies drained beside errored one-beat frames on every port, `s_axis_tready` high | pass | pass on seeds 1, 2 and 3 | pass on seeds 1 to 10 | `make test` (`discard_fill`) |
| Errored two-cell frames at line rate beside one-cell multicast drains with urgent reads, discard-job queues filled, no frame lost | pass | pass on seed 1, all 16 queues filled, `s_axis_tready` low in runs of up to 18 cycles (Known issues, item 1), seeds 2 and 3 not rerun after the one-cell free change | pass on seed 1, no queue filled | `make test` (`chain_fill`) |
| Aligned stored backlogs released on every port at once, and cut-through frames at line rate written mostly into one bank, beside errored two-cell frames, no underrun | pass | pass on seeds 1 to 10, 17.5% to 18.7% of the cut-through cells in bank 0 (Known issues, item 17) | pass on seeds 1 to 5, 50.5% to 53.1% of the cut-through cells in bank 0 | `make test` (`urgent_crowd`) |
| Releases of one-cell copy pairs meeting errored one-cell frames at one bank, `s_axis_tready` high | pass | pass on seeds 1, 2 and 3, no discard-job queue ever holds a job (Known issues, item 1) | pass on seeds 1 to 5, no discard-job queue ever holds a job | `make test` (`release_meet`) |
| One-cell copies of bank 0 drained on every egress port beside errored one-cell frames at line rate, `s_axis_tready` high in every cycle | pass | pass on seeds 1, 2 and 3 | pass on seeds 1 to 5 | `make test` (`release_meet_max`) |
| Stored reads of every port crowded on one bank at line rate, repeated, long frames included, no underrun | pass | fails on seeds 1, 2 and 3, a stored frame ends in an underrun with 90.6% to 93.4% of the cells in bank 0 (Known issues, item 18) | pass on seeds 1 to 5, 90.6% to 97.9% of the cells in bank 0 | `make test` (`stored_crowd`) |
| Multicast at one beat per cycle from one port, and from every port to groups of two ports, `s_axis_tready` high | pass | pass | pass, where the earlier RTL held `s_axis_tready[1]` low for 109 cycles | `make test` (`mc_spread_ready`) |
| A lossless group released once it empties with its XOFF point below `XON_HYST`, and never raised at an XOFF point of 0 | pass | pass | pass | `make test` (`xoff_release`) |
| Stored starts of one 100 Gb/s port and slower ports in one bank, no underrun | pass | pass | pass on seed 1, and on seeds 2 and 3 before the RTL changes of this tree | `make test` (`mixed_speed_start`) |
| Five 100 Gb/s stored starts in one bank beside waiting chain reads, no underrun | pass | fails, an underrun at egress 4 (Known issues, item 20) | pass on seed 1, and on seeds 2 and 3 before the RTL changes of this tree | `make test` (`start_walker`) |
| Five ports draining backlogs of one bank beside one-cell releases and discards, `s_axis_tready` high, no underrun | pass | fails, an underrun at egress 2 (Known issues, item 20) | pass on seed 1, and on seeds 2 and 3 before the RTL changes of this tree | `make test` (`release_starve`) |
| Short last cells of cut-through frames written to one bank, no underrun | pass | pass | pass on seed 1, and on seeds 2 and 3 before the RTL changes of this tree | `make test` (`ct_short_tails`) |
| A 9,216-byte stored start with the MAC allowance full, no underrun | pass | pass | pass on seed 1, and on seeds 2 and 3 before the RTL changes of this tree | `make test` (`jumbo_allowance`) |
| Top-level tests | | 95 of 100 pass, the 5 listed entries (`stored_crowd` seeds 1 to 3, `start_walker`, `release_starve`) fail | 99 of 102 pass, the 3 listed fail | `make test` |
| Unit tests (six units) | | | 67 of 67 pass | `make test` |
| Lint, Verilator `-Wall` and slang, both builds | clean | clean | clean | `make lint` |
| Elaboration, latches, loops, multiple or missing drivers | none | none | none | `make elab` |
| Formal proofs, five units at small sizes | all pass | all five unbounded, ten proofs with the covers, all pass, 845 s of CPU time in all on 2 cores | | `make formal` |
| RTL line and branch coverage, unit and reduced-build tests | 90% | | 99.46% of lines, 99.59% of branches | `make coverage` |
| Cover points of the verification plan | all hit | | 10 of 10 hit | `make coverage` |
| Mutants killed, deliberate one-line faults | 30 | 41 rows, none waived, all 41 killed in the 2-core CI run of this tree (1,061 s), where M48, whose line was gone, failed the run and then left the table | | `make mutants` |
| Clock, every unit at 1,876 ps, slow corner | 533 MHz on ASAP7 | not run on this tree; on the previous tree the distributor failed by 52.8 ps and every other unit met, worst +11.0 ps (control) (Synthesis, Known issues, item 6) | | `make synth` |
| Read scheduler placed and routed, worst setup and hold slack, slow and fast corners | 0 or more | | under the earlier budgets fails setup by 9.0 ps at the slow corner on `rd_req` to `rd_gnt` (665.6 ps), 353.3 ps at the fast, hold 55.0 and 7.9 ps, no DRC violation; not run under the budgets of this tree, where the grant must leave by 1,020 ps (Known issues, item 7) | `make pnr` |
| Cell bank placed and routed (26,401 cells, 38 macros, die of 29,664 um²) | routed, slack 0 or more | | routed without DRC violations, setup 231.3 and 973.7 ps, hold 58.2 and 6.1 ps, 12,560 MB, earlier attempt, RTL unchanged | `make pnr` |
| Egress scheduler and replicator placed and routed, worst setup and hold slack, slow and fast corners | 0 or more | | under the budgets of this tree: 88.1 and 350.1 ps, 45.1 and 26.1 ps; 172.7 and 332.6 ps (timed again at outputs due at 1,407 ps), 47.9 and 7.8 ps (Layout) | `make pnr` |
| Other units of the reduced build placed and routed | routed, slack 0 or more | | under the budgets of this tree the distributor (203.4 and 344.1 ps setup, 51.6 and 12.8 ps hold) and the reference counts (93.3 and 296.7 ps, 67.8 and 35.6 ps) route and pass; `control_main`, `control_shadow`, `control_queues`, the cell bank, the egress and the link memory passed under the earlier budgets only; `qm_slice_main`, `qm_slice_lanes`, `admission_main`, `admission_counters`, `ingress_main` and `ingress_intake` not routed (Layout, Known issues, item 7) | `make pnr` |
| Gate-level checks of unit netlists from X and against RTL | pass | | reset from X passes on the netlist of every unit (`make gate-units`) and on the routed cell bank and link memory; cell bank comparison (9,570 reads) passed after the earlier floorplan changes, not rerun | `make gate`, `make gate-units` |
| Reduced-build netlist (1,070,944 cells) from X through reset in Icarus | pass | | pass on the RTL before the walker's one-cell frees, not rerun | `make gate` |
| Top-level tests on the reduced-build netlist (`sf_directed`, `mc_groups`) | pass | | whole netlist not run (its Verilator build needs more than this machine). One unit's netlist at a time instead: both pass for all twelve units, the cell bank included, on the RTL of this tree, seed 1 (Known issues, item 9) | `make gate-units` |
| Continuous integration, `.ci/run` from a clean clone with an empty HOME | 30 min on 8 cores, within 120 min | 116.3 min on 2 cores, failed on a mutant row whose line was gone, since removed, over the aim of 100 minutes (Known issues, item 25); not measured on 8 cores (Building and testing) | | `.ci/run` |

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
the RTL of this tree, 1,609 s with 3 jobs (`SYN_JOBS=3`) on six cores at a
peak of 3.4 GB, while a CI run used the other two cores. Its timing was run
again on the same netlists after `syn/sta_unit.tcl` was changed to leave
recovery and removal checks to the timing after placement. The shadow
registers now take their reset from a synchronizer flop of their own, whose
unbuffered net to 9,133 flops gave -185,005 ps on those checks, where the
same tree from `rst_n` had been excluded from the start.

| Unit | Instances | Cells | Flops | Macros | Area (um2) | Worst slack (ps) | Failing endpoints | Worst path |
|---|---|---|---|---|---|---|---|---|
| buffer | 1 | 1,041,320 | 89,136 | 16 | 133,397 | +796.3 | 0 | bank read data to a bank flop |
| distributor | 1 | 53,909 | 4,561 | 32 | 6,906 | -52.8 | 32 | `wr_req` to a prefetch flop |
| admission | 1 | 569,647 | 27,636 | 0 | 68,715 | +35.1 | 0 | counter flop to a counter flop |
| qm_slice | 8 | 86,213 | 8,262 | 24 | 10,736 | +80.9 | 0 | slice flop to an enqueue-arbiter flop |
| link_memory | 1 | 91,166 | 9,508 | 16 | 11,668 | +242.5 | 0 | free-walker flop to a free-walker flop |
| mc_refcount | 1 | 42,755 | 4,336 | 16 | 5,266 | +71.3 | 0 | input flop to a count |
| egress | 16 | 7,751 | 1,150 | 1 | 1,020 | +216.6 | 0 | `rd_gnt` to the read engine |
| ingress | 16 | 47,373 | 9,584 | 0 | 7,067 | +100.7 | 0 | intake flop to the cell queue |
| egress_sched | 16 | 16,725 | 1,686 | 0 | 2,252 | +432.6 | 0 | scheduler flop to a maximum shaper |
| replicator | 1 | 35,221 | 7,248 | 17 | 5,065 | +960.2 | 0 | `stream_ack` to a stream flop |
| read_sched | 1 | 45,802 | 736 | 0 | 4,664 | +120.3 | 0 | `rd_req` to a scheduler flop |
| control | 1 | 629,443 | 80,107 | 1 | 87,153 | +11.0 | 0 | queue counter flop to queue counter flop |
| top | | 4,348,551 | 488,084 | 306 | 574,132 | -52.8 | 32 | distributor |

The distributor fails by 52.8 ps on 32 endpoints, from `wr_req` through the
request ranks and the link-bank match to the prefetch flops. The run before
the write request gained its `ct` bit, with the spreading rule applied to
every write, met with +21.0 ps, and the earlier ones with +44.8 and
+82.6 ps. The `ct` bit only feeds a flop per bank beside that path, so the
change is in how ABC mapped the path, and the path is fixed in the RTL only
when the ranks or the match are cut, which has not been done. Every other
unit meets 1,876 ps.

The distributor's second free-row list per bank adds 16 macros and 576 flops
to it, and its slack fell from +82.6 to +44.8 ps then. Admission's walker returns
add 640 flops, and its worst path is now inside the counters (+68.5 ps
against +38.5 ps from `charge_ret` before). Control's registered shadow
read word adds 32 flops, and its queue counters stay the worst path of the
build. The slice's `stream_ack` passes two gates from its hold flops into
the replicator, and that path is timed only through the settled arrivals,
not in one flat netlist or after placement.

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

`make pnr` places and routes each unit of the reduced build on its own,
because the whole reduced build synthesizes to about a million cells with
254 register-file macros, far beyond one flow run here. Every unit uses the
configuration and SDC in `syn/pnr/` with the OpenROAD flow on ASAP7. The SDC
has the 1,876 ps clock, input delays of 469 ps maximum and 50 ps minimum, and
output delays of 1,407 ps maximum and -50 ps minimum, so that every sender
delivers by the 469 ps that every receiver assumes and holds for 50 ps.
Ports with logic behind them on one side, such as the read grants, share the
period by a table of split budgets (architecture, Section 8.2). The units of
the first table below were routed under these budgets. Every
other result in this section is of the earlier SDC, which gave every output
750 ps maximum and 0 ps minimum, so a combinational output could arrive
later than its receiver's budget and hold across a unit boundary was
checked on neither side. The RAM wrapper builds
RAMs over 4,096 bits from the platform's register-file macros
(`DTM_RAM_MACROS`), and the project's own models of those macros serve the
gate-level runs. Ports sit one track apart on M4 and M5, and a floorplan hook
lowers the utilization only when the ports need a longer perimeter.

The units in the table below were routed under the budgets of this tree,
each on a copy of this tree's RTL, one or two at a time in at most 10 GB each
on cores apart from a CI run. The replicator was routed with outputs due at
750 ps and then timed again on its routed database with every output due at
1,407 ps, which is the figure in brackets. Every unit in it routed without a
DRC violation and meets both corners (`syn/pnr/check.sh`, slow and fast
corner).

| Unit | Cells | Macros | Die (um²) | Setup slack (ps) | Hold slack (ps) | Run time | Peak memory |
|---|---|---|---|---|---|---|---|
| Distributor | 5,259 | 16 | 14,104.5 | 203.4 / 344.1 | 51.6 / 12.8 | 1,375 s | 4,742 MB |
| Reference counts | 23,122 | 0 | 8,450.9 | 93.3 / 296.7 | 67.8 / 35.6 | 3,533 s | 7,381 MB |
| Egress scheduler | 19,044 | 0 | 6,959.4 | 88.1 / 350.1 | 45.1 / 26.1 | 3,739 s | 6,412 MB |
| Replicator | 18,826 | 0 | 6,519.1 | 498.6 / 956.0 (172.7 / 332.6) | 47.9 / 7.8 | 5,916 s | 6,244 MB |

A unit of more than about 50,000 cells is brought under that size first.
The link memory and the distributor lower the wrapper's bound to 1,024 bits
(`DTM_RAM_FLOP_BITS`, set in `config.mk` for these two units only), so their
link RAMs (256 x 11 bits) and free-row lists (256 x 8 bits) are built from
two `fakeregfile_128x64` macros each. The distributor fell from 98,484 cells
in flops to 4,883 cells and 16 macros. Admission, control and the
queue-manager slice are laid out as partitions cut at their own submodule
ports, each through the same configuration and SDC, so that the port
budgets apply at the cuts. The `*_main` partition is synthesized from the
whole-unit block with the other submodules cut out by a synthesis hook
(`admission_cut.tcl`, `control_cut.tcl`, `qm_slice_cut.tcl`,
`ingress_cut.tcl`, all through `cut_ports.tcl`), and the other partitions
have blocks of their own, except `ingress_intake`, which the ingress hook
also cuts from the whole-unit block. The ingress is cut between its intake
and its cell assembly. The partitions are listed in the table below, with
the cells of the flow's synthesis step.

| Unit | Partition | Contents | Cells |
|---|---|---|---|
| Admission | `admission_counters` | Counter block | 40,239 |
| Admission | `admission_main` | Deciders, WRED, XOFF, configuration copies | 35,335 |
| Control | `control_main` | Register interface, port counters, watermarks, ECC log, group table | 34,629 |
| Control | `control_shadow` | Shadow registers and active configuration | 43,792 |
| Control | `control_queues` | Queue counters with 10 register-file macros | 41,546 |
| Queue-manager slice | `qm_slice_main` | Enqueue match, lane lists, prefetch | 47,145 |
| Queue-manager slice | `qm_slice_lanes` | Two of the eight descriptor pools, taken four times | 38,436 |
| Ingress | `ingress_main` | Cell assembly, write requests, enqueue, discard jobs | 22,087 |
| Ingress | `ingress_intake` | Beat intake, staging, decisions | 31,896 |

The shadow register read was combinational across the control cut and
failed by 290.7 ps after clock tree synthesis, so the shadow block now
registers its read word, and the register interface takes it one stage
later with the read latency unchanged (architecture, Section 4.11). Two paths
still cross a cut without a flop on either side, and both are left to be
timed on the assembled unit, because a flop at the cut would change what
the logic does in a cycle.

In admission the descriptor-limit compare that forms `slice_open` and
`port_open` had 132.3 ps of setup slack at floorplan. A decision now sees an
admission's descriptors three cycles after it, the lag of two cycles that
the interface specification (Section 6.2) allows. A flop on the compare
would add a third cycle. Comparing the next count inside the counters would
keep the lag, but it lengthens the counter update of `admission_counters`,
whose worst path had 2.8 ps of slack after global routing, and applies a
committed limit one cycle late.

In the slice a pool's `alloc_valid` follows its `alloc_taken` in the same
cycle, so the path from the enqueue pushes through a pool back into the
enqueue match crosses the cut twice. The budgets time its three parts apart
(1,458 ps in all at floorplan). A flop on `alloc_valid` would offer a taken
index again in the next cycle, so a lane could allocate only every other
cycle. Moving the pool's choice between its two ready halves into
`qm_slice_main` would remove the second crossing with the same behaviour,
but it changes the pool ports, the layout blocks and the slice proofs, and
has not been done.

Both paths lie inside one unit in `make synth`, which times them without
wires and meets 1,876 ps in admission (+68.5 ps) and in the slice
(+90.2 ps). The cell bank's die is sized
to its macros, 352.0 by 84.3 um at 52% utilization and aspect 0.23, with
channels of at least 8.64 um. The ingress (54,638 cells whole) has not
been laid out as partitions yet. Its cut has no flop on either side, as the
staging heads pass the staging buffer's read select and the stage pops
follow them in the same cycle.

Detailed routing needs memory in proportion to the die area and to the
violations left after the first pass. The router keeps the result of every
window of a batch, each batch covering a quarter of the die, until the batch
ends. This attempt routed one partition at a time, alone on six cores in a
memory limit of 20 GB, in the order `control_main`, `control_shadow`,
`control_queues`, while the other units waited for the RTL changes of the
read and free paths. The read scheduler and the distributor then ran on the
final RTL, side by side in 10 GB each. The table below is the output of `syn/pnr/check.sh`
over these runs (slow and fast corner for a routed unit).

```
Unit                 Cells Macros   Die um2 Last stage          Setup WC Setup BC Hold WC Hold BC    DRC   Run s Peak MB  Result
read_sched            3190      0    1177.4 6_report                -9.0    353.3    55.0     7.9      0    2509    3666  FAIL
distributor           5207     16   14069.3 6_report               369.4    954.4    58.9    14.8      0     568    5126  PASS
mc_refcount              -      -         - -                          -        -       -       -      -       -       -  NOT RUN
link_memory              -      -         - -                          -        -       -       -      -       -       -  NOT RUN
qm_slice_main            -      -         - -                          -        -       -       -      -       -       -  NOT RUN
qm_slice_lanes           -      -         - -                          -        -       -       -      -       -       -  NOT RUN
replicator               -      -         - -                          -        -       -       -      -       -       -  NOT RUN
ingress_main             -      -         - -                          -        -       -       -      -       -       -  NOT RUN
ingress_intake           -      -         - -                          -        -       -       -      -       -       -  NOT RUN
admission_main           -      -         - -                          -        -       -       -      -       -       -  NOT RUN
admission_counters       -      -         - -                          -        -       -       -      -       -       -  NOT RUN
control_main         34635      0   13203.6 6_report                88.3    348.1    36.1    26.0      0    3880   12799  PASS
control_shadow       43343      0   17133.8 6_report               183.3    769.3    33.6    33.4      0    4953   17119  PASS
control_queues       41546     10   18984.2 6_report                52.5    601.8    34.2    24.6      0    3411   16263  PASS
egress                   -      -         - -                          -        -       -       -      -       -       -  NOT RUN
egress_sched             -      -         - -                          -        -       -       -      -       -       -  NOT RUN
buffer_bank              -      -         - -                          -        -       -       -      -       -       -  NOT RUN
qm_slice (2)            -?     -?        -? -                         -?       -?      -?      -?     -?      -?      -?  NOT RUN
ingress (2)             -?     -?        -? -                         -?       -?      -?      -?     -?      -?      -?  NOT RUN
admission (2)           -?     -?        -? -                         -?       -?      -?      -?     -?      -?      -?  NOT RUN
control (3)         119524     10   49321.6 6_report                52.5    348.1    33.6    24.6      0   12244   17119  PASS
Slack in ps. A value marked * is the worse corner at the latest finished stage that reports it.
A unit row in parentheses covers its partitions. A value marked ? lacks a partition's figure.
```

`control_main` routed in 3,880 s at a peak of 12,799 MB, from 9,997
violations after the first pass to none after the fifth. It ran on the tree
before the RAM wrapper's two write blocks were merged into one, which
leaves the synthesized logic unchanged (same cell reports for three RAM
sizes with and without macros), and its cut hook gives the same 34,635
cells and ports through the shared cut procedure. `control_shadow` routed
in 4,953 s at 17,119 MB, from 13,563 violations after the first pass, with
its flops reset from a flop of their own, and its worst setup path is no
longer the recovery check that failed by 3.3 ps before. `control_queues` routed in 3,411 s at 16,263 MB, from 11,043 violations
after the first pass, so control routes as its three partitions and its row
in the table passes.

The read scheduler routed without DRC violations but failed setup by
122.1 ps at the slow corner on the path from `rd_req` to `rd_gnt`, which
passes the bank pick in the same cycle. Each bank now picks every held
level of its urgent requests side by side and chooses among the picks
afterwards (architecture, Section 4.9), with the grants unchanged. Routed
alone on one core, that RTL has no DRC violation and takes 665.6 ps from
`rd_req` to `rd_gnt` at the slow corner, so it misses the 750 ps output
budget by 9.0 ps. Once the port budgets of a same-cycle path add up to one
period, the receivers need `rd_gnt` within about 550 ps of `rd_req`, which
this does not reach. In `make
synth` of the full build, with every input at 0 ps, `rd_gnt` settles
1,088.1 ps after the edge. The distributor routed and met both
corners once hold was repaired at the clock tree with 20 ps to spare
(`HOLD_SLACK_MARGIN` in `config.mk`). Its first run, with no margin, missed
the 50 ps input hold of a free-row list macro by 1.2 ps at the fast corner
after routing.

The units below were routed in earlier attempts, whose logs are not on this
machine, so `check.sh` shows them as not run. They are given here from
those runs (slow and fast corner). The read scheduler, the egress and the
link memory have changed since, and their figures are of the earlier RTL.

| Unit | Cells | Die (um²) | Setup slack (ps) | Hold slack (ps) | Run time | Peak memory | RTL changed since |
|---|---|---|---|---|---|---|---|
| Read scheduler | 2,122 | 855 | 73.6 / 392.1 | 67.2 / 46.9 | 469 s | 1,746 MB | yes, fewest-held order |
| Reference counts | 23,122 | 8,451 | 663.2 / 916.7 | 51.4 / 40.8 | 1,810 s | 7,387 MB | no |
| Egress scheduler | 19,044 | 6,959 | 82.0 / 803.7 | 40.8 / 40.6 | 5,839 s | 6,396 MB | no |
| Replicator | 18,826 | 6,519 | 498.6 / 956.0 | 47.9 / 32.3 | 8,037 s | 6,185 MB | no |
| Egress | 7,004 | 17,550 | 449.9 / 965.0 | 58.1 / 26.7 | 2,232 s | 7,420 MB | yes, held cells |
| Cell bank | 26,401 | 29,664 | 231.3 / 973.7 | 58.2 / 6.1 | 2,171 s | 12,560 MB | no |
| Link memory | 18,131 | 12,609 | 40.8 / 368.3 | 32.7 / 31.6 | 2,348 s | 9,100 MB | yes, separate one-cell frees |

`qm_slice_main` (global routing 14.4 and 17.6 ps), `qm_slice_lanes` (375.2 and 45.6 ps), `admission_counters`
(2.8 and 37.5 ps) and `admission_main` (detailed placement, 140.3 and 31.1
ps) have not been routed, and the ingress has not been laid out as its two
partitions. Admission and the ingress changed with the separate free paths and
the spreading rule. The architecture (Section 8.3)
gives the stages and the placement rules.

## Known issues

This is not a release. Every feature of the interface specification is in
the RTL and wired to the top level of both builds, and every verdict that
could have been a lost or corrupted frame has been traced to its cause
(items 2 and 3). The block is not ready for release for five reasons. A
stored frame can still end in an underrun, and so be lost, when the
distributor has placed the consecutive cells of six or more 100 Gb/s ports'
frames in one bank (item 18, `stored_crowd` on the full build), and when
five 100 Gb/s ports start or drain stored frames in one bank beside chain
or release frees (item 20, `start_walker` and `release_starve` on the full
build). The layout budgets now add up across every unit port, and no unit
has been routed under them except the distributor, the reference counts,
the egress scheduler and the replicator, while the read scheduler's grant
path is longer than its new budget (item 7). `make synth` has not been run on the RTL of this tree, and on the
previous tree it missed 1,876 ps in the distributor by 52.8 ps (item 6). No
top-level test has run on the whole netlist (item 9). Each line below gives
an open item and its reason. The tests named in `dv/known_failures.list`
run in CI without failing it.

1. One-cell discard and release jobs use no bank read and no longer share a
   free port. A discard of one written cell leaves its ingress on
   `single_job` in the cycle after the grant of its cell, and the walker
   frees it in the next cycle into the bank's walker list. The distributor
   writes a bank at most once per cycle, so no two such discards meet at a
   bank and none waits. A one-cell release enters a 4-entry release queue of
   its bank and is freed into the read list in a cycle in which no read
   frees a row of that bank, or into the walker list in a cycle without a
   discard for that bank, with its charge returned to admission
   (architecture, Sections 4.3, 4.4 and 4.6). Each free port of a bank so
   carries at most one cell per cycle whatever the traffic. The ingress
   discard-job queue holds only chain jobs, and `a_walk_full_behind_chain`
   in `dtm_ingress_cells` checks that it is full only while the walker
   refuses the chain job at its head. It held in every top-level test run on
   both builds. `release_meet` passes on reduced seeds 1 to 5 and full
   seeds 1 to 3 with `s_axis_tready` high throughout and no discard-job
   queue ever holding a job. `release_meet_max`
   drains one-cell copies of bank 0 on every egress port beside errored
   one-cell frames at line rate, and passes on reduced seeds 1 to 5 and
   full seeds 1 to 3 with `s_axis_tready` high in every cycle. The unit test `one_cell_rate`
   still offers every bank a discard and a release in every cycle. The test
   also waits `WALKER_WINDOW` cycles after each round. Its first round used
   to fail on `s_axis_tready`, so the later rounds had never run. In the
   second, the reference model still held the first round's walker frees
   in its band, could not decide the last lead frames at the group's shared
   limit, which the design refused, and waited for them without end. Jobs
   of two cells or more still walk their chain through bank reads, which
   the read scheduler gives the walker at least once in 33 cycles over
   urgent reads. `chain_fill` sends errored two-cell frames at line rate
   beside urgent drains and fills every discard-job queue of the full
   build, so `s_axis_tready` falls there, which the interface specification
   (Section 3.4) allows for such traffic, and no frame is lost. On the
   reduced build one port feeds each job lane and no queue fills. M44 (an
   ingress discard-job queue taking one entry too many) is killed by the
   full-build `chain_fill` only. The head of a release queue waits at most
   the bank's rows (2,048 full, 256 reduced), because it waits only while
   the bank has both a read free and a discard in the same cycle. The
   number of releases queued has no fixed bound, because the lag of the
   reference counts has none. When it is full the
   job waits in the reference counts' release FIFO, which can hold the
   completions of the egress ports but never an ingress. `discard_pace`
   peaked at 3 of its 4 entries. The distributor proof holds the release
   frees low, because with them free its induction ran past the CPU limit,
   so their path into the read list is checked in simulation only
   (verification plan, Section 6.4).
2. The earlier untraced verdicts of `one_beat_ready` (full build seeds 1 and
   3, frames 13411 and 14540 out of order; reduced build seeds 2 and 3, a
   counter one off and an unknown 9-byte frame) and frame 28018 were all the
   reference model's matching of equal signatures. A frame of up to 7 bytes
   shares its signature with others of the same payload, and the scoreboard
   credited a delivery to the first flow whose head fit it. In every case the
   design sent each frame once, intact and in order. The scoreboard keeps
   such a delivery open until a later delivery or the end of traffic settles
   it. Deliveries still open at the end are settled by pairings, each giving
   every open delivery its own copy in FIFO order. Every distinct pairing is
   played out on a trial copy of the reference model, and the counters read
   at the end must equal those of one pairing, all counters at once, the sum
   of `RX_DROP` and `RX_ERR` included (`short_twins` leaves one such pair in
   one queue and one across two classes and two ingress ports). Every
   end-of-test check compares the counters it reads with each kept pairing
   as a whole, so a count that belongs to one pairing beside a count of
   another fails. A scratch copy of the testbench reading `RX_DROP[2]` one
   high fails `short_twins`, where a range per counter passed it. A test whose
   undecided deliveries need more than 64 pairings at one settlement, or more
   than 256 kept, fails.
3. `start_zero` on the full build stopped on a frame of 5,981 bytes (frame
   15, ingress 14, cut through to port 13) sent as 128 bytes and an error
   beat. The ingress never stalled. With one cell held at the first beat the
   next cell's data could arrive only as the last beat of the first left,
   so one cycle of read-scheduler wait cut the frame, and stored frames were
   cut the same way. Start thresholds below 2 now count as 2 (interface
   specification, Section 4.3, design review DR-23), and `start_zero` passes
   on both builds with seeds 1, 2 and 3. The read scheduler bounds an
   urgent read's wait to 32 cycles at 16 ports, which is longer than the
   lead of a start of 2 cells, so that such a start never underruns still
   rests on these runs.
4. `top_r_perf_random_64` and `top_r_perf_random_mixed` fail on the reduced
   build (99.30% and 91.41%). The ideal output-queued switch itself holds 341
   frames for one port, against a reduced `PORT_DESC_LIMIT` of 48, and 4,660
   cells, against a buffer of 1,024. This is a limit of the reduced build
   (verification plan, Section 5.8).
5. `top_r_pfc_incast_jumbo` fails on the reduced build (port 1 at 97.86% of
   its offered load, no lossless drop). Three jumbo lossless senders need 432
   cells of headroom in a buffer of 1,024 cells (interface specification,
   Section 6.5). The reduced `pfc_incast` tests give the lossy stream's
   group a 16-cell minimum, because at the reduced reset of 2 cells that
   stream is starved by the lossless traffic.
6. `make synth` was not run on the RTL of this tree. On the previous tree
   the distributor missed 1,876 ps by 52.8 ps on its path from `wr_req`
   through the request ranks to the prefetch flops (Synthesis), and the
   multicast offers of this tree add a chain of `Banks/2` levels beside that
   path, whose timing is not known. The fix planned for the miss, taking the
   link bank of each port's previous cell from the distributor's own grant
   history instead of from `wr_req`, has not been made. Every other unit
   met on the previous tree, worst +11.0 ps in control's queue counters.
   `syn/sta_unit.tcl` no longer sets a false path from `rst_n`, and
   `syn/time_units.sh` now fails a unit that has a data path from `rst_n`,
   which has been checked with OpenSTA on the reduced ingress and control
   netlists only (no such path).
7. `make pnr` does not pass. Every unit port now has a budget that adds up
   with the budget of the port it connects to (architecture, Section 8.2),
   every output holds for 50 ps, and the chip ready outputs are gated by
   copies of the reset synchronizer's last stage instead of the reset tree.
   Under these budgets the distributor, the reference counts, the egress
   scheduler and the replicator were routed and pass (Layout). Every earlier result in the Layout section is of the
   old budgets (inputs at 469 ps, outputs 750 ps, minimum output delay
   0 ps), under which a combinational grant could leave the read scheduler
   at 1,126 ps while its receivers assumed 469 ps. The read scheduler now
   picks every held level side by side and takes 665.6 ps from `rd_req` to
   `rd_gnt` at the slow corner after routing, which still misses the old
   750 ps output budget by 9.0 ps and the new one (grants out by 1,020 ps)
   by about 230 ps. Shortening it further needs a lagged fewest-held mask
   with its proof, a precomputed round-robin precedence, or grants from
   flops, none of which has been written. On the area-mapped netlists of
   `make gate-units`, with no wires, the egress takes `rd_gnt` at 1,020 ps
   with 549.8 ps to spare and the link memory `wk_gnt` with 231.4 ps, which
   only indicates that the receivers' side fits. The splits of the
   admission, slice and ingress cuts are even shares that have not been
   measured, and the default of delivering every registered output by
   469 ps has not been checked for the link memory, the reference counts,
   the ingress enqueue ports and the egress `rd_req`. `qm_slice_main`,
   `qm_slice_lanes`, `admission_main`, `admission_counters`,
   `ingress_main` and `ingress_intake` have never been routed. The egress
   and the link memory were started under the new budgets and stopped in
   detailed routing to keep the timed CI run off a loaded machine, so the
   receivers of the read grants have no routed figure yet.
8. Admission and control remain far larger than one layout run here, and
   are laid out as partitions (Layout). On the
   reduced build admission fell from 91,739 to 63,444 cells (one WRED
   multiplier in the sweep, narrower counter updates) and control from
   123,645 to 112,031 cells. The active and shadow register copies alone
   take about 43,000 cells of the reduced control, because a commit copies
   every register in one cycle, and the port counters (2,968 flops reduced)
   stay in flops because `counter_carry` presets them by name.
9. No top-level test has run on the reduced-build netlist as a whole. The
   netlist (1,064,780 cells) synthesized in 6,721 s, and its Verilator
   build needs more than this machine gives: the hierarchical build was
   stopped by the kernel at 5.04 GB on the shared machine, and with 18 GB
   free the flat build's C++ would have compiled for hours (Verification
   Plan, Section 9.4). Icarus cannot run the testbench, which uses classes
   and DPI. Instead, `sf_directed` and `mc_groups` ran with one unit's
   netlist at a time in place of its RTL (`make gate-unit-top-UNIT`,
   architecture, Section 8.4), on seed 1 and the RTL of this tree, and
   both pass for all twelve units, the cell bank included, which is
   synthesized from its RTL module for its turn. No run has two units' netlists together, and the tests are short (6,052
   and 8,797 cycles). The reset check from X passes on the netlist of every
   unit, and on the routed netlists of the cell bank and the link memory.
   The link memory's and the distributor's gate-level netlists keep their
   small RAMs in flops, where their layouts use macros, and the link memory
   with macros passed both tests in one run.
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
    cycles per class. A scratch copy of the RTL that clears a backlogged
    class's deficit whenever its head is not shown passes `class_refill`,
    `dwrr_refill`, `dwrr_weights` and `dwrr_weights_short`, but fails
    `dwrr_fetch` on seeds 1, 2 and 3 (class 1 at 76.4% to 76.5% of the
    round-robin bytes against 91.4%), and is mutant M47. `dwrr_fetch` paces
    its class so that each frame arrives within the 5 cycles a placed packet
    takes to be shown (architecture, Section 4.7). A design that showed heads
    sooner would let that queue run empty between frames, lose the deficit
    by rule and fail the test while being correct.
12. The model's allowances. A threshold is checked exactly only for frames
    sent one at a time into paused queues. `adm_edge` fills a queue and a
    group threshold one cell at a time, and fails with either compare off by
    one in a scratch copy of the RTL, which `adm_drop` missed for the queue
    threshold. In busy traffic a frame near a saturated threshold is still
    counted as a loose charge, because whether the design admitted it shows
    only when it or a later frame of its flow leaves, and the cells an
    egress port has read ahead are not seen at the ports, so an admission a
    few cells over the threshold cannot be told from a correct one. The
    descriptor allowances are counted per egress port, never more than the
    copies a port still has to send. The check at delivery takes off only
    the packets a port could have chosen by the decision, judged from the
    frames it starts after it, and skips copies that might have used their
    group minimum, because that rule bypasses the descriptor limits and
    nothing at the ports bounds the minimum in use. A port that keeps chosen
    packets waiting still hides an overshoot below 7 descriptors, because
    they do not show on the wire before they start. A design admitting 3
    copies over `PORT_DESC_LIMIT`, played by giving the model a limit 3
    lower, passes `desc_limit_busy` and `shaper_max`, while one refusing 8
    under it now fails `shaper_max`. In a paused queue the limit is exact
    (`adm_drop` fails with the limit raised by 3 in a scratch copy).
    Within one pairing of undecided deliveries the split of refused copies
    between the `Q_DROP_*` reasons stays a range, because the first failing
    check is hidden by the counter lag, and so does the choice between
    flagging and discarding an errored cut-through copy.
    Under ECC injection a flagged copy with a corrupted head is still
    matched by its length, because the interface specification (Section
    4.4) leaves every byte of such a copy undefined. Other flagged copies of
    4 bytes or more are told apart by their head word, and shorter ones are
    settled by the pairings of item 2. A scratch copy of the RTL that sends
    a copy flagged for an ECC double error twice fails `ecc`, but no scratch
    fault has duplicated a flagged cut-through copy (errored, short, long or
    underrun), so that case is not measured. A scratch copy admitting 3
    cells over a queue's threshold fails `adm_drop` and `adm_edge`, while
    `uc_random`, `wred_ecn`, `lossy_incast_partner` and `perf_incast` never
    reached the fault.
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
16. CI's time on 8 cores was not measured with this tree. The aim is 30
    minutes, and the last 8-core run, before the mutants ran one per core,
    took 66.4 minutes on a machine shared with two layout flows.
17. Each egress request carries its urgency and the cells its port holds
    for the frame being sent (`held`), both taken from the output FIFO of
    the previous cycle, also while it waits. `held` counts from the head up
    to the frame's last cell or the first read not yet granted, up to 3,
    scaled by the port's speed to cell times of a 100 Gb/s port and capped
    at 3 again. Each bank serves the urgent requests holding the fewest
    first, then round robin (architecture, Section 4.9). A walker request
    waits at most 32 cycles and an urgent request at most
    `2P - 1 + ceil(2P / 33)` cycles (8 at 4 ports, 32 at 16) while no urgent
    request of its bank holds fewer cells, both proved at 4 ports with
    urgency and held cells left free, and the read-scheduler proof shows
    that no grant passes another port's urgent request of the same bank
    holding fewer cells. The distributor ranks a bank given a cut-through
    cell in the previous cycle behind every other open bank (Section 4.4),
    so the cut-through cells of one bank are written at least 2 cycles
    apart while another bank is open. `urgent_crowd` passes on the full
    build with seeds 1 to 10 (17.8% to 18.4% of its cut-through cells in
    bank 0) and on the reduced build with seeds 1 to 5. With the rule
    applied to every write, stored cells moved too and `shaper_min_strict`
    fell 0.136% below a class minimum on full seed 1 (item 19), so the rule
    counts cut-through cells only and stored placement is as before. The
    read lead is one budget per bank (Section 4.9.1). At the reset settings
    at most five reads may fall due in any five cycles of a bank, the due
    walker read included, and three cut-through reads ready in one cycle
    leave a margin of 1 cycle. The cases beyond the budget are listed there:
    more than one read per cycle at a bank over a long stretch, six or more
    reads due in five cycles (for example five stored starts at a start of
    2 with their third cells in one bank beside the due walker read), cut-
    through cells written to one bank in consecutive cycles when no other
    bank is open, and a slower port near the end of a part-sent head cell.
    A reset `EGR_START` of 3 would take the stored starts out of the budget
    for one cell time of stored latency, and the reset value is still 2.
    No test yet starts stored frames of mixed speeds in one bank, starts
    five stored frames beside a due walker read, or sends short last cells
    of cut-through frames into one bank (design review DR-30, DR-31 and
    DR-34). The egress read engine asserts the low-FIFO wait bound while its
    port holds no cell of its frame (`a_low_wait`), which is rarely reached.
18. `stored_crowd` fails on the full build with seeds 1, 2 and 3 and is
    listed. A stored frame ends in an underrun, which the interface
    specification (Section 4.3) does not allow, and `a_stored_underrun` in
    the egress output stops the run (seed 1: port 1). The test empties bank
    0 below paused backlogs in the other banks, so that 92.8% of the cells
    of its next frames are written to bank 0, and releases class 6 on all
    16 ports at once with the MACs at 100 Gb/s. Sixteen ports need about 2.9
    reads per cycle, and one bank gives one. Placement by occupancy allows
    this, and no read order can supply more than about five 100 Gb/s ports
    reading consecutive cells from one bank (architecture, Section 4.9.1).
    This is a fault of the design that can lose a frame. The distributor
    would have to keep the consecutive cells of a packet apart within the
    least-occupied placement. Making every stored cell after the first a
    spread request, placed through the multicast offers, took those cells
    off the least-occupied bank (design review DR-36), and the fill phase
    of `stored_crowd`, `urgent_crowd`, `release_meet` and
    `release_meet_max`, which places one writer's n-th cell in bank
    n mod Banks by occupancy, then missed its banks for 191 of 384 cells on
    the reduced build and 4,773 of 5,120 on the full build, so that rule
    was withdrawn. A rule that keeps stored cells in the rank match and
    withholds a grant whose bank holds one of the packet's latest cells has
    not been written, and it lengthens the grant path of item 6. The
    reduced build passes `stored_crowd` on seeds 1 to 5, because 4 ports at
    100 Gb/s need 0.73 reads per cycle.
19. The rate check of the minimum-shaper tests measures a class from the
    first beat of its first frame to that of its last in the window. A
    packet is charged to the minimum bucket when it is chosen, and up to 6
    packets of a port can be chosen before they start, so each end of the
    window can move by the wire time of a few frames. Over 40 port and
    phase figures of `shaper_min_strict` on seeds 1 to 3, taken on the
    earlier tree and with the spreading rule applied to every write, the
    measured rate fell from 0.066% below to 0.24% above the minimum, against
    the 0.1% that the test allows, while the verification plan (Section 5.5)
    takes this jitter to be under 0.01%. The seed-1 figures of this tree are
    those of the earlier tree digit for digit, but a change that moves
    read timing can move them past the limit without a fault, as the
    spreading rule applied to stored cells did. A measurement from choice
    times or a fitted slope would remove the margin problem, and has not
    been written.
20. `start_walker` and `release_starve` fail on the full build (seed 1) and
    are listed. Both pass on the reduced build with seeds 1 to 3. In
    `start_walker` five 100 Gb/s ports hold twelve 3-cell stored frames
    each in bank 0 and start them in one cycle at the reset `EGR_START`,
    while errored two-cell frames on every ingress keep chain reads of bank
    0 waiting, and `a_stored_underrun` fires at egress 4 near cycle 36,218.
    In `release_starve` ports 1 to 5 drain one-cell copy pairs and then
    three-cell unicast backlogs of bank 0 while every ingress sends errored
    one-beat or two-cell frames, and egress 2 underruns near cycle 45,763,
    so its ready and `FREE_CELLS` checks did not run on the full build.
    Architecture Section 4.9.1 lists more than five reads due in five cycles
    of one bank as not covered, and the interface specification allows no
    underrun of a stored frame, so both are faults of the design that can
    lose a frame (design review DR-31 and DR-33).
21. A multicast cell after the first is offered the `Banks/2` banks of one
    parity per cycle, taken level by level, and the architecture (Section
    4.4) gives 4 cycles between its grants while every bank holds two
    prefetched rows. The bound is argued for the reduced build and checked
    in the full build only by the distributor's unit testbench and
    `a_spread_pace`. A reservation that loses its link bank is made again
    and may take an offer that another port needed (design review DR-37),
    so `a_spread_pace` leaves out the cycles with a lost reservation, and no
    test yet sends spread requests beside link-bank conflicts.
    `mc_spread_ready` fails on the earlier RTL on the reduced build only
    (`s_axis_tready[1]` low 109 cycles from cycle 148), because the full
    build's 16 banks did not lock, and it passes on both builds now. The
    distributor's proof and every top-level test passed with the offers in
    the 2-core CI run of this tree, apart from the listed failures.
22. Copies of one multicast packet read in step by many ports ask one bank
    for a read per copy within one cell time (design review DR-38), which is
    the case of six or more reads due within five cycles that architecture
    Section 4.9.1 lists as not covered. No test sends a stored jumbo
    multicast frame to all ports of an empty block.
23. The interface specification (Section 6.3) gives the rise of XOFF within
    16 cycles but no bound on its fall after a group empties. `xoff_release`
    allows 20 cycles after the reference model clears the group, the rise
    bound plus the return lag of Section 6.2.
24. The ready copies of the reset synchronizer are identical flops, which a
    synthesis tool may merge into the last stage of the synchronizer when
    the top level is synthesized whole. The unit flows never see them
    together, and no keep attribute is set.
25. One 2-core `.ci/run` of this tree took 116.3 minutes, over the aim of
    100 minutes that leaves a margin under the 120-minute limit of a CI run
    on a 2-core machine. Its mutants stage took 1,061 s against 541 s
    on an earlier tree, which has not been broken down. The tests and coverage stage took 4,154 s against
    3,209 s on the previous tree, with about 330 s of CPU time added by the
    seven new top-level tests of both builds, and the rest while layout runs
    shared the machine's memory with it. The run was not repeated on a
    quiet machine. Shortening the longest full-build entries or running the
    mutants of unchanged units less often would restore the margin, and
    neither has been done.
