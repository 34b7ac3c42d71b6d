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
  and a free walker whose chains belong to each ingress port and bank, with
  a pool shared by the banks' releases;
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

The folders of the repository are given in the table below.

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
the proofs, lint, elaboration and the eight testbench builds share one
parallel make with as many jobs as `nproc` reports, with the proofs named
first so that they start at once. Each testbench is
verilated and then compiled by a sub-make that takes its jobs from that
make, so builds side by side never run more compile jobs than there are
cores. Then `make coverage` runs `make test` on every core, starting the
entries in the order of `dv/tests.list` (longest CPU time first), and merges
the coverage of those runs. Last, `make mutants` runs each mutant against
the tests its row names, starting with the test that killed it in the last
recorded run, and stops at its first failing test. The mutant rows of the full build
start first. Six full-build throughput tests (`perf_perm_64`,
`perf_perm_one_class`, `perf_perm_mixed`, `perf_perm_jumbo`,
`perf_random_64` and `perf_incast`), nineteen longer full-build
scheduling, shaping, line-rate and flow-control tests (`dwrr_jumbo_quantum`,
`shaper_min_strict`, `shaper_min`, `shaper_min_backlogged`, `shaper_max`,
`shaper_change`, `strict_priority`, `perf_write_sf`, `perf_write_ct`,
`ct_seq_wrap`, `mc_line_rate`, `dwrr_weights`, `dwrr_weights_short`,
`dwrr_fetch`, `pfc_incast_jumbo`, `pfc_mixed`, `wred_ecn`,
`commit_line_rate` and `start_zero`), ten full-build flow-control, pause,
error and speed tests (`pfc_incast_64`, `pfc_incast_129`, `pfc_slice_incast`,
`lossy_incast_partner`, `pause`, `pause_worst`, `mc_err`, `mc_reset`,
`walker_mix` and `speeds`), eleven full-build crowd, start and placement
tests (`plain_start_wait`, `ct_paused_crowd`, `start_walker`,
`jumbo_allowance`, `short_beside_long`, `stored_crowd_repeat`,
`release_starve`, `short_crowd`, `ct_low_mark`, `ct_paused_spread_crowd`
and the second seed of `short_spread_crowd`), twelve full-build crowd,
release and multicast tests (`release_meet`, `stored_crowd`,
`release_meet_max`, `least_occupied_stored`, `ct_low_mark_crowd`,
`short_spread_crowd`, `stored_beat_ready`, `ct_paused_spread_crowd2`,
`urgent_crowd`, `mc_link_conflict`, `mc_jumbo_all` and `mc_broadcast`), all
of whose reduced-build entries stay in `make ci`, the full-build tests of the read rank, the
starts and the cut-through write gap and both entries of
`perf_perm_three_cells`, and the further seeds of the full-build crowd and
release tests are in `dv/tests_extended.list` and run in `make test-extended`, not in
`make ci`, to keep a 2-core run well within its time (Known issues, item 25).
Each list writes its CPU times and coverage data under its own name in the
build folder (`logs/times_tests.txt` and `coverage_tests/` for
`dv/tests.list`), so `make test-extended` leaves the results of `make test`
in place. Every build compiles
through one ccache in the build folder, which starts empty in every CI run.

Every testbench is verilated with `-fno-dedup`, because gate
deduplication merged nothing in them and took most of each verilation. The
two top-level testbenches are verilated with `--output-split-cfuncs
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
| Each proof, all its processes together | 900 s | `FORMAL_CPU_LIMIT` | ten times the limit (`FORMAL_WALL_LIMIT`) |

One `.ci/run` of this tree from a clean clone with an empty HOME,
restricted to cores 0 and 1 with `taskset`, passed in 5,334 s
(88.9 minutes), under the aim of 100 minutes and the limit of 120,
with layout flows, a synthesis and test runs of other work on the other
six cores throughout. The tree handed over differs from the timed one only
in the README, the design review, the verification plan and a comment of
the read scheduler (Measured results). An earlier run of the same RTL
failed in its mutant stage, because M44 was then tried against
`chain_fill` only. The stages of the run are given in the table below.

| Stage | Wall | CPU |
|---|---|---|
| Builds (lint, elaboration, simulation forms, proofs, eight testbenches) | 1,523 s | 2,987 s |
| Tests and coverage | 2,149 s | 4,290 s |
| Mutants | 1,661 s | 3,216 s |

## Measured results

All figures are from seed 1 unless a row names its seeds, with flops and
RAMs starting from random values. The figures of rows that name `make test`
come from the logs of the 2-core `.ci/run` of this tree, and those that name
`make test-extended` from one run of `make test-extended` on the RTL before
the walker's chains per source (Known issues, item 27), in which every entry
passed except the four listed failures (`start_latency_crowd`,
`ct_paused_crowd` and both builds of `walk_lane_block`). The full-build
figures of the walker, release and multicast rows come instead from one run
of fifteen of its entries on this tree's RTL (`walk_lane_block`,
`walk_lane_block_many`, `walk_release_block`, `walker_mix`,
`release_meet`, `release_meet_max`, `release_starve`, `mc_line_rate`,
`mc_jumbo_all`, `mc_broadcast`, `mc_err`, `mc_reset`, `mc_link_conflict`,
`urgent_crowd` and `ct_low_mark_crowd`). The rows of `make synth`, `make pnr` and `make gate`
name their runs, and the gate-level rows name the tree of each netlist.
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
| Uniform random unicast, 64-byte frames, no drops | 100% | 100.00% (99.997%) | 99.30%, fails | `make test` (reduced), `make test-extended` (full) (`perf_random_64`) |
| Uniform random unicast, mixed sizes, no drops | 100% | 99.92% | 91.78%, fails | `make test` (`perf_random_mixed`) |
| Permutation rounds, 64-byte frames | 100% | 100.00% | 100.00% | `make test` (reduced), `make test-extended` (full) (`perf_perm_64`) |
| Permutation rounds, mixed sizes | 100% | 99.91% | 99.92% | `make test` (reduced), `make test-extended` (full) (`perf_perm_mixed`) |
| Permutation rounds, each port's traffic in one class | 100% | 100.00% | 100.00% | `make test` (reduced), `make test-extended` (full) (`perf_perm_one_class`) |
| Permutation rounds, 9,216-byte frames | 100% | 100.00% | 100.00% | `make test` (reduced), `make test-extended` (full) (`perf_perm_jumbo`) |
| Worst-case write rate, 129-byte frames, store-and-forward | 100% | 100.00% | 100.00% | `make test` (reduced), `make test-extended` (full) (`perf_write_sf`) |
| The same, cut-through | 100% | 100.00% | 100.00% | `make test` (reduced), `make test-extended` (full) (`perf_write_ct`) |
| 15-to-1 lossy incast of 64-byte frames | 100% | 99.99% | 99.99% | `make test` (reduced), `make test-extended` (full) (`perf_incast`) |
| Line-rate multicast, 129-byte frames at 50% load to two ports | 100% | 100.00% | 100.00% | `make test` (reduced), `make test-extended` (full) (`mc_line_rate`) |
| Cut-through first-beat latency, maximum over 1,000 probes at 90% load | 48 cycles | 38 | 39 | `make test` (`ct_latency`) |
| Its spread | 4 cycles | 2 | 3 | `make test` (`ct_latency`) |
| Lossless incast, XOFF delay after a threshold crossing | 16 cycles | 0 | 0 | `make test` (reduced), `make test-extended` (full) (`pfc_incast_64`, `pfc_incast_129`) |
| Lossless incast, lossless drops | 0 | 0 | 0, the 9,216-byte test fails | `make test` (reduced `pfc_incast_64`, `pfc_incast_129`, `pfc_incast_jumbo`), `make test-extended` (full) |
| Lossless incast, headroom peak, 64, 129 and 9,216-byte frames | headroom set, 420 cells (150 reduced) | 270, 278, 216 | 50, 50 | `make test` (reduced), `make test-extended` (full) (`pfc_incast_*`) |
| Shaper rates over 100,000 cycles, worst shaper | 0.1% | 0.009% | 0.001% | `make test` (reduced), `make test-extended` (full) (`shaper_max`) |
| Frames of a paused class starting after the pause rises | at most 6 | 6 | 6 | `make test` (reduced), `make test-extended` (full) (`pause_worst`) |
| DWRR byte shares, quanta 1:2:4:8, 64 to 9,216 bytes, worst deviation | 1 point | 0.540 | 0.521 | `make test` (reduced), `make test-extended` (full) (`dwrr_weights`) |
| Strict classes ahead, remainder shared 3:1, worst deviation | 1 point | 0.097 | 0.064 | `make test` (reduced), `make test-extended` (full) (`strict_priority`) |
| Minimum-rate class ahead of backlogged strict and round-robin classes, worst deviation | 1 point | 0.102 | 0.025 | `make test` (reduced), `make test-extended` (full) (`shaper_min_strict`) |
| DWRR byte shares with frames of 64 to 127 bytes, worst deviation | 1 point | 0.131 | 0.107 | `make test` (reduced), `make test-extended` (full) (`dwrr_weights_short`) |
| Line rate at the smallest quantum (64 bytes), 9,216-byte frames | 100% | 99.999% | 100.000% | `make test` (reduced), `make test-extended` (full) (`dwrr_jumbo_quantum`) |
| One-beat errored frames at line rate on every port, discard jobs | pass | pass | pass | `make test` (`err_discard`) |
| Start thresholds of 2, 1, 0, 8 and 9 cells, stored and cut through, cut-through start with exactly the cells needed | pass | pass | pass | `make test` (reduced), `make test-extended` (full) (`start_zero`) |
| Ingress frame rate with one-beat frames, paced and at line rate, no loss | pass | pass on seed 1, `s_axis_tready` never low in the paced phases, and on seeds 2 and 3 on an earlier tree | pass on seed 1, and on seeds 2 and 3 on an earlier tree | `make test` (`one_beat_ready`) |
| Errored one-beat frames every second cycle beside line-rate multicast, `s_axis_tready` high, no loss | pass | pass on seed 1, and on seeds 2 and 3 on an earlier tree | pass on seed 1, and on seeds 2 and 3 on an earlier tree | `make test` (reduced), `make test-extended` (full) (`walker_mix`) |
| Cut-through and stored starts while other ports load the banks, no underrun | pass | pass | pass | `make test` (`urgent_read`) |
| Every class running empty and refilling, largest lag behind the ideal switch | 48 cycles | 32 | 32 | `make test` (`class_refill`) |
| Round-robin classes running empty and refilling beside backlogged ones, worst share deviation | 1 point | 0.702 | 0.000 | `make test` (`dwrr_refill`) |
| Round-robin class sending each frame as its head is fetched, worst share deviation | 1 point | 0.118 | 0.118 | `make test` (reduced), `make test-extended` (full) (`dwrr_fetch`) |
| A busy port filled to its descriptor limit, copies over the limit refused | pass | pass | pass | `make test` (`desc_limit_busy`) |
| Large-frame backlogs drained with urgent reads beside errored one-beat frames on every port, `s_axis_tready` high, no underrun | pass | pass on seed 1, and on seeds 2 and 3 on an earlier tree | pass on seed 1, egress at 99.6% of line rate while draining, and on seeds 2 and 3 on an earlier tree | `make test` (`urgent_hold`) |
| One-cell multicast copies drained beside errored one-beat frames on every port, `s_axis_tready` high | pass | pass on seed 1, and on seeds 2 and 3 on an earlier tree | pass on seeds 1 and 4, and on seeds 2, 3 and 5 to 10 on an earlier tree | `make test` (`discard_fill`) |
| Errored two-cell frames at line rate beside one-cell multicast drains with urgent reads, discard-job queues filled, no frame lost | pass | pass on seed 1, all 16 queues filled, `s_axis_tready` low in runs of up to 28 cycles (Known issues, item 1), and on seeds 2 and 3 on an earlier tree | pass on seed 1, no queue filled | `make test` (`chain_fill`) |
| Aligned stored backlogs released on every port at once, and cut-through frames at line rate written mostly into one bank, beside errored two-cell frames, no underrun | pass | pass on seed 1, 12.8% and 13.1% of the cut-through cells in bank 0, and on seeds 2 to 10 on the RTL before the chains per source, 12.6% to 13.5% over those seeds | pass on seeds 1 to 5 | `make test` (reduced), `make test-extended` (full and further seeds) (`urgent_crowd`) |
| Releases of one-cell copy pairs meeting errored one-cell frames at one bank, `s_axis_tready` high | pass | pass on seed 1, and on seeds 2 and 3 on the RTL before the chains per source, no discard-job queue ever holds a job (Known issues, item 1) | pass on seeds 1 to 5, no discard-job queue ever holds a job | `make test` (reduced), `make test-extended` (full) (`release_meet`) |
| One-cell copies of bank 0 drained on every egress port beside errored one-cell frames at line rate, `s_axis_tready` high in every cycle | pass | pass on seed 1, and on seeds 2 and 3 on the RTL before the chains per source | pass on seeds 1 to 5 | `make test` (reduced), `make test-extended` (full) (`release_meet_max`) |
| Stored reads of every port crowded on one bank at line rate, repeated, long frames included, no underrun | pass | pass on seeds 1, 2 and 3, 20.0% of each round's cells in bank 0 where 90.6% to 93.4% were before the cells of a packet were kept apart (Known issues, item 18) | pass on seeds 1 to 5 | `make test` (reduced), `make test-extended` (full and further seeds) (`stored_crowd`) |
| Multicast at one beat per cycle from one port, and from every port to groups of two ports, `s_axis_tready` high | pass | pass | pass, where the earlier RTL held `s_axis_tready[1]` low for 109 cycles | `make test` (`mc_spread_ready`) |
| A lossless group released once it empties with its XOFF point below `XON_HYST`, and never raised at an XOFF point of 0 | pass | pass | pass | `make test` (`xoff_release`) |
| Stored starts of one 100 Gb/s port and slower ports in one bank, no underrun | pass | pass | pass on seed 1, and on seeds 2 and 3 on an earlier tree | `make test` (`mixed_speed_start`) |
| Five 100 Gb/s stored starts in one bank beside waiting chain reads, no underrun | pass | pass | pass | `make test` (reduced), `make test-extended` (full) (`start_walker`) |
| Five ports draining backlogs of one bank beside one-cell releases and discards, `s_axis_tready` high, no underrun | pass | pass | pass | `make test` (reduced), `make test-extended` (full) (`release_starve`) |
| Multicast spread requests beside link-bank conflicts, `s_axis_tready` high | pass | pass, longest wait of a spread request for its grant 8 cycles | pass, 5 cycles | `make test` (reduced), `make test-extended` (full) (`mc_link_conflict`) |
| Stored jumbo multicast frames to every port of an idle block, repeated, no underrun | pass | pass | pass | `make test` (reduced), `make test-extended` (full) (`mc_jumbo_all`, `mc_broadcast`) |
| Stored crowd on one bank repeated with short and long frames mixed, no underrun | pass | pass | pass | `make test` (reduced), `make test-extended` (full) (`stored_crowd_repeat`) |
| Long stored frames beside one-cell frames in one bank with waiting chain reads, no underrun | pass | pass | pass | `make test` (reduced), `make test-extended` (full) (`short_beside_long`) |
| Every ingress at one beat per cycle, stored, multicast and cut-through writers, `s_axis_tready` high | pass | pass | pass | `make test` (reduced), `make test-extended` (full) (`stored_beat_ready`) |
| Cut-through frames at a low mark of 0 to 2 crowding one bank, no underrun | pass | pass, without reaching the crowded case (Known issues, item 18) | pass | `make test` (reduced), `make test-extended` (full) (`ct_low_mark`) |
| Cut-through frames from paused queues crowding one bank, no underrun | pass | fails before the release, its cells no longer crowd bank 0 (Known issues, item 18) | fails the same way | `make test` (reduced), `make test-extended` (full) (`ct_paused_crowd`) |
| Three-cell stored frames of every port with their last cells in one bank, no underrun | pass | pass, 128 of 128 last cells in bank 2 once waiting cells take the least-occupied allowed bank, the frames starting whole (Known issues, item 18) | pass | `make test` (reduced), `make test-extended` (full) (`short_crowd`) |
| Three-cell stored frames of every port with their last cells crowded on one bank by the placement rule, no underrun | pass | pass on seeds 1 to 3, 96 of 96 last cells in bank 2 in every round, with stored frames of up to 3 cells started whole (Known issues, item 18) | pass on seed 1, 32 of 32 last cells of each round in one bank, and on seeds 2 and 3 on an earlier tree | `make test` (reduced), `make test-extended` (full and further seeds) (`short_spread_crowd`) |
| Cut-through reads crowded on one bank at `EGR_LOW` 0, 1 and 2, no underrun | pass | pass on seed 1 (Known issues, item 17). Earlier runs, seeds 2 and 3 among them, wrote the marks without a commit and so ran at the reset `EGR_CFG` | pass on seed 1, with the same caveat for the earlier runs | `make test` (reduced), `make test-extended` (full) (`ct_low_mark_crowd`) |
| Complete 9-cell cut-through frames of every port in paused queues, first cells and ninth cells in bank 0, released together, no underrun | pass | pass on seeds 1 to 3, every first cell and 16 of 16 ninth cells in bank 0 in every round (Known issues, item 18) | pass on seed 1, and on seeds 2 and 3 on an earlier tree | `make test` (reduced), `make test-extended` (full and further seeds) (`ct_paused_spread_crowd2`) |
| Start reads of one port's stored frames in a bank crowded by other ports' long frames, longest wait | 81 cycles (15 reduced), no underrun | 15 on seed 1, 13 and 12 on seeds 2 and 3 | 3 on seed 1 | `make test` (reduced), `make test-extended` (full) (`plain_start_wait`) |
| Cells of 40-cell stored frames placed in the least-occupied bank they may use | pass | pass on seed 1, 240 of 240 cells, and on seeds 2 and 3 on an earlier tree (Known issues, item 18) | pass on seed 1, 120 of 120 cells, and on seeds 2 and 3 on an earlier tree | `make test` (reduced), `make test-extended` (full) (`least_occupied_stored`) |
| Paused cut-through frames with their third cells crowded on one bank, no underrun | pass | pass, 32 of 32 third cells in bank 2 in every round (Known issues, item 18) | pass, 16 of 16 | `make test` (reduced), `make test-extended` (full) (`ct_paused_spread_crowd`) |
| Short last cells of cut-through frames written to one bank, no underrun | pass | pass | pass on seed 1, and on seeds 2 and 3 on an earlier tree | `make test` (`ct_short_tails`) |
| A 9,216-byte stored start with the MAC allowance full, no underrun | pass | pass | pass on seed 1, and on seeds 2 and 3 on an earlier tree | `make test` (reduced), `make test-extended` (full) (`jumbo_allowance`) |
| Six long stored frames starting in one cycle with their fourth cells in bank 0 beside one-cell frames of every other port, at `EGR_LOW` 3 and 0, no underrun | pass | pass at both marks, three rounds, placement reached in each | pass | `make test` (reduced), `make test-extended` (full) (`start_beside_short`) |
| Start read of an idle port beside ports below their minimum rate at `EGR_LOW` 0, longest wait | 33 cycles (9 reduced) | 9 | 3 | `make test` (reduced), `make test-extended` (full) (`low_mark_min_rate`) |
| Cut-through first beat of an idle port beside 15 ports' stored reads crowding its bank | 48 cycles, spread 4 | fails its probe, the crowd not reached (Known issues, item 17) | | `make test-extended` (`start_latency_crowd`) |
| Six aligned 4-cell stored starts in one bank beside errored frames, no underrun | pass | pass | | `make test-extended` (`start_crowd_4`) |
| Four-cell stored frames of every port with positions 2 and 3 crowded on one bank, no underrun | pass | pass | | `make test-extended` (`short_spread_crowd_4`) |
| Three-cell cut-through frames of every port with their last cells in one bank, no underrun, ingress never held off | pass | pass, 128 of 128 last cells in bank 2 | pass, 32 of 32 | `make test` (reduced), `make test-extended` (full) (`ct_short_spread_crowd`) |
| Port 0 sending 257 to 384-byte stored frames beside long frames of the same banks, against the ideal switch | 99.967% | 99.996% | 99.998% | `make test-extended` (`perf_perm_three_cells`) |
| Cut-through writes of every ingress crowding one bank, never in consecutive cycles while a bank is left unwritten, no underrun | pass | pass | pass | `make test` (reduced), `make test-extended` (full) (`ct_reserve_crowd`) |
| Two writers' 40-cell stored frames placed by occupancy, cells outside the least-occupied allowed bank, each by the stated departure | all explained | 72 of 240, 69 waited beside the other writer at the offers and 3 one rank down | 13 of 240 on seed 1 | `make test` (reduced), `make test-extended` (full) (`least_occupied_two`) |
| Complete 8-cell cut-through frames of every port in paused queues, cell `k` of every frame in bank `k`, released together, no underrun | pass | pass | pass | `make test` (reduced), `make test-extended` (full) (`ct_paused_crowd_fill`) |
| Cut-through frames with their first 12 beats back to back and the rest on the line-rate schedule, at 25, 10, 50 and 100 Gb/s, no underrun | pass | pass on seeds 1 and 2 (seed 2 run outside the lists on this RTL), first-beat latency 74, 164, 44 and 36 cycles. On the RTL before the start age every frame at 25 and 10 Gb/s underran (Known issues, item 26) | pass on seeds 1 and 2 (seed 2 outside the lists), the same latencies | `make test` (reduced), `make test-extended` (full) (`ct_early_head`) |
| Cut-through cells of a bank-0 crowd whose next cell is granted late, no underrun | pass | pass on seed 1, the crowd with a late next cell reached 34 times, smallest read lead there 8 cycles, and on seeds 2 and 3 on this tree's RTL before the start age | pass, the crowd reached 3 times | `make test` (reduced), `make test-extended` (full) (`ct_write_wait_crowd`) |
| Chain jobs of one ingress beside other ports' chain jobs waiting for a busy bank, one blocker per build and three, `s_axis_tready` high while none of its cells waits for a read | pass | pass on seed 1, `s_axis_tready[4]` high in all 178 cycles of the case while ingresses 8 and 12 wait for their own cells (low 191 and 192 cycles), and in all 187 with three blockers. On the RTL with job lanes it was low for 1,094 of 1,291 (Known issues, item 26) | pass on seed 1, `s_axis_tready[0]` high in all 178 cycles of the case, and in all 129 with three blockers. On the RTL with job lanes it was low for 178 of 334 (Known issues, item 26) | `make test` (reduced), `make test-extended` (full) (`walk_lane_block`, `walk_lane_block_many`) |
| Errored two- and three-cell frames at one beat per cycle on every port into an empty buffer, `s_axis_tready` high | pass | pass, 300 frames of each length per port, no low cycle, discard-job queue peak 1 | pass, the same | `make test` (`walk_source_rate`) |
| Errored frames in runs of falling length (41, 21, 11, 6, 3, 2 and 2 cells, also behind a 9,216-byte frame) at one beat per cycle, one port and then every port, `s_axis_tready` high | pass | pass, 86 frames per port, no low cycle, discard-job queue peak 1 for one port and 2 for every port | pass, no low cycle, queue peak 1 | `make test` (`walk_source_lengths`) |
| Release jobs of a bank held by busy reads beside ports discarding into idle banks, `s_axis_tready` high on those ports | pass | fails its check that the case was reached (ingress 4 writes only one cell before one in a read bank), ingresses 0, 4, 8 and 12 high in all 168 cycles | fails its check that the case was reached (bank 0 open in 20 cycles for 20 release jobs), ports 0 and 1 high in all 165 cycles (Known issues, item 27) | `make test` (reduced), `make test-extended` (full) (`walk_release_block`) |
| Top-level tests | | the 45 full-build entries of `make test` pass in the timed CI run of this tree. Of `make test-extended`, 90 of 94 entries passed in one run on the RTL before the walker's chains per source and the four listed failed (`start_latency_crowd`, `ct_paused_crowd` and both builds of `walk_lane_block`), and of the fifteen entries rerun on this tree's RTL, 14 pass and `walk_release_block` fails as listed (Known issues, items 17, 18, 26 and 27) | 125 of 130 pass, the 5 listed fail | `make test`, `make test-extended` |
| Unit tests (six units) | | | 73 of 73 pass | `make test` |
| Lint, Verilator `-Wall` and slang, both builds | clean | clean | clean | `make lint` |
| Elaboration, latches, loops, multiple or missing drivers | none | none | none | `make elab` |
| Formal proofs, five units at small sizes | all pass | all five unbounded, ten proofs with the covers, all pass, 845 s of CPU time in all in the timed CI run, the distributor proof 312 s against the limit of 900 s | | `make formal` |
| RTL line and branch coverage, unit and reduced-build tests | 90% | | 98.65% of lines and 99.53% of branches in the timed CI run of this tree, with the constant gate functions of the egress excluded | `make coverage` |
| Cover points of the verification plan | all hit | | 10 of 10 hit | `make coverage` |
| Mutants killed, deliberate one-line faults | 30 | 78 rows, 76 of the 76 rows with a CI mark killed by `make mutants` in the timed CI run of this tree; two rows waived, M90 and M91 (the whole start of short stored frames), because at the reset `EGR_START` of 3 that start changes nothing (Known issues, item 18) | | `make mutants` |
| Clock, every unit at 1,876 ps, slow corner | 533 MHz on ASAP7 | every unit but the link memory meets on this tree's RTL, worst +10.7 ps (distributor); the link memory misses by 800.4 ps with 5,642 failing endpoints in its walker (Synthesis, Known issues, item 28) | | `make synth` |
| Read scheduler placed and routed, worst setup and hold slack, slow and fast corners | 0 or more | | 4.0 and 333.2 ps setup, 47.8 and 0.0 ps hold, no DRC violation, with the read grant due at 1,100 ps (Layout) | `make pnr` |
| Cell bank placed and routed (26,401 cells, 38 macros, die of 29,664 um²) | routed, slack 0 or more | | routed without DRC violations, setup 163.0 and 374.1 ps, hold 46.8 and 5.4 ps, 13,096 MB | `make pnr` |
| Egress scheduler and replicator placed and routed, worst setup and hold slack, slow and fast corners | 0 or more | | under the budgets of this tree: 88.1 and 350.1 ps, 45.1 and 26.1 ps; 182.2 and 338.2 ps, 46.1 and 7.5 ps (Layout) | `make pnr` |
| Other units of the reduced build placed and routed | routed, slack 0 or more | | every unit and partition routes without a DRC violation and meets both corners under the budgets of this tree as routed, none timed again (Layout, Known issues, item 7) | `make pnr` |
| Gate-level checks of unit netlists from X and against RTL | pass | | reset from X passes on netlists of the read scheduler, the distributor, the link memory and the egress with this tree's RTL, and of admission and the other units on the RTL before the Start level, the testbenches sized from the netlist's ports; cell bank comparison (9,570 reads) passed after the earlier floorplan changes, not rerun (Known issues, item 9) | `make gate`, `make gate-units` |
| Reduced-build netlist (1,070,944 cells) from X through reset in Icarus | pass | | pass on the RTL before the walker's one-cell frees, not rerun | `make gate` |
| Top-level tests on the reduced-build netlist (`sf_directed`, `mc_groups`) | pass | | whole netlist not run (its Verilator build needs more than this machine). One unit's netlist at a time instead: both pass for netlists of the read scheduler, the distributor and the link memory with this tree's RTL and of the egress before its start age, and passed for every other unit on the RTL of earlier trees, seed 1 (Known issues, item 9) | `make gate-units` |
| Continuous integration, `.ci/run` from a clean clone with an empty HOME | 30 min on 8 cores, within 120 min | 88.9 min on 2 cores (Building and testing); not measured on 8 cores (Known issues, item 16) | | `.ci/run` |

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
this tree's RTL (7,865 s with `SYN_JOBS=2` on two cores beside layout flows,
a CI run and top-level tests). `syn/sta_unit.tcl` sets no false path from
`rst_n`, and `syn/time_units.sh` found no data path from it in any unit
(`reset_data_paths` 0 in all twelve reports).

| Unit | Instances | Cells | Flops | Macros | Area (um2) | Worst slack (ps) | Failing endpoints | Worst path |
|---|---|---|---|---|---|---|---|---|
| buffer | 1 | 1,040,267 | 89,136 | 16 | 133,391 | +796.3 | 0 | bank read data to a bank flop |
| distributor | 1 | 66,560 | 5,104 | 32 | 8,549 | +10.7 | 0 | distributor flop to a prefetch flop |
| admission | 1 | 586,152 | 27,908 | 0 | 69,363 | +55.2 | 0 | counter flop to counter flop |
| qm_slice | 8 | 86,158 | 8,262 | 24 | 10,726 | +68.1 | 0 | slice flop to an enqueue-arbiter flop |
| link_memory | 1 | 266,857 | 15,812 | 16 | 30,626 | -800.4 | 5,642 | free-walker flop to a free-walker flop (Known issues, item 28) |
| mc_refcount | 1 | 42,755 | 4,336 | 16 | 5,266 | +71.3 | 0 | input flop to a count |
| egress | 16 | 8,678 | 1,237 | 1 | 1,128 | +543.1 | 0 | `rd_gnt` to the read engine |
| ingress | 16 | 46,960 | 9,593 | 0 | 7,067 | +170.9 | 0 | intake flop to the cell queue |
| egress_sched | 16 | 16,725 | 1,686 | 0 | 2,252 | +432.6 | 0 | scheduler flop to a maximum shaper |
| replicator | 1 | 35,221 | 7,248 | 17 | 5,065 | +960.2 | 0 | `stream_ack` to a stream flop |
| read_sched | 1 | 59,238 | 736 | 0 | 6,133 | +398.6 | 0 | `rd_req` to a scheduler flop |
| control | 1 | 643,382 | 80,107 | 1 | 88,664 | +181.3 | 0 | queue counter flop to queue counter flop |
| top |  | 4,587,504 | 496,739 | 306 | 600,014 | -800.4 | | link memory |

Every unit but the link memory meets 1,876 ps. The link memory misses by
800.4 ps on the full build, where its walker has 160 chains and 33 chain
owners per bank slot (Known issues, item 28). The distributor's worst path
runs from one of its own flops into a bank's prefetch pointer. The read
scheduler's Start level and port precedence add to its same-cycle grant,
which the egress takes at a later arrival (Layout). The admission counters
add their returns and charges in carry-save trees, and control's queue
counters, its ECC log and its error counts add their terms in carry-save
trees with a prefix adder.

The distributor's second free-row list per bank adds 16 macros and 576 flops
to it. Admission's walker returns add 640 flops, and its worst path is inside
the counters (+55.2 ps). Control's registered shadow
read word adds 32 flops, and its queue counters stay the worst path of the
build. The slice's `stream_ack` passes two gates from its hold flops into
the replicator, and that path is timed only through the settled arrivals,
not in one flat netlist or after placement.

The largest contributors of the three largest units are given in the table
below, as cells and flops from Yosys `stat` on the kept hierarchy with the
mapping steps of `syn/synth_unit.tcl`, on wrappers of each unit, before and
after the area changes. Full-build figures of admission's
submodules were not obtained, because its synthesis before the change was
stopped by the kernel; its total after the change is from the whole run of
the tree that made the change, and this tree's totals are in the table
above.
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
period by a table of split budgets (architecture, Section 8.2). The RAM wrapper builds
RAMs over 4,096 bits from the platform's register-file macros
(`DTM_RAM_MACROS`), and the project's own models of those macros serve the
gate-level runs. Ports sit one track apart on M4 and M5, and a floorplan hook
lowers the utilization only when the ports need a longer perimeter.

The units in the table below were routed under the budgets of this tree,
at most two at a time beside a CI run or tests on cores of their own, with
the peak memory of each run in its row. The egress, both partitions of the
ingress, the replicator, the egress scheduler, `qm_slice_lanes`,
`control_main` and the link memory were routed in one series of runs on
this tree's RTL and SDC (the egress before the assertion `a_ct_start_need`
was added to it, which synthesis ignores). The other rows come from runs on
earlier trees, each with the same RTL of its unit and the same budgets of
its ports as here. No routed database was timed again with other budgets
after its run. Every unit in the table routed without a DRC violation and
meets both corners (`syn/pnr/check.sh`, slow and fast corner).

| Unit | Cells | Macros | Die (um²) | Setup slack (ps) | Hold slack (ps) | Run time | Peak memory |
|---|---|---|---|---|---|---|---|
| Reference counts | 23,122 | 0 | 8,450.9 | 90.1 / 285.4 | 63.5 / 37.7 | 2,956 s | 7,188 MB |
| Egress scheduler | 19,044 | 0 | 6,959.4 | 88.1 / 350.1 | 45.1 / 26.1 | 2,555 s | 6,456 MB |
| Replicator | 18,826 | 0 | 6,519.1 | 182.2 / 338.2 | 46.1 / 7.5 | 3,101 s | 6,129 MB |
| Read scheduler | 3,113 | 0 | 1,162.9 | 4.0 / 333.2 | 47.8 / 0.0 | 2,424 s | 3,602 MB |
| Ingress, cell assembly (`ingress_main`) | 22,254 | 0 | 8,824.2 | 91.6 / 286.8 | 39.2 / 6.9 | 3,768 s | 7,887 MB |
| Ingress, intake (`ingress_intake`) | 31,896 | 0 | 11,346.5 | 9.2 / 319.3 | 51.2 / 9.8 | 2,580 s | 10,564 MB |
| Link memory | 18,458 | 8 | 12,472.9 | 18.6 / 241.2 | 30.0 / 12.7 | 3,956 s | 7,877 MB |
| Admission, counters (`admission_counters`) | 40,911 | 0 | 14,141.5 | 36.6 / 332.1 | 30.1 / 5.5 | 3,629 s | 13,085 MB |
| Queue-manager slice, pools (`qm_slice_lanes`) | 38,436 | 0 | 14,274.5 | 88.7 / 232.6 | 55.3 / 11.7 | 2,584 s | 12,420 MB |
| Admission, main (`admission_main`) | 36,290 | 0 | 12,338.1 | 2.8 / 204.0 | 29.7 / 6.6 | 8,239 s | 12,242 MB |
| Distributor | 5,606 | 16 | 14,216.3 | 226.5 / 361.5 | 53.8 / 10.7 | 5,471 s | 4,593 MB |
| Control, main (`control_main`) | 35,125 | 0 | 13,211.4 | 8.7 / 211.3 | 39.4 / 7.2 | 2,536 s | 12,601 MB |
| Control, queue counters (`control_queues`) | 42,286 | 10 | 19,161.5 | 37.0 / 234.5 | 30.4 / 10.5 | 7,405 s | 15,165 MB |
| Queue-manager slice, main (`qm_slice_main`) | 47,145 | 0 | 15,381.5 | 7.4 / 66.4 | 21.8 / 11.1 | 9,298 s | 14,238 MB |
| Egress | 7,726 | 23 | 18,000.9 | 174.1 / 334.9 | 43.3 / 9.6 | 2,962 s | 7,791 MB |
| Cell bank | 26,401 | 38 | 29,664.3 | 163.0 / 374.1 | 46.8 / 5.4 | 5,539 s | 13,096 MB |
| Control, shadow registers (`control_shadow`) | 43,343 | 0 | 17,133.8 | 118.6 / 363.9 | 27.8 / 7.9 | 9,612 s | 16,383 MB |

The distributor's earlier runs of this tree's budgets left 2 M5 spacing
violations between the clock net and the port pins beside it at the die
edge. Its flow now fixes `clk` where a trial pin placement puts it and
keeps the other ports off the three tracks on each side of it
(`syn/pnr/clock_pin.tcl`, the distributor only), and this run has none.
`admission_main` sends the descriptor limits from flops at 1,576 ps
against the counters' 300 ps, so the admission cut is checked from both
sides. `qm_slice_main` meets both corners with its outputs to the pool
partition, `stream_ack` and `q_backlog` at their split budgets, so the
slice's cut is checked from both sides as well. The read scheduler's grant
passes the bank picks of its five urgent levels and the port precedence,
and its output budget for `rd_gnt` is 776 ps, so the grant arrives at the
egress at 1,100 ps. Routed, it meets that budget with 4.0 ps to spare and
holds with exactly 0 ps at the fast corner, and the egress was routed with
`rd_gnt` arriving at 1,100 ps (worst setup slack 174.1 ps). The walker grant keeps 1,020 ps, which the
link memory was timed with. The link memory's `walk_ready`, `rel_ready` and
`rel_free_valid` leave on split budgets, because they follow the job offers
and the read frees of the same cycle, and `rel_ready` also passes the
release pool's round robin over the banks. Its worst setup path keeps 18.6 ps
at the slow corner, `control_main` 8.7 ps and the intake 9.2 ps.

The cell bank routed alone in 13,096 MB, and `control_shadow` beside the
read scheduler in 16,383 MB. Each of them needs most of the machine's
memory, so the egress was stopped in detailed routing while
`control_shadow` routed, and run again afterwards. `qm_slice_lanes` and
`control_main` routed alone on four cores. A first run of the intake beside
the link memory was stopped by the kernel in detailed routing at 7.4 GB,
while a synthesis and a CI build ran beside them, and was run again.

A unit of more than about 50,000 cells is brought under that size first.
The link memory and the distributor lower the wrapper's bound to 1,024 bits
(`DTM_RAM_FLOP_BITS`, set in `config.mk` for these two units only), so their
link RAMs (256 x 11 bits) and free-row lists (256 x 8 bits) are built from
two `fakeregfile_128x64` macros each. The distributor fell from 98,484 cells
in flops, on the tree that mapped these RAMs, to 4,883 cells and 16 macros. Admission, control and the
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
later with the read latency unchanged (architecture, Section 4.11). Three
paths still cross a cut without a flop on either side, and each is left to
be timed on the assembled unit, because a flop at the cut would change what
the logic does in a cycle.

In admission the descriptor-limit compare that forms `slice_open` and
`port_open` had 132.3 ps of setup slack at floorplan. A decision now sees an
admission's descriptors three cycles after it, the lag of two cycles that
the interface specification (Section 6.2) allows. A flop on the compare
would add a third cycle. Comparing the next count inside the counters would
keep the lag, but it lengthens the counter update of `admission_counters`,
whose routed worst path keeps 36.6 ps of setup slack, and applies a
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

In the ingress the staging heads pass the staging buffer's read select, and
the stage pops follow them in the same cycle.

Each of the three paths lies inside one unit in `make synth`, which times
them without wires and meets 1,876 ps in admission (+55.2 ps), in the slice
(+68.1 ps) and in the ingress (+170.9 ps). The cell bank's die is sized to
its macros, 352.0 by 84.3 um at 52% utilization and a core aspect of 0.23,
with channels of at least 8.64 um.

Detailed routing needs memory in proportion to the die area and to the
violations left after the first pass. The router keeps the result of every
window of a batch, each batch covering a quarter of the die, until the batch
ends.

The architecture (Section 8.3) gives the stages and the placement rules.

## Known issues

This is not a release. Every feature of the interface specification is in
the RTL and wired to the top level of both builds, and every verdict that
could have been a lost or corrupted frame has been traced to its cause
(items 2 and 3). The block is not ready for release for four reasons.
The link memory misses 1,876 ps by 800.4 ps in full-build synthesis, because
the walker's chains per source put a wide owner pick into the same cycle as
a pointer return (item 28). The read lead covers the reads of one bank only up to a budget, and the
placements beyond it that the distributor allows, such as nine stored starts
with their fourth cells in one bank beside the due walker and release reads,
or five starts at 2 cells of complete cut-through frames in one bank, can
still end a frame in an underrun (item 18, architecture Section 4.9.1),
although no test now ends one in an underrun. With several writers a
withheld cell can still be placed outside the occupancy order (item 18).
No top-level test has run on the whole netlist, and paths across the cuts
of admission, the slice and the ingress are timed only through their split
budgets (items 7 and 9). Each line below gives an open item and its reason.
The tests named in `dv/known_failures.list` run without failing `make test`
or `make test-extended`.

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
   beside urgent drains, and with 7 chains per port it fills no
   discard-job queue on either build. The blocked ports of
   `walk_lane_block_many` fill theirs while their own cells wait for bank
   0, which the interface specification (Section 3.4) allows, and M44 (an
   ingress discard-job queue taking one entry too many) is killed there on
   the reduced build. The head of a release queue waits at most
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
   build (99.30% and 91.78%). The ideal output-queued switch itself holds 341
   frames for one port, against a reduced `PORT_DESC_LIMIT` of 48, and 4,660
   cells, against a buffer of 1,024. This is a limit of the reduced build
   (verification plan, Section 5.8).
5. `top_r_pfc_incast_jumbo` fails on the reduced build (port 1 at 97.81% of
   its offered load, no lossless drop). Three jumbo lossless senders need 432
   cells of headroom in a buffer of 1,024 cells (interface specification,
   Section 6.5). The reduced `pfc_incast` tests give the lossy stream's
   group a 16-cell minimum, because at the reduced reset of 2 cells that
   stream is starved by the lossless traffic.
6. The sums of several returns or charges in the admission counters (the
   group releases, the walker frees, the queue, descriptor and recent
   shared sums), the queue-counter sums of control and the bank counts of
   the ECC log and the control counters are written as carry-save trees of
   full adders, the control ones with a Sklansky prefix adder, so that
   their depth no longer rests on the mapper. Admission meets 1,876 ps in
   `make synth` with +55.2 ps and control with +181.3 ps (Synthesis). The
   later sums of the admission counters, which add counters and not
   returns (`port_shared_d`, the settled totals, `free_wide`), and the
   per-bank ranks of the ECC log remain chains of adds, whose paths are
   not among the ten worst of their units. The admission counters build
   their trees with a loop that Verilator runs as written, so their unit
   tests take about three times their earlier CPU time (`burst` 70 s
   against 23 s) and the full-build top-level tests somewhat more. A
   word-wide simulation form, proved equal to the trees like the other
   simulation forms, would remove this and has not been written. The
   tree and prefix-adder functions of control stand in each of its three
   files that use them, because each file sizes them by its own
   parameters; one sized copy in the package would serve all three. The
   constant functions that count their adder levels run at elaboration
   only, and with the single-port return of the tree they leave about 30 lines of
   control uncovered, which took line coverage from 99.47% to 98.62%. They
   have no coverage exclusion yet.
7. Every unit of the reduced build routes without a DRC violation and
   meets both corners under budgets that add up with the budget of the port
   it connects to (architecture, Section 8.2), every output holds for 50 ps,
   and the chip ready outputs are gated by copies of the reset
   synchronizer's last stage (Layout). The units that once met only after
   their routed databases were timed again with split budgets (the link
   memory, `qm_slice_lanes`, `control_main`, the intake of the ingress and
   the replicator), and the egress scheduler, were routed again with the
   SDC of this tree and meet as routed. Three paths cross a cut without a flop
   on either side (the admission limit compare, the slice's `alloc_valid`
   after `alloc_taken`, and the ingress staging heads), and each is timed
   only in parts through the split budgets and as a whole in `make synth`
   without wires. The read scheduler meets its grant budget with 4.0 ps and
   its fast-corner hold with 0.0 ps, so any change to its grant path needs
   the budget moved again. `make pnr` runs the units one after another, and
   the runs of the table took about 26 hours together, so the table comes
   from separate runs of the same flow and configuration, not from one
   `make pnr`.

8. Admission and control remain far larger than one layout run here, and
   are laid out as partitions (Layout). On the
   reduced build admission fell from 91,739 to 63,444 cells (one WRED
   multiplier in the sweep, narrower counter updates) and control from
   123,645 to 112,031 cells. The active and shadow register copies alone
   take about 43,000 cells of the reduced control, because a commit copies
   every register in one cycle, and the port counters (2,968 flops reduced)
   stay in flops because `counter_carry` presets them by name.
9. No top-level test has run on the reduced-build netlist as a whole. The
   netlist (1,064,780 cells on an earlier tree) synthesized in 6,721 s, and its Verilator
   build needs more than this machine gives: the hierarchical build was
   stopped by the kernel at 5.04 GB on the shared machine, and with 18 GB
   free the flat build's C++ would have compiled for hours (Verification
   Plan, Section 8.4). Icarus cannot run the testbench, which uses classes
   and DPI. Instead, `sf_directed` and `mc_groups` ran with one unit's
   netlist at a time in place of its RTL (`make gate-unit-top-UNIT`,
   architecture, Section 8.4), on seed 1 and the RTL of earlier trees, and
   both pass for all twelve units, the cell bank included, which is
   synthesized from its RTL module for its turn. Netlists of the read
   scheduler and the distributor with this tree's RTL, of the egress before
   its start age, and of the link memory with this tree's walker ran both
   tests again and pass. No run
   has two units' netlists together, and the tests are short (6,052 and
   8,797 cycles). The reset testbenches from X take their port widths from a
   header that `dv/gate/gate_ports.py` writes from the netlist, and the
   header step fails on a port the testbench leaves open, because an open
   input floats at Z and reaches the outputs as X. The distributor's
   `free_cells` stayed unknown after reset because its testbench left the
   release-free valid open, which was a fault of the testbench. On
   netlists of this tree before the Start level and the cut-through hold,
   the reset checks of admission, the distributor, the egress and the other
   units pass, on the netlists named above the reset checks of the read
   scheduler, the distributor and the link memory pass, and so does the
   reset check of the egress with this tree's start age. No top-level test
   has run with that egress netlist, and no gate-level run has the ingress
   with the start age.
   The reset check of the whole reduced netlist has not been run on this
   tree.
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
17. Each egress request carries its urgency, a start bit and its `held`
    level, all registered with the request and loaded again in every cycle
    while it waits. A read of the frame being sent, or of the packet at the
    head of the FIFO once its start cells are granted (due to start), is
    urgent at the `held` of its frame whatever `EGR_LOW`. A read of any
    other packet is on the Start level, below every such read and above the
    aged walker, while the FIFO holds fewer than `EGR_LOW` arrived cells,
    `port_urgent` is high or the port sends nothing and holds no arrived
    cell, and plain otherwise (architecture, Sections 4.9 and 4.10.1). A
    port picked by two banks keeps its request at the higher level. The
    read-scheduler proofs show at 4 ports that no grant passes a request of
    the same bank at a higher level, the port rule, and the urgent and Start
    bounds of `2P - 1 + ceil(2P / 33)` cycles (8 at 4 ports, 32 at 16),
    counted while no request of the bank and no other request of the port
    is at a higher level. A plain request has no bound of its own, but once
    its port has run dry it is on the Start level. `start_beside_short`
    (DR-45) ended a long stored frame in an underrun on the RTL before the
    Start level at `EGR_LOW` 3 and 0 and passes now, and `low_mark_min_rate`
    (DR-47) waits 9 cycles against 33, where the plain read waited 288.
    `start_latency_crowd` (DR-50) does not reach its crowd (at most 2 other
    reads of bank 0 met a probe) and is listed. Its probes measured 36 to
    42 cycles with a spread of 6 on the RTL before, and `ct_latency` gives
    at most 38 cycles with a spread of 2 on the full build and 39 with 3 on
    the reduced build now. The Start level
    adds a gate level to the same-cycle grant, so the read grant now
    arrives at the egress at 1,100 ps (Layout).

18. A cell after the first of its packet, stored, cut-through or
    multicast, never goes to a bank holding one of the packet's previous `S`
    cells (7 in the full build, 2 in the reduced build), so a 100 Gb/s port
    asks one bank for at most one read of a packet in any 43 cycles
    (architecture, Section 4.4). A ranked cell takes the bank at its rank
    only when that bank is allowed, and otherwise it is withheld. A waiting
    stored or cut-through cell reserves the least-occupied bank it may use
    that holds two prefetched rows, chosen from flops and granted in the
    next cycle, unless another port took that bank as its offer or a waiting
    port ahead in port order wants it, and then it takes its own offer. With
    several writers a withheld cell can so still land outside the
    least-occupied bank it may use (design review DR-49), which Section 4.4
    states. With two 40-cell writers starting together, `least_occupied_two`
    finds 72 of 240 cells of the full build (13 of 240 reduced) placed so,
    each by that departure. `least_occupied_stored` (DR-43) checks each cell of 40-cell
    stored frames against the least-occupied bank it may use, from the
    testbench's own count, and passes on both builds with seeds 1 to 3 (240
    of 240 and 120 of 120 cells in that bank), where 176 to 185 of 240 cells
    had been placed elsewhere. A withheld cell without a reservation never
    holds a link bank (`a_withheld_link`, also in the distributor proof). A
    same-cycle fill on the bank side, tried first, missed 1,876 ps by
    167.8 ps and livelocked `top_r_perf_perm_mixed`, and a choice of the
    best bank after all offers missed by 174.6 ps. The distributor meets
    1,876 ps with +10.7 ps in `make synth` (Synthesis). The placement rule is waived for a cell while
    none of its allowed banks held two prefetched
    rows in the previous cycle, and a waived cell can add one read of a
    bank to the count of Section 4.9.1.
    A stored frame of up to 3 cells starts only when whole, and a
    complete cut-through frame of up to 3 cells whose ingress has begun a
    later packet does too (architecture, Section 4.10.3). Starting every
    complete short cut-through frame whole spread `ct_latency` to 5 cycles
    on the reduced build, so the last frame an ingress writes keeps its
    cut-through start and stays uncovered. The reset `EGR_START` is 3,
    which gives the first read after a stored start a lead of about 9
    cycles and covers eight aligned starts in one bank beside the due
    walker read (Section 4.9.1). With a temporary override of the start in
    the egress, `perf_random_mixed` on the full build had measured 99.919%
    at a start of 3, 99.799% at 4 and 99.601% at 5, against its margin of
    99.779%, so 3 was taken. At the reset start the whole start of stored
    frames of up to 3 cells changes nothing, so mutants M90 and M91 are
    waived, and it matters only at an `EGR_START` of 2. `start_crowd_4`
    (DR-51), `short_spread_crowd_4`, `ct_short_spread_crowd` (DR-53) and
    `short_spread_crowd` pass; `start_crowd_4` does not probe that the
    walker read of the bank was due at the release.
    `perf_perm_three_cells` (DR-52) measures port 0 at 99.996% (full) and
    99.998% (reduced) against 99.967%. The distributor keeps cut-through reservations off
    the banks that cut-through reservations claim and holds for one cycle a
    reservation whose bank a ranked cut-through cell took, so while every
    bank holds a prefetched row the cut-through cells of one bank are
    written at least 2 cycles apart (Section 4.4, DR-46).
    `ct_reserve_crowd` found up to 5 consecutive cut-through writes of one
    bank on the RTL before and passes now on both builds. `ct_paused_crowd`
    (DR-42) fails at its probe on both builds (16 of 128 cells in bank 0 on
    the full build), because the cells of one packet are kept apart, so
    bank 0 can hold at most one cell of each 8-cell frame, and it stays
    listed. `ct_paused_crowd_fill` reaches the reachable form of that crowd,
    cell `k` of every frame in bank `k`, and passes on both builds.
    `start_walker` and `mixed_speed_start` use three-cell stored frames,
    which start whole, so they no longer reach the third-cell read they were
    written for.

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
20. A stored frame holding six cells before its first beat, with reads of
    whole frames ranked below those of frames still reading, was written
    and withdrawn. With it `start_walker`, `release_starve` and
    `stored_crowd` passed on the full build, but `perf_random_mixed` fell to
    99.342% on the full build, below its 99.779% margin, and
    `perf_perm_mixed` dropped 27 frames on the reduced build, because a port
    waits for six cells of the next frame after a short one. The design
    review (Section 6) was written against that text, and its findings DR-40
    to DR-44 stand against the start of 2 as well, except that
    `short_beside_long` (DR-40) passes on both builds with the stored-cell
    rule. An order that ranks reads by the held data of the frame being
    sent, with `held` wider than 3, is not in this tree.
21. A multicast cell after the first, or a withheld cell, is offered the
    `Banks/2` banks of one parity per cycle, and the offers are taken level
    by level in offer slots with fixed wiring. The architecture (Section 4.4)
    gives 4 cycles between the grants of a port while every bank holds two
    prefetched rows. The bound is argued for the reduced build and checked
    in the full build only by the distributor's unit testbench and the
    assertions `a_spread_pace` and `a_grant_wait`. A reservation that loses
    its link bank is made again and may take an offer that another port
    needed (design review DR-37), so both assertions leave out the cycles
    with a lost reservation (DR-44). `mc_link_conflict` sends spread
    requests beside link-bank conflicts on both builds, and
    `stored_beat_ready` sends stored, multicast and cut-through writers at
    one beat per cycle on every ingress. Both pass with `s_axis_tready` high
    throughout.
22. Copies of one multicast packet read in step by many ports ask one bank
    for a read per copy within one cell time (design review DR-38).
    `mc_jumbo_all` and `mc_broadcast` send stored jumbo and 5-to-8-cell
    multicast frames to every port of an idle block and pass on both
    builds, with no underrun. No bound of Section 4.9.1 covers the case.
23. The interface specification (Section 6.3) gives the rise of XOFF within
    16 cycles but no bound on its fall after a group empties. `xoff_release`
    allows 20 cycles after the reference model clears the group, the rise
    bound plus the return lag of Section 6.2.
24. The ready copies of the reset synchronizer are identical flops, which a
    synthesis tool may merge into the last stage of the synchronizer when
    the top level is synthesized whole. The unit flows never see them
    together, and no keep attribute is set.
25. The 2-core `.ci/run` of this tree took 88.9 minutes beside layouts
    and a synthesis on the other cores, 10.7 minutes more than the run of
    the tree before with six more mutants, so the full-build crowd, start,
    release, placement, flow-control and throughput entries stay in
    `make test-extended`, which is not part of `make ci`. The admission counters' carry-save sums made their
    unit tests and the full-build tests slower (item 6), and a faster
    simulation form of the distributor, proved equal to its RTL like the
    other simulation forms, has not been written.
26. A review of the documents after the Start level (design review,
    Section 8) predicted three faults. A cut-through frame whose first beats
    arrive back to back and the rest on the line-rate schedule counted from
    the first beat started on its early cells and underran, with no beat
    late, at every speed below 100 Gb/s (DR-54). `ct_early_head` showed it
    on both builds (every frame at 25 and 10 Gb/s, 5 to 10 of 10 at
    50 Gb/s). A cut-through frame still being written now starts no earlier
    than a frame whose beats keep to the line rate could (interface
    specification, Section 4.3), from the age of its packet that the
    ingress adds to its progress, and the test passes. Because the age
    counts from the grant of the first cell, the gate also delays a frame
    sent at its line rate by up to 7 cycles at 25 Gb/s and 31 cycles at
    10 Gb/s. Counting from the first beat in the intake would remove that.
    The egress and the ingress were synthesized and laid out again with the
    age and its 9-bit compare (Synthesis, Layout). Of the gate-level runs
    only the egress's reset check has their new netlists (item 9).
    An ingress could be held off by chain jobs of other sources of its
    walker lane that waited for a busy bank (DR-55). `walk_lane_block`
    held `s_axis_tready[4]` low for 1,094 of 1,291 cycles on the full
    build and `s_axis_tready[0]` for 178 of 334 on the reduced build
    while none of the port's cells lay in a bank that an egress port
    reads. The lanes are gone (item 27), and the test holds
    `s_axis_tready` high on both builds. On the reduced build the
    test reaches its case only with 20 two-cell multicast frames in its
    backlog, not with 16 or 24. The write wait of a withheld and held
    cut-through cell (DR-56) was predicted to leave a read about 1 cycle of
    lead. `ct_write_wait_crowd` reaches crowds with a late next cell 34 times on
    the full build (34 to 53 times on seeds 1 to 3 on the RTL before the
    start age) and measures at least 8 cycles of lead there (7 before),
    with no underrun, so the fault has not been shown.
27. The free walker has no job lanes. Every ingress port owns 7 chains,
    every bank 2 for its multi-cell releases, and a pool of one chain per
    bank takes the releases of a bank whose own chains are busy (160
    chains on the full build, 40 on the reduced build). Each bank slot is
    refilled round robin over the chain owners and then over the chains of
    the chosen owner, and the walker's pointer returns come per bank, so
    the read tag no longer names a chain (architecture, Section 4.6). A
    port can have at most 7 chain jobs of frames of up to 72 cells running
    at once at one beat per cycle, so its chains take every job at once
    while no slot request waits, and `walk_source_lengths` sends the
    falling series of frame lengths that reaches that count from every
    port with `s_axis_tready` high throughout. A review of the new text
    (design review, Section 9) found four faults of moderate severity in
    its first form, which had 2 chains for every source and a slot round
    robin over all chains (DR-57 to DR-60), and all four are mended. The
    pool and the owner round robin are checked by the unit tests
    `release_pool` and `slot_fair` only, and no top-level test gathers
    release heads in one emptied bank as DR-57 describes.
    `walk_release_block` was written to hold release jobs of bank 0 behind
    busy reads beside ports that discard into idle banks, and it fails on
    both builds only in its check that the case was reached, because the
    walker now frees those jobs before any of them waits through the
    window (full build: ingress 4 writes only one cell before one lies in
    a read bank; reduced build: bank 0 is open in 20 cycles for 20 release
    jobs). Both entries stay listed. The link memory's `rel_ready` now
    passes the pool's round robin over the banks, in the same cycle as the
    job, within its split output budget (Layout).
28. The link memory misses 1,876 ps in `make synth` by 800.4 ps, with 5,642
    failing endpoints, all in the walker of the full build. Its worst path
    runs from a walker flop through the chain pick of an owner and the
    subtracting round robin over the 33 owners of a bank slot to the index
    select of the picked chain's fields and a walker flop, and the paths
    from the pointer returns pass the same picks after the return select of
    each chain and the bank compare of the returned cell. The
    reduced build's link memory (40 chains, 9 owners, 4 banks) routes and
    meets both corners with 18.6 ps to spare (Layout). A trial outside this
    tree registered each chain's return select a cycle ahead and found the
    owner by prefix ORs with the picked fields taken by one-hot select; the
    same unit synthesized alone with every input at 469 ps then missed by
    252.3 ps, its worst path now ending at the owner pointer's increment. The
    remedy still needed is of that kind (for example a one-hot owner pointer
    and a pick of the owner from the previous cycle's wants), and the unit's
    netlist here is the one that misses.
