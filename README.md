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

The repository holds the shared package (`rtl/dof_pkg.sv`) and the generic
blocks in `rtl/common`. The blocks below pass their own tests in
`dv/common_blocks`:

| Block | Function |
|---|---|
| `dof_fifo` | Valid/ready FIFO of any depth, in flops, or in two RAM banks once a bank would exceed 4,096 bits, at one transfer per cycle from a depth of two |
| `dof_skid` | Two-entry skid buffer, registered in both directions, at one transfer per cycle |
| `dof_arbiter` | Round-robin arbiter and multiplexer with an optional lock for bursts |
| `dof_ram` | One-port RAM with a read latency of one cycle, in flops up to 4,096 bits and tiled onto ASAP7 fakeram macros above |
| `dof_reset_sync` | Reset synchronizer whose output asserts and releases on the clock, with a port enable taken straight from the pin |

The banked line store (`dof_line_store`) is also part of the build, with its
tests in `dv/line_store`. The engine units are not yet part of the build.

## Build and test

The flow needs Verilator, slang, Python 3 with NumPy and SciPy, and the
synthesis tool and simulator described in `tools/README.rst`. CI runs
`.ci/run`, which calls the same target as:

```
make ci        # make lint elab test
```

| Target | Runs |
|---|---|
| `make lint` | Verilator and slang on the default build (MAX_WIDTH 1920, MAX_LEVELS 4, V_RANGE 31, WARP_ROWS 4) and on the corners MAX_WIDTH 320 and 3840, MAX_LEVELS 2 and 5, V_RANGE 7, WARP_ROWS 1 and 2 |
| `make test` | Every test of `dv/*/tests.list`, in parallel, closing with `N passed, N failed` |
| `make elab` | Synthesis reads the design and refuses latches, combinational loops and undriven or multiply driven nets |
| `make synth` | Synthesis of the default build at the ASAP7 slow corner, outside CI |

`make test TESTS=regex` runs the tests whose names match. `dv/README.rst`
describes how a test is registered and when it passes. The lint waivers, each
with its reason, are in `rtl/lint_waivers.vlt`.

## Measured results

No make target has measured a figure of the engine yet.

## Known issues

Tests that are known to fail are listed, with a reason each, in
`dv/known_issues.txt`. They still run in every `make test`.

## Tools

The tool flow, the versions of the tools and the tool that runs each step are
described in `tools/README.rst`.
