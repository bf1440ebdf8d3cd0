# Dittander-OFA

Dittander-OFA is a dense pyramidal Lucas-Kanade optical-flow engine for a luma
stream of up to 1920x1080 at 60 frames per second. It runs on one 575 MHz
clock, takes pixels over AXI4-Stream, keeps the pyramid of the previous frame
in DRAM behind one AXI4 master, and writes one 32-bit flow and confidence word
for every pixel. Registers are reached over APB4.

```
 s_axis ──► ingest ──► pyr ──► I stores ◄──────── warp ◄── band ◄── J rows ◄──┐
              ▲          └── pyramid rows ──► axi ──► DRAM ──────────────────┘
   source rows (memory mode) ◄── axi            ▲
                     sched ──► grad ──► G, det, conf ──► solve ◄── b ◄── warp
                       ▲                                   │
                       └──── flow per pixel-iteration ◄────┘
                       └──── level-0 results ──► post ──► flow rows ──► axi
 APB ◄──► csr ──► configuration to every unit; events and counters from every unit
```

## Release

Release 1.0 contains the RTL of the ten units behind `dof_top` with their unit
testbenches, the top-level testbench with its reference model, the proofs of
`formal/`, the deliberate test bugs of `dv/mutants/`, and the synthesis,
layout, equivalence and gate-level flows. The prior flow, the first item of
the later work, is built as well: with FLOW_CFG.PRIOR_ENABLE set, every frame
writes the final flow of its coarsest level to DRAM as its prior map, and the
next frame starts its coarsest level from that map instead of the zero guess,
so that steady motion beyond the capture range of the pyramid is tracked after
the first frames. The known issues at the end are part of the state of the
block.

## Features

All ten units are built and pass their own testbenches. The top level runs
frames end to end in the default build and in every parameter corner: a frame
without a usable reference writes every word as 0, and the frames after it
write every flow word equal to the bit-exact model, with the pyramid in DRAM
and the frame statistics equal to the model as well. Random configurations,
DRAM latency up to 1,150 cycles with backpressure, errors on every AXI client,
aborts and resets under traffic are part of the top-level tests. Every
handshake between two units leaves one of them from a register, but for the
few paths that `doc/architecture.rst` (Ports between units) and the known
issues name.

| Feature | State |
|---|---|
| AXI4-Stream input, 8- or 12-bit, short and long lines, extra rows, stray pixels | built, unit and top-level tests |
| Memory-source mode, rows read over AXI with SRC_BASE and SRC_PITCH | built, unit and top-level tests |
| Pyramid of 1 to MAX_LEVELS levels, written to two DRAM buffers with both interlocks | built, unit and top-level tests |
| Gradients, structure tensor, det, trace and confidence | built, unit tests against the model |
| Solver with block normalization, reciprocal dividers owned per tensor and per-level clamps | built, unit tests against the model |
| Band prefetch, bilinear warp and mismatch vector | built, unit tests against the model |
| Wavefront scheduler, K of 1 to 3, coarse flow upsampling, row release, frame drops | built, unit tests with an abstract datapath, bounded and unbounded proofs |
| 3x3 median of valid vectors, flow word packing, row writes, valid count and 8x8 tile means | built, unit and top-level tests |
| Registers, interrupts, configuration copies, CFG_HOLD, reset domains | built, unit and top-level tests |
| Abort, AXI error recovery, frame drops and truncated frames | built, unit and top-level tests |
| Parameter corners MAX_WIDTH 320 and 3840, MAX_LEVELS 2 and 5, V_RANGE 7, WARP_ROWS 1 and 2 | flow tests of every corner pass |
| Prior flow: the prior map written by post, read back by the band, held in the scheduler's prior store, readiness terms 6 and 7, PRIOR_ENABLE, PRIOR_OFFSET, PRIOR_PITCH, STATUS.PRIOR_VALID, LAST_FRAME.PRIOR, FRAMES_PRIOR | built, unit and top-level tests with every flow and prior word against the model, bounded and unbounded proofs (`formal/README.rst`) |

The specification is in `doc/interface.rst` (ports, registers, lifecycle,
errors and resets) and `doc/algorithm.rst` (the fixed-point algorithm and the
schedule). `doc/architecture.rst` describes the units as built,
`doc/test_plan.rst` lists the tests and cover points, and
`doc/design_review.rst` keeps the review findings and their tests.

## Build and test

The flow needs Verilator, slang, Verible, SymbiYosys with bitwuzla, Python 3
with NumPy and SciPy, and the synthesis tool and simulator described in
`tools/README.rst`. CI runs `.ci/run`, which installs the Python packages and
calls `make ci`.

| Target | Runs |
|---|---|
| `make lint` | Verilator and slang on the default build (MAX_WIDTH 1920, MAX_LEVELS 4, V_RANGE 31, WARP_ROWS 4) and on the corners MAX_WIDTH 320 and 3840, MAX_LEVELS 2 and 5, V_RANGE 7, WARP_ROWS 1 and 2, and the formatter's check of every RTL file |
| `make elab` | Synthesis reads the whole design and refuses latches, combinational loops and undriven or multiply driven nets |
| `make mutants-ci` | The 37 deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the RTL against its test |
| `make test` | Every test of `dv/*/tests.list` and `formal/tests.list` (unit, top-level, reference-model and property-checker tests), closing with `N passed, N failed` |
| `make formal` | The bounded and unbounded SymbiYosys proofs of the scheduler (sched, rate, row, coarse), the band, frames without a reference (noref), the rings across frames (ring), the AXI master and the line store (`formal/README.rst`); `make formal-ci` runs them in CI and fails unless every task ends in PASS |
| `make coverage` | Line and branch coverage of `rtl/` under Verilator by the unit tests and the passing top-level tests; fails below 90 % of the lines or of the branches, or when a cover point of the test plan is neither hit nor excluded with a reason |
| `make ci` | `make lint`, `make elab`, `make mutants-ci`, `make test`, `make coverage` and `make formal-ci` |
| `make formal-long`, `make formal-axi-full` | The deeper bounded tasks and the unbounded attempts on the scheduler's watched pixel and on the AXI master, outside CI because they do not finish in its time or do not close |
| `make model`, `make accuracy` | Model tests and the check that every generated case is current; the fixed-point model against the float64 model at 1920x1080 |
| `make accuracy-prior` | The fixed-point and float64 models with and without the prior map, frame by frame, on 60 px per frame of translation at 960x540, outside CI |
| `make accuracy-prior-1080p` | The same at 1920x1080, L=4, W=11, K=1 for 21 frames, outside CI (about 175 s of processor time per frame) |
| `make synth` | Synthesis of the default build at the ASAP7 slow corner, with the capacity and fill of every store, outside CI |
| `make measure-1080p` | Three 1920x1080 frames at L=4, W=11, K=1 with the figures of the latency and throughput targets, in the simulator, outside CI |
| `make measure-1080p-prior` | The same figures with PRIOR_ENABLE set in three 1920x1080 frames, of which the third starts from the map, in the simulator, outside CI |
| `make pnr`, `make equivalence`, `make gate-sim` | Layout of the MAX_WIDTH 640, V_RANGE 15 build (or of one unit with `PNR_TOP=`), equivalence of its netlist with the RTL, and the synthesized netlist in the simulator from unknown values, outside CI |

`make test TESTS=regex` runs the tests whose names match. Verilator builds the
top-level testbench once, at the default parameters and with coverage, and
`make test` runs every top-level test of the default build on it, so that
`make coverage` takes their data rather than running them again. That build
compiles a copy of the testbench in which every task is kept out of line
(`dv/run_tests.py`), because the inlined tasks made one coroutine too large to
compile. The tests that reset a domain, the known failures and the parameter
corners run in the simulator, where each build is a compile of a few seconds
(`dv/README.rst` gives the reasons).
`JOBS` (the processors that the process may use by default, so `taskset`
lowers it) sets how many runs and builds go at once. `dv/README.rst` describes how a test is registered and when it
passes. The lint waivers, each with its reason, are in `rtl/lint_waivers.vlt`.

### CI run time and memory

`make ci` starts the proofs in the background at a lower priority (`nice`
10) with one job per processor. Beside them, at normal priority, it runs lint
(the eight builds in parallel), elaboration, the deliberate test bugs, the
tests and coverage one after another. The proofs take the processors that the
other steps leave idle, and all of them once those steps end. The job count of
every step is the number of processors that `.ci/run` is given.

The tests start with the top-level Verilator build, and each top-level test of
the default build runs once on it, with coverage. That build compiles its fast
C++ at -O1 and its slow C++ at -O0, in as many groups as it has jobs. Its
testbench files carry no line counters (`dv/coverage_off.vlt`), because only
`rtl/` is reported. The unit testbenches compile at -O0, which takes a quarter
or less of the processor time of -Os, but the builds of `dv/sched/sched.f`
keep -Os, because their runs take five to six times as long at -O0. A unit test
registered for both simulators runs under Verilator alone, but for the tests
that reset a domain and the first test of each testbench build, which keep
their simulator run for the checks on unknown values (`dv/README.rst`).
Coverage merges the data of `make test` and runs under Verilator only the
top-level tests of the default build that `make test` ran in the simulator
(the tests that reset a domain). Every Verilator build takes the runtime
library's objects from a cache in the build folder (`dv/objcache.py`). The runs
start in the order of their time-outs, longest first. The test runner keeps
only the lines of a log that decide its verdict, so a deliberate test bug that
prints an error every cycle costs no memory.

Each deliberate test bug is compiled and run in the simulator, and the
unmutated test runs first in the same way. The simulator compiles each
testbench and option set once and keeps the image in `build/sim-cache`. The
log closes with the wall-clock and processor time of every step
(`build/ci_times.txt`), each read in a subshell of its own, so the proofs count
only in their own step and in the total, and `.ci/run` adds its own total and
the number of processors it was given.

Two runs of `.ci/run` were made side by side on clean clones of 9b404b5 with
an empty HOME on this machine (8 processors, 23 GB). 9b404b5 has the code and
tests of main but for documents and two changes to `dv/axi/tb_csr.sv` that
merge tasks of the same steps, after which `make test TESTS=csr_` passed (34
runs). The 2-processor run was held to processors 0 and 1 (`taskset -c 0,1`), every other process of the
machine kept off them, and took its job count from them. The 6-processor run
was held to processors 2 to 7.

| Run | lint | elab | mutants | test | coverage | formal | Whole run | Processor time | Peak memory |
|---|---|---|---|---|---|---|---|---|---|
| 2 processors, 9b404b5 | 44 s | 0 s | 2 min 0 s | 59 min 54 s | 1 min 20 s | 37 min 57 s | 64 min 4 s | 127.0 min | 2.46 GB |
| 6 processors, 9b404b5 | 21 s | 0 s | 1 min 16 s | 22 min 10 s | 52 s | 24 min 51 s | 24 min 58 s | 142.8 min | 2.46 GB |

The formal column is the wall-clock time of the proofs, which run beside the
other steps from the start. The peak is the largest resident set of one
process, as the time command reports it for the run.

| Step | 2 processors, 9b404b5 | 6 processors, 9b404b5 |
|---|---|---|
| `make lint`, `make elab` | 8 builds clean, rtl/ formatted; elaboration clean | 8 builds clean, rtl/ formatted; elaboration clean |
| `make mutants-ci` | 34 killed, 2 proved equivalent, 1 waived, of 37 | 34 killed, 2 proved equivalent, 1 waived, of 37 |
| `make test` | 842 passed, 0 failed, 10 known failures | 842 passed, 0 failed, 10 known failures |
| `make coverage` | 721 runs merged, 99.1 % of lines, 99.1 % of branches | 721 runs merged, 99.1 % of lines, 99.1 % of branches |
| `make formal-ci` | 49 tasks PASS | 49 tasks PASS |

### Layout

The layout build sets MAX_WIDTH to 640 and V_RANGE to 15 and leaves the other
parameters at their defaults. At 543,491 cells it is far over the 40,000 cells
that one run of the flow is sized for, so plain `make pnr` lays it out unit
by unit. Each of the ten units of `dof_top` is synthesized at the slow corner
in its own folder `build/pnr/<unit>` and laid out by the stock OpenROAD flow
scripts on ASAP7, from the same `syn/pnr/config.mk` and `syn/dof_pnr.sdc`.
The list of units is checked against the instances of `dof_top`. The routed
netlist of each unit is then proved equal to its RTL (Equivalence), and the
whole layout build is synthesized once and run from unknown values through
reset and the flow test `translate15_64x16` (`make gate-sim`). The run ends
with one table in `build/pnr/table.txt`. One unit is laid out at a time on
every processor (PNR_JOBS=1, PNR_CORES from `nproc`), which keeps the run
within 4 GB. `make pnr PNR_TOP=<unit>` lays out one unit and
`PNR_UNITS=<units>` a subset. Settings of one unit would go in
`syn/pnr/units/<unit>.mk`, and no unit has one. The clock is 575 MHz (1,739 ps)
with 50 ps of uncertainty. Each path between two units is split into port
budgets that add up to one period. Every input from another unit has a
maximum delay of 50 % of the period, counted from a virtual clock with a
source latency of 100 ps, because the driving register hangs on the same
clock tree and launches one insertion delay after the clock pin. Every output
to another unit has a maximum delay of 50 %, counted from the clock pin.
Inputs have a minimum delay of 5 % of the period from the virtual clock, and
outputs must hold for the same time after it, so hold is budgeted on both
sides of a boundary. The virtual clock carries no uncertainty, because the
receiving unit charges that of the clock to the whole path. Ports that are
pins of `dof_top` keep the maximum delays of 25 % that `syn/dof.sdc` gives the
block, with the same minimum delays. A combinational path from an input to an
output of one unit cannot meet these budgets. The fakeram macros come from the platform and are listed in ADDITIONAL_LEFS and
ADDITIONAL_LIBS. Timing is optimized at the slow corner (WC) and reported at
both WC and the fast corner (BC).

Hold is repaired a second time at the end of the clock tree step, without the
flow's cap of one buffer per five instances. Under the 50 ps uncertainty the
short loops of nearly every enabled register miss hold at BC by a few
picoseconds, so the cap stopped the first repair with thousands of end points
still failing. Recovery and removal checks are left out of the floorplan's
timing repair because the reset nets are not buffered until placement. The
constraints hold no other exception.

Each row is one run of `make pnr PNR_TOP=<unit>` from the same settings, and
the RTL column gives the commit that the unit was synthesized from. The files
of every unit, the common blocks and `dof_pkg` are the same at that commit as
on main for that unit, and so are the constraints and `syn/pnr/config.mk`. No
run of plain `make pnr` over all ten units has completed on the RTL of main:
the one started on the merged tree stopped when the disk filled. dof_band,
dof_csr, dof_grad and dof_pyr are repaired with a hold margin of 40 ps.

Cells count the standard cells after layout (hold buffers included, fill and
tap cells not). Run time and peak memory cover synthesis and the flow
together, and the peak is the largest resident set of one process. The rows
of dof_csr, dof_post and dof_sched ran beside other layouts and tests on two
to three processors, so their run times are not comparable. Every unit has every signal net routed
and no router DRC violation. TNS is zero where it is not given.

| Unit | RTL | Cells | Macros | Setup WNS WC / BC (ps) | Hold WNS WC / BC (ps) | Result | Run time | Peak memory |
|---|---|---|---|---|---|---|---|---|
| dof_ingest | a380cff | 4,088 | 4 | +49.9 / +194.7 | +21.6 / +9.2 | passed | 42 s | 0.42 GB |
| dof_csr | c07a4fe | 53,633 | 0 | +69.8 / +174.9 | +63.1 / +27.6 | passed, hold margin 40 ps | under 10 min | not measured |
| dof_sched | 964f897 | 58,781 | 7 | +21.3 / +411.9 | +43.3 / +4.9 | passed | 3 min 18 s | 0.94 GB |
| dof_solve | 3c226fd | 42,454 | 0 | +57.0 / +445.0 | +34.3 / +7.9 | passed | 2 min | 0.71 GB |
| dof_post | 00fe219 | 67,106 | 8 | +44.2 / +410.8 | +52.4 / +7.1 | passed | not measured | not measured |
| dof_axi | 796ef25 | 63,243 | 12 | +135.9 / +212.2 | +44.7 / +2.2 | passed | 3 min | 1.0 GB |
| dof_band | 3c226fd | 114,204 | 32 | -38.7 (TNS -325.2) / +381.4 | +87.4 / +15.6 | failed setup at WC, hold margin 40 ps | 53 min | 2.33 GB |
| dof_warp | 2f19a85 | 144,844 | 0 | +5.8 / +395.1 | +43.7 / +4.5 | passed | 10 min | 2.0 GB |
| dof_pyr | 45ff1f0 | 154,928 | 80 | -73.6 (TNS -5,760.2) / +342.6 | +96.1 / +23.7 | failed setup at WC, hold margin 40 ps | 10 min | 3.7 GB |
| dof_grad | 3c226fd | 283,531 | 122 | -139.2 (TNS -14,123.2) / +290.3 | +80.7 / +8.2 | failed setup at WC, hold margin 40 ps, detailed routing without the timing model on one thread | 18 min | 3.97 GB |

Three units miss setup at WC, on the RTL of main: dof_grad from the read
pointer of its tensor FIFO to the output `tensor` (-139.2 ps), dof_pyr on
outputs from registers and inputs into registers with a clock tree insertion
of 441 ps (-73.6 ps), and dof_band from a warp window request to the row
address of a J bank (-38.7 ps) (Known issues). dof_csr, dof_post and dof_sched
now pass: the ABORT write to dof_ingest is gated by a copy of the APB port
enable inside dof_csr, dof_csr forms the statistics event from the
scheduler's frame end, and dof_sched registers the order of its first abort
record against the queue head. dof_grad is routed in detail without the
router's timing model and on one thread (`syn/pnr/config.mk`), which keeps its
layout within 4 GB.

A layout fails on negative setup or hold slack at WC or BC, a corner that is
missing or has no timed path, a signal net that is not routed, routed metal
with an open or a dead end, a DRC or antenna violation of the router (or a
count of its own that differs from its report), a port without both a minimum
and a maximum delay, an unconstrained end point, or a missing report, figure
or section. `make pnr` goes on past a failing unit and exits non-zero on any
of them, on an equivalence check that fails or does not run, and on a failed
gate-level run. `make pnr-flops` fails when a RAM wrapper array or a FIFO of
the synthesized netlist is kept in more than 4,096 register bits.

### Equivalence

`make equivalence PNR_TOP=<unit>` proves the routed netlist of one unit equal
to the RTL of the checkout that runs it. The macros are compared at their pins,
and registers need not pair one to one. An unknown value of the RTL (a constant
x, an index past the end of an array or a memory read) may take any value in
the netlist, so a proof does not cover those bits. Only a proof passes, and a
check that ends without an answer or refuses its inputs fails. The job gives
the check one hour and a memory budget of 3.7 GB, under which the check of
dof_grad peaks at 3.56 GB (4.93 GB at the earlier budget of 7 GB).

Each routed netlist of the Layout table was proved equal to the RTL of the
commit in its row, whose RTL of that unit is that of main. Every check ran
under the job above and read the inner stages of synthesis, but for dof_grad,
whose check drops that guide under the memory budget and proves the netlist
without it. On a busy machine a check under this budget can end without an
answer, which fails it. The peaks of dof_axi, dof_warp and dof_pyr are the
report's MiB divided by 1,000, and the others are converted to GB. Output and macro pin
bits count the bits that were compared. Run time, processor time and peak
memory are those of the check alone, as its report gives them.

| Unit | RTL | Output bits | Macro pin bits | Result | Run time | Processor time | Peak memory |
|---|---|---|---|---|---|---|---|
| dof_ingest | a380cff | 143 | 80 | proved | 1 s | 3 s | 0.28 GB |
| dof_csr | c07a4fe | 1,012 | 0 | proved | 20 s | 17 s | 1.01 GB |
| dof_sched | 964f897 | 686 | 711 | proved | 27 s | not measured | 1.58 GB |
| dof_solve | 3c226fd | 73 | 0 | proved | 9 s | 26 s | 1.23 GB |
| dof_post | 00fe219 | 2,282 | 659 | proved | not measured | not measured | not measured |
| dof_axi | 796ef25 | 655 | 888 | proved | 17 s | 39 s | 1.5 GB |
| dof_band | 3c226fd | 1,141 | 3,424 | proved | 50 s | 129 s | 2.79 GB |
| dof_warp | 2f19a85 | 250 | 0 | proved | 121 s | 125 s | 3.2 GB |
| dof_pyr | 45ff1f0 | 1,417 | 6,976 | proved | 53 s | 129 s | 3.4 GB |
| dof_grad | 3c226fd | 1,753 | 8,878 | proved | 318 s | 709 s | 3.56 GB |

## Measured results

Every figure below names the target that measured it. The `make synth` and
`make gate-sim` rows were measured on the RTL of 981789f, which differs from
main in dof_csr, dof_post, dof_sched, dof_top and the reset synchronizer, and
were not run again. The `make measure-1080p` and `make measure-1080p-prior` rows were
measured on the RTL of fdc2bae, which differs from main in dof_csr and
dof_ingest only, and were not run again. The store table below comes from the `make synth` run, and the
per-unit synthesis rows from the commits that its text names. The accuracy rows without the prior map come from an earlier run of the
reference model, which is unchanged for frames with PRIOR_ENABLE clear. The
run of two images of two frames at a fixed latency runs one image per
simulator process (`measure_1080p_schedule_image0` and `_image1`), and
`dv/params/measure_1080p.py` compares the row completion cycles of the two
logs.

| Figure | Value | Target |
|---|---|---|
| Mean angular error, fixed point against float64, 1920x1080, L=4, W=11, K=1, five sequences | within 0.004 degrees (limit 0.5) | `make accuracy` |
| Confident pixels within 1/8 px of float64, same runs | 98.85 % to 99.98 % (limit 95 %) | `make accuracy` |
| Same at 320x180, every sequence | differences at most 0.06 degrees, at least 99.97 % | `make test` (`model_accuracy_320x180`) |
| Stream backpressure, three 1920x1080 frames, L=4, W=11, K=1, one line per 8,500 cycles, DRAM latency random from 20 to 1,150 cycles with backpressure, RTL of fdc2bae | 0 cycles in every frame (target 0) | `make measure-1080p` (`measure_1080p_random`) |
| Worst time from the end of input row y to the write response of the last word of output row y, same run | 71.68, 71.65 and 71.67 line periods (target 96), every flow word and pyramid equal to the model | `make measure-1080p` (`measure_1080p_random`) |
| Single 1920x1080 frame without a reference, L=4, W=11, K=1, one line per 8,500 cycles, DRAM latency random from 20 to 1,150 cycles, RTL of fdc2bae | 0 backpressure cycles, worst row latency 71.63 line periods, every flow word equal to the model | `make measure-1080p` (`measure_1080p_first_random`) |
| Single 1920x1080 frame without a reference, two images, DRAM latency fixed at 600 cycles, RTL of fdc2bae | equal row completion cycles for both images, 0 backpressure cycles | `make measure-1080p` (`measure_1080p_first_schedule`) |
| Two 1920x1080 frames, the second against the first, two images, DRAM latency fixed at 600 cycles, RTL of fdc2bae | equal row completion cycles for both images in all 2,160 rows of the two frames, 0 backpressure cycles in every frame, worst row latency 71.49 line periods in each frame (target 96) | `make measure-1080p` (`measure_1080p_schedule_image0`, `measure_1080p_schedule_image1`) |
| Row completion cycles for two different images at a fixed DRAM latency | equal for every row (target equal) | `make measure-1080p` |
| Cycles per input line against LINE_CYCLES, 48 scheduler and 7 top-level rate tests covering every W of 5, 7, 9, 11, K of 1 to 3 and L of 1 to 5, issue queue of eight groups with early rows, RTL of 5e41ec4 (main's scheduler without the registered frame handshake) | 53 within their allowance, at most 0.8 % above LINE_CYCLES (331.6 against 329, `sched_line_rate_120x64_l4_w5_k1`); 2 at L=1, K=1 about 3 % above it (W 5 and 7, 256.5 and 255.1 against 248 under Verilator in `.ci/run` on 0290f0d), where the testbench frees flow row buffers later than a 120-pixel row allows; with buffers back within 199 cycles both run at 248.0 | `make test` (`sched_line_rate_*`, `top_line_rate_*`) |
| Narrow frames at L=4, W=11, three frames, the later two at LINE_CYCLES plus 1 %, RTL of 0290f0d | default build: no backpressure in any; 17, 32 and 64 wide at K=1 and 17 wide at K=2 keep pace (worst row latency 82.89 and 81.64, 76.83 and 76.32, 74.57 and 74.34, 75.71 and 75.48 line periods in frames 1 and 2). MAX_WIDTH 320 build, 17 wide at K=1: no backpressure, worst row latency 84.49 and 85.38 (growth above the 0.5 allowed, listed) | `make test` (`top_stream_rate_*`, `param_width320_stream_rate_17x96`) |
| Stream backpressure and row latency at 17x512, L=4, W=11, K=1, line period 104, fixed memory latency, RTL of 0290f0d | 0 cycles in both frames; worst row latency 74.49 and 74.33 line periods (114.5 in frame 0 before the eight-group queue and early rows) | `make test` (`top_hunt_narrow_rate`) |
| LINE_CYCLES at 1920 wide, L=4, W=11, K=1 | 7,810 (line period 8,500) | `make test` (sched tests) |
| Tensor rate of dof_grad at W=11, a 320-pixel row | 640 cycles (limit 648, one pixel per 2 cycles) | `make test` (`grad_rate_w11`) |
| Warp latency, WARP_ROWS 4, 2, 1 | 21, 20, 19 cycles | `make test` (`warp_rows4`, `warp_rows2`, `warp_rows1`) |
| Synthesis of the default build, ASAP7 slow corner, 575 MHz, RTL of 981789f | 427,588 um2 (macros 345,705, cells 81,882), 105,941 flops, no latches, 408 macros, 1,029,120 bytes of macros, the estimate meeting the clock by 3.1 ps | `make synth` |
| SRAM macros of the default build | 408 (fakeram_256x128 x 117, fakeram_256x64 x 117, fakeram7_128x64 x 117, fakeram7_256x32 x 30, fakeram7_256x256 x 19, fakeram_512x8 x 8), 1,029,120 bytes (budget 1,048,576, checked by the summary); capacity of each store in the table below | `make synth` |
| Worst setup slack by the synthesis tool's layout estimate, whole design, RTL of 981789f | +2.6 ps at 1,739 ps (`u_warp.u_bilinear.y_top[1]` to `u_warp.u_bilinear.top_product[671]`); worst path of each unit in the table below | `make synth` |
| Worst setup slack before buffering, RTL of 981789f | -228.0 ps (`u_pyr.level_seq[4]` to `u_pyr.source_slot_q[103]`), 2,605 end points failing | `make synth` |
| Synthesis of the layout build (MAX_WIDTH 640, V_RANGE 15), RTL of 981789f | 567,171 cells, 222,036 um2, the estimate meeting the clock by 12 ps | `make pnr-synth` (run by `make gate-sim`) |
| Layout unit by unit, same config.mk and SDC, port budgets that add up to one period between units, RTL of main for every unit (commits in the unit table under Layout) | every net routed and no router DRC violation in every unit; dof_csr, dof_post, dof_sched, dof_ingest, dof_solve, dof_axi and dof_warp meet setup and hold at both corners; dof_grad, dof_pyr and dof_band miss setup at WC by 139.2, 73.6 and 38.7 ps (unit table under Layout) | `make pnr PNR_TOP=<unit>` |
| Equivalence of the routed unit netlists with their RTL | every routed netlist proved equal to its RTL (unit table under Equivalence) | `make equivalence PNR_TOP=<unit>` |
| Synthesized layout build from unknown values, same netlist | every control output known from reset | `make gate-sim` (`gate-reset`) |
| Same netlist, flow test on translate15_64x16 | passed, every word equal to the model | `make gate-sim` (`gate-flow`) |
| Proofs, `make formal-ci`, `.ci/run` on 9b404b5 (2 and 6 processors) | all 49 tasks of make formal-ci pass: unbounded (the AXI burst counts, limits, page and length rules, readiness terms 6 and 7 at the ready unit and the coarse prior store among them), bounded at depths 10 to 42, and covers; the `sched` `prior`, `sched` `prior_reach`, `post` `prior` and `band` `prior` tasks run only in `make formal` | `make formal-ci` |
| Deliberate test bugs, `.ci/run` on 9b404b5 (2 and 6 processors) | 34 killed, 2 proved equivalent, 1 waived, of 37 | `make mutants-ci` |
| Registered tests, `.ci/run` on 9b404b5 (2 and 6 processors) | 842 runs passed, 0 failed, 10 runs of tests known to fail (`dv/known_issues.txt`) | `make test` |
| Line and branch coverage of `rtl/`, `.ci/run` on 9b404b5, 721 unit and top-level runs under Verilator | 99.1 % of lines, 99.1 % of branches; every cover point of the test plan hit but `cp_ring_wrap`, excluded with its reason | `make coverage` |
| Prior flow in the models, 1920x1080, L=4, W=11, K=1, 60 px per frame, frames 2 to 20 with the map | within 0.002 degrees of float64 in every frame; 91.3 % to 94.2 % within 1/8 px in frames 3 to 7 (limit 95 %), 95.0 % to 99.7 % in the others; against the known motion 35.3 degrees in frame 2 falling below 1 degree from frame 10, 50 to 53 degrees without the map | `make accuracy-prior-1080p` (stopped after frame 20) |
| Three 1920x1080 frames with PRIOR_ENABLE set, the third using the map, DRAM latency random from 20 to 1,150 cycles, RTL of fdc2bae | 0 backpressure cycles in every frame, worst row latency 71.71, 71.68 and 71.70 line periods (target 96), every flow word, prior word and pyramid equal to the model, 135 prior rows read in frame 2 | `make measure-1080p-prior` (`measure_1080p_prior_random`) |
| Row completion cycles of two images with PRIOR_ENABLE set at a fixed DRAM latency, RTL of fdc2bae | equal for every row (3,240 over three frames), 0 backpressure cycles, worst row latency 71.49 line periods in each frame | `make measure-1080p-prior` |
| Cycles per input line with PRIOR_ENABLE set and a frame using the map, against LINE_CYCLES | 522.0 against 521 (L=4, W=11), 348.7 against 347 (L=3, W=5), 459.7 against 460 (L=2, W=9), 248.0 against 248 (L=1, W=5) | `make test` (`sched_prior_line_rate_*`) |
| Prior flow in the models, 320x180, L=4, W=11, K=1, translation, rotation and two objects, frames 2 to 4 with the map | mean angular error within 0.05 degrees of float64 (limit 0.5), at least 99.91 % of confident pixels within 1/8 px (limit 95 %) | `python3 dv/model/dof_prior_accuracy.py --size 320x180 --levels 4 --window-sel 3 --frames 5 translate rotate two_object` |
| Prior flow in the models, 60 px per frame at 960x540, L=3, W=7, K=1, frames 2 to 19 with the map | within 0.03 degrees of float64 in every frame; 98.8 % to 96.1 % within 1/8 px in frames 2 to 4, 94.4 % falling to 80.6 % in frames 5 to 19 (limit 95 %) | `make accuracy-prior` |

### Prior flow accuracy

`make accuracy-prior` runs the bit-exact and the float64 model over 20 frames of
textured noise moving 60 px per frame to the right at 960x540, L=3, W=7 and
K=1, once with PRIOR_ENABLE clear and once with it set. 960 pixels is the
widest frame whose coarsest level at L=3 fits the prior map of the default
build. At level 2 the motion is 15 px, beyond the capture range of a 7-pixel
window. Frame 0 has no reference and frame 1 runs without the map in both
runs, so frames 2 to 19 are the ones that start from a map. The errors are
mean angular errors in degrees against the known motion, over the confident
pixels, which are every pixel of these frames.

| Frame | Without the map | With the map, fixed point | With the map, float64 | Within 1/8 px of float64 |
|---|---|---|---|---|
| 1 | 80.58 | 80.58 | 80.60 | 99.58 % |
| 2 | 81.88 | 75.34 | 75.36 | 98.84 % |
| 3 | 82.17 | 70.95 | 70.96 | 97.62 % |
| 4 | 81.65 | 66.96 | 66.98 | 96.06 % |
| 5 | 81.58 | 63.41 | 63.43 | 94.43 % |
| 6 | 81.80 | 59.71 | 59.72 | 92.39 % |
| 7 | 82.12 | 56.36 | 56.37 | 90.98 % |
| 8 | 82.75 | 53.50 | 53.51 | 89.23 % |
| 9 | 82.22 | 50.63 | 50.64 | 87.59 % |
| 10 | 82.29 | 48.09 | 48.10 | 86.09 % |
| 11 | 82.47 | 45.63 | 45.64 | 84.57 % |
| 12 | 82.65 | 43.45 | 43.46 | 83.84 % |
| 13 | 82.33 | 40.64 | 40.65 | 82.57 % |
| 14 | 82.22 | 38.10 | 38.10 | 81.44 % |
| 15 | 82.72 | 35.87 | 35.88 | 81.05 % |
| 16 | 82.63 | 33.69 | 33.69 | 80.70 % |
| 17 | 83.05 | 31.75 | 31.76 | 80.60 % |
| 18 | 82.44 | 29.96 | 29.97 | 80.80 % |
| 19 | 81.39 | 28.61 | 28.62 | 80.75 % |

Without the map the error stays near 82 degrees in every frame. With it the
error falls by 1.3 to 5.3 degrees per frame, to 28.6 degrees in frame 19, so on
this texture at K=1 the motion is approached over many frames rather than
tracked after the first few. The fixed-point model stays within 0.03 degrees
of the float64 model in every frame, but from frame 5 on fewer than 95 % of
its vectors lie within 1/8 px of the float64 ones. Each model carries its own
unconverged coarsest-level flow into the next frame through its map, so the
two drift apart while the flow is still far from the motion. A run of 32
frames (`python3 dv/model/dof_prior_accuracy.py --frames 32`) repeats frames 1
to 19 exactly and continues the trend, to 17.43 degrees with the map against
81.57 without it in frame 31, with 85.4 % within 1/8 px. The 60 columns at
the left edge of every frame have no counterpart in the frame before, which
bounds how low the mean can fall.

The target of the requirements is stated for L=4, W=11 and K=1 at 1920x1080,
where the default build accepts PRIOR_ENABLE (the coarsest level is 240
pixels wide). `make accuracy-prior-1080p` runs the same comparison there on
the same texture moving 60 px per frame, which is 7.5 px at level 3. The run
below was stopped after frame 20, because each frame with a reference takes
about 175 s of processor time on one core. Every frame depends only on the
frames before it, so the 21 frames of the target print the same rows.

| Frame | Without the map | With the map, fixed point | With the map, float64 | Within 1/8 px of float64 |
|---|---|---|---|---|
| 1 | 50.66 | 50.66 | 50.66 | 97.85 % |
| 2 | 51.05 | 35.28 | 35.28 | 95.01 % |
| 3 | 52.41 | 24.34 | 24.34 | 92.44 % |
| 4 | 52.82 | 16.64 | 16.64 | 91.35 % |
| 5 | 52.47 | 11.02 | 11.02 | 91.26 % |
| 6 | 52.26 | 6.80 | 6.80 | 92.62 % |
| 7 | 52.15 | 4.15 | 4.15 | 94.21 % |
| 8 | 51.40 | 2.65 | 2.65 | 95.60 % |
| 9 | 51.06 | 1.54 | 1.54 | 96.97 % |
| 10 | 51.38 | 0.93 | 0.93 | 97.85 % |
| 11 | 50.67 | 0.59 | 0.59 | 98.64 % |
| 12 | 50.47 | 0.37 | 0.37 | 99.07 % |
| 13 | 50.38 | 0.34 | 0.34 | 99.35 % |
| 14 | 50.75 | 0.25 | 0.25 | 99.53 % |
| 15 | 50.24 | 0.26 | 0.26 | 99.59 % |
| 16 | 50.42 | 0.25 | 0.25 | 99.65 % |
| 17 | 50.85 | 0.18 | 0.18 | 99.74 % |
| 18 | 50.90 | 0.18 | 0.18 | 99.71 % |
| 19 | 51.04 | 0.17 | 0.17 | 99.70 % |
| 20 | 50.73 | 0.18 | 0.19 | 99.67 % |

Without the map the error stays between 50 and 53 degrees. With it the motion
is tracked from about frame 10 (below 1 degree) and the error settles near
0.18 degrees from frame 17. The fixed-point model stays within 0.002 degrees of
the float64 model in every frame, but in frames 3 to 7, while the flow is
still catching up with the motion, 91.3 % to 94.2 % of its vectors lie within
1/8 px of the float64 ones, below the 95 % of the target.

### Synthesis of the default build

`make synth` maps every store of the default build onto fakeram macros. The
capacity counts the bits of the macros, the data counts the words and width
of the store, and the fill is the data over the capacity.

| Store | Arrays | Macros | Capacity (bytes) | Data (bytes) | Fill |
|---|---|---|---|---|---|
| `u_axi.u_band.u_response.u_fifo.u_ram` | 2 | 6 | 6,144 | 1,152 | 18.8 % |
| `u_axi.u_source.u_response.u_fifo.u_ram` | 2 | 6 | 6,144 | 2,304 | 37.5 % |
| `u_band.u_store.u_store.u_ram` | 16 | 144 | 344,064 | 331,776 | 96.4 % |
| `u_grad.u_column.u_sums` | 1 | 30 | 45,056 | 38,250 | 84.9 % |
| `u_grad.u_store.u_ram` | 16 | 48 | 212,992 | 188,032 | 88.3 % |
| `u_ingest.u_line.u_fifo.u_ram` | 2 | 8 | 4,096 | 3,360 | 82.0 % |
| `u_post.u_buffers` | 1 | 4 | 16,384 | 15,360 | 93.8 % |
| `u_post.u_median.u_rows` | 1 | 8 | 15,360 | 15,360 | 100.0 % |
| `u_post.u_prior.u_buffers` | 1 | 2 | 2,048 | 1,920 | 93.8 % |
| `u_pyr.u_store.u_ram` | 16 | 144 | 344,064 | 322,944 | 93.9 % |
| `u_sched.u_coarse.u_prior.u_store` | 1 | 1 | 4,096 | 4,096 | 100.0 % |
| `u_sched.u_coarse.u_store` | 1 | 7 | 28,672 | 21,866 | 76.3 % |

The layout estimate of a whole-design run names only the latest paths of the
top module, so the worst path of each unit comes from a run of that unit alone
at the default build (`make synth TOP=<unit>`). Its ports are timed against
the port delays of `syn/dof.sdc`. dof_csr ran on 981789f, dof_ingest on
a380cff, whose RTL of dof_ingest is that of main, and
dof_sched on fdc2bae, whose RTL of dof_sched is that of main. dof_post and
dof_band ran on d89a304, whose RTL of dof_post is that of main. The other units ran on 144714a. The RTL
of dof_warp, dof_solve and dof_axi reads the same there as on main but for
`dof_pkg`, which has gained the prior definitions, the configuration fields
among them, since then, and dof_grad and dof_pyr have changed as well, so
these rows were not measured on the RTL of main. The area includes
the macros. dof_solve misses the estimate by 1.5 ps on a 32-bit subtraction of
its b side, one add in its stage, and its layout on the RTL of main meets
setup by 55.1 ps at WC, so the RTL was not changed. dof_pyr meets the estimate
by 1.3 ps on the path from its registered window request to `grad_word_ready`
that fails in its layout (see Layout).

| Unit | Slack (ps) | From | To | Area (um2) | Flops |
|---|---|---|---|---|---|
| dof_ingest | +4.4 | `drain` | `bp_saved[17]` | 1,736 | 498 |
| dof_csr | +7.2 | `paddr[7]` | `prdata[13]` | 4,175 | 7,160 |
| dof_sched | +1.6 | `u_issue.prepared[2]` | `u_coarse.guess_ready[3]` | 17,164 | 9,835 |
| dof_solve | -1.5 | `u_bside.s5_b_bx[0]` | `u_bside.s6_nv[31]` | 4,599 | 7,159 |
| dof_post | +36.1 | `u_median.out_valid` | `u_stats.row_sums[614]` | 17,878 | 10,540 |
| dof_axi | +20.7 | `u_pyramid.u_split.u_offer.read_ptr` | `u_flow.u_tracker.g_flops.u_fifo.entries[2][42]` | 9,892 | 10,354 |
| dof_band | +4.0 | `cfg[220]` | `address_carry[3]` | 124,626 | 8,427 |
| dof_warp | +2.2 | `u_bilinear.x_left[1]` | `u_bilinear.left_product[701]` | 14,634 | 15,933 |
| dof_pyr | +1.3 | `window_req_q[17]` | `grad_word_ready` | 127,504 | 12,233 |
| dof_grad | +0.8 | `u_column.s4_leave_xy[0]` | `u_column.s5_delta_xy[27]` | 108,605 | 25,644 |

## Known issues

Tests that are known to fail are listed, with a reason each, in
`dv/known_issues.txt`. They still run in every `make test` and are reported
there. Beyond the failing tests:

- The prior flow misses the 1/8 px half of the accuracy target while a motion beyond the capture range is being caught up. At 1920x1080, L=4, W=11, K=1 and 60 px per frame, 91.3 % to 94.2 % of the fixed-point vectors lie within 1/8 px of the float64 model in frames 3 to 7 (limit 95 %), and 95.0 % to 99.7 % in the other frames that use the map (`make accuracy-prior-1080p`, Prior flow accuracy). The mean angular error stays within 0.002 degrees of the float64 model.
- Prior flow proofs: readiness terms 6 and 7 are proved unbounded at the ready unit (`row` `prior`, `prior_frames`), but the whole-scheduler task (`sched` `prior`, depth 44) reaches no coarsest-level issue of a frame that uses the map, so its term properties hold vacuously there, and it runs outside CI with `post` `prior` (each over two processor minutes). The post proofs are bounded (depths 20 and 24 at a 16 x 8 frame, memory always ready in one of them), the band ownership task holds in cycles 0 to 29 of its depth of 40 (cycle 30 had not answered after 10 minutes, so it runs outside CI) and uses frames without a reference, so J and prior reads sharing the read port, a cut frame and a read error are not covered by it, and the credits that the scheduler and post give back after an abort are checked each on its own side but not together (`formal/README.rst`).
- The band and the scheduler's prior store rely on each other's timing. The band reads a frame's prior rows from the cycle after the back end takes it, so rows can arrive before the scheduler's frame start, and the store keeps them as the frame's first rows; it is emptied at every frame end and at an abort, which discards the rows a cut frame read past its own height. A read error in the middle of a prior row passes the beats before the failed one without a last beat, and the abort that follows clears the store.
- A prior row can wait behind up to three J rows already queued in the AXI master (at level 0 of a 1920-pixel frame about 180 bursts, 1.5 line periods at 2 us of latency, computed and not measured). The band alternates J and prior reads when both wait.
- The scheduler counts a prior row buffer as taken when its coarsest row is chosen (readiness term 7), as it counts level-0 flow row buffers, while the events table of `doc/algorithm.rst` names the first slot. With the map in use a frame at L=4 takes about 50 more cycles per 96 input rows (522.0 against 521.5 cycles per line in `sched_prior_line_rate_128x96_l4_w11_k1`, LINE_CYCLES 521). `dof_sched.sv` holds about 851 lines of logic, past the point at which a file is split.
- The sched unit testbench's band and post stand-ins are simpler than the units (prior reads past a cut only where a test asks for them with `+prior_overread`, no partial rows after a read error, credits returned on a random delay), and with the map on it avoids pending frames except in `sched_prior_drop`. The unit tests read the scheduler's internal credit counts, and the ready-unit prior proofs read `u_ready.prior_credits` and `u_ready.prior_sent`.
- On 60 px per frame at 960x540, L=3, W=7, K=1 (a level-2 motion of 15 px), the motion is not tracked after 19 frames (28.6 degrees with the map), and from frame 5 on fewer than 95 % of the fixed-point vectors lie within 1/8 px of the float64 model (80.6 % at the lowest), while the mean angular error stays within 0.03 degrees of it (`make accuracy-prior`).

- No layout of the whole MAX_WIDTH 640 build has completed. At 543,491 cells it is laid out unit by unit, and the one whole run of the first attempt was stopped in the clock tree step. Two attempts were made at the layout.
- `make pnr` fails on the RTL of main. dof_grad (-139.2 ps at WC, the read pointer of its tensor FIFO to the output `tensor`), dof_pyr (-73.6 ps, registered ports with a clock tree insertion of 441 ps) and dof_band (-38.7 ps, a warp window request to a J bank address) miss setup at WC on registered paths. Changes to these three units were laid out but not merged: registering the J window request in dof_band passed its layout (+92.4 ps), an output stage for the pyramid beats and the row completions of dof_pyr passed (+2.6 ps), and a registered head for the tensor queue of dof_grad reached -83.3 ps, its remaining misses being the `abort` input into that head, the I word request and valid of its fetch and `cfg.width` into its level widths. With all three, `top_rate_rule_17x96_l4` failed its row latency growth check (6,182 to 6,373 cycles between frames 4 and 5), so none of them was merged. No run of plain `make pnr` over all ten units has completed on the RTL of main, because the one started stopped when the disk filled. The port budgets give a neighbouring unit's clock 100 ps of insertion while the unit layouts insert 380 to 500 ps, so hold repair puts several hundred picoseconds of buffers on most inputs. Until every unit closes, only synthesis of the whole design (`make synth`) times the paths between units, and the budgets also assume that the clock tree of `dof_top` reaches each unit as it does in the unit's own layout, which no run checks.
- dof_band, dof_grad and dof_pyr meet hold at BC only with a hold margin of 40 ps, which routing otherwise eats on paths into the write data of their RAM banks (8.7 ps, 0.4 ps and 5.7 ps short at a margin of 10 ps in earlier layouts). dof_csr meets it at BC only with the same margin, because routing otherwise takes its outputs 1.0 ps short (a380cff). The margin added 40,496 cells to dof_grad in its earlier layouts, 21,507 cells to dof_pyr and 11,980 cells to dof_csr. The layout of dof_grad peaks at 3.97 GB only because its detailed routing runs without the router's timing model and on one thread, and its equivalence check at 3.56 GB only under a memory budget of 3.7 GB that drops the stage guide, so both are within 0.5 GB of the 4 GB allowed for a build, and a check under that budget on a busy machine can end without an answer. Both run outside CI.
- The equivalence of the whole layout build has not been checked, because no whole layout has completed, so the connections between the units inside `dof_top` are not proved on a netlist. The unit checks treat an unknown value of the RTL as any value, so a proof does not cover those bits.
- Synthesis sizes every path down to the slack of its own layout estimate, so the figure before buffering counts the unbuffered fan-out rather than logic depth. The layouts, not that figure, decide whether a path closes.
- Narrow frames keep pace with the stream only where the 16 line periods of vertical blanking absorb the idle slots of each frame, and `doc/interface.rst` (Schedule rate) states that narrow frames can take more cycles per line than LINE_CYCLES. With the issue queue of eight groups, early rows and the statistics passed on 20 cycles after the last word, 17x96 and 32x96 frames at L=4, W=11, K=1 in the default build see no backpressure and keep their worst row latency (82.89 and 81.64, 76.83 and 76.32 line periods in frames 1 and 2, `top_stream_rate_17x96_l4_w11_k1`, `top_stream_rate_32x96_l4_w11_k1`, `.ci/run` on 0290f0d), and so do 24, 32, 48 and 100 pixels wide in the MAX_WIDTH 320 build (`param_width320_rate_rule_*`). At 17 pixels wide a frame takes the back end within about 0.5 % of the time between frame starts, and in the MAX_WIDTH 320 build the worst row latency grows by about one line period a frame (84.49 to 85.38 line periods in `param_width320_stream_rate_17x96`, 6,145 to 6,303 cycles between frames 4 and 5 in `param_width320_rate_rule_17x96_l4`, both listed), with no backpressure yet. Taller narrow frames fall behind inside the frame: at LINE_CYCLES plus 1 % a 17x400 frame runs at about 86 cycles per input line against 71 and a 24x300 frame at about 113 against 98 (measured in the simulator on 5e41ec4, from cases generated outside the repository, so no committed test covers them), and at one and two levels 16x48 (W=5) and 17x48 (W=11) frames complete a level-0 row every 41 to 46 and 87 to 90 cycles against LINE_CYCLES of 33 and 66 (`param_levels2_rate_rule_16x48_l1_w5`, `param_levels2_rate_rule_17x48_l2`, listed). Most of the idle slots are early rows that wait at the head of the issue queue for their coarse rows to complete, and at one level rows also wait for the two flow row buffers. Four attempts were made. The fourth removed the statistics wait and most of the per-group wait, and eight coarse rows per level and lower keys for coarse rows were tried and not kept. A LINE_CYCLES that bounds these costs was not derived. The 1080p target, where LINE_CYCLES is 7,810 against a line period of 8,500, is not affected.
- The registered handshakes between units move some internal cycles, and the register file holds its copy of the engine's state so that a read shows each engine event whole (`doc/interface.rst`, Status (engine state)), as the `top_status_front_*`, `top_status_ref_*`, `top_status_take_*`, `top_status_events_*` and `csr_status_*` tests check. Some related reads are still out of step, found by reading the RTL or by probing it in simulation, and not covered by a test. A stream start that ends a drop clears DROPPING about four reads before FRAMES_STARTED counts it, and the interface ties DROPPING to the count of rejected starts only. After an ABORT with input held, DROPPING rises only after the padding of the interrupted row. A start beat accepted up to two cycles before an ABORT write is counted in a read later than the first one that shows the ABORT. The start beat of a rejected stream start is counted in STRAY_PIXELS one read (MAX_WIDTH 320) or two reads (default build) after FRAMES_REJECTED. The back end takes no frame in the cycle of a stream start request, so that a frame pending at the start beat is dropped at the accept, two cycles later. A start in the cycle before `presetn` falls is accepted one cycle into that reset, with the registers it found. The top-level take tests use accepted stream starts only, and the take around a rejected start is checked only by the csr unit tests. Several status assertions of dof_csr restate its RTL, and none checks that its count of frames not yet recorded, which keeps DRAINING up after a drain, stays below its limit of 7. The top-level cover of the drain follows STATUS.DRAINING as read, which shows an error drain only with the error's records. Faults planted by hand in copies of dof_csr and run against the status tests in the simulator showed a gap: a DROPPING held one cycle longer at every frame-start answer is caught by no test. Of the faults planted in the take logic, four survive every test. Each moves PENDING or ROW_PROGRESS by one cycle, which reads of one APB master, two cycles apart, cannot show, and one of them (the early take without its front-end term) is caught by no assertion either.
- An ABORT reaches dof_ingest's state machine one cycle after its write, while the stream port drops a start beat accepted in the write cycle itself. A beat that is at the head of the input line buffer in the write cycle is still handled as before the abort, so a start beat accepted one cycle before the write can cut the frame in flight (INT_STATUS.TRUNCATED) in the MAX_WIDTH 320 build, whose buffer is of flops, where the deeper buffer of the other builds still holds it and drops it as stray. Both follow `doc/interface.rst` (Commands, beats still in the input buffer), and `top_abort_beat_*` and `param_width320_abort_beat_*` accept either. A start beat that has been taken as a frame start when the ABORT arrives counts that frame as started and aborted, and its pixels, start beat included, as stray.
- The statistics are passed on within 20 cycles of the frame's last word because words reach `dof_post_stats` at least two cycles apart and a tile row ends at least 17 cycles after the one before it in every accepted geometry (`doc/architecture.rst`, Statistics). No assertion checks the two-cycle spacing at its input.
- The concurrent form `a_group_gap` allows a queued group 48 plus 40 cycles, the 40 for an early row that waits for the last update of its coarse rows. The 40 is derived from the loop latency, not proved, and the row bound's composition in `formal/` does not count that wait.
- In the grad unit testbench, an abort at cycle 700 of the `noise_w11` vectors (`+abort_at=700`) fires the assertions of `dof_grad_fetch.sv` at lines 318 and 321, on the RTL of main before these changes as well. That run is not a registered test, and the cause was not traced.
- Dropped frames: the band reports a dropped frame to the first interlock only once the frame at its receive cursor has received all its rows, so the pyramid writes of the frame after a drop can wait that long. Words of a dropped or retired entry that already sit in the band's fill buffer are still written to the J store, into slots that no frame reads, and are not counted. The scheduler's release of a dropped frame's I rows while nothing is queued relies on dof_pyr handing each new frame to the scheduler before any of its rows is finished, which `a_queued_held` checks in simulation and no proof covers, because the ring proof models one frame at a time and the scheduler proofs have no drops. The J release keeps its rule of the back-end frame, and the `ring` `slots` environment allows any number of drops with steps of up to 4,096 rows, looser than the design. Some of the new assertions of the band (`a_received_live`, `a_live_from_push`, `a_push_live`) restate its RTL rather than the invariant that was broken.
- In a first version of `top_edge_stats_reset_sweep` with a random memory latency, one run started with `irq_frame` already high while LAST_FRAME still named the previous frame. Whether the design or the test sequence caused it was not found out. The test now runs at a fixed latency and checks INT_STATUS at the start of every run, and it steps the reset by 256 cycles outside a window of 19 cycles around the statistics event.
- The row bound of the specification is not proved as one property. The rate, ready, group and coarse proofs give 1,067 of its 1,326 cycles at the proof size (64x16, L=2, W=5, K=1), and the G side's answer time, grad's acceptance and preload, the solver's loop latency and the memory stay outside them (`formal/README.rst`, Not proved). No proof of the whole bound with the memory, the G side, grad's acceptance and the solver's loop abstracted to environments bounded by the specification's figures was written. The whole bound is a concurrent assertion (`a_row_bound`) in every scheduler and top-level test.
- The scheduler's bounded proofs reach only the first issues and the first result of a frame (depths 41 and 42), and the band proof only the first frame (depth 36). The watched-pixel form of the scheduler's readiness, iteration and result order properties, whose environment runs any number of frames, is bounded at the same depth in `make formal` (`sched` `watch_bmc`), where it reaches the first issues of the first frame and no result of a watched pixel. Its k-induction (`watch`, depth 24) now carries the row buffer count as an invariant and fails the induction step on `p_watch_solved`, from a state that reset cannot reach in which a frame ends before the watched pixel's final update, and its PDR run (`watch_pdr`) did not converge. Both run only in `make formal-long`, so none of these properties is proved for a second iteration, row or group, a level change, the end of a frame or a second frame. The proofs of frames without a reference and of the rings across frames take the pace of the pyramid and the issue side as given, check the band's marking of J rows without reads only for the first rows of a frame (depth 32, 40 in `make formal-long`), the scheduler's I base slots in no passing task (the `slots` task of `make formal-long` has not completed; a partial run passed cycles 0 to 46, which hold the first frame start) and the pyramid's I slots to depth 24, where a k-induction (`make formal-long`) does not close, and cover the band's J writes across frames only for the first frame (`formal/README.rst`). The band `wrap` task (depth 48, which would reach the second frame's first reads, where the ring wraps) and the line store data tasks did not finish and run only in `make formal-long`, and the band has no watched-row or unbounded proof. The AXI master's burst counts, outstanding limits and the issue and retirement of every burst are proved unbounded with a watched burst per identifier (`axi` `watch`, k-induction at depth 6), and `limits_cover` reaches all three limits, both in `make formal`. The page, length and stability rules are proved unbounded as well (`rules`). The unbounded PDR task (`full`) passed on earlier RTL but had not converged after 17 minutes on the release and runs in `make formal-long`, and the AXI conservation and write data properties are proved only to depths 10 to 14.
- The rate proof's `gap` task (`p_group_gap`, k-induction at depth 50) is undecided on the reworked issue side and runs only in `make formal-long`. A first strengthening (`p_fetch_in_range`, a fetch holds a count of 1 to 16 and builds nothing while it reads) failed its induction step on a queued group count outside 1 to 16, and with the queue and current count invariants kept in the task the induction step had not answered its last query after 7 minutes, when it was stopped. `make formal` runs the same properties bounded at depth 24 (`gap_bmc`), which checks the invariants but is too short for a wait of 48 cycles, so `p_group_gap` itself is not checked by any task of `make formal`. The `slots` and `wait` tasks pass. The concurrent form `a_group_gap` holds in every scheduler and top-level test that was run. The rate proof's cover task (`reach`), which shows a group of three passes and a wait at half its bound, reached neither cover within 44 steps and 33 minutes on the reworked issue side (before the rework it reached them in cycles 27 and 70), so it runs only in `make formal-long`, and no cover of the rate harness runs in CI.
- `doc/algorithm.rst` states the rules by which the scheduler chooses rows and issues them. The issue trace tests (`top_issue_times_*`) check every issue of three configurations against the slot timeline, the passes of each group, raster order, K issues per pixel and each row's readiness at its first issue, but the schedule model does not compute the issue queue, so the slot of each group's first issue is not predicted.
- At one level with K = 1 and 2-cycle slots (W = 5 and 7), `sched_line_rate_120x64_l1_w5_k1` and `sched_line_rate_120x64_l1_w7_k1` run about 2 % above LINE_CYCLES (258.2 and 257.9 cycles per line against 248, limit 253.6). Every extra slot is a level-0 row waiting for a flow row buffer: the testbench frees a buffer a random 0 to 299 cycles after the last result of its row, while a 120-pixel row at one level leaves about 210 cycles (`doc/algorithm.rst`, Issue). With buffers back within 199 cycles the same configurations run at 248.0 (`sched_line_rate_buffer_120x64_l1_w5_k1`, `sched_line_rate_buffer_120x64_l1_w7_k1`). Two attempts were made at these figures, and the rate of the real post unit at one level with random memory latency was not measured.
- The scheduler and dof_solve each count the ring of pixel contexts, and both rely on dof_grad delivering every tensor of an accepted group in order and none from before an abort. No assertion ties the two counts together, and dof_grad's context tag is no longer read.
- Some properties still have no concurrent form in their unit: the frame count of the band's request order, the pyramid's frame, word and job slots of the ring proof, and four progress properties of frames without a reference (`formal/README.rst`, Concurrent forms). `a_row_buffer` counts only up to the first abort of a run, `a_request_order` allows one early restart of a level for every frame cut short or dropped, and `a_grad_held`, `a_release_at_end` and `a_no_read` largely restate the RTL's own formula. The AXI and line store checkers of the proofs run whole only in their unit testbenches (`make formal-sva`); binding them into the top-level testbench passed in the tests that were run but took about 60 % more simulator time, so it is not part of this release.
- The sched unit testbench and the scheduler proof fix the front end's outcome of every frame at complete, so the outcome of a frame cut in its last pixel is checked only by the top-level tests. A line longer than WIDTH = 1 that starts with the frame's start beat has no test.
- Assertions that look back several cycles (`$past` with a depth above 1) must wait out a full latency after reset, as the store latency checks of dof_line_store and dof_warp do. The other assertions of `rtl/` were read for this only where they look back one cycle.
- These statements of `doc/interface.rst` have no test: BP_CYCLES saturating, the wrap of the 16-bit counters other than EXTRA_ROWS, of STRAY_PIXELS and of AXI_ERR_INFO.COUNT, frame numbers wrapping at 2^16, the old value of a register read in the cycle of its hardware update (checked only for INT_STATUS), the earliest cycle of a memory-source START, and the order of records when a dropped frame and a back-end end, or several aborted frames, fall in one cycle.
- cp_ring_wrap needs 2^16 rows from reset, so only the scheduler's cover task reaches it (`dv/coverage_exclusions.txt`).
- CTRL and the configuration registers cross from the register file into the engine without a register stage, so a `presetn` alone that falls while CTRL is not 0 can let a frame start, an ENABLE or SOURCE_MEMORY change, or an ABORT write in that cycle be taken in part. Software clears CTRL first (`doc/interface.rst`, Resets). An engine event in the cycle in which `rst_n` falls may be recorded with part of its frame number, error address or statistics as zeros, because the register file takes it through a single register stage. The reset that either pin asserts is an AND of the two internal resets. The interconnect must be reset together with `rst_n`, as `doc/interface.rst` states.
- Both pins asserted together or overlapping, a pin edge close to a clock edge, and an event in the cycle in which `rst_n` falls have no top-level test. Tests that move to Verilator lose the `$isunknown` checks of the four-state simulator, which the tests that reset a domain, the unit tests in the simulator and the gate-level check keep.
- BP_CYCLES is exact only while at most one later frame start waits in ingest's line buffer.
- Interface.rst gives no bound from a row's last write response to its ROW interrupt; the testbench allows 64 cycles.
- At 1920x1080 with K=3 the fixed-point model keeps 90.8 % (translate) and 92.9 % (translate8) of confident pixels within 1/8 px of the float64 model, below the 95 % that the accuracy target states for K=1 only (`python3 dv/model/dof_accuracy.py --iterations 3`, outside CI).

## Tools

The tool flow, the versions of the tools and the tool that runs each step are
described in `tools/README.rst`.
