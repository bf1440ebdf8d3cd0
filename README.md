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
testbenches. The top level runs frames end to end on small sizes: a frame
without a usable reference writes every word as 0, and the frames after it
write every flow word equal to the bit-exact model, with the pyramid in DRAM
and the frame statistics equal to the model as well. Several top-level tests
still fail, and each one is listed with its reason in `dv/known_issues.txt`.

| Feature | State |
|---|---|
| AXI4-Stream input, 8- or 12-bit, short and long lines, extra rows, stray pixels | built, unit and top-level tests |
| Pyramid of 1 to MAX_LEVELS levels, written to two DRAM buffers with both interlocks | built, unit tests; top level on small frames |
| Gradients, structure tensor, det, trace and confidence | built, unit tests against the model |
| Solver with block normalization, reciprocal dividers and per-level clamps | built, unit tests against the model |
| Band prefetch, bilinear warp and mismatch vector | built, unit tests against the model |
| Wavefront scheduler, K of 1 to 3, coarse flow upsampling, row release | built, unit tests with an abstract datapath |
| Flow word packing, row writes, valid count and 8x8 tile means | built, unit tests; statistics checked at the top level |
| Registers, interrupts, configuration copies, CFG_HOLD, reset domains | built, unit tests |
| 3x3 median of valid vectors | not built, words pass through |
| Memory-source mode | not built, the source-read client exists in `dof_axi` |
| Frame drops, abort and AXI error recovery at the top level | partly built, top-level tests fail |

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
make ci        # make lint elab mutants-ci test
```

| Target | Runs |
|---|---|
| `make lint` | Verilator and slang on the default build (MAX_WIDTH 1920, MAX_LEVELS 4, V_RANGE 31, WARP_ROWS 4) and on the corners MAX_WIDTH 320 and 3840, MAX_LEVELS 2 and 5, V_RANGE 7, WARP_ROWS 1 and 2 |
| `make elab` | Synthesis reads the whole design and refuses latches, combinational loops and undriven or multiply driven nets |
| `make mutants-ci` | The 30 deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the RTL against its test |
| `make test` | Every test of `dv/*/tests.list` and `formal/tests.list` (unit, top-level, reference-model and property-checker tests), closing with `N passed, N failed` |
| `make formal` | SymbiYosys proofs of the AXI master and the line store, outside CI (`formal/README.rst`) |
| `make -f dv/model/model.mk accuracy` | Fixed-point model against the float64 model at 1920x1080, outside CI |
| `make synth` | Synthesis of the default build at the ASAP7 slow corner, outside CI |

`make test TESTS=regex` runs the tests whose names match. `dv/README.rst`
describes how a test is registered and when it passes. The lint waivers, each
with its reason, are in `rtl/lint_waivers.vlt`.

## Measured results

Every figure below names the target that measured it. No target has measured
the latency and throughput targets at 1920x1080, the full-size synthesis or a
layout yet.

| Figure | Value | Target |
|---|---|---|
| Mean angular error, fixed point against float64, 1920x1080, L=4, W=11, K=1, five sequences | within 0.004 degrees (limit 0.5) | `make -f dv/model/model.mk accuracy` |
| Confident pixels within 1/8 px of float64, same runs | 98.85 % to 99.98 % (limit 95 %) | `make -f dv/model/model.mk accuracy` |
| Same at 320x180, every sequence | differences at most 0.06 degrees, at least 99.97 % | `make test` (`model_accuracy_320x180`) |
| Tensor rate of dof_grad at W=11, a 320-pixel row | 644 cycles (limit 648, one pixel per 2 cycles) | `make test` (`grad_rate_w11`) |
| b-side latency of dof_solve | 12 cycles | `make test` (solve tests) |
| Warp latency, WARP_ROWS 4, 2, 1 | 19, 18, 17 cycles | `make test` (`warp_rows4`, `warp_rows2`, `warp_rows1`) |
| Cycles per input line at 1920 wide, L=4, W=11, K=1 | 7,810 (line period 8,500) | `make test` (sched tests) |
| Deliberate test bugs | 27 killed, 2 proved equivalent, 1 waived, of 30 | `make mutants-ci` |

## Known issues

Tests that are known to fail are listed, with a reason each, in
`dv/known_issues.txt`. They still run in every `make test` and are reported
there. Beyond the failing tests:

- The 3x3 median and memory-source mode are not built.
- Frame drops, abort and AXI error recovery do not yet complete at the top level.
- A 64x16 frame completes its first flow row only after its last input row; the 1920x1080 latency and throughput targets have not been measured.
- The band unit's read responses run past the row end at level widths of 96 and 160, which stops every top-level test at those widths.
- Synthesis of single units meets 575 MHz only by the synthesis tool's own layout estimate; its timing report before buffering shows negative slack on the nets that drive macro address pins and on paths from input ports. No layout has been run.
- At 1920x1080 with K=3 the fixed-point model keeps 90.8 % of confident pixels within 1/8 px of the float64 model on the translation sequence; the accuracy target is stated for K=1 only.
- dof_sched takes each frame's I ring base modulo the ring depth; because the 16-bit ring counter wraps at a value that is no multiple of 80, 48 or 24, rows on either side of the wrap would share slots after about 60 frames at 1920x1080. The J and I rings of band and pyr carry the slot forward and are not affected.
- csr copies the back configuration from the front copy when the back end takes a frame; if the next frame has already started, the back end would take that frame's settings. Frame drops, which would prevent it, are not built.
- dof_grad and dof_solve have no abort input, so a group announced before an abort can leave a tensor loaded in the solver.
- Line and branch coverage is not measured yet, and the AXI proofs are bounded (depth 16 to 20) apart from the 4 KB rule, which is proved in full.

## Tools

The tool flow, the versions of the tools and the tool that runs each step are
described in `tools/README.rst`.
