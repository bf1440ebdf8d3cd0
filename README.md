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
| Wavefront scheduler, K of 1 to 3, coarse flow upsampling, row release, frame drops | built, unit tests with an abstract datapath, bounded proofs |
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
| `make coverage` | Line and branch coverage of `rtl/` under Verilator by the unit tests and the passing top-level tests; fails below 90 % of the lines or of the branches; outside CI |
| `make ci` | `make lint`, `make elab`, `make mutants-ci`, `make test` and `make formal-ci` |
| `make formal-long`, `make formal-axi-full` | The deeper bounded tasks and the unbounded AXI attempt, outside CI because they do not finish in its time |
| `make model`, `make accuracy` | Model tests and the check that every generated case is current; the fixed-point model against the float64 model at 1920x1080 |
| `make synth` | Synthesis of the default build at the ASAP7 slow corner, with the capacity and fill of every store, outside CI |
| `make measure-1080p` | Three 1920x1080 frames at L=4, W=11, K=1 with the figures of the latency and throughput targets, in the simulator, outside CI |
| `make pnr`, `make equivalence`, `make gate-sim` | Layout of the MAX_WIDTH 640, V_RANGE 15 build (or of one unit with `PNR_TOP=`), equivalence of its netlist with the RTL, and the synthesized netlist in the simulator from unknown values, outside CI |

`make test TESTS=regex` runs the tests whose names match. The top-level tests
and the parameter corners run in the simulator, where each build is a compile
of a few seconds. Verilator builds the top-level testbench once, at the default
parameters, for `make coverage`, and runs every passing top-level test on it.
`JOBS` (the number of processors by default) sets how many runs and builds go
at once. `dv/README.rst` describes how a test is registered and when it
passes. The lint waivers, each with its reason, are in `rtl/lint_waivers.vlt`.

### CI run time and memory

`make ci` starts the proofs in the background and runs lint, elaboration, the
deliberate test bugs and the tests beside them. Coverage is not part of it (see
Known issues).

One `.ci/run` on a clean clone with an empty HOME took 22 minutes of wall
clock on this machine (8 processors, 23 GB), while a 1920x1080 measurement ran
beside it for its first part. It used 140 minutes of CPU time, so on
2 processors it is expected to take 70 to 90 minutes. The largest process
(`/usr/bin/time -v`, maximum resident set) held 0.85 GB. Every Verilator build
of `make test` is a unit testbench, and the top-level tests compile in the
simulator in seconds.

| Step | Result |
|---|---|
| `make lint`, `make elab` | 8 builds clean, rtl/ formatted, no latch, loop or undriven net |
| `make mutants-ci` | 27 killed, 2 proved equivalent, 1 waived, of 30 |
| `make test` | 494 passed, 0 failed, 6 known failures (4 tests) |
| `make formal-ci` | 11 tasks PASS, the longest in 260 s |

### Layout

The layout build sets MAX_WIDTH to 640 and V_RANGE to 15 and leaves the other
parameters at their defaults. At 524,322 cells it is far over the 40,000 cells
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
same settings. dof_csr, dof_ingest, dof_sched, dof_band and dof_pyr were laid
out on the RTL with the command struct's abort_write field and the others on
the RTL before it. Cells count the standard cells after layout (hold buffers
included, fill and tap cells not), and run time and peak memory cover
synthesis and the flow together. Every unit has every signal net routed and no
router DRC violation. TNS is zero where it is not given.

| Unit | Cells | Macros | Setup WNS WC / BC (ps) | Hold WNS WC / BC (ps) | Result | Run time | Peak memory |
|---|---|---|---|---|---|---|---|
| dof_ingest | 3,475 | 4 | +313.0 / +655.7 | +26.8 / +9.1 | passed | 1 min | 0.4 GB |
| dof_csr | 28,103 | 0 | +97.9 / +466.5 | +34.0 / +9.8 | passed | 2 min | 0.6 GB |
| dof_sched | 36,201 | 5 | +61.0 / +592.4 | +44.6 / +8.8 | passed | 1 min | 0.7 GB |
| dof_solve | 41,979 | 0 | +42.8 / +637.0 | +45.0 / +7.9 | passed | 10 min | 0.7 GB |
| dof_post | 60,014 | 6 | +153.6 / +779.4 | +49.2 / +8.8 | passed | 8 min | 1.1 GB |
| dof_axi | 62,003 | 12 | +410.6 / +719.3 | +41.9 / +8.5 | passed | 5 min | 0.9 GB |
| dof_warp | 138,714 | 0 | +10.4 / +688.7 | +56.0 / +3.7 | passed | 5 min | 1.9 GB |
| dof_grad | 252,724 | 122 | -15.6 (TNS -18.8) / +468.6 | +41.9 / +2.8 | failed setup at WC | 35 min | 4.3 GB |
| dof_band | 88,524 | 32 | +15.4 / +501.7 | +26.8 / +2.7 | passed | 11 min | 2.1 GB |
| dof_pyr | 133,959 | 80 | -1.9 (TNS -1.9) / +427.1 | +57.2 / -2.1 (TNS -2.1) | failed setup at WC and hold at BC | 20 min | 3.5 GB |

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
| Synthesis of the default build, ASAP7 slow corner, 575 MHz | 420,089 um2 (macros 345,017, cells 75,072), 92,947 flops, no latches | `make synth` |
| SRAM macros of the default build | 405 (fakeram_256x64 x 117, fakeram_256x128 x 116, fakeram7_128x64 x 115, fakeram7_256x32 x 38, fakeram7_256x256 x 19), 1,027,072 bytes (budget 1,048,576); I and J stores 93.9 % and 96.4 % full | `make synth` |
| Worst setup slack by the synthesis tool's layout estimate | +0.1 ps at 1,739 ps (warp bilinear product) | `make synth` |
| Worst setup slack before buffering | -498.0 ps (sched coarse store address), 3,844 end points failing | `make synth` |
| Synthesis of the layout build (MAX_WIDTH 640, V_RANGE 15) | 524,322 cells, 87,893 registers, 350 macros, 214,584 um2 | `make pnr-synth` |
| Layout of that build, whole | stopped 12 minutes into the clock tree step, not routed; -400.5 ps setup after the clock tree repair, -712.8 ps hold before hold repair | `make pnr` |
| Layout unit by unit, same config.mk and SDC | 8 of 10 units pass; dof_grad misses setup at WC by 15.6 ps, dof_pyr setup at WC by 1.9 ps and hold at BC by 2.1 ps (unit table under Layout) | `make pnr PNR_TOP=<unit>` |
| Equivalence of the routed unit netlists with their RTL | proved for dof_ingest, dof_csr, dof_sched, dof_solve, dof_post, dof_axi, dof_band and dof_warp, in 2 s to 3.1 min; dof_grad stopped after 10 minutes without an answer | `make equivalence PNR_TOP=<unit>` |
| Synthesized layout build from unknown values | every control output known and low in reset, known for 64 cycles after it (545,618 cells) | `make gate-sim` (`gate-reset`) |
| Same netlist, flow test on translate15_64x16 | does not compile: the top-level testbench reads signals inside dof_sched, which the flat netlist does not have | `make gate-sim` (`gate-flow`) |
| Proofs | 11 tasks pass, 4 of them unbounded; depths and reach in `formal/README.rst` | `make formal` |
| Deliberate test bugs | 27 killed, 2 proved equivalent, 1 waived, of 30 | `make mutants-ci` |
| Registered tests | 494 runs passed, 0 failed, 6 runs of 4 tests known to fail | `make test` |

## Known issues

Tests that are known to fail are listed, with a reason each, in
`dv/known_issues.txt`. They still run in every `make test` and are reported
there. Beyond the failing tests:

- The synthesis figures above were measured on the RTL before four later changes: the solver's eleven dividers owned per tensor, the hold of each column sum in dof_grad until its Ix/Iy word is stored, the three-stage reset synchronizer and the scheduler's three-group lookahead. `make synth` has not been run since. Before buffering, 3,844 end points failed, the worst from the sched coarse store's pending address into seven macros (-498.0 ps), and paths in solve (-237 ps), pyr (-213 ps), band (-211 ps), axi (-190 ps) and post (-178 ps) that fail on logic depth. Two attempts were made at the clock.
- No layout of the whole MAX_WIDTH 640 build has completed. The one whole run was stopped 12 minutes into the clock tree step. Unit by unit, dof_grad misses setup at WC by 15.6 ps on the path from the input window_req[12] to u_store.lane_high_q[10], of which 759 ps are 20 hold buffers that hold repair put on that input path. Its clock tree is about 500 ps deep at WC, far more than the 100 ps that the constraints give the neighbour's launch, so the minimum input delays of the large units ask for more hold delay than a neighbour on the same tree would. dof_pyr misses setup at WC by 1.9 ps on the same kind of path (window_req[13] to u_store.lane_high_q[8], 769 ps of hold buffers) and hold at BC by 2.1 ps at the data pin of a store macro, where hold repair stopped short.
- The equivalence check of the synthesized whole layout build was stopped after 35 minutes without an answer. The routed unit netlists are checked one by one. The job treats an unknown value of the RTL as any value, so a proof does not cover those bits.
- The gate-level flow test does not compile, because the top-level testbench reads `u_dut.u_sched` signals (`dv/tb/tb_line_rate.svh`, `dv/tb/tb_cover.svh`) that a flat netlist does not have.
- At MAX_WIDTH 640 nothing reads the third fakeram_512x8 column of each bank of ingest's line buffer. The layout build keeps these macros only so that the netlist can be compared with the RTL.
- At K = 1 with W = 5, 7 or 9, the sustained rate is 2 % to 7 % slower than LINE_CYCLES in four rate tests (`dv/known_issues.txt`), so LINE_CYCLES understates the rate there. The cause has not been traced. Two attempts were made at the group start.
- `make coverage` is outside CI. Its top-level Verilator build compiles the testbench's initial block as one coroutine of about 650,000 lines (a 47 MB C++ file), which was still compiling after 23 CPU minutes, so no coverage figure exists for the current tests, and the 90 % floor has not been checked. Verilator refuses to keep the test tasks out of line. The last figure, 96.4 % of lines and 94.9 % of branches, was taken on seven top-level tests before the median and memory-source mode were built.
- The scheduler proofs reach only the first issues and the first result of a frame (depth 41), and the band proof only the first frame (depth 36). The row-bound proof of the specification is not written. The band `wrap` task, the AXI `limits` tasks and the line store data tasks did not finish and run only in `make formal-long`.
- cp_ring_wrap needs 2^16 rows from reset, so only the scheduler's cover task reaches it.
- Ports close from the second stage of the three-stage reset synchronizer, so the AXI master's valids can still be high at the first two edges that sample `rst_n` low. The interconnect must be reset together with `rst_n`, as `doc/interface.rst` states.
- The testbench's memory model has one ready rate for every AXI ID, so a test that slows pyramid writes also slows reads and flow writes.
- BP_CYCLES is exact only while at most one later frame start waits in ingest's line buffer.
- Interface.rst gives no bound from a row's last write response to its ROW interrupt; the testbench allows 64 cycles.
- At 1920x1080 with K=3 the fixed-point model keeps 90.8 % of confident pixels within 1/8 px of the float64 model on the translation sequence; the accuracy target is stated for K=1 only.
- On 2 processors `.ci/run` is estimated at 70 to 90 minutes from its CPU time. It has not been run on such a machine.

## Tools

The tool flow, the versions of the tools and the tool that runs each step are
described in `tools/README.rst`.
