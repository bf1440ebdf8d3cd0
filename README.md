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

## Release 1.0

This is release 1.0. It contains the RTL of the ten units behind `dof_top`
with their unit testbenches, the top-level testbench with its reference model,
the proofs of `formal/`, the deliberate test bugs of `dv/mutants/`, and the
synthesis, layout, equivalence and gate-level flows. Every figure below was
measured on the RTL of this release, except the accuracy rows of `make
accuracy`, which come from an earlier run of the reference model that this
release leaves unchanged, and the layout rows that say otherwise. The known
issues at the end are part of the release.

## Features

All ten units are built and pass their own testbenches. The top level runs
frames end to end in the default build and in every parameter corner: a frame
without a usable reference writes every word as 0, and the frames after it
write every flow word equal to the bit-exact model, with the pyramid in DRAM
and the frame statistics equal to the model as well. Random configurations,
DRAM latency up to 1,150 cycles with backpressure, errors on every AXI client,
aborts and resets under traffic are part of the top-level tests.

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
| `make mutants-ci` | The 30 deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the RTL against its test |
| `make test` | Every test of `dv/*/tests.list` and `formal/tests.list` (unit, top-level, reference-model and property-checker tests), closing with `N passed, N failed` |
| `make formal` | The bounded and unbounded SymbiYosys proofs of sched, the band, the AXI master and the line store (`formal/README.rst`); `make formal-ci` runs them in CI and fails unless every task ends in PASS |
| `make coverage` | Line and branch coverage of `rtl/` under Verilator by the unit tests and the passing top-level tests; fails below 90 % of the lines or of the branches, or when a cover point of the test plan is neither hit nor excluded with a reason |
| `make ci` | `make lint`, `make elab`, `make mutants-ci`, `make test`, `make coverage` and `make formal-ci` |
| `make formal-long`, `make formal-axi-full` | The deeper bounded tasks and the unbounded AXI attempt, outside CI because they do not finish in its time |
| `make model`, `make accuracy` | Model tests and the check that every generated case is current; the fixed-point model against the float64 model at 1920x1080 |
| `make synth` | Synthesis of the default build at the ASAP7 slow corner, with the capacity and fill of every store, outside CI |
| `make measure-1080p` | Three 1920x1080 frames at L=4, W=11, K=1 with the figures of the latency and throughput targets, in the simulator, outside CI |
| `make pnr`, `make equivalence`, `make gate-sim` | Layout of the MAX_WIDTH 640, V_RANGE 15 build (or of one unit with `PNR_TOP=`), equivalence of its netlist with the RTL, and the synthesized netlist in the simulator from unknown values, outside CI |

`make test TESTS=regex` runs the tests whose names match. The top-level tests
and the parameter corners run in the simulator, where each build is a compile
of a few seconds. Verilator builds the top-level testbench once, at the default
parameters, for `make coverage`, and runs every passing top-level test on it.
That build compiles a copy of the testbench in which every task is kept out of
line (`dv/coverage.py`), because the inlined tasks made one coroutine too
large to compile.
`JOBS` (the number of processors by default) sets how many runs and builds go
at once. `dv/README.rst` describes how a test is registered and when it
passes. The lint waivers, each with its reason, are in `rtl/lint_waivers.vlt`.

### CI run time and memory

`make ci` starts the proofs and the top-level Verilator build for coverage in
the background, runs lint, elaboration, the deliberate test bugs and the tests
beside them, and then runs coverage on the unit data of `make test` and on
every passing top-level test under Verilator.

One `.ci/run` on a clean clone of the release with an empty HOME took 24
minutes of wall clock on this machine (8 processors, 23 GB). It used 164
minutes of CPU time, so on 2
processors it is expected to take 85 to 100 minutes; it has not been run on
such a machine. The largest process (`/usr/bin/time -v`, maximum resident set)
held 0.82 GB. Every Verilator build of `make test` is a unit testbench, the
top-level tests compile in the simulator in seconds, and the one top-level
Verilator build, for coverage, compiles its tasks out of line in a few CPU
minutes.

| Step | Result |
|---|---|
| `make lint`, `make elab` | 8 builds clean, rtl/ formatted, no latch, loop or undriven net |
| `make mutants-ci` | 27 killed, 2 proved equivalent, 1 waived, of 30 |
| `make test` | 545 passed, 0 failed, 6 known failures (4 tests) |
| `make coverage` | 368 runs, 98.5 % of lines, 98.5 % of branches, every cover point hit or excluded with its reason |
| `make formal-ci` | 22 tasks PASS |

### Layout

The layout build sets MAX_WIDTH to 640 and V_RANGE to 15 and leaves the other
parameters at their defaults. At 542,758 cells it is far over the 40,000 cells
that one run of the flow is sized for, so it is laid out unit by unit:
`make pnr PNR_TOP=<unit>` synthesizes one of the ten units of `dof_top` at the
slow corner and runs the stock OpenROAD flow scripts on ASAP7 from the same
`syn/pnr/config.mk` and `syn/dof_pnr.sdc`. The clock is 575 MHz (1,739 ps)
with 50 ps of uncertainty. Every input and output has a maximum delay of 25 %
and a minimum delay of 5 % of the period. The maximum delays and the output
delays count from the clock pin. The minimum input delays count from a virtual
clock with a source latency of 100 ps, because the register that drives an
input from a neighbouring unit hangs on the same clock tree and launches one
insertion delay after the clock pin (90 to 170 ps in the unit runs). The
fakeram macros come from the platform and are listed in ADDITIONAL_LEFS and
ADDITIONAL_LIBS. Timing is optimized at the slow corner (WC) and reported at
both WC and the fast corner (BC).

Hold is repaired a second time at the end of the clock tree step, without the
flow's cap of one buffer per five instances. Under the 50 ps uncertainty the
short loops of nearly every enabled register miss hold at BC by a few
picoseconds, so the cap stopped the first repair with thousands of end points
still failing. Recovery and removal checks are left out of the floorplan's
timing repair because the reset nets are not buffered until placement. The
constraints hold no other exception.

Each row is the last layout of a unit by `make pnr PNR_TOP=<unit>` from the
same settings. dof_ingest, dof_sched, dof_axi, dof_post, dof_solve and dof_band
were laid out on the RTL of this release. dof_csr, dof_warp, dof_grad and
dof_pyr were laid out on earlier RTL whose logic in those units is the same as
the release's (their files and the common blocks are unchanged, and the
command and event structs differ only in fields those units do not use).
Cells count the standard cells after layout (hold buffers included, fill and
tap cells not), and run time and peak memory cover synthesis and the flow
together, on a machine shared with other jobs. Every unit has every signal net
routed and no router DRC violation. TNS is zero where it is not given.

| Unit | Cells | Macros | Setup WNS WC / BC (ps) | Hold WNS WC / BC (ps) | Result | Run time | Peak memory |
|---|---|---|---|---|---|---|---|
| dof_ingest | 3,346 | 4 | +164.0 / +634.8 | +28.3 / +9.7 | passed | 2 min | 0.4 GB |
| dof_csr | 28,103 | 0 | +97.9 / +466.5 | +34.0 / +9.8 | passed | 2 min | 0.6 GB |
| dof_sched | 37,162 | 5 | +121.9 / +608.5 | +35.8 / +6.9 | passed | 5 min | 0.7 GB |
| dof_solve | 42,411 | 0 | +76.5 / +644.5 | +37.7 / +8.1 | passed | 3 min | 0.7 GB |
| dof_post | 53,790 | 6 | +230.8 / +779.5 | +67.6 / +9.0 | passed | 4 min | 1.0 GB |
| dof_axi | 62,331 | 12 | +372.1 / +725.2 | +39.9 / +7.1 | passed | 10 min | 0.9 GB |
| dof_band | 93,567 | 32 | +65.3 / +520.7 | +65.0 / +2.5 | passed | 15 min | 2.4 GB |
| dof_warp | 138,714 | 0 | +10.4 / +688.7 | +56.0 / +3.7 | passed | 5 min | 1.9 GB |
| dof_pyr | 133,959 | 80 | -1.9 (TNS -1.9) / +427.1 | +57.2 / -2.1 (TNS -2.1) | failed setup at WC and hold at BC | 20 min | 3.5 GB |
| dof_grad | 252,724 | 122 | -15.6 (TNS -18.8) / +468.6 | +41.9 / +2.8 | failed setup at WC | 35 min | 4.3 GB |

`syn/pnr/pnr_summary.py layout` reads the flow's reports and passes the run
only when every signal net is routed, the router reports no DRC violation (in
its report and in its own metrics, which must agree) and neither corner has
negative setup or hold slack. A missing report or section fails it, and the
last step that left a log is printed. `make equivalence PNR_TOP=<unit>` proves
the routed netlist of a unit equal to its RTL, and only a proof passes.
`make pnr-flops` fails when a RAM wrapper array or a FIFO of the synthesized
netlist is kept in more than 4,096 register bits.

## Measured results

Every figure below names the target that measured it.

| Figure | Value | Target |
|---|---|---|
| Mean angular error, fixed point against float64, 1920x1080, L=4, W=11, K=1, five sequences | within 0.004 degrees (limit 0.5) | `make accuracy` |
| Confident pixels within 1/8 px of float64, same runs | 98.85 % to 99.98 % (limit 95 %) | `make accuracy` |
| Same at 320x180, every sequence | differences at most 0.06 degrees, at least 99.97 % | `make test` (`model_accuracy_320x180`) |
| Stream backpressure, three 1920x1080 frames, L=4, W=11, K=1, one line per 8,500 cycles, DRAM latency random from 20 to 1,150 cycles with backpressure | 0 cycles (target 0) | `make measure-1080p` |
| Worst time from the end of input row y to the write response of the last word of output row y, same run | 71.71 line periods (target 96) | `make measure-1080p` |
| Row completion cycles for two different images at a fixed DRAM latency | equal for every row (target equal) | `make measure-1080p` |
| Cycles per input line against LINE_CYCLES, 12 scheduler and 7 top-level rate tests at W 5, 7, 9, 11 and K 1 to 3 | 15 within LINE_CYCLES, 4 at K = 1 (W 5, 7, 9) 2 % to 7 % above it | `make test` (`sched_line_rate_*`, `top_line_rate_*`) |
| LINE_CYCLES at 1920 wide, L=4, W=11, K=1 | 7,810 (line period 8,500) | `make test` (sched tests) |
| Tensor rate of dof_grad at W=11, a 320-pixel row | 640 cycles (limit 648, one pixel per 2 cycles) | `make test` (`grad_rate_w11`) |
| Warp latency, WARP_ROWS 4, 2, 1 | 21, 20, 19 cycles | `make test` (`warp_rows4`, `warp_rows2`, `warp_rows1`) |
| Synthesis of the default build, ASAP7 slow corner, 575 MHz | 420,700 um2 (macros 343,641, cells 77,059), 96,872 flops, no latches | `make synth` |
| SRAM macros of the default build | 405 (fakeram_256x64 x 117, fakeram_256x128 x 116, fakeram7_128x64 x 115, fakeram7_256x32 x 30, fakeram7_256x256 x 19, fakeram_512x8 x 8), 1,022,976 bytes (budget 1,048,576, checked by the summary); I and J stores 93.9 % and 96.4 % full | `make synth` |
| Worst setup slack by the synthesis tool's layout estimate | +3.5 ps at 1,739 ps (warp bilinear product) | `make synth` |
| Worst setup slack before buffering | -248.8 ps (grad column s3_iy to s4), 3,067 end points failing | `make synth` |
| Synthesis of the layout build (MAX_WIDTH 640, V_RANGE 15) | 542,758 cells, 215,984 um2 | `make pnr-synth` |
| Layout unit by unit, same config.mk and SDC | every net routed and no router DRC violation in every unit; 8 of 10 units meet setup and hold at both corners, dof_grad misses setup at WC by 15.6 ps, dof_pyr setup at WC by 1.9 ps and hold at BC by 2.1 ps (unit table under Layout) | `make pnr PNR_TOP=<unit>` |
| Equivalence of the routed unit netlists with their RTL | proved for dof_ingest, dof_csr, dof_sched, dof_solve, dof_post, dof_axi, dof_band and dof_warp; dof_grad stopped after 10 minutes without an answer, dof_pyr not run | `make equivalence PNR_TOP=<unit>` |
| Synthesized layout build from unknown values | every control output known from reset | `make gate-sim` (`gate-reset`) |
| Same netlist, flow test on translate15_64x16 | passed, every word equal to the model | `make gate-sim` (`gate-flow`) |
| Proofs | 22 tasks pass: 12 unbounded, 6 bounded at depths 10 to 41, 4 covers; depths and reach in `formal/README.rst` | `make formal` |
| Deliberate test bugs | 27 killed, 2 proved equivalent, 1 waived, of 30 | `make mutants-ci` |
| Registered tests | 545 runs passed, 0 failed, 6 runs of 4 tests known to fail | `make test` |
| Line and branch coverage of `rtl/`, 368 unit and top-level runs under Verilator | 98.5 % of lines (4,770 of 4,845), 98.5 % of branches (5,707 of 5,795); lowest unit warp at 85.7 % and 86.0 %; every cover point of the test plan hit but two bins excluded with their reasons | `make coverage` |

## Known issues

Tests that are known to fail are listed, with a reason each, in
`dv/known_issues.txt`. They still run in every `make test` and are reported
there. Beyond the failing tests:

- No layout of the whole MAX_WIDTH 640 build has completed. At 542,758 cells it is laid out unit by unit, and the one whole run of the first attempt was stopped in the clock tree step. Unit runs do not time the paths between units inside `dof_top`, which the port delays of the constraints stand in for. Two attempts were made at the layout.
- dof_grad misses setup at WC by 15.6 ps (window_req[12] to u_store.lane_high_q[10]) and dof_pyr by 1.9 ps (window_req[13] to u_store.lane_high_q[8]). About 760 ps of each path are hold buffers that hold repair put on the input, because the minimum input delays count from a neighbour launching 100 ps after the clock pin while the clock trees of these two units are about 500 ps deep at WC. dof_pyr also misses hold at BC by 2.1 ps at the data pin of a store macro, where hold repair stopped short.
- The equivalence check of the routed dof_grad was stopped after 10 minutes without an answer, and that of dof_pyr and of the whole layout build has not been run. The checks treat an unknown value of the RTL as any value, so a proof does not cover those bits.
- Synthesis sizes every path down to the slack of its own layout estimate, so the figure before buffering counts the unbuffered fan-out rather than logic depth. The layouts, not that figure, decide whether a path closes.
- At K = 1 with W = 5, 7 or 9, the sustained rate is 2 % to 7 % slower than LINE_CYCLES in four rate tests (`dv/known_issues.txt`), so LINE_CYCLES understates the rate there. The cause has not been traced. Two attempts were made at the group start.
- The row bound of the specification is not proved as one property. The rate, ready, group and coarse proofs give 887 of its 1,326 cycles at the proof size (64x16, L=2, W=5, K=1), and the G side's answer time, grad's acceptance and preload, the solver's loop latency and the memory stay outside them (`formal/README.rst`, Not proved). The whole bound is a concurrent assertion (`a_row_bound`) in every scheduler and top-level test.
- The scheduler's bounded proofs reach only the first issues and the first result of a frame (depth 41), and the band proof only the first frame (depth 36). The proofs of frames without a reference and of the rings across frames take the pace of the pyramid and the issue side as given, check the band's marking of J rows without reads only for the first rows of a frame (depth 32, 40 in `make formal-long`), the scheduler's I base slots only at the first frame start after reset (the task for two frame starts has not completed) and the pyramid's I slots to depth 24, where a k-induction (`make formal-long`) does not close, and cover the band's J writes across frames only for the first frame (`formal/README.rst`). The band `wrap` task, the AXI `limits` tasks and the line store data tasks did not finish and run only in `make formal-long`. The unbounded AXI task (`full`) passed on earlier RTL but had not converged after 17 minutes on the release and moved to `make formal-long`, so the AXI master's properties are proved only to depths 10 to 14 in CI.
- The scheduler departs from the schedule of `doc/algorithm.rst` in three ways that the rate tests measure but no test compares with the table: its slot timeline runs from reset and is not restarted at a frame start, a partial group's pass lasts max(n, loop slots) slots (13 with 3-cycle slots, where the schedule gives P = 16), and the first row of each level also waits for dof_grad's preload passes, which the schedule's event table does not list.
- cp_ring_wrap needs 2^16 rows from reset, so only the scheduler's cover task reaches it (`dv/coverage_exclusions.txt`).
- Ports close from the second stage of the three-stage reset synchronizer, so the AXI master's valids can still be high at the first two edges that sample `rst_n` low. The interconnect must be reset together with `rst_n`, as `doc/interface.rst` states.
- BP_CYCLES is exact only while at most one later frame start waits in ingest's line buffer.
- Interface.rst gives no bound from a row's last write response to its ROW interrupt; the testbench allows 64 cycles.
- At 1920x1080 with K=3 the fixed-point model keeps 90.8 % of confident pixels within 1/8 px of the float64 model on the translation sequence; the accuracy target is stated for K=1 only.
- On 2 processors `.ci/run` is estimated at 85 to 100 minutes from its CPU time. It has not been run on such a machine.

## Tools

The tool flow, the versions of the tools and the tool that runs each step are
described in `tools/README.rst`.
