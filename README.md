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
mean little. The stage times of `make ci` after these changes were not
measured, and `.ci/run` was not run on 2 cores, so its total there is
neither measured nor computed.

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
| `make formal` | SymbiYosys proofs of the distributor, queue-manager slice, reference counts, read scheduler and egress scheduler at small sizes | yes |
| `make mutants` | Applies each of the 30 mutants to a copy of the RTL and runs its tests, on the reduced build except M44, whose test needs the full build | yes |
| `make synth` | Synthesizes every unit of the full build on its own on ASAP7 and times it with OpenSTA at 1,876 ps, slow corner | no |
| `make pnr` | Places and routes the reduced build's read scheduler, egress, egress scheduler and cell bank one unit at a time with the OpenROAD flow on ASAP7 at both corners, then runs `make gate` | no |
| `make gate` | Synthesizes the whole reduced build to one ASAP7 netlist, starts it and the unit netlists from X through reset in Icarus, runs the cell-bank netlist beside its RTL, and runs top-level tests on the reduced-build netlist in Verilator | no |

The top-level tests run on both builds, full (`top_*`) and reduced (`top_r_*`,
4 ports, 4 banks of 256 rows). The unit and reduced-build testbenches are
built with coverage, so one run serves `make test` and `make coverage`. A
test listed in `dv/known_failures.list` runs and is reported, but does not
fail CI. Each such test has a line and a reason under Known issues.

## Measured results

All figures are from seed 1, with flops and RAMs starting from random
values. The throughput tests offer every port its line rate (23.45 bytes per
cycle at 100 Gb/s and 533 MHz, 20 bytes of preamble and gap per frame) and
measure a window of 200,000 cycles against the ideal output-queued switch of
the reference model. A figure counts as met at 99.5% or more, a tolerance
the verification plan (Section 4) derives from the block's latency and one
frame at each end of the window. In the uniform random tests every port
draws each frame's destination and length independently. In the permutation
tests every port sends to a different output in each round.

| Measurement | Target | Full build | Reduced build | Make target |
|---|---|---|---|---|
| Uniform random unicast, 64-byte frames, no drops | 100% | 99.98% | 99.30%, fails | `make test` (`perf_random_64`) |
| Uniform random unicast, mixed sizes, no drops | 100% | 99.98% | 91.53%, fails | `make test` (`perf_random_mixed`) |
| Permutation rounds, 64-byte frames | 100% | 100.00% | 100.00% | `make test` (`perf_perm_64`) |
| Permutation rounds, mixed sizes | 100% | 99.99% | 99.99% | `make test` (`perf_perm_mixed`) |
| Permutation rounds, each port's traffic in one class | 100% | 100.00% | 100.00% | `make test` (`perf_perm_one_class`) |
| Permutation rounds, 9,216-byte frames | 100% | 100.00% | 100.00% | `make test` (`perf_perm_jumbo`) |
| Worst-case write rate, 129-byte frames, store-and-forward | 100% | 100.00% | 100.00% | `make test` (`perf_write_sf`) |
| The same, cut-through | 100% | 100.00% | 100.00% | `make test` (`perf_write_ct`) |
| 15-to-1 lossy incast of 64-byte frames | 100% | 99.99% | 99.99% | `make test` (`perf_incast`) |
| Line-rate multicast, 129-byte frames at 50% load to two ports | 100% | 100.00% | 100.00% | `make test` (`mc_line_rate`) |
| Cut-through first-beat latency, maximum over 1,000 probes at 90% load | 48 cycles | 37 | 37 | `make test` (`ct_latency`) |
| Its spread | 4 cycles | 2 | 2 | `make test` (`ct_latency`) |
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
| Start thresholds of 0, 1 and 2 cells | pass | fails | fails | `make test` (`start_zero`) |
| `s_axis_tready` high with one-beat frames at line rate | pass | fails | fails | `make test` (`one_beat_ready`) |
| Top-level tests | | 59 of 61 pass | 56 of 61 pass | `make test` |
| Unit tests (six units) | | 53 of 53 pass | | `make test` |
| Lint, Verilator `-Wall` and slang, both builds | clean | clean | clean | `make lint` |
| Elaboration, latches, loops, multiple or missing drivers | none | none | none | `make elab` |
| Formal proofs, five units at small sizes | all pass | 8 of 8 pass | | `make formal` |
| RTL line and branch coverage, unit and reduced-build tests | 90% | | 99.27% of lines, 99.37% of branches | `make coverage` |
| Cover points of the verification plan | all hit | | 5 of 5 hit | `make coverage` |
| Mutants killed, deliberate one-line faults | 30 | 30 of 30 killed, M44 by a full-build test | | `make mutants` |
| Clock, every unit at 1,876 ps, slow corner | 533 MHz on ASAP7 | 9 of 12 units meet it, worst -860.9 ps (see Synthesis) | | `make synth` |
| Read scheduler placed and routed, worst setup and hold slack, slow and fast corners | 0 or more | | 49.8 and 378.4 ps, 49.6 and 49.3 ps | `make pnr` |
| Cell bank placed and routed (26,401 cells, 38 macros) | routed, slack 0 or more | | global routing without overflow, detailed routing not finished | `make pnr` |
| Egress and egress scheduler placed and routed | routed, slack 0 or more | | not routed, see Layout | `make pnr` |
| Gate-level checks of unit netlists from X and against RTL | pass | | 3 of 3 pass, not rerun after the last layout changes | `make gate` |
| Reduced-build netlist (1,070,944 cells) from X through reset in Icarus | pass | | pass | `make gate` |
| Top-level tests on the reduced-build netlist (`sf_directed`, `mc_groups`) | pass | | not run, see Known issues | `make gate` |
| Continuous integration, `.ci/run` from a clean clone with an empty HOME, 8 cores | 30 min | 39 min: builds 7, tests and coverage 13, proofs 2, mutants 18 | | `.ci/run` |

## Synthesis

`make synth` cuts every unit from the full-build elaboration and synthesizes
it alone with Yosys on ASAP7 RVT cells, hierarchy kept, and times it with
OpenSTA at 1,876 ps at the slow corner with 50 ps of clock uncertainty. RAMs
over 4,096 bits are black boxes with 218 ps clock-to-output and 50 ps setup,
the figures of the ASAP7 fakeram libraries, which have one corner only. An
input starts at the measured arrival of the unit output that drives it plus
50 ps, iterated until the arrivals settle (architecture, Section 3.1). Chip
inputs start at 150 ps and chip outputs are due at 938 ps. The top is the sum
of its units. The last whole run took 71 minutes on 8 cores shared with
other builds.

The figures per unit are given in the table below. Rows without a mark are
from the last whole `make synth`. Rows marked (a) are from the same scripts
run on the final RTL of that unit only, with the first pass of the port
delays (inputs from other units at 50 ps, not iterated), because the RTL of
those units changed after the whole run. The row marked (b) was synthesized
the same way and timed with every input at 50 ps. The whole run was not
repeated on the final RTL.

| Unit | Instances | Cells | Flops | Macros | Area (um2) | Worst slack (ps) | Failing endpoints | Worst path |
|---|---|---|---|---|---|---|---|---|
| buffer | 1 | 1,039,914 | 89,136 | 16 | 133,354 | +796.3 | 0 | bank read data to a bank flop |
| distributor | 1 | 48,374 | 3,969 | 16 | 6,121 | +51.2 | 0 | `wr_req` to a bank's prefetch FIFO |
| admission (a) | 1 | 684,970 | 31,494 | 0 | 83,162 | -6.4 | 37 | shared-use sum over ports to a class limit |
| qm_slice | 8 | 74,106 | 7,064 | 24 | 9,069 | -860.9 | 262 | enqueue arbiter to a lane's ready FIFO |
| link_memory | 1 | 260,228 | 36,868 | 16 | 34,207 | +248.7 | 0 | free walker flop to free walker flop |
| mc_refcount | 1 | 43,045 | 4,336 | 16 | 5,296 | +121.8 | 0 | input FIFO to a count |
| egress | 16 | 7,652 | 1,149 | 1 | 1,010 | +551.1 | 0 | `rd_gnt` to the read engine |
| ingress (a) | 16 | 47,230 | 9,558 | 0 | 7,049 | +123.3 | 0 | intake flop to the cell queue |
| egress_sched | 16 | 16,619 | 1,686 | 0 | 2,245 | +377.2 | 0 | `cfg` to a scheduler flop |
| replicator | 1 | 35,171 | 7,248 | 17 | 5,062 | +1,097.5 | 0 | `stream_ack` to a stream flop |
| read_sched (b) | 1 | 41,317 | 688 | 0 | 4,298 | +630.9 | 0 | `rd_req` to a grant flop |
| control (a) | 1 | 652,248 | 87,471 | 1 | 91,422 | -139.7 | 16 | ECC error log count to its lost count |
| top | | 4,542,131 | 516,010 | 290 | 600,338 | -860.9 | | qm_slice |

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
| Reference counts | 23,122 | 0 | 8,392 | 573.3 after global routing | 44.9 after global routing |  | 4,132 s to global routing | 815 MB | not finished, in detailed routing at the end of the attempt (800 violations at 40% of the first pass, 5.1 GB) |
| Replicator | 18,826 | 0 |  |  |  |  | 151 s to pin placement | 409 MB | fail in pin placement (PPL-0024), run before the die was sized from the ports |
| Cell bank | 26,401 | 38 | 50,453 |  |  |  | 1,251 s to pin placement | 438 MB | not finished, floorplan, macro placement and power grid pass, global placement stopped after 78 min |
| Egress | 7,066 | 23 | 19,026 | 359.1 after global routing | 8.7 after global routing |  | 3,399 s to global routing | 840 MB | not finished, power grid now passes, in detailed routing at the end of the attempt |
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
clock tree and routed globally without overflow, and its detailed routing
was still running when the attempt ended.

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

This is release 1.0 of the RTL and its testbench. Every feature of the
interface specification is in the RTL and wired to the top level of both
builds. On the full build 59 of 61 top-level tests and all 53 unit tests
pass, and the two failures are items 1 and 2, where the design and the
interface specification differ. The clock is not closed in three units, and
the layout passes for one unit of the four run (items 6 and 7). Each line
below gives an open item and its reason. The tests named in
`dv/known_failures.list` run in CI without failing it.

1. `top_one_beat_ready` and `top_r_one_beat_ready` fail. With frames of one
   beat (1 to 32 bytes) at the line rate of every port, `s_axis_tready`
   falls (32,903 cycles of 2,000 frames a port on the full build), against
   the interface specification, Section 3.4. A port is granted a cell write
   at most every second cycle, and frames under 27 bytes at line rate arrive
   more often than that. Frames of 64 bytes or more are not affected
   (`perf_random_64`). On the full build the test then stops on a
   reference-model verdict: frame 28018 (ingress 1, class 1, to port 5),
   which the model held certain to be admitted with 93 descriptors of margin
   to the port's limit, had not left when a later frame of the same
   ingress, class and port did. Whether the design dropped it or the model's
   margin is too narrow for one-beat frames was not traced, so a drop under
   this traffic, which Ethernet's 64-byte minimum excludes, is not ruled out.
2. `top_start_zero` and `top_r_start_zero` fail on a conflict between the
   interface specification, Section 4.3 (a cut-through frame starts once the
   egress holds `PORT_CT_START` cells) and the architecture, Sections 4.10.2
   and 6.1 (cell `k` of a cut-through packet still being written is read
   only once cell `k+1` is committed, because the pointer of cell `k` is
   written with it). With a start of 0 or 1, a frame whose source stalls
   after its first cell starts after its second cell arrives, as with 2.
   On the reduced build the traffic with `EGR_START` and `PORT_CT_START` at 0
   passes, intact and in order, and stored frames start as with 1. On the
   full build that traffic stops on a frame of 160 bytes sent on port 11
   with the error flag at a length the model allows no copy to end at, which
   was not traced.
3. `top_r_perf_random_64` and `top_r_perf_random_mixed` fail on the reduced
   build (99.30% and 91.53%). The ideal output-queued switch itself holds 341
   frames for one port, against a reduced `PORT_DESC_LIMIT` of 48, and 4,660
   cells, against a buffer of 1,024. This is a limit of the reduced build
   (verification plan, Section 5.8).
4. `top_r_pfc_incast_jumbo` fails on the reduced build (port 1 at 97.86% of
   its offered load, no lossless drop). Three jumbo lossless senders need 432
   cells of headroom in a buffer of 1,024 cells (interface specification,
   Section 6.5). The reduced `pfc_incast` tests give the lossy stream's
   group a 16-cell minimum, because at the reduced reset of 2 cells that
   stream is starved by the lossless traffic.
5. `top_reset_first_cycle` failed on the full build in one CI run, on its
   watchdog of 60,000 cycles. Its four counter checks take 65,565 cycles
   since a control read takes one cycle more (6 cycles, within the 8 that
   the interface specification allows). With its watchdog at 120,000 cycles
   it passes on both builds.
6. Timing is not closed after the second attempt. The queue-manager slice
   misses 1,876 ps by 860.9 ps in its enqueue arbiter. A reworked arbiter
   reached -43.9 ps but failed the slice's proof that a dequeued descriptor
   is of the class asked for (at depth 9), so it was taken back. On the
   final RTL control misses by 139.7 ps in its ECC error log and admission
   by 6.4 ps from its shared-use sum to a class limit. These two figures come
   from the `make synth` scripts run on single units with the first pass of
   the port delays, and a whole `make synth` was not repeated. Admission (684,970 cells, with its per-queue WRED
   multipliers and state in flops) and control (652,248 cells, with the port
   counters and per-queue accumulators in flops) are out of proportion, and
   the link memory builds its 16 last-cell flag RAMs of 2,048 bits from
   32,768 flops. The cell-path FIFOs of four cells (4,132 bits) stay in
   flops, above the 4,096-bit rule for RAMs.
7. `make pnr` passes for the read scheduler only, after the second attempt.
   The cell bank ends global routing without overflow (worst setup 283.2 ps
   and hold 6.4 ps), but detailed routing finds no path for read-data pins
   of the upper row of macros and was stopped by the kernel twice, at 8 and
   at 16 GB. The egress stops in power-grid insertion between its 23 macros
   (PDN-0179), and the egress scheduler run did not finish. The other eight
   units have wrappers but were not run.
8. No top-level test has run on the reduced-build netlist. The testbench
   builds the netlist under `DTM_TB_GATE`, but Verilator was stopped by the
   kernel at 5.7 to 6.8 GB on the shared machine, and with 18 GB free its
   flat build wrote 1.5 GB of C++ whose compilation would take hours. The
   reset check from X on the same netlist passes.
9. `make formal` proves the read and egress scheduler properties unbounded,
   among them a wait of at most `2P - 1 + ceil(2P/16)` cycles for each read
   request of an egress port while no request is urgent, and the
   distributor, reference counts and queue-manager slice only to depths 18,
   11 and 12, where abc pdr did not close in 10 minutes. An urgent request 0
   can lose one pick to a plain request 1 that has the turn.
10. `dwrr_weights_short` (frames of 64 to 127 bytes) does not catch a deficit
    cleared while a head is fetched, because deep queues keep their heads
    ready. Where that fault shows (12 frames outstanding a class), the
    correct design also misses by 1.3 points. `dwrr_weights` catches it on
    reduced seed 1 only.
11. The model counts frames near a saturated threshold as loose charges,
    which weakens its admission check while a queue is saturated, and keeps
    a short note for every copy it refuses with certainty until reset. Its
    check that a copy must be refused allows 10 descriptors per egress port
    for packets chosen but not yet sent. It matches a flagged multicast copy
    by length, so a duplicate flagged copy is not seen where another copy of
    the same length was discarded.
12. A chosen class that is backlogged but whose head is not shown yet holds
    the scheduler's choice for up to 16 cycles. The port urgency of the read
    scheduler is still computed from the head-ready flags. The queue
    counters refuse a read in the cycle after a read, which the read channel
    never asks for, so that branch is not exercised.
13. On the reduced build the distributor keeps a multicast packet's last
    `min(7, Banks/2)` = 2 cells out of its grants rather than 7, because four
    banks cannot hold seven distinct cells.
14. A multicast frame discarded at its last beat has its reference count set
    at its first cell and never decremented, because its cells go through the
    ingress discard job. The rule that every reference count reaches zero
    exactly once applies to enqueued packets.
15. The last `.ci/run`, from a clean clone with an empty HOME on 8 cores,
    took 39 minutes against an aim of 30. Lint, elaboration, all 175 test
    entries (168 pass, 7 listed), coverage and the 8 proofs passed, and 29
    of 30 mutants were killed. It then failed on mutant M05, whose line the
    control read pipeline had changed. M05 left the table, M46 was drawn in
    its place, and `make mutants` on the final tree in a clean clone killed
    all 30. `.ci/run` itself was not repeated after that. It was not run on 2 cores,
    where it could pass the limit of two hours.
