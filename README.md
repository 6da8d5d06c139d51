# arbor

Hardware blocks of a JPEG 2000 codec for microcontrollers, each an APB
peripheral on one 400 MHz clock for ASAP7 with SRAM macros, hand-written in
Verilog-2005 and tested with cocotb against independent Python models.

| block | what it is | status | specification |
|---|---|---|---|
| arbor-dwt | wavelet front end of the encoder: level shift, reversible colour transform, 1 to LEVELS_MAX levels of 2-D 5/3 lifting, tagged coefficients to DMA | release 1.0 | [doc/arbor_dwt.rst](doc/arbor_dwt.rst) |
| arbor_idwt | inverse 5/3 engine for decode: tagged coefficients in, in any order, pixels out in raster order | built and tested; layout, coverage, proofs and mutants come with its release | [doc/arbor_idwt.rst](doc/arbor_idwt.rst) |
| arbor_t1enc | tier-1 block encoder: bit-plane context modelling and the MQ coder of JPEG 2000 Part 1 | built and tested; layout, coverage, proofs and mutants come with its release | [doc/arbor_t1enc.rst](doc/arbor_t1enc.rst) |

Each block is usable alone: its own top module, register file, file list,
checkers, tests and specification. They share two wrappers and one checker
in `rtl/common`. arbor-dwt's coefficient port connects straight to
arbor_idwt's input.

## Layout

| path | contents |
|---|---|
| `rtl/<block>/` | one module per file, the block's include file `<block>_defs.vh`, file lists `<block>.f` (design) and `<block>_chk.f` (checkers), paths relative to `rtl/` |
| `rtl/<block>/chk/` | bound SystemVerilog checkers, each file ending with its `bind`, and the test plan's cover points |
| `rtl/common/` | shared wrappers: single-port RAM `arbor_sram_sp`, 1R1W register file `arbor_rf_1r1w`; `chk/arbor_hs_chk.sv`, the valid/ready checker |
| `rtl/common/asap7/` | the project's own simulation models of the ASAP7 macros the wrappers map to (`fakeram7_2048x39`, `fakeregfile_64x64`), written from their Liberty and LEF views |
| `tests/<block>/` | the block's model, testbench, unit and top-level tests (and, for arbor-dwt, the coverage report, proofs, mutants and gate-level checks) |
| `tests/common/` | Verilator builds and cocotb runs shared by every block |
| `tests/cases/` | inputs we write: image generators, case lists and seeds |
| `tests/fixtures/` | files taken from elsewhere (none) |
| `flow/` | OpenROAD flow settings and constraints per block, the sign-off timing script and the report checker |
| `KNOWN_ISSUES` | the known-issues list, one line and a reason each |

## Build and test

Tools: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with
yices and abc, eqy, Verible, Icarus Verilog (gate-level reset check), the
OpenROAD flow (`FLOW_HOME`, for `make pnr`), GNU make, a C++ compiler,
Python 3.11 with the packages pinned in `tests/requirements.txt` (cocotb
2.1.0, cocotbext-apb 1.1.0, NumPy, pytest, pytest-xdist, filelock, and
Pillow 13.0.0, whose wheel carries the OpenJPEG decoder the tier-1 tests
decode with).

    python3 -m pip install -r tests/requirements.txt
    make lint elab test coverage formal mutants

That last line is the test command; `.ci/run` installs the packages, runs
it and ends with an `N passed, N failed` line.

| target | what it does |
|---|---|
| `make lint` | per block: Verilator `-Wall` on the design with its checkers, slang on the design as Verilog-2005 and again with the checkers, at each block's parameter sets; Verible's format check; the ASAP7 configuration of arbor-dwt with the macro model (`lint-asap7`); every waiver inline with its reason |
| `make elab` | Yosys reads each block through slang and fails on any latch, combinational loop, undriven or multiply driven net |
| `make test` | every block's model checks, unit tests and top-level tests with pytest-xdist (`JOBS=` sets the workers); Verilator builds with assertions on, every run from random initial state |
| `make coverage` | arbor-dwt: unit and top-level tests on coverage builds; fails below 90 % of the RTL's lines or branches, on a test-plan cover point never hit, or on missing data |
| `make formal` | arbor-dwt: SymbiYosys proofs of the key control properties (`tests/arbor_dwt/formal`); any task not PASS fails |
| `make mutants` | arbor-dwt: 30 deliberate test bugs, one-line RTL faults from `tests/arbor_dwt/mutants/mutants.tsv`, each applied to a copy of the RTL and run against the test named beside it |
| `make pnr` | arbor-dwt, outside CI: the stock OpenROAD flow on ASAP7 at `PIX_W` (8 by default, `PIX_W=12` for the widest words), then `pnr-check` (routing, router DRC, setup at the slow and hold at the fast corner), `gate-tile` (the routed netlist through a whole tile, bit-exact against the model) and `gate-reset` (the routed netlist in Icarus from X: every control output known after reset) |

Variables: `ARBOR_FULL_SWEEP=1 make test` runs the full size sweeps instead
of the sampled CI subsets; `make test SOAK_SEEDS=N` adds N seeds to
arbor-dwt's constrained-random soak.

## arbor-dwt, release 1.0

RGB tiles in raster order on a valid/ready port, DC level shift, the
reversible component transform (or bypass, or grayscale), 1 to LEVELS_MAX
levels of bit-exact reversible 5/3 lifting in place in three tile memories
(one fakeram7_2048x39 each), three component engines in parallel, tagged
coefficients out on a valid/ready port in which every output comes from a
flop. Tile size, level count and mode change between tiles through shadow
registers while pixels keep coming. Parameters `PIX_W` (8 to 12, default
8), `MAX_TILE` (default 64), `LEVELS_MAX` (default 3). Release 1.0 holds
one tile at a time (pix_ready is low during the passes); VERSION reads
0x00000100.

Measured by `make test` (top-level `test_cycle_budget`, 64 x 64 tile at
three levels, coef_ready high), against the requirements' targets:

| figure | measured | target |
|---|---|---|
| pixels into tile memory | 4,096 in 4,096 cycles | one pixel per clock |
| last pixel to final beat | 10,821 cycles | at most 12,000 |
| final beat to next pix_ready | 1 cycle | at most 16 |
| cycles a configuration change adds between two tiles | 2 | at most 16 |

Measured by `make pnr` (stock OpenROAD flow, ASAP7, one 2,500 ps clock
with 50 ps setup and 20 ps hold uncertainty, a delay on every port; setup
at the slow corner WC, hold at the fast corner BC, on the routed database
with extracted parasitics; `pnr-check`, `gate-tile` and `gate-reset`):

| figure | PIX_W 8 | PIX_W 12 | target |
|---|---|---|---|
| cells (standard cells + macros) | 24,793 + 3 | 28,682 + 3 | |
| area, core utilisation | 13,473 um2 of 28,960 um2, 46.5 % | 14,106 um2, 48.7 % | |
| nets routed, router DRC violations | all 22,223, 0 | all 26,100, 0 | all, 0 |
| worst setup slack at WC | +977 ps | +956 ps | not negative |
| worst hold slack at BC | +21.4 ps | -1.42 ps (missed, `KNOWN_ISSUES`) | not negative |
| routed netlist through a 64 x 64 tile, bit-exact (`gate-tile`) | pass: 4,096 pixels in 4,096 cycles, last pixel to final beat 10,821 | pass: the 12-bit worst-case tile, 4,096 pixels in 4,096 cycles, last pixel to final beat 10,821 | |
| routed netlist from X, control outputs known after reset (`gate-reset`) | pass | pass | |

Both runs were made in two parts, each by the flow's own make with
`flow/arbor_dwt/config.mk` in a work folder (the command `pnr-flow` runs),
then `make pnr-check gate-tile gate-reset` on the results. The first part,
without a hold repair margin, ran to the end at PIX_W 8 (hold missed by
0.43 ps) and was stopped in detailed routing at PIX_W 12; both were resumed
from the clock tree with the 25 ps margin now in `flow/asap7.mk` (the
placement before the clock tree does not depend on it). The figures are the
second part's. PIX_W 12 misses hold by 1.42 ps on one tile-memory address
pin; it is listed, not waived, so `make pnr PIX_W=12` fails.

Verification, each figure from the target named:

- `make test`: every top-level coefficient against the model, whose inverse
  rebuilds every test image exactly, at PIX_W 8 and 12 and at parameter sets
  from (MAX_TILE 8, LEVELS_MAX 2) to (256, 6); the ASAP7 build (the wrapper
  mapped to the macro model, which reads X where the macro's read data is
  undefined) through the cycle-budget test, a tile in each mode at PIX_W 8
  and 12 and a reset in the passes; the constrained-random soak at its four
  named seeds, about 100 tiles each. For the release the soak ran
  with `ARBOR_SOAK_SEEDS=16` (the variable `make test SOAK_SEEDS=16` sets):
  the four named and 16 release seeds, all 20 passed.
- `make coverage`: RTL lines 147/148 (99.3 %), branches 235/235 (100 %)
  with three unreachable sequencer branches excluded, each with its reason
  (235/238 without), all 50 test-plan cover points hit; the line not reached
  is the sequencer FSM's default arm.
- `make formal`: every property group proved unbounded (k-induction or abc
  pdr).
- `make mutants`: of the 30 deliberate test bugs, 28 killed, one proved
  equivalent by eqy, one waived with its reason in the table.

## arbor_idwt

Coefficients of a tile in arbor-dwt's beat format, in any order, one beat
per clock, into two column-parity banks per component (six
fakeram7_2048x39), with tag, lane-mask, count and duplicate checks against
an occupancy bitmap in a fakeregfile_64x64; the inverse 5/3 from level L
down to 1, three engines in parallel; the inverse RCT, level shift and
clamp (sticky CLIP) fused with the level-1 row pass; pixels out in raster
order, every output from a flop. Parameters as arbor-dwt's.

Measured by `make test` (top-level tests, 64 x 64 at three levels,
pix_ready high):

| figure | measured | target |
|---|---|---|
| beats into tile memory | 4,096 in 4,096 cycles | one beat per clock |
| last coefficient to last pixel | 10,837 cycles | at most 12,000 |
| cycles a configuration change adds between two tiles | 3 | at most 16 |

`make test` also runs the unit tests of the engine, load, output and
registers, top-level tests over sizes, modes, three beat orders, clamping,
every error case, aborts, backpressure and resets, and a round trip in RTL
(arbor-dwt's coefficient port wired to arbor_idwt's input, every pixel out
equal to the pixel in). Not run yet: layout, coverage, proofs and mutants,
which come with the block's release. Synthesized and timed once to
floorplan (ideal clocks, no wires) with `flow/arbor_idwt/config.mk`: no
clock-group path fails at 2,500 ps; the closest, +248 ps at PIX_W 12, is
in `KNOWN_ISSUES`.

## arbor_t1enc

Code blocks of 1 to 64 samples a side (at most 4,096) from a descriptor
queue two deep, sign-magnitude or two's complement input with MAG_W
magnitude bits (default 17, for arbor-dwt's widest coefficients), loaded
into a double-buffered memory while the previous block codes; the
significance-propagation, refinement and cleanup passes over four-row
stripes with the context tables of JPEG 2000 Part 1 annex D, the MQ coder
of annex C at one decision per clock with forwarding for back-to-back
decisions of one context, the style flags reset, terminate on each pass,
vertically causal, segmentation symbols and selective bypass (predictable
termination is not built); codeword words and a record with each pass's
length out, every output from a flop.

Measured by `make test` (top-level tests, cycles from the block's token to
its end, output ready high). The bound is the target: one clock per
decision and per empty stripe-column visit (D + E), plus the overheads the
specification states per pass and per block, and 51 cycles for the record
of the block before when blocks follow each other:

| block | cycles | D + E | bound |
|---|---|---|---|
| 64 x 64, random | 55,164 | 55,044 | 55,264 |
| 64 x 64, full scale | 104,262 | 104,021 | 104,433 |
| 64 x 64, one non-zero sample | 38,273 | 38,035 | 38,351 |
| 32 x 32 | 13,861 | 13,739 | 13,959 + 51 |
| 37 x 5 | 3,130 | 2,939 | 3,159 + 51 |
| 1 x 64 | 1,170 | 850 | 1,070: missed by 100 (odd widths, `KNOWN_ISSUES`) |

`make test` also checks the model's own decoder rebuilds every coded block
exactly, and decodes arbor-dwt's model coefficients of a 64 x 64 tile,
coded by the RTL and wrapped by a short test-side tier-2 writer, with
OpenJPEG to the coefficients' standard inverse. Not run yet: layout,
coverage, proofs and mutants, which come with the block's release.
Synthesized and timed once to floorplan with `flow/arbor_t1enc/config.mk`:
no clock-group path fails at 2,500 ps (worst +814 ps).

## Known issues

See `KNOWN_ISSUES`. A test named there stays in the suite and runs; its
failure is reported as an expected failure with the listed reason. The
largest: arbor-dwt lifts rows before columns, as its requirements state,
while JPEG 2000 Part 1 takes columns first, so a standard decoder rebuilds
arbor-dwt's lossless tiles with a few samples off.
