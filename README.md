# arbor-dwt

The wavelet front end of a JPEG 2000 encoder, as an APB peripheral. It
takes RGB pixel tiles in raster order on a valid/ready port, applies the DC
level shift and the reversible component transform (or bypass, or
single-component grayscale), runs 1 to LEVELS_MAX levels of the bit-exact
reversible 2-D 5/3 lifting transform in place in tile memory with three
component engines in parallel, and streams tagged coefficients (component
lanes, level, subband, position, tile last, abort) to DMA. Tile size and
level count are reprogrammed between tiles through shadow registers while
pixels keep coming.

Hand-written Verilog-2005, one clock, one active-low asynchronous reset.
Parameters: `PIX_W` (8 to 12, default 8), `MAX_TILE` (default 64),
`LEVELS_MAX` (default 3). The specification is [doc/spec.rst](doc/spec.rst):
ports, register map, coefficient-width derivation, memory layout, port
schedule, emission order, errors, cycle budget and the unit interfaces.

## Layout

| path | contents |
|---|---|
| `rtl/` | one module per file; `arbor_dwt_defs.vh` (derived widths, register map, codes); file lists `arbor_dwt.f` (design) and `arbor_dwt_chk.f` (checkers) |
| `rtl/chk/` | bound SystemVerilog checkers, each file ending with its `bind` |
| `tests/model/` | NumPy reference model written from the specification, with its own checks |
| `tests/cases/` | image generators at fixed seeds and the top-level case list |
| `tests/tb/` | cocotb testbench: builds and runs, APB register helpers, pixel source, coefficient sink, scoreboard, cycle monitor |
| `tests/unit/` | unit tests: lift, cfg, regs, ingest, out |
| `tests/top/` | top-level tests |
| `tests/cover/` | coverage report and its exclusions |
| `tests/formal/` | SymbiYosys harnesses, tasks and runner |
| `tests/mutants/` | the table of deliberate test bugs and its runner |
| `tests/fixtures/` | files taken from elsewhere (none yet) |
| `KNOWN_ISSUES` | the known-issues list, one line and a reason each |

## Build and test

Tools: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with
yices and abc, Verible, GNU make, a C++ compiler, Python 3.11 with the
packages pinned in `tests/requirements.txt` (cocotb 2.1.0, cocotbext-apb
1.1.0, NumPy, pytest, pytest-xdist, filelock).

    python3 -m pip install -r tests/requirements.txt
    make lint elab test coverage formal mutants

That last line is the test command; `.ci/run` installs the packages, runs
it and ends with an `N passed, N failed` line.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` on the design with its checkers, slang on the design as Verilog-2005 and again with the checkers, Verible's format check; PIX_W 8 and 12; every waiver is inline with its reason |
| `make elab` | Yosys reads the whole design through slang at PIX_W 8 and 12 and fails on any latch, combinational loop, undriven or multiply driven net |
| `make test` | the model checks, unit tests and top-level tests with pytest-xdist (`JOBS=` sets the workers); Verilator builds with assertions on, every run from random initial state, one build per parameter set |
| `make coverage` | the unit and top-level tests again on coverage builds; fails below 90 % of the RTL's lines or branches, on a test-plan cover point never hit, or on missing data (the specification, section Coverage) |
| `make formal` | SymbiYosys proofs of the key control properties, per unit and at the top (`tests/formal`); any task not PASS fails |
| `make mutants` | 30 deliberate test bugs, one-line RTL faults from `tests/mutants/mutants.tsv`, each applied to a copy of the RTL and run against the test named beside it; fails unless each is killed or waived with a reason |

`ARBOR_FULL_SWEEP=1 make test` runs the top-level size sweep over every
legal width, height and level count instead of the sampled CI subset.

## Status

Release 1 holds one tile at a time (pix_ready is low during the passes).
Every unit is built and wired in and every target above passes. `make
test` compares every top-level coefficient against the model, whose
inverse rebuilds every test image exactly, at PIX_W 8 and 12 and at
parameter sets from (MAX_TILE 8, LEVELS_MAX 2) to (256, 6).

Measured by `make test` (top-level `test_cycle_budget`, 64 x 64 tile at
three levels, coef_ready high), against the requirements' targets:

| figure | measured | target |
|---|---|---|
| pixels into tile memory | 4,096 in 4,096 cycles | one pixel per clock |
| last pixel to final beat | 10,820 cycles | at most 12,000 |
| final beat to next pix_ready | 1 cycle | at most 16 |
| cycles a configuration change adds between two tiles | 2 | at most 16 |

`make formal`: every property group proved unbounded (k-induction or abc
pdr). `make mutants`: 28 of the 30 deliberate test bugs killed, one proved
equivalent by eqy, one waived with its reason in the table.

Measured by `make coverage`: RTL lines 143/144 (99.3 %), branches 227/227 (100 %) with three unreachable sequencer branches excluded (227/230 without), every one of the 50 test-plan cover points hit; the one line not reached is the sequencer FSM's default arm.

Not built yet, and in `KNOWN_ISSUES`: `make pnr` (ASAP7 layout at 400
MHz at both corners, the SRAM macro's own simulation model, the gate-level
reset check). No timing sign-off figure exists: the specification's
pipelining rules are followed by construction, not yet confirmed by a
layout run of this repository.

## Known issues

See `KNOWN_ISSUES`. A test named there stays in the suite and runs; its
failure is reported as an expected failure with the listed reason.
