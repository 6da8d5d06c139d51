# arbor

Hardware blocks of a JPEG 2000 codec for microcontrollers, each an APB
peripheral on one 400 MHz clock for ASAP7 with SRAM macros, hand-written in
Verilog-2005 and tested with cocotb against independent Python models.

| block | what it is | status | specification |
|---|---|---|---|
| arbor-dwt | wavelet front end of the encoder: level shift, reversible colour transform, 1 to LEVELS_MAX levels of 2-D 5/3 lifting, tagged coefficients to DMA | release 2.0 | [doc/arbor_dwt.rst](doc/arbor_dwt.rst) |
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
| `make pnr` | arbor-dwt, outside CI: the stock OpenROAD flow on ASAP7 at `PIX_W` (8 by default, `PIX_W=12` for the widest words), then `pnr-check` (routing, router DRC, setup and hold at the slow and at the fast corner), `gate-tile` (the routed netlist through a whole tile, bit-exact against the model) and `gate-reset` (the routed netlist in Icarus from X: every control output known after reset, and ID and VERSION read the specification's values) |

Variables: `ARBOR_FULL_SWEEP=1 make test` runs the full size sweeps instead
of the sampled CI subsets; `make test SOAK_SEEDS=N` adds N seeds to
arbor-dwt's constrained-random soak.

## arbor-dwt, release 2.0

RGB tiles in raster order on a valid/ready port, DC level shift, the
reversible component transform (or bypass, or grayscale), 1 to LEVELS_MAX
levels of bit-exact reversible 5/3 lifting in place in three tile memories
(one fakeram7_2048x39 each), each level a column pass then a row pass as in
JPEG 2000 Part 1, annex F, three component engines in parallel, tagged
coefficients out on a valid/ready port in which every output comes from a
flop. Tile size, level count and mode change between tiles through shadow
registers while pixels keep coming. Parameters `PIX_W` (8 to 12, default
8), `MAX_TILE` (default 64), `LEVELS_MAX` (default 3). Release 2.0 holds
one tile at a time (pix_ready is low during the passes); VERSION reads
0x00000200.

Measured by `make test` (top-level `test_cycle_budget`, 64 x 64 tile at
three levels, coef_ready high), against the requirements' targets:

| figure | measured | target |
|---|---|---|
| pixels into tile memory | 4,096 in 4,096 cycles | one pixel per clock |
| last pixel to final beat | 10,840 cycles | at most 12,000 |
| final beat to next pix_ready | 1 cycle | at most 16 |
| cycles a configuration change adds between two tiles | 2 | at most 16 |

Measured by `make pnr` (stock OpenROAD flow, ASAP7, one 2,500 ps clock
with 50 ps setup and 20 ps hold uncertainty; every port with a maximum and
a minimum delay, `flow/arbor_dwt/constraint.sdc`: an input may change
32 ps after the edge, the reset 36 ps, and an output must hold until
283 ps after it; setup and hold at the slow corner WC and at the fast
corner BC, on the routed database with extracted parasitics; `pnr-check`,
`gate-tile` and `gate-reset`):

| figure | PIX_W 8 | PIX_W 12 | target |
|---|---|---|---|
| cells (standard cells + macros) | 29,233 + 3 | 35,411 + 3 | |
| area, core utilisation | 14,004 um2 of 28,960 um2, 48.4 % | 14,868 um2, 51.3 % | |
| nets routed, router DRC violations | all 25,718, 0 | all 31,897, 0 | all, 0 |
| worst setup slack at WC | +36.77 ps | +50.44 ps | not negative |
| worst hold slack at WC | +64.01 ps | +67.10 ps | not negative |
| worst setup slack at BC | +835.86 ps | +840.99 ps | not negative |
| worst hold slack at BC | +8.34 ps | +21.06 ps | not negative |
| worst hold slack at WC from the inputs, to the outputs, from the reset | +274.73, +316.66, +370.98 ps | +279.08, +338.16, +238.23 ps | not negative |
| worst hold slack at BC from the inputs, to the outputs, from the reset | +104.66, +26.00, +155.56 ps | +107.18, +32.78, +84.29 ps | not negative |
| routed netlist through a 64 x 64 tile, bit-exact (`gate-tile`) | pass: 4,096 pixels in 4,096 cycles, last pixel to final beat 10,839 | pass: the 12-bit worst-case tile, 4,096 pixels in 4,096 cycles, last pixel to final beat 10,839 | |
| routed netlist from X: control outputs known after reset, ID and VERSION read 0x41445754 and 0x00000200 (`gate-reset`) | pass | pass | |
| flow time, the sum of its stages (8 cores; the two widths side by side up to global route, then the detailed routes one after the other) | 6,092 s | 6,432 s | |

The worst setup path at WC runs from an APB input (apb_pwrite at PIX_W 8,
apb_paddr[0] at PIX_W 12) into a read-data flop of the register file,
through the hold buffers that the minimum port delays need: 37 buffers,
1,248 ps at WC, on that path at PIX_W 8 (39 and 1,279 ps at PIX_W 12). A
minimum input delay of 32 ps against a clock that reaches the flops much
later needs hold delay on every input at BC, and the same buffers are about
twice as slow at WC (567 ps of them at BC on that path at PIX_W 8). Setup at WC is therefore far below the
+977 ps of the release 1.0 layout, which had no minimum port delays, and
it moves from run to run with the hold repair: the third run below gave
+224.35 ps at PIX_W 8 and +16.42 ps at PIX_W 12. The worst hold at BC at
PIX_W 8, +8.34 ps, is from the sequencer's tile-memory address flop to a
macro address pin; the same kind of path missed by 0.99 ps at PIX_W 12 in
the third run, so these margins are thin and not held by any setting
(`KNOWN_ISSUES`).

The figures are those of the fourth run, on the RTL of release 2.0 as it is
here. Each run was the flow's own make with `flow/arbor_dwt/config.mk` in a
work folder (the command `pnr-flow` runs), then `make pnr-check gate-tile
gate-reset`:

1. Hold repair 25 ps above zero (`HOLD_SLACK_MARGIN` in `flow/asap7.mk`).
   PIX_W 8: every net routed, no DRC violation, setup +254.86 ps at WC and
   +932.30 ps at BC, hold +67.67 ps at WC, but hold -21.41 ps at BC on
   pix_ready, and 15 to 18 ps short on four more outputs: the repair before
   routing had brought them to +25 ps on estimated parasitics, and the
   extracted routed clock tree reaches the launching flops earlier, which a
   flop-to-port path sees in full. gate-tile (10,839 cycles) and gate-reset
   passed on that netlist. The PIX_W 12 run was stopped in detailed routing
   once PIX_W 8 showed the miss.
2. Every hold repair 75 ps above zero: at both widths the clock-tree
   stage's repair found 5,272 and 6,165 endpoints below the margin (most
   flop-to-flop paths sit 25 to 75 ps above zero) and stopped at the flow's
   buffer limit (RSZ-0060). No layout.
3. 25 ps again, and the global-route stage's repair aims 60 ps higher at
   the output ports only (`flow/arbor_dwt/grt_output_hold_pre.tcl` and
   `_post.tcl`; routing and sign-off time the ports as constrained), resumed
   from the first run's clock tree, on the RTL before VERSION became 2.0.
   PIX_W 8 passed `make pnr` (setup +224.35 ps at WC, hold +15.56 ps at
   BC). PIX_W 12 missed hold at BC by 0.99 ps, from the ingest unit's
   address flop through the memory-port ownership mux to a tile-memory
   address pin; setup +16.42 ps at WC.
4. The figures above: the settings of the third run, the whole flow from
   synthesis at both widths, after VERSION_MAJOR became 2 (the
   specification, Register map: the coefficient stream changed
   incompatibly). `make pnr` passes at PIX_W 8 and at PIX_W 12. The
   constraints and the four-corner sign-off are those of the third run.

Verification, each figure from the target named:

- `make test`: every top-level coefficient against the model, whose inverse
  rebuilds every test image exactly and matches an independent JPEG 2000
  Part 1 annex F inverse; the specification's smallest example (one
  non-zero sample) beat by beat; the tile memory at the start of every pass
  against the specification's in-place layout; at PIX_W 8 and 12 and at parameter sets
  from (MAX_TILE 8, LEVELS_MAX 2) to (256, 6); the ASAP7 build (the wrapper
  mapped to the macro model, which reads X where the macro's read data is
  undefined) through the cycle-budget test, a tile in each mode at PIX_W 8
  and 12 and a reset in the passes; the constrained-random soak at its four
  named seeds, about 100 tiles each. On the column-first sequencer the soak
  ran with `ARBOR_SOAK_SEEDS=16` (the variable `make test SOAK_SEEDS=16`
  sets): the four named and 16 release seeds, 2,015 tiles, all 20 passed.
- `make coverage`: RTL lines 156/157 (99.4 %), branches 241/241 (100 %)
  with three unreachable sequencer branches excluded, each with its reason
  (241/244 without), all 53 test-plan cover points hit; the line not reached
  is the sequencer FSM's default arm.
- `make formal`: every property group proved unbounded (k-induction or abc
  pdr), the sequencer's with a legal, stable active set assumed; its covers
  reach 1-, 2- and 4-beat row-pass reads of a legal tile. The bound of the
  column-pass write queue is checked in simulation only.
- `make mutants`: of the 30 deliberate test bugs, 28 killed, one proved
  equivalent by eqy, one waived with its reason in the table.

## arbor_idwt

Coefficients of a tile in arbor-dwt's beat format, in any order, one beat
per clock, into two column-parity banks per component (six
fakeram7_2048x39), with tag, lane-mask, count and duplicate checks against
an occupancy bitmap in a fakeregfile_64x64; the inverse 5/3 of JPEG 2000
Part 1, annex F (each level a row pass, then a column pass) from level L
down to 1, three engines in parallel; level 1 line by line, its column
pass in a vertical unit behind the row pass with per-column state in three
more fakeregfile_64x64; the inverse RCT, level shift and clamp (sticky
CLIP) behind it; pixels out in raster order, every output from a flop.
Parameters as arbor-dwt's.

Measured by `make test` (top-level tests, 64 x 64 at three levels,
pix_ready high):

| figure | measured | target |
|---|---|---|
| beats into tile memory | 4,096 in 4,096 cycles | one beat per clock |
| last coefficient to last pixel | 6,863 cycles | at most 12,000 |
| cycles a configuration change adds between two tiles | 3 | at most 16 |

`make test` also runs the unit tests of the engine, load, output and
registers and the vertical unit, the model against an independent annex F
inverse, top-level tests over sizes, modes, three beat orders, clamping,
every error case, aborts in every phase, backpressure and resets, and a
round trip in RTL (arbor-dwt's coefficient port wired to arbor_idwt's
input, every pixel out equal to the pixel in). Not run yet: layout,
coverage, proofs and mutants, which come with the block's release.
Synthesized and timed to floorplan (ideal clocks, no wires) with
`flow/arbor_idwt/config.mk`, the six banks and four register files placed
in the die: no clock-group path fails at 2,500 ps; the closest are +955.85
ps at PIX_W 8 and +248.38 ps at PIX_W 12 (the bitmap's write-data fanout,
in `KNOWN_ISSUES`); the vertical unit's worst is over +1,200 ps.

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
exactly, and decodes arbor-dwt's model coefficients of 64 x 64 tiles,
coded by the RTL and wrapped by a short test-side tier-2 writer, with
OpenJPEG to exactly the input image. Not run yet: layout,
coverage, proofs and mutants, which come with the block's release.
Synthesized and timed once to floorplan with `flow/arbor_t1enc/config.mk`:
no clock-group path fails at 2,500 ps (worst +814 ps).

## Known issues

See `KNOWN_ISSUES`. A test named there stays in the suite and runs; its
failure is reported as an expected failure with the listed reason.

arbor-dwt lifts each level's columns before its rows, the forward order
that JPEG 2000 Part 1's normative inverse (annex F, 2D_SR: rows, then
columns) undoes exactly; the requirements' sentence "rows are processed
first, then columns" describes that inverse, and bit-exactness to Part 1,
the first requirement, decides the forward order (the specification,
section Lifting). arbor_idwt runs the standard's inverse.
