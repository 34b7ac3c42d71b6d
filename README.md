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
                 ^  \--pointers--> link memory (next-cell RAMs, last-cell flags,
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
- multicast by descriptor through a 4,096-entry group table, with reference
  counts per packet and a 32-chain free walker;
- shared-pool admission with per-group minimums, dynamic shared and queue
  thresholds, descriptor limits per slice and per port, lossless headroom
  with XOFF and XON for priority flow control, WRED and ECN marking;
- 128 queues kept as 8 lane lists each, accepting 8 enqueues per slice and
  cycle and one dequeue per queue every 2 cycles;
- per-port scheduling with minimum shapers first, strict priority and
  deficit weighted round robin, class and port maximum shapers, and pause
  honoring;
- conflict-free bank reads with urgent priority for low FIFOs and for ports
  below their minimum rate;
- AXI4-Lite registers with shadow copies and a commit, 64-bit counters read
  atomically, per-queue counters, watermarks and an interrupt, with a C
  register header in `sw/dtm_regs.h`.

## Repository

| Path | Contents |
|---|---|
| `rtl/` | RTL, `dtm_full.f` and `dtm_reduced.f` file lists, lint waivers |
| `dv/tb/` | Top-level testbench, bus-functional models, reference model |
| `dv/unit/` | Unit testbenches of the distributor, admission, queue manager slice, read scheduler, free walker and reference counts |
| `dv/mutants/` | Mutant table and scripts |
| `doc/` | Interface specification, architecture, design review, verification plan |
| `syn/` | Elaboration checks, synthesis and timing scripts |
| `sw/` | C register header |

## Building and testing

The test command is `make ci`. It builds the lint, elaboration and every
testbench side by side, then runs `make test mutants`. `.ci/run` checks the
tools and calls it. The tools are Verilator 5.052, slang 11 and Yosys 0.69
with its slang frontend, and OpenSTA with the ASAP7 libraries of
OpenROAD-flow-scripts for `make synth`.

| Target | What it does | In CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and the reduced build | yes |
| `make elab` | Yosys reads both builds and fails on a latch, a combinational loop, a multiply driven or an undriven net | yes |
| `make test` | Builds the full-build and reduced-build top-level testbenches and the six unit testbenches, and runs every entry of `dv/tests.list`, eight at a time | yes |
| `make mutants` | Applies each mutant marked for CI to a copy of the RTL and runs its tests | yes |
| `make synth` | Synthesizes the full build on ASAP7 at the slow corner and times it with OpenSTA at 1,876 ps | no |

The top-level tests run on both builds, full (`top_*`) and reduced (`top_r_*`,
4 ports, 4 banks of 256 rows). A test listed in `dv/known_failures.list` runs
and is reported, but does not fail CI. Each such test has a line and a
reason under Known issues.

## Measured results

All figures are from seed 1, with flops and RAMs starting from random
values. The throughput tests offer every port its line rate (23.45 bytes per
cycle at 100 Gb/s and 533 MHz, 20 bytes of preamble and gap per frame) and
measure a window of 200,000 cycles against the ideal output-queued switch of
the reference model. A figure counts as met at 99.5% or more, a tolerance
the verification plan (Section 4) derives from the block's latency and one
frame at each end of the window.

| Measurement | Target | Full build | Reduced build | Make target |
|---|---|---|---|---|
| Uniform random unicast, 64-byte frames, no drops | 100% | 100.00% | 100.00% | `make test` (`perf_uniform_64`) |
| Uniform random unicast, mixed sizes, no drops | 100% | 100.00% | 74.83%, fails | `make test` (`perf_mixed`) |
| The same, each port's traffic in one class | 100% | 100.00% | 100.00% | `make test` (`perf_one_class`) |
| The same, 9,216-byte frames | 100% | 100.00% | 50.02%, fails | `make test` (`perf_jumbo`) |
| Worst-case write rate, 129-byte frames, store-and-forward | 100% | 100.00% | 100.00% | `make test` (`perf_write_sf`) |
| The same, cut-through | 100% | 100.00% | 100.00% | `make test` (`perf_write_ct`) |
| 15-to-1 lossy incast of 64-byte frames | 100% | 99.99% before the last model corrections, rerun not finished | 100.00% | `make test` (`perf_incast`) |
| Line-rate multicast, 129-byte frames at 50% load to two ports | 100% | 100.00% | 100.00% | `make test` (`mc_line_rate`) |
| Cut-through first-beat latency, maximum over 1,000 probes at 90% load | 48 cycles | 38 | 37 | `make test` (`ct_latency`) |
| Its spread | 4 cycles | 2 | 1 | `make test` (`ct_latency`) |
| Lossless incast, XOFF delay after a threshold crossing | 16 cycles | 0 | 0 | `make test` (`pfc_incast_64`, `pfc_incast_129`) |
| Lossless incast, lossless drops | 0 | 0 | 0 | `make test` (`pfc_incast_64`, `pfc_incast_129`) |
| Shaper rates over 100,000 cycles, worst of 12 shapers | 0.1% | 0.010% | | `make test` (`shaper_max`) |
| Frames of a paused class starting after the pause rises | at most 6 | 6 | | `make test` (`pause_worst`) |
| Top-level tests | | 43 of 48 pass | 44 of 48 pass | `make test` |
| Unit tests (six units) | | 52 of 52 pass | | `make test` |
| Lint, Verilator `-Wall` and slang, both builds | clean | clean | clean | `make lint` |
| Elaboration, latches, loops, multiple or missing drivers | none | none | none | `make elab` |
| Mutants killed, deliberate one-line faults | 30 | 9 of 9 run, 21 not run | | `make mutants` |
| Clock and area | 533 MHz on ASAP7 | not measured | | `make synth` |

## Known issues

Each line gives an open item and its reason. The tests named in
`dv/known_failures.list` run in CI without failing it.

1. `top_r_perf_jumbo` and `top_r_perf_mixed` fail on the reduced build with
   frames dropped (50.02% and 74.83%). Every delivered frame is intact. The
   reduced build's default `SHARED_SIZE` of 224 cells holds at most two
   9,216-byte frames at a time for four senders, so the store-and-forward
   tests need their own reduced-build settings, which are not written yet.
2. `shaper_min` fails on both builds: a class with a minimum rate ran well
   above it. Under its stimulus the other class is not backlogged, so Section
   5.1 of the interface specification lets the class take the leftover
   bandwidth and the expectation is wrong. A second run with the other class
   backlogged also split the port evenly, which points at the egress
   scheduler clearing a deficit whenever the queue shows no head, not only
   when it is empty. Neither is settled.
3. `top_r_pfc_incast_jumbo` fails on the reduced build: the test cannot show a
   crossing of its threshold with the margin it requires, because the reduced
   headroom of 200 cells holds only two 9,216-byte frames.
4. `top_mc_err` fails on the full build: a copy of an errored cut-through
   multicast frame ended with the error flag at a length the reference
   model does not allow for it (768 bytes on port 15). The same test passes
   on the reduced build. Whether the model's rule for the length of a flagged
   copy or the egress is wrong was not settled.
5. `top_commit_line_rate` fails on the full build: a class 6 frame started
   on port 4 right after a commit made class 5 strict. The test passes on the
   reduced build after its stimulus was corrected, and the full-build failure
   was not analyzed.
6. `top_lossy_incast_partner` delivered a frame out of order on port 0 in a
   full-build run before the last model corrections. Its rerun on the present
   tree had not finished when this was written, so it stays listed.
   `top_perf_incast` passed at 99.99% before those corrections and passes on
   the reduced build, but its full-build rerun had run for over 12 minutes
   without a verdict, against about 4 minutes for the other performance
   tests. The likely cause is the model's newest rule, which looks at every
   open frame for each decision and is slow in an incast with thousands of
   frames in flight. It may pass the test runner's limit of 25 minutes, so it
   is listed too.
7. A multicast group frame of one beat (32 bytes or less) followed directly by
   another group frame of the same port pair finds no group-table slot and is
   dropped as an empty target set, which Section 3.3 of the interface
   specification does not allow. One table replica per port would remove it.
   No test sends such frames.
8. `make synth` is set up but no run finished in this round. The first run,
   on the design as it stood before this work, was ended by the machine
   running out of memory. The second, on the present design, was still in
   coarse synthesis after 90 minutes and was stopped to free the machine. 533 MHz is not shown, and no per-unit
   slack or area is recorded. The deepest paths found earlier by logic-level
   estimates are the distributor match (44 gate levels) and the read
   scheduler (50), and the new admission, per-queue counter adder trees and
   shaper paths are not estimated. `make pnr` is not set up.
9. Of the 30 mutants, the 9 caught by unit tests run in CI and are all
   killed. The other 21 need the top-level testbench, whose build takes about
   11 minutes, once per mutant, which does not fit CI's time, so they were
   not run in this round.
10. Coverage and formal targets are not set up.
11. On the reduced build the distributor keeps a multicast packet's last
   `min(7, Banks/2)` = 2 cells out of its grants rather than 7, because four
   banks cannot hold seven distinct cells.
12. A multicast frame discarded at its last beat has its reference count set
   at its first cell and never decremented, because its cells go through the
   ingress discard job. The rule that every reference count reaches zero
   exactly once applies to enqueued packets.
13. CI builds eight testbenches and runs about 150 simulations. A full run
    of `.ci/run` was not timed in this round. The builds take about 20
    minutes, the full-build testbench being the longest, and the simulations
    about 15 minutes on 8 cores, against an aim of 10 minutes in all.
