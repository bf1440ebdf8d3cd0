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

All ten units are written in their final microarchitecture and pass their own
testbenches. The top level runs frames end to end on small sizes in the default
build: a frame without a usable reference writes every
word as 0, and the frames after it write every flow word equal to the bit-exact
model, with the pyramid in DRAM and the frame statistics equal to the model as
well. Each parameter corner of the build has its own flow tests, and all of
them pass in the simulator. Top-level tests that fail are listed with their
first failure in `dv/known_issues.txt`.

| Feature | State |
|---|---|
| AXI4-Stream input, 8- or 12-bit, short and long lines, extra rows, stray pixels | built, unit and top-level tests |
| Memory-source mode, rows read over AXI with SRC_BASE and SRC_PITCH | built, unit and top-level tests |
| Pyramid of 1 to MAX_LEVELS levels, written to two DRAM buffers with both interlocks | built, unit and top-level tests |
| Gradients, structure tensor, det, trace and confidence | built, unit tests against the model |
| Solver with block normalization, reciprocal dividers and per-level clamps | built, unit tests against the model |
| Band prefetch, bilinear warp and mismatch vector | built, unit tests against the model |
| Wavefront scheduler, K of 1 to 3, coarse flow upsampling, row release, frame drops | built, unit tests with an abstract datapath |
| 3x3 median of valid vectors, flow word packing, row writes, valid count and 8x8 tile means | built, unit and top-level tests |
| Registers, interrupts, configuration copies, CFG_HOLD, reset domains | built, unit and top-level tests |
| Abort, AXI error recovery, frame drops and truncated frames | built, unit and top-level tests with errors on every client, aborts at a frame's last write response and frames cut in the previous frame's tail |

The specification is in `doc/interface.rst` (ports, registers, lifecycle,
errors and resets) and `doc/algorithm.rst` (the fixed-point algorithm and the
schedule). `doc/architecture.rst` describes the units as built and
`doc/design_review.rst` keeps the review findings and their tests.

## Build and test

The flow needs Verilator, slang, SymbiYosys with bitwuzla, Python 3 with NumPy
and SciPy, and the synthesis tool and simulator described in
`tools/README.rst`. CI runs `.ci/run`, which installs the Python packages and
calls the same target as:

```
make ci        # make lint elab mutants-ci test formal-ci coverage
```

| Target | Runs |
|---|---|
| `make lint` | Verilator and slang on the default build (MAX_WIDTH 1920, MAX_LEVELS 4, V_RANGE 31, WARP_ROWS 4) and on the corners MAX_WIDTH 320 and 3840, MAX_LEVELS 2 and 5, V_RANGE 7, WARP_ROWS 1 and 2 |
| `make elab` | Synthesis reads the whole design and refuses latches, combinational loops and undriven or multiply driven nets |
| `make mutants-ci` | The 30 deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the RTL against its test |
| `make test` | Every test of `dv/*/tests.list` and `formal/tests.list` (unit, top-level, reference-model and property-checker tests), closing with `N passed, N failed` |
| `make formal` | SymbiYosys proofs of sched, the band, the AXI master and the line store, failing on any failed or undecided proof (`formal/README.rst`) |
| `make coverage` | Line and branch coverage of `rtl/` under Verilator by the unit tests and the passing top-level tests; fails below 90 % of the lines or of the branches |
| `make accuracy` | Fixed-point model against the float64 model at 1920x1080, outside CI |
| `make model` | Model tests, the check that every generated case is current, and the model's row schedule |
| `make synth` | Synthesis of the default build at the ASAP7 slow corner, outside CI |
| `make formal-axi-full` | The unbounded AXI proof, outside CI because it does not yet converge |
| `make measure-1080p` | Three 1920x1080 frames at L=4, W=11, K=1 with the figures of the latency and throughput targets, outside CI |
| `make pnr` | Synthesis and layout of the MAX_WIDTH 640, V_RANGE 15 build on ASAP7 at both corners, judged by `syn/pnr/pnr_summary.py`, outside CI |
| `make equivalence` | Equivalence check of the routed netlist against the RTL of the same build, outside CI |
| `make gate-sim` | The synthesized netlist of that build in the simulator from unknown values: the reset check of `dv/gate/tb_gate_reset.sv` and one top-level flow test, outside CI |

`make test TESTS=regex` runs the tests whose names match. The top-level tests
and the parameter corners of `dv/params/tests.list` run in the simulator, where
each corner is a compile of a few seconds. Verilator builds the top-level
testbench once, at the default parameters, for `make coverage`. `JOBS` (the
number of processors by default) sets how many runs and builds go at once.
`dv/README.rst` describes how a test is registered and when it passes. The lint
waivers, each with its reason, are in `rtl/lint_waivers.vlt`.

### CI run time and memory

`make ci` starts the top-level coverage build and the proofs in the
background and runs lint, elaboration, the deliberate test bugs and the tests
beside them. Coverage then takes the unit runs of `make test` and runs the
top-level tests under Verilator. The only large compile is that coverage
build, whose generated C++ is split into small files so that it compiles on
several processors at once.

One `.ci/run` was made on this machine (8 processors, 23 GB), which other
jobs shared at a load average of 35 to 125 throughout, so its wall-clock times
are upper bounds. The CPU time of each finished step is taken from the
process accounting of the shell that ran it. The run was stopped after
76 minutes, once `make test` had finished, because the coverage build had
failed and the proofs were still on their first task.

| Step | Wall clock | CPU time | Result |
|---|---|---|---|
| `make lint` and `make elab` | 5 min | 1 min | clean |
| `make mutants-ci` | 42 min | 34 min | 27 killed, 2 equivalent, 1 waived |
| `make test` (398 runs, with the 77 top-level and corner runs in the simulator) | 28 min | 64 min | 398 passed, 0 failed, 8 known failures |
| Top-level coverage build | 60 min | over 9 min | stopped in the Verilator front end by the 3600 s build time-out |
| `make formal`, AXI task `bmc` (depth 20) | over 75 min | not read | at step 19 when stopped |

The finished steps used 99 minutes of CPU time, so on 2 processors they need
at least 50 minutes. The coverage runs and the proofs come on top, and neither
has a measured figure yet, so no 2-processor total is given. The largest memory
sampled (every 2 s, summed over its processes) was 1.03 GB for the coverage
build, in its front end, and 5.6 GB for the whole run. The C++ compile of the
coverage build was not reached, so its memory is not measured.

### Layout

The layout build sets MAX_WIDTH to 640 and V_RANGE to 15 and leaves the other
parameters at their defaults. `make pnr` synthesizes it at the slow corner and
runs the stock OpenROAD flow scripts on ASAP7 from `syn/pnr/config.mk` and
`syn/dof_pnr.sdc`. The clock is 575 MHz (1,739 ps) with 50 ps of uncertainty.
Every input and output has a maximum delay of 25 % and a minimum delay of 5 %
of the period. The fakeram macros come from the platform and are listed in
ADDITIONAL_LEFS and ADDITIONAL_LIBS. Timing is optimized at the slow corner (WC)
and reported at both WC and the fast corner (BC). Recovery and removal checks
are left out of the floorplan's timing repair because the reset nets are not
buffered until placement. The constraints hold no other exception.

`syn/pnr/pnr_summary.py` reads the flow's reports and passes the run only when
every signal net is routed, the router reports no DRC violation and neither
corner has negative setup or hold slack. A missing report or section fails it.
`make pnr PNR_TOP=dof_csr` takes one unit through the same settings.

## Measured results

Every figure below names the target that measured it.

| Figure | Value | Target |
|---|---|---|
| Mean angular error, fixed point against float64, 1920x1080, L=4, W=11, K=1, five sequences | within 0.004 degrees (limit 0.5) | `make accuracy` |
| Confident pixels within 1/8 px of float64, same runs | 98.85 % to 99.98 % (limit 95 %) | `make accuracy` |
| Same at 320x180, every sequence | differences at most 0.06 degrees, at least 99.97 % | `make test` (`model_accuracy_320x180`) |
| Tensor rate of dof_grad at W=11, a 320-pixel row | 644 cycles (limit 648, one pixel per 2 cycles) | `make test` (`grad_rate_w11`) |
| Warp latency, WARP_ROWS 4, 2, 1 | 20, 19, 18 cycles | `make test` (`warp_rows4`, `warp_rows2`, `warp_rows1`) |
| Cycles per input line in the schedule at 1920 wide, L=4, W=11, K=1 (LINE_CYCLES) | 7,810 (line period 8,500) | `make test` (sched tests) |
| Stream backpressure, first 1920x1080 frame, L=4, W=11, K=1, DRAM latency random up to 2 us | 2,588,948 cycles (target 0), measured before the scheduler's group start was changed | `make measure-1080p` |
| Worst row completion after its input row, same run | 99.53 line periods (target 96), same RTL as above | `make measure-1080p` |
| Row completion cycles for two different images at a fixed DRAM latency, first frame | equal for every row | `make measure-1080p` |
| Sustained cycles per input line, 320x32, L=4, W=11, K=1, fixed latency 20 | 1,290 against 1,302 of LINE_CYCLES (1,808 before the group start change) | a 320-wide run of the top-level testbench, outside the make targets |
| Synthesis of the default build, ASAP7 slow corner | 474,939 um2 (macros 399,883, cells 75,056), 88,888 flops, no latches | `make synth` |
| SRAM macros | 458: fakeram_256x64 x 392, fakeram7_256x256 x 36, fakeram_512x8 x 8, fakeram7_128x64 x 12, fakeram7_2048x39 x 6, fakeram_256x128 x 4, 1,190,400 bytes | `make synth` |
| Worst setup path by the synthesis tool's layout estimate | +4.9 ps at 1,739 ps (warp bilinear product) | `make synth` |
| Worst setup path before buffering | -318.1 ps from the rst_n port into the AXI band splitter, 2,715 endpoints failing | `make synth` |
| Line and branch coverage of rtl/, seven top-level tests, before the median and memory-source mode were built | 96.4 % of lines, 94.9 % of branches | `make coverage` |
| Synthesis of the layout build (MAX_WIDTH 640, V_RANGE 15), ASAP7 slow corner | 524,322 cells, 87,893 registers, 350 macros (fakeram7_128x64 x 279, fakeram_256x64 x 48, fakeram7_256x32 x 15, fakeram_512x8 x 6, fakeram7_256x256 x 2), 214,584 um2 | `make pnr-synth` |
| Layout of that build, whole | stopped in the clock tree step, not routed (see Known issues) | `make pnr` |
| Worst setup slack of that layout, slow corner | -1,062.96 ps after detailed placement (TNS -1,564,566 ps), -400.5 ps after the post-clock-tree setup repair (TNS -1,310,358 ps, 8,490 failing end points) | `make pnr` |
| Worst hold slack of that layout before hold repair | -712.8 ps, 74,779 failing end points | `make pnr` |
| Clock tree of that layout | 88,243 sinks, latency 518.0 to 785.8 ps, skew 267.7 ps | `make pnr` |
| Layout of dof_csr alone, same settings | 17,104 cells after synthesis, 31,603 after layout, every one of 33,927 signal nets routed, no DRC violation, setup +115.5 ps (WC) and +479.2 ps (BC), hold -102.8 ps (WC, TNS -78,335 ps) and -53.6 ps (BC, TNS -43,218 ps), 68 s | `make pnr PNR_TOP=dof_csr` |
| Synthesized netlist of the layout build from unknown values | every control output known and low in reset, known for 64 cycles after it | `make gate-sim` (`gate-reset`) |
| Same netlist, flow test on translate15_64x16 | passed, three frames of 1,024 words equal to the model | `make gate-sim` (`gate-flow`) |
| Deliberate test bugs | 27 killed, 2 proved equivalent, 1 waived, of 30 | `make mutants-ci` |

## Known issues

Tests that are known to fail are listed, with a reason each, in
`dv/known_issues.txt`. They still run in every `make test` and are reported
there. Beyond the failing tests:

- The 1920x1080 targets are missed as last measured: the first frame saw 2,588,948 cycles of stream backpressure and a worst row completion of 99.53 line periods (targets 0 and 96). That run predates the change of the scheduler's group start, which brought a 320-wide frame to within 1 % of LINE_CYCLES; `make measure-1080p` has not been run since, and no three-frame 1920x1080 run has completed.
- At W = 5 and 7 with K = 1 a group can start only every 38 to 40 cycles against a slot pass of 33, about 6,250 cycles per 1920-wide input line against a LINE_CYCLES of 5,260 (doc/architecture.rst). It fits the line period but LINE_CYCLES understates it.
- Timing closes only by the synthesis tool's layout estimate (+4.9 ps). Before buffering, 2,715 endpoints fail, the worst being the rst_n port into the AXI band splitter (-318.1 ps), the warp bilinear products (about -210 ps) and a grad confidence stage (about -208 ps). Two attempts were made at the clock. The layout figures are listed above.
- The layout of the MAX_WIDTH 640 build has not been completed. At 524,322 cells it is far over the 40,000 cells that the flow is sized for, and it was run whole once. The steps up to detailed placement took 21 minutes. The run was stopped after 12 minutes in the clock tree step, during its hold repair, because it could not finish in the time available, so no route, DRC or fast-corner figure exists. Of the units, only dof_csr has been taken through the whole flow (figures above). The equivalence check of the routed netlist has therefore not been run. That of the synthesized netlist (`make equivalence EQUIV_NETLIST=build/pnr/dof_top/synth/dof_top.v`) was stopped after 35 minutes of search without an answer.
- After placement the worst setup path runs from the read-row register of a pyr store bank (`u_pyr.u_store.g_bank[3].u_ram.g_macros.read_row[0]`) to `u_pyr.u_store.window_rsp[522]`, at -1,035.75 ps. About 1.5 ns of it is buffering of the row select to the read multiplexers of every bank, ahead of eight levels of window selection. After the post-clock-tree repair the worst end point is the write data register of a grad store bank (`u_grad.u_store.g_bank[15].u_ram.g_macros.row_wdata[43]`), at -400.5 ps.
- The hold failures, of the whole build and of dof_csr alone, are mostly on paths from input ports (for example `m_axi_rdata` into `u_axi.u_read_slice`). The port delays of `syn/dof_pnr.sdc` are taken from the clock pin at 0 ps, while the clock reaches the registers 518 to 786 ps later. The constraints do not yet model that insertion delay. In the dof_csr run the hold repair stopped at its limit of 4,539 buffers with inputs such as `stats_tiles` still failing.
- At MAX_WIDTH 640 synthesis finds that nothing reads the third fakeram_512x8 column of each bank of the ingest line buffer and would drop both macros. The layout build keeps them (`--keep-macros` in `tools/pnr.mk`) so that the netlist can be compared with the RTL.
- The equivalence job treats an x of the RTL as any value (the reference holds x from a constant, an index past an array end and a memory read), so a pass would not cover those bits.
- The SRAM macros hold 1,190,400 bytes, about 16 % over the specification's budget of about 1 MB.
- Cover points that no test hits are listed in doc/test_plan.rst. cp_ring_wrap is counted in sched but needs 2^16 rows from reset, so only the scheduler proof covers it.
- BP_CYCLES is exact only while at most one later frame start waits in ingest's line buffer.
- Interface.rst gives no bound from a row's last write response to its ROW interrupt; the testbench allows 64 cycles.
- At 1920x1080 with K=3 the fixed-point model keeps 90.8 % of confident pixels within 1/8 px of the float64 model on the translation sequence; the accuracy target is stated for K=1 only.
- The line-store checker of formal/ (and its simulation test formal_sva_line_store) still assumes a store read latency of 2, so it fails at the current latency of 3.
- The top-level coverage build under Verilator did not leave its front end within the 3600 s build time-out of `make coverage` on the shared machine, so `make coverage` has no figure for the current tests, and its 90 % floor has not been checked.
- The first AXI proof task (`bmc`, depth 20) ran for over 75 minutes in `make formal` on the shared machine, which alone exceeds the half hour that CI aims at.
- The AXI proofs are bounded (depth 16 to 20) apart from the 4 KB rule, which is proved in full. The scheduler, band and row-bound proofs of the specification are not written.

## Tools

The tool flow, the versions of the tools and the tool that runs each step are
described in `tools/README.rst`.
