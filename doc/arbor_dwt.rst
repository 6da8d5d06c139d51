=========================================
arbor-dwt: wavelet front end, release 2.0
=========================================

.. contents::
   :local:
   :depth: 1

Overview
========

arbor-dwt is the wavelet front end of a JPEG 2000 encoder, built as an APB
peripheral. It takes a tile of RGB pixels in raster order, applies the DC
level shift and the reversible component transform (RCT), runs 1 to
LEVELS_MAX levels of the reversible 2-D 5/3 lifting transform in place in
tile memory, and streams every final coefficient to a DMA-facing
valid/ready port. Quantization and tier-1/tier-2 coding stay in software.

::

   APB ──► regs ──shadow set──► cfg ──active set──► seq (tile FSM, descriptor,
            ▲ status, sticky, irq                    │  passes, addresses,
            │                                        │  port schedule, credits,
   pix ──► ingest ── load writes ──┐                 │  beat tags)
   (3 x PIX_W,                     ▼                 │
    pix_last)          tile_mem[0..2] (1-port SRAM,  │
                         │  ▲      one per lane)     │
                 read    ▼  │ write-back             │
                 words  lift[0..2] (5/3, 4 contexts) │
                         │ (lo, hi) pairs            │
                         ▼                           │
                        out ◄──── tags, marker ──────┘
                         │  FIFO, output register, lane mask,
                         │  credits back to seq
                         ▼
                  coef stream (3 x COEF_W + lanes, level, band, row, col,
                               last, abort)

One clock (``clk``, 400 MHz target) drives everything, APB included. One
active-low asynchronous reset (``rst_n``) returns every control register to
its reset value; the SoC's reset synchronizer asserts it at any time and
releases it synchronously to ``clk``; datapath registers and the tile memory are not reset, and
no unreset value reaches a valid output or a control decision. There is no
clock-domain crossing in the block.

Parameters
----------

============ ======= ========= =============================================
parameter    default range     meaning
============ ======= ========= =============================================
PIX_W        8       8 to 12   bits per input sample
MAX_TILE     64      8 to 256  largest tile side, a power of two
LEVELS_MAX   3       1 to 6    most decomposition levels;
                               ``MAX_TILE >> LEVELS_MAX`` must be at least 2
============ ======= ========= =============================================

Every other width is derived (``rtl/arbor_dwt/arbor_dwt_defs.vh``):

============ ================================== ======= ========
name         value                              PIX_W=8 PIX_W=12
============ ================================== ======= ========
IN_W         PIX_W + 1                          9       13
COEF_W       see `Coefficient width`_           14      18
WORD_W       2 x COEF_W                         28      36
MEM_ADDR_W   2 log2(MAX_TILE) - 1               11      11
MEM_DEPTH    MAX_TILE^2 / 2                     2048    2048
LEVEL_W      clog2(LEVELS_MAX + 1)              2       2
POS_W        log2(MAX_TILE) - 1                 5       5
============ ================================== ======= ========

(Last two columns for MAX_TILE = 64, LEVELS_MAX = 3.)

Units
=====

============== ==================== =========================================
unit           module               role
============== ==================== =========================================
top            arbor_dwt            wiring and the memory-port mux only
registers      arbor_dwt_regs       APB slave, register map, commands,
                                    status, sticky bits, interrupt, counters
configuration  arbor_dwt_cfg        validates the shadow set, holds the
                                    active set
ingest         arbor_dwt_ingest     pixel handshake, level shift, RCT, pixel
                                    count, tile_last check, load writes
sequencer      arbor_dwt_seq        tile FSM, descriptor, passes, addresses,
                                    port schedule, credits, beat tags
lifting engine arbor_dwt_lift (x3)  streaming 1-D 5/3, 4 line contexts
tile memory    arbor_sram_sp        single-port RAM wrapper (shared,
               (x3)                 rtl/common)
output         arbor_dwt_out        beat FIFO, output register, lane
                                    mask, abort marker, credits
checkers       ``arbor_dwt_*_chk``  bound SVA: handshakes, port ownership,
                                    FSM legality, no wrap
============== ==================== =========================================

Signals carry the prefix of the unit that drives them (``seq_``, ``ing_``,
``lift_``, ``cfg_``, ``regs_``, ``out_``); pipeline registers carry a stage
suffix (``_s0``, ``_s1``, ...). Unit port lists are given in `Unit
interfaces`_.

Top-level ports
===============

============== ===== ================== =====================================
port           dir   width              meaning
============== ===== ================== =====================================
clk            in    1                  clock
rst_n          in    1                  asynchronous reset, active low
apb_psel       in    1                  APB select
apb_penable    in    1                  APB enable (access phase)
apb_pwrite     in    1                  APB write
apb_paddr      in    8                  APB byte address
apb_pwdata     in    32                 APB write data
apb_pstrb      in    4                  APB write byte strobes
apb_prdata     out   32                 APB read data
apb_pready     out   1                  always 1: no wait states
apb_pslverr    out   1                  error response
irq            out   1                  level interrupt
pix_valid      in    1                  pixel valid
pix_ready      out   1                  pixel ready
pix_data       in    3 x PIX_W          lane i at ``[i*PIX_W +: PIX_W]``:
                                        0 = R, 1 = G, 2 = B
pix_last       in    1                  last pixel of the tile
coef_valid     out   1                  beat valid
coef_ready     in    1                  beat ready
coef_data      out   3 x COEF_W         lane i at ``[i*COEF_W +: COEF_W]``,
                                        two's complement
coef_lanes     out   3                  lane mask: which lanes carry data
coef_level     out   LEVEL_W            level 1 to L
coef_band      out   2                  LL = 0, HL = 1, LH = 2, HH = 3
coef_row       out   POS_W              row inside the subband
coef_col       out   POS_W              column inside the subband
coef_last      out   1                  final beat of a tile
coef_abort     out   1                  abort marker
============== ===== ================== =====================================

The APB port names follow the ``apb`` prefix convention of common APB
verification components.

Every output port comes straight from a flop, with no logic between the
flop and the port, and no combinational path runs from any input port to
any output port:

=============== ==============================================================
output          driven by
=============== ==============================================================
apb_prdata      read-data flop, loaded at the end of the setup phase (see
                `Register map`_)
apb_pslverr     error flop, loaded at the end of the setup phase
apb_pready      tied to 1 (a constant: no flop, no path)
irq             interrupt flop
pix_ready       ingest ready flop
coef_*          the output register of arbor_dwt_out (see `Flow control and
                credits`_): coef_valid, coef_last and coef_abort are reset
                flops, the other fields datapath flops loaded with the beat
=============== ==============================================================

Both streams follow the valid/ready rule: a beat transfers on a rising edge
with valid and ready high; once valid is high it stays high, with the
payload unchanged, until the transfer. The block holds ``coef_*`` to that
rule; the source must hold ``pix_*`` to it.

Register map
============

APB4, 32-bit data, byte addresses, zero wait states. The address is decoded
in the setup phase and the decode is registered at its end, together with
the error response and, for a read, the read data: a read returns the
register values of its setup-phase cycle, which already include the effect
of a write whose access phase ended before that cycle. An address that is
not listed, or not a multiple of 4, is unmapped: the access completes with
``apb_pslverr`` high, read data zero and no side effect. Outside the access
phase of a read, ``apb_prdata`` is zero. Writes honour ``apb_pstrb`` per byte.
Writes to read-only registers are ignored without error. Reserved bits read
as zero.

====== ========== ====== =========================================== ========
offset name       access fields                                      reset
====== ========== ====== =========================================== ========
0x00   ID         RO     [31:0] 0x41445754 ("ADWT")                  const
0x04   PARAM      RO     [4:0] PIX_W, [12:8] COEF_W, [19:16]         const
                         LEVELS_MAX, [27:24] log2 MAX_TILE
0x08   CFG        RW     shadow: [0] ENABLE, [1] SIGNED, [2] RCT,    see
                         [3] GRAY, [11:8] LEVELS                     below
0x0C   SIZE       RW     shadow: [15:0] WIDTH, [31:16] HEIGHT, in    see
                         samples                                     below
0x10   CMD        WO     [0] START, [1] UPDATE, [2] ABORT;           0
                         write-one pulses, reads 0
0x14   STATUS     RO     [0] BUSY, [1] PENDING, [6:4] PHASE,         0
                         [11:8] LEVEL
0x18   ACT_CFG    RO     active set, CFG layout                      see
                                                                     below
0x1C   ACT_SIZE   RO     active set, SIZE layout                     see
                                                                     below
0x20   STICKY     RW1C   [0] TILE_DONE, [1] ABORT_DONE, [2] CFG_ERR, 0
                         [3] START_ERR, [4] SHORT_ERR, [5] LONG_ERR
0x24   IRQ_EN     RW     interrupt enable, STICKY layout             0
0x28   TILE_CNT   RO     tiles completed, wraps at 2^32              0
0x2C   ABORT_CNT  RO     abort markers sent, wraps at 2^32           0
0x30   VERSION    RO     [7:0] MINOR = 0, [15:8] MAJOR = 2           const
                         (release 2.0), value 0x00000200
====== ========== ====== =========================================== ========

Reset values of the shadow and the active set: ENABLE 0, SIGNED 0, RCT 1,
GRAY 0, LEVELS = LEVELS_MAX, WIDTH = HEIGHT = MAX_TILE. The shadow set is
read back as written (WIDTH and HEIGHT keep all 16 bits, so that any
written value can be rejected; LEVELS keeps 4 bits). ACT_SIZE reads the
active width and height in samples.

VERSION reports the hardware release as MAJOR.MINOR, so that firmware can
tell the revision: MAJOR changes with an incompatible change of the
register map or of the streams, MINOR with a compatible one.

======== ======= ==============================================================
VERSION  release what firmware sees
======== ======= ==============================================================
0x100    1.0     each level a row pass, then a column pass; beats in the
                 column passes' order
0x200    2.0     each level a column pass, then a row pass, with the values of
                 JPEG 2000 Part 1, annex F (`Lifting`_); beats in the row
                 passes' order (`Emission order`_); STATUS.PHASE shows COL
                 before ROW at each level; the register map as in 1.0 but for
                 VERSION
======== ======= ==============================================================

STATUS: BUSY is 1 whenever PHASE is not IDLE, and also in the cycle in
which an accepted START is passed to the sequencer (the sequencer leaves
IDLE one cycle later), so a STATUS read that follows a START write reads
BUSY = 1. PENDING is 1 from an UPDATE
until a boundary or START consumes it. LEVEL is the level of the pass in
progress (ROW, COL, DRAIN), else 0. PHASE codes:

===== ======== ================================================
code  phase    meaning
===== ======== ================================================
0     IDLE     not running; only START leaves it
1     BOUND    tile boundary or START validation
2     LOAD     taking pixels into tile memory
3     DISCARD  dropping pixels through the next pix_last
4     ROW      row pass of LEVEL
5     COL      column pass of LEVEL
6     DRAIN    pass barrier or abort flush
7     MARK     sending an abort marker
===== ======== ================================================

STICKY bits are set by events and cleared by writing 1; a set on the same
cycle as a clear wins. An event input pulse sets its bit at the rising edge
that ends the pulse, and a clear takes effect at the edge of the write's
access phase. ``irq`` is a flop loaded with the next value of
``STICKY & IRQ_EN``, so it is high in exactly the cycles in which
``STICKY & IRQ_EN`` is not zero.

========== ==================================================================
bit        set when
========== ==================================================================
TILE_DONE  the final beat of a tile (``coef_last``, no abort) transfers
ABORT_DONE an abort marker transfers
CFG_ERR    an illegal set is rejected at START or at a boundary
START_ERR  START is written while BUSY; set at the edge that ends that
           write's access phase, with BUSY as it stands in that cycle
SHORT_ERR  pix_last arrives before pixel W x H
LONG_ERR   pixel W x H arrives without pix_last
========== ==================================================================

TILE_CNT counts TILE_DONE events and ABORT_CNT counts ABORT_DONE events.

Configuration
=============

Commands
--------

A CMD write pulses the commands whose bits are 1, in the cycle after the
access phase; PENDING rises in that same cycle. START, UPDATE and ABORT may be written together; START is
then taken first.

START
  From IDLE only. Validates the shadow set and, if legal, applies it at
  once; if ENABLE is set the block then begins to take tiles (BOUND, then
  LOAD). An illegal set is rejected: the active set stays, CFG_ERR is set,
  the block stays IDLE. START clears PENDING; an UPDATE written together
  with START leaves it set, for the tile boundary after the first tile
  (START's own validation does not consume it). START while BUSY is
  ignored and sets START_ERR.

UPDATE
  Sets PENDING. At the next tile boundary the shadow set is validated and
  applied, or rejected with CFG_ERR and the old set kept; PENDING is
  cleared either way. An UPDATE whose access phase ends on the edge at
  which a boundary consumes PENDING leaves it set for the next boundary;
  one whose pulse falls in the cycle the boundary consumes PENDING merges
  with that boundary. The shadow set is sampled at the boundary, not at
  the UPDATE.

ABORT
  Drops the tile in flight and sends an abort marker. A tile is in flight
  from its first accepted pixel until the sequencer hands its final beat to
  the output unit. ABORT with no tile in flight (IDLE, BOUND, LOAD before the first
  pixel, DISCARD, MARK) has no effect. An ABORT after the last read of a
  tile but before its final beat is handed to the output unit lets the
  whole tile out, coef_last included, and still sends a marker.

ENABLE cleared by an UPDATE stops the block after the current tile: the
boundary applies the set and the block goes IDLE until START.

Validation
----------

A set is legal when all of these hold; otherwise it is rejected whole.

================================ ===========================================
rule                             why
================================ ===========================================
WIDTH is a power of two,         tile memory layout and column groups
8 <= WIDTH <= MAX_TILE
HEIGHT likewise
1 <= LEVELS <= LEVELS_MAX        hardware holds LEVELS_MAX levels
(min(WIDTH, HEIGHT) >> LEVELS)   no LL band under 2 samples a side, so the
>= 2                             smallest level array is 4 x 4
not (GRAY and RCT)               RCT needs three components
================================ ===========================================

A set with ENABLE = 0 is validated the same way.

Boundary timing
---------------

A tile boundary starts when the final pass of a tile has written its last
word and its last beat has been handed to the output unit (or when an aborted or
discarded tile has sent its marker). If PENDING is set the boundary asks cfg
to validate the shadow set (CFG_LAT = 2 cycles), then freezes the active set
into the tile descriptor and enters LOAD. The descriptor (log2 width, log2
height, levels, signed, RCT, grayscale) drives the whole tile; nothing is
read from the registers after LOAD begins. With coef_ready high, the
cycles from the transfer of a tile's final beat to the next cycle with
``pix_ready`` high are at most 16 whether or not a change is applied, and
a change adds at most 16 cycles to the gap from a tile's last pixel to the
next tile's first, against the same tiles without a change.

A configuration write on the cycle of a tile's last pixel: the APB access
phase and the transfer of the pixel with ``pix_last`` fall on the same
rising edge. A shadow write then changes only the shadow set; an UPDATE sets
PENDING. The tile being loaded is processed entirely with its descriptor,
and the change (if legal) applies from the next tile on.

Data path
=========

Level shift and component transform
-----------------------------------

Each lane is first made signed PIX_W bits: unsigned input (SIGNED = 0)
subtracts 2^(PIX_W-1), which is an inversion of the sample MSB; signed input
passes unchanged. Then, per pixel, with R, G, B the shifted lanes 0, 1, 2:

============= ================================ ==============================
mode          lane 0 / lane 1 / lane 2          range
============= ================================ ==============================
RCT           Y = floor((R + 2G + B) / 4),     Y: PIX_W bits signed,
              Cb = B - G, Cr = R - G           Cb, Cr: PIX_W + 1 bits
bypass        R / G / B                        PIX_W bits
GRAY          lane 0 of the input / 0 / 0      PIX_W bits
============= ================================ ==============================

This is the reversible component transform of JPEG 2000 Part 1 (ISO/IEC
15444-1, annex G); its inverse is G = Y - floor((Cb + Cr) / 4), R = Cr + G,
B = Cb + G. Every lane enters level 1 as IN_W = PIX_W + 1 bits, is sign
extended to COEF_W in tile memory, and keeps COEF_W from there on. In
grayscale the ingest writes zeros to lanes 1 and 2 so that their engines
see defined data.

Lifting
-------

The reversible 5/3 filter of JPEG 2000 Part 1 (ISO/IEC 15444-1, annex F,
the reversible filter of the forward wavelet transformation), on a line
x[0..N-1] of even length N >= 4 starting at an even coordinate:

::

   predict  H[n] = x[2n+1] - floor((x[2n] + x[2n+2]) / 2)      n = 0 .. N/2-1
   update   L[n] = x[2n]   + floor((H[n-1] + H[n] + 2) / 4)    n = 0 .. N/2-1

   whole-sample symmetric extension:  x[N] = x[N-2],  H[-1] = H[0]

so H[N/2-1] = x[N-1] - x[N-2] and L[0] = x[0] + floor((2 H[0] + 2) / 4).
Floors are arithmetic right shifts of two's-complement sums one bit wider
than their operands. The inverse (used by the model) is
x[2n] = L[n] - floor((H[n-1] + H[n] + 2) / 4), then
x[2n+1] = H[n] + floor((x[2n] + x[2n+2]) / 2).

Worked example, N = 4, x = (10, 3, -4, 7):

::

   H[0] = 3 - floor((10 + -4) / 2) = 3 - 3  = 0
   H[1] = 7 - (-4)                          = 11
   L[0] = 10 + floor((0 + 0 + 2) / 4)       = 10
   L[1] = -4 + floor((0 + 11 + 2) / 4)      = -1

A 2-D level is a column pass (every column of the level array is a line)
followed by a row pass (every row is a line). The column pass leaves L[n]
in row 2n and H[n] in row 2n+1 of each column (interleaved, in place). The
row pass on an even (vertically low) row gives LL in column 2n and HL in
column 2n+1; on an odd (vertically high) row it gives LH and HH. Level k+1
works on the LL band of level k. Subbands follow JPEG 2000 naming: HL is
horizontally high pass, vertically low pass.

Columns first is the order of JPEG 2000 Part 1, annex F (the 2D_SD
procedure: VER_SD, then HOR_SD), and the only forward order that its
normative inverse (2D_SR: HOR_SR, then VER_SR, rows first) undoes exactly.
The integer lifting steps do not commute, so the order is part of
bit-exactness: a tile transformed rows first is rebuilt by a standard
decoder with samples off. The requirements' "rows are processed first,
then columns" is the order of that inverse; bit-exactness to Part 1, the
first requirement, decides the forward order. Smallest example, an 8 x 8
GRAY tile at one level with sample (0, 0) = 2 and every other sample 0:
the column pass gives L = 2 in row 0 and H = -1 in row 1 of column 0; the
row pass then gives LL(0,0) = 2, HL(0,0) = -1, LH(0,0) = 0, HH(0,0) = 1,
and every other coefficient 0.

Coefficient width
-----------------

Let M be a bound on the input magnitude of a 1-D pass. From the equations,
H = x[2n+1] - (x[2n]+x[2n+2])/2 + e with e in [0, 1/2], so
``|H| <= 2M``; and L = 3/4 x[2n] + 1/4 (x[2n-1] + x[2n+1]) - 1/8 (x[2n-2]
+ x[2n+2]) + r with r in [-1/4, 3/4], so ``|L| <= 1.5 M + 0.75``. The
symmetric extension folds taps and never raises the L1 norm. Per 2-D
level with input bound M_k:

============ ======================== ========================
value        bound                    note
============ ======================== ========================
column L     1.5 M_k + 0.75
column H     2 M_k                    intermediate, in memory
LL           2.25 M_k + 1.875         input of level k+1
HL           3 M_k + 1.5              row H of a column-L row
LH           3 M_k + 0.75             row L of a column-H row
HH           4 M_k                    the largest
============ ======================== ========================

The input of level 1 is bounded by M_1 = 2^PIX_W - 1 (Cb and Cr; Y and the
bypassed lanes stay within 2^(PIX_W-1)), and M_(k+1) <= 2.25 M_k + 1.875,
so M_k + 1.5 <= 2.25^(k-1) (M_1 + 1.5). The largest value anywhere is HH of
the last level:

::

   COEF_BOUND = 9^(L-1) (2^(PIX_W+2) + 2) / 4^(L-1) - 6     (integer division)
   COEF_W     = clog2(COEF_BOUND + 1) + 1                   (sign bit)

evaluated at L = LEVELS_MAX. Fewer levels need less, so COEF_W covers every
legal setting.

====== ========== ============ ======
PIX_W  LEVELS_MAX COEF_BOUND   COEF_W
====== ========== ============ ======
8      1          1,020        11
8      3          5,188        14
12     1          16,380       15
12     3          82,948       18
12     4          186,640      19
====== ========== ============ ======

At PIX_W = 12 and three levels a memory word holds 2 x 18 = 36 bits,
which fits the 39-bit word of the ASAP7 2048 x 39 SRAM macro. Inside the
engine the predict sum is COEF_W + 1 bits and the update sum COEF_W + 2
bits; the results are computed one bit wider than COEF_W and a bound
checker asserts that the dropped bit is a copy of the sign bit, so nothing
wraps at any legal setting.

Tile memory
===========

One single-port SRAM per lane: MEM_DEPTH words of WORD_W bits, one access
per clock, no write mask. Word address = physical row x (MAX_TILE / 2) +
physical word column, that is ``{row[ROW_W-1:0], wcol[WCOL_W-1:0]}``. A
word holds two horizontally adjacent samples, the even column in bits
``[COEF_W-1:0]``.

Each lane's memory is an instance of ``arbor_sram_sp``, the single-port
RAM wrapper that the arbor blocks share (``rtl/common``). Simulation uses
its behavioral array by default. The layout build defines ``ARBOR_ASAP7``:
the wrapper then instantiates the ASAP7 fakeram7_2048x39 macro (2048 words
of 39 bits; the WORD_W low bits are used and the rest written as zero) and
fails to elaborate for a shape the macro cannot hold. Simulation of that
build uses the project's own model of the macro
(``rtl/common/asap7/fakeram7_2048x39.v``), written from the macro's Liberty
and LEF views.

What the design relies on, and what it must not:

============================================ ==============================
macro behaviour                              use by the design
============================================ ==============================
a read (chip enable high, write enable low)  relied on: mem_rdata is used
at edge t returns the word in cycle t+1      in cycle t+1 only, and is
                                             registered there before any
                                             logic
read data in the cycle after a write         undefined: never used
read data in the cycle after a cycle with    undefined: never used
chip enable low
============================================ ==============================

The macro model drives X in both undefined cases, so a design that used
such data would carry X (random values under Verilator) into its outputs
and fail its checks against the model; the behavioral array keeps the last
word read, which the design must not rely on either.

Load: pixel (r, c) goes to word (r, c/2); the ingest writes the word when
its odd pixel arrives, all three lanes at the same address.

Level k (k = 1 .. L) works on a dense W_k x H_k array, W_k = W >> (k-1),
H_k = H >> (k-1). Its word (i, p), holding samples (i, 2p) and (i, 2p+1),
lives at physical row ``i << (k-1)`` and physical word column
``p << (k-1)``:

::

   physical word columns (MAX_TILE = 64, W = 64)       0 1 2 3 4 5 6 7 ...
   level 1 words at column p                           0 1 2 3 4 5 6 7
   level 2 words at column 2p                          0 . 1 . 2 . 3 .
   level 3 words at column 4p                          0 . . . 1 . . .
   (rows likewise: level k uses every 2^(k-1)-th physical row)

Port schedule
-------------

A free-running toggle in the sequencer splits the cycles into read slots and
write slots, alternating. The sequencer issues reads only in read slots
and writes only in write slots; a write produced for a read slot waits one
cycle in a one-entry buffer. The SRAM address, data, write enable and chip
enable come from flops, through the top-level ownership mux whose select
is a flop.

Read latency: the port flops hold the address in cycle t, the SRAM returns
the word in cycle t+1, and the sequencer registers it; the even sample goes
to the engines in cycle t+2 and the odd one in t+3. Each read word thus
feeds two samples on consecutive cycles, and one read every second cycle
keeps the engines at one sample per clock.

Column pass, level k (the first pass of a level): columns are taken four
at a time, group g = 0 .. W_k/4-1 being level words 2g and 2g+1 (columns
4g .. 4g+3), rows i = 0 .. H_k-1 top to bottom. Each row step reads word
(i, 2g) then (i, 2g+1) in two read slots; the four samples go to contexts
0, 1, 2, 3 (columns 4g, 4g+1, 4g+2, 4g+3). A column's pair (L[n], H[n])
appears when its row 2n+2 (or its last row) arrives. The pairs of contexts
2h and 2h+1 (h = 0, 1) make two words, both written back in place: the L
word {L of 4g+2h+1, L of 4g+2h} to level word (2n, 2g+h) and the H word to
(2n+1, 2g+h), which the pass has already read. Per two rows: four reads
and four writes in eight cycles, 100 % of the port. The column pass makes
no beat.

::

   pair row 2n+2 of group g, its first word read in cycle t (a read slot):
   t, t+2            reads of words (2n+2, 2g), (2n+2, 2g+1)
   t+6, t+7          pairs of contexts 0 and 1 (the first is held)
   t+8, t+9          pairs of contexts 2 and 3
   t+9, t+11         writes of words (2n, 2g) and (2n+1, 2g)
   t+13, t+15        writes of words (2n, 2g+1) and (2n+1, 2g+1)

The two words of a context pair are complete in a write-slot cycle, so both
wait in the write queue, which sends one word in every write slot while it
holds any. Between pair rows eight cycles apart it holds at most three
words. The last two rows of a group, H_k-2 and H_k-1, are both pair rows,
read four cycles apart: their eight words are complete by t+13, when only
three of them have left (write slots t+9, t+11, t+13), so the queue holds
up to five: COL_WQ_DEPTH = 5 words. The next group's first pair row (its
row 2) is read twelve cycles after the last row, so the queue empties in
time, and the port schedule stays at four reads and four writes in eight
cycles with no gap.

Row pass, level k (the second pass): rows i = 0 .. H_k-1 in order, words
p = 0 .. W_k/2-1 of each row in order, one context. The engine returns
(L[n], H[n]) when sample 2n+2 (or, for the last pair, sample W_k-1)
arrives. On an even row i = 2m the pair is (LL(m, n), HL(m, n)), on an odd
row i = 2m+1 it is (LH(m, n), HH(m, n)). HL, LH and HH are final and go to
the output. Below the last level, LL(m, n) of an even n is held, and with
LL(m, n+1) forms one word (LL(m, n) in the low half) that is written in a
write slot to level word (2m, n), which the pass has already read and
which is exactly level k+1's word (m, n/2). At the last level the LL
samples go to the output too and nothing is written. Per row: W_k/2 reads
in W_k cycles, and on an even row below the last level W_k/4 writes.

::

   cycle    0   1   2   3   4   5   6   7   8   9  10  11  12  13  14  15
   slot     R   W   R   W   R   W   R   W   R   W   R   W   R   W   R   W
   access   r0  .   r1  .   r2  .   r3  .   r0' .   r1' w0  r2' .   r3' w1
   pair     .   .   .   .   .   .   .   .   p0  .   p1  .   p2  p3  .   .

(Row 2m below the last level, W_k = 8. r_p: read word p, r_p' of row
2m+1; p_n: pair n at the engine outputs; w_0 = {LL(m,1), LL(m,0)} to word
(2m, 0), w_1 = {LL(m,3), LL(m,2)} to word (2m, 2).) Word 1 read in cycle 2
feeds sample 2 in cycle 4 and the engine returns pair 0 in cycle 8. A pair
completed by an even sample is presented in a read-slot cycle and its
write takes the next write slot; the last pair of a row, completed by the
odd sample of the last word, is presented in a write-slot cycle and its
write waits one cycle in a one-entry buffer. The next row is odd and
writes nothing, so the buffer is free again in time.

Barriers: a pass starts only after the last write of the previous pass has
been performed, so no read sees a stale word. The smallest array is 4 x 4,
so a column group always exists.

The first pass after LOAD is COL(1), so the ingest's last write is
performed before the sequencer's first read. Pass order over a tile:
COL(1), ROW(1), COL(2), ROW(2), .., COL(L), ROW(L).

Ownership: the ingest drives the memory port during LOAD, the sequencer
during the passes; ``seq_mem_own`` (a flop) selects. A checker asserts
that neither drives chip enable while the other owns the port.

Lifting engine
==============

``arbor_dwt_lift`` takes one sample per clock, with its context (0 in a row
pass, 0 to 3 in a column pass) and first/last-of-line flags, and returns
(lo, hi) = (L[n], H[n]) with the same context exactly LIFT_LAT = 4 cycles
after the triggering sample (sample 2n+2, or sample N-1 for the last pair).
Other samples produce no output. Per context it keeps the previous even
sample, the previous odd sample and the previous H; a first-of-line sample
resets its context. Samples of one context may arrive on consecutive
cycles (row pass): the engine uses its own H two samples later. Bubbles
(cycles without a sample) are allowed anywhere. At most one carry-propagate
adder per pipeline stage:

::

   cycle t     sample in; per-context state read; predict sum e0 + e2
   t+1         H = o - (sum >>> 1)
   t+2         update sum h_prev + H + 2
   t+3         L = e + (sum >>> 2);   lo, hi registered, valid at t+4

Output stream
=============

Beat format
-----------

One beat carries the coefficients of one subband position for every active
lane.

============ ================================================================
field        value
============ ================================================================
coef_data    lane i = component i: Y, Cb, Cr with RCT; R, G, B bypassed;
             lane 0 only in GRAY. A lane whose mask bit is 0 is zero.
coef_lanes   3'b111, or 3'b001 in GRAY, or 3'b000 on an abort marker
coef_level   1 .. L (0 on a marker)
coef_band    LL 0, HL 1, LH 2, HH 3 (0 on a marker)
coef_row     row n inside the subband (0 on a marker)
coef_col     column j inside the subband (0 on a marker)
coef_last    1 on the final beat of a tile, and on an abort marker
coef_abort   1 on an abort marker only
============ ================================================================

Emission order
--------------

Beats leave in the order the row passes produce them: level 1 first,
then level 2, and so on. Inside the row pass of level k (array W_k x H_k,
L levels in the tile):

::

   for i in 0 .. H_k - 1:                   level row
     m = i >> 1                             subband row
     for n in 0 .. W_k/2 - 1:               subband column
       if i is even:  [LL(m, n) if k == L],  HL(m, n)
       if i is odd:   LH(m, n),              HH(m, n)

For example, a 16 x 16 tile at two levels starts with level 1: HL(0,0),
HL(0,1), .., HL(0,7), LH(0,0), HH(0,0), LH(0,1), HH(0,1), .., HH(0,7),
HL(1,0), ... and its level 2 starts LL(0,0), HL(0,0), LL(0,1), HL(0,1),
LL(0,2), HL(0,2), LL(0,3), HL(0,3), LH(0,0), HH(0,0), ...
The final beat of a tile is HH(H_L/2 - 1, W_L/2 - 1) of level L, with
coef_last. A tile of W x H pixels sends exactly W x H beats.

Abort marker
------------

A marker is a beat with coef_abort = 1, coef_last = 1, lane mask zero and
all other fields zero. A tile discarded during LOAD has the marker as its
only beat, after every beat of the tile before. An ABORT during the passes
lets every beat already in flight leave, then ends the partial tile with
the marker.

Flow control and credits
------------------------

Backpressure never stalls a pipeline mid-flight: the path from SRAM to FIFO
has no enable. A beat passes three registers of the output unit:

::

   seq_beat_* ──► input register ──► FIFO ──────────────► output register ──► coef_*
   lift_lo/hi     (two slots:        OUT_FIFO_DEPTH = 32   (one beat; every
                  lo, hi beat)       beats, 2 writes and   coef_* port is one
                                     1 read per clock      of its flops)

The input register takes the lo and hi beat of one engine output (or one
marker) and writes them to the FIFO in the next cycle. The output register
holds the beat on the port: coef_valid is its valid flop. It is loaded
from the FIFO head in every cycle in which the FIFO holds a beat and the
register is empty or its beat transfers (coef_valid and coef_ready high),
and at no other time. So:

- the register refills in the cycle it is emptied: with coef_ready high,
  one beat leaves per clock for as long as the FIFO holds beats, and after
  a stall the next beat is on the port in the cycle after the first
  transfer, with no bubble;
- once coef_valid is high, it and the payload stay unchanged until the
  transfer (the valid/ready rule);
- a beat whose tags are presented in cycle t is in the input register in
  cycle t+1, in the FIFO in t+2 and on the port in t+3 at the earliest.

The sequencer hands out credits, one per beat the output unit may hold.
The credit pool is OUT_CREDITS = 32 credits, shared by the FIFO
(OUT_FIFO_DEPTH = 32 entries) and the output register (one beat). A beat
owns one credit from the cycle in which the read that creates it (or the
marker) is issued until it transfers on the port; it keeps that credit in
the engines, the input register, the FIFO and the output register alike.
The unit returns the credit with out_pop, in the cycle after the transfer.
The sequencer's count C of free credits is OUT_CREDITS after reset and, at
every rising edge,

::

   C' = C + out_pop - take

   take = beats created by the read issued in this cycle:
            0 in a column pass, and for word 0 of a row in a row pass;
            in a row pass, for word p > 0: B for p < W_k/2 - 1 and 2B for
            the last word (it completes two pairs), where B, the beats of
            one pair, is 1 on an even row below the last level (HL; LL is
            written back) and 2 otherwise; so 0, 1, 2 or 4
          1 for a marker, 0 in a cycle that issues neither

A read that creates beats is issued only when the registered flag "C of
the previous cycle >= BEATS_PER_READ_MAX = 4" is set (reads are decided
only in write slots and nothing is reserved in the read slot before, so C
can only have grown since); a marker only when "C of the previous cycle >=
1". Hence at every edge

::

   C + reserved beats not yet in the input register + input register beats
     + FIFO count + output register (0 or 1) + out_pop  =  OUT_CREDITS

So the output unit never holds more than 32 beats. The register is empty
while the FIFO holds a beat only in the cycle after a write to an empty
FIFO (two beats at most then); otherwise it holds one of the 32, so the
FIFO itself holds at most 31 beats and is never written when full. (The
32nd entry keeps the FIFO pointers plain binary counters that wrap by
themselves: a 31-entry ring would put a compare and a second adder in the
pointer update.) coef_ready low for any length, whole rows included, loses
nothing, and with coef_ready low the output unit fills to 32 beats: 31 in
the FIFO and one in the output register. The credit loop (read issue to
out_pop) is shorter than 32 beats at one beat per clock, so a consumer
taking one beat per clock never throttles the passes.

Errors
======

============================ ===============================================
event                        response
============================ ===============================================
pix_last before pixel W x H  tile discarded at that pixel, SHORT_ERR,
                             marker; the next pixel starts a new tile
pixel W x H without pix_last tile discarded, LONG_ERR, marker; pixels are
                             taken and dropped through the next pix_last
                             (DISCARD); then a new tile
ABORT during LOAD            tile discarded, marker; if pixels of the tile
                             remain they are dropped through pix_last
ABORT during ROW, COL, DRAIN reads stop, beats in flight leave, marker
unmapped APB address         PSLVERR, read data zero, no side effect
START while BUSY             ignored, START_ERR
illegal set at START or      rejected whole, old set stays, CFG_ERR
boundary
coef_ready low               the block stalls, nothing lost
reset at any time            idle with reset values on the next clock
                             after release
============================ ===============================================

Pixels dropped in DISCARD set no sticky bit: a tile aborted in LOAD whose
pixels then end early or run long sets neither SHORT_ERR nor LONG_ERR.
A source that stops inside a tile holds the block in LOAD, or after a
LONG error or an ABORT in DISCARD, until its pixels resume; ABORT and
ENABLE 0 do not end that wait, only rst_n does.

After a discard or abort the block passes through a boundary (a pending
UPDATE applies there) and, if enabled, loads the next tile.

Tile FSM
========

The sequencer's tile FSM, one state per STATUS.PHASE code:

::

   IDLE ──START──► BOUND ──► LOAD ──► COL(1) ─► DRAIN ─► ROW(1) ─► DRAIN ─► COL(2) ... ROW(L) ─► DRAIN ─┐
    ▲                ▲  │      │                                                                    │
    └──── !ENABLE ───┘  │      └── error / ABORT ──► MARK ──► (DISCARD) ──► BOUND                   │
                     ▲  │                              ▲                                            │
                     │  └──────── ENABLE ──────────────┼────────────────────────────────────────────┘
                     └─────────────────────────────────┘     ABORT in ROW / COL / DRAIN ─► DRAIN ─► MARK

================ =================================== =======================
state            leaves when                         to
================ =================================== =======================
IDLE             START                               BOUND (validation)
BOUND            set applied or rejected, or no      LOAD if the active
                 change pending                      ENABLE, else IDLE
LOAD             ing_load_done                       COL, level 1
LOAD             ing_short_err                       MARK
LOAD             ing_long_err, ing_abort_taken       MARK, then DISCARD if
                                                     pixels remain
DISCARD          ing_discard_done                    BOUND
ROW(k), COL(k)   last read of the pass issued        DRAIN
DRAIN            last write performed, pipeline      ROW(k) after COL(k),
                 empty                               COL(k+1) after ROW(k),
                                                     BOUND after ROW(L)
ROW, COL, DRAIN  ABORT                               DRAIN (flush), then
                                                     MARK
MARK             marker written (credit available)   DISCARD or BOUND
================ =================================== =======================

A rejected START returns to IDLE. An ABORT in the cycle of ing_load_done
drops the loaded tile: MARK instead of the first column pass. Only START
leaves IDLE.

Cycle budget
============

For a 64 x 64 tile at three levels, one clock per pixel and one sample per
clock per lane in every pass:

=============================== ============= =============================
phase                           cycles        measured by
=============================== ============= =============================
load                            4,096         ``make test``, budget test
level 1 columns + rows          4,096 + 4,096 (passes, not measured apart)
level 2                         1,024 + 1,024
level 3                         256 + 256
barriers, pipeline fill, drain  under 250     design aim
last pixel to final beat        <= 12,000     ``make test``, budget test
final beat to pix_ready, with   <= 16         ``make test``, budget test
a configuration change
cycles a change adds between    <= 16         ``make test``, budget test
two tiles
=============================== ============= =============================

That is about 16,100 cycles a tile, 100 megapixels per second at 400 MHz.
The tests print the measured figures beside these targets.

Pipelining rules for 400 MHz
============================

At the ASAP7 slow corner a 32-bit add takes about 1.1 ns of the 2.5 ns
cycle, so:

- at most one carry-propagate adder or one magnitude compare per stage;
- SRAM address, data, write enable and chip enable from flops (through the
  flop-selected ownership mux); SRAM read data registered before any logic;
- APB address decode, read data and error response registered at the end
  of the setup phase;
- every output port from a flop (``apb_pready`` is a constant);
- no combinational path from any input port to any output port (coef_ready
  reaches only flops of the output unit, so not pix_ready either);
- credit checks compare registered counts.

Unit interfaces
===============

Widths refer to ``rtl/arbor_dwt/arbor_dwt_defs.vh``. Every unit has ``clk`` and
``rst_n`` and the parameters PIX_W, MAX_TILE, LEVELS_MAX. "Pulse" means high
for one cycle. All unit outputs are flops unless marked *comb*.

arbor_dwt_regs
--------------

=================== === =========== ===========================================
port                dir width       meaning
=================== === =========== ===========================================
apb_psel ..         in  --          APB slave inputs as at the top level
apb_prdata,         out --          APB slave outputs as at the top level:
apb_pready,                         apb_prdata and apb_pslverr flops,
apb_pslverr                         apb_pready the constant 1
regs_shd_enable     out 1           shadow ENABLE
regs_shd_signed     out 1           shadow SIGNED
regs_shd_rct        out 1           shadow RCT
regs_shd_gray       out 1           shadow GRAY
regs_shd_levels     out 4           shadow LEVELS
regs_shd_width      out 16          shadow WIDTH
regs_shd_height     out 16          shadow HEIGHT
regs_start          out 1           pulse: START, only when seq_busy was low
regs_abort          out 1           pulse: ABORT
regs_pending        out 1           UPDATE pending
seq_pending_clr     in  1           pulse: a boundary consumed PENDING
seq_busy            in  1           STATUS.BUSY
seq_phase           in  3           STATUS.PHASE
seq_level           in  LEVEL_W     STATUS.LEVEL
cfg_act_enable ..   in  --          active set for ACT_CFG, ACT_SIZE (cfg
                                    outputs below)
cfg_reject          in  1           pulse: set rejected (CFG_ERR)
ing_short_err       in  1           pulse: SHORT_ERR
ing_long_err        in  1           pulse: LONG_ERR
out_tile_done       in  1           pulse: TILE_DONE, TILE_CNT + 1
out_abort_done      in  1           pulse: ABORT_DONE, ABORT_CNT + 1
irq                 out 1           interrupt
=================== === =========== ===========================================

START while seq_busy is high sets START_ERR and is not forwarded. A forwarded
START clears PENDING in its own write; an UPDATE in the same write sets it
again.

arbor_dwt_cfg
-------------

=================== === =========== ===========================================
port                dir width       meaning
=================== === =========== ===========================================
regs_shd_*          in  --          shadow set
seq_cfg_req         in  1           pulse: validate the shadow set now
cfg_done            out 1           pulse, CFG_LAT cycles after seq_cfg_req
cfg_reject          out 1           pulse with cfg_done: the set was illegal
cfg_act_enable      out 1           active ENABLE
cfg_act_signed      out 1           active SIGNED
cfg_act_rct         out 1           active RCT
cfg_act_gray        out 1           active GRAY
cfg_act_levels      out LEVEL_W     active LEVELS
cfg_act_log2w       out LOG2W_W     log2 of the active width
cfg_act_log2h       out LOG2W_W     log2 of the active height
=================== === =========== ===========================================

The shadow set is sampled in the cycle of seq_cfg_req. The active set
changes in the cycle cfg_done rises (when legal) and at no other time.

arbor_dwt_ingest
----------------

=================== === =========== ===========================================
port                dir width       meaning
=================== === =========== ===========================================
pix_valid, pix_data in  --          pixel stream
pix_last
pix_ready           out 1           flop
seq_ing_start       in  1           pulse: load a tile with the descriptor
seq_ing_abort       in  1           pulse: ABORT in LOAD
seq_desc_log2w      in  LOG2W_W     descriptor, stable from seq_ing_start
seq_desc_log2h      in  LOG2W_W     until the tile ends
seq_desc_signed     in  1
seq_desc_rct        in  1
seq_desc_gray       in  1
ing_load_done       out 1           pulse: all words of the tile written; the
                                    ingest drives no access from this cycle
ing_short_err       out 1           pulse: SHORT error
ing_long_err        out 1           pulse: LONG error, DISCARD begins
ing_abort_taken     out 1           pulse: seq_ing_abort dropped a tile
ing_discard_done    out 1           pulse: DISCARD ended (pix_last taken), or
                                    no pixel was left to drop
ing_mem_ce          out 1           memory chip enable
ing_mem_we          out 1           memory write enable
ing_mem_addr        out MEM_ADDR_W  word address
ing_mem_wdata       out 3 x WORD_W  lane i at ``[i*WORD_W +: WORD_W]``
=================== === =========== ===========================================

pix_ready is high from the cycle after seq_ing_start until the tile's last
pixel transfers, and during DISCARD. On an error the remaining load writes
of the tile are dropped. seq_ing_abort with no pixel of the tile accepted
yet is ignored; with pixels accepted and the final one not yet, it takes
the pixel of that cycle too and enters DISCARD (ending at once if that
pixel had pix_last); after the final pixel but before ing_load_done it
drops the tile's remaining writes. An ABORT in the very cycle of the
tile's first pixel finds no pixel accepted yet: it is ignored and that
pixel starts the tile. Each taken abort answers
ing_abort_taken once, together with ing_discard_done when no pixel is
left to drop; exactly one of ing_load_done, ing_short_err,
ing_long_err and ing_abort_taken ends each started tile.

arbor_dwt_seq
-------------

=================== === =========== ===========================================
port                dir width       meaning
=================== === =========== ===========================================
regs_start          in  1           START (from IDLE)
regs_abort          in  1           ABORT
regs_pending        in  1           UPDATE pending
seq_pending_clr     out 1           pulse: a boundary consumed PENDING
seq_busy            out 1           phase is not IDLE
seq_phase           out 3           phase code
seq_level           out LEVEL_W     level of the pass in progress, else 0
seq_cfg_req         out 1           pulse to cfg
cfg_done,           in  1           cfg answer
cfg_reject
cfg_act_*           in  --          active set
seq_ing_start       out 1           pulse to ingest
seq_ing_abort       out 1           *comb* regs_abort in LOAD, but not in a
                                    cycle with an ingest end event
seq_desc_*          out --          tile descriptor (log2w, log2h, signed,
                                    rct, gray)
ing_*               in  --          ingest events
seq_mem_own         out 1           1: the sequencer owns the memory port
seq_mem_ce          out 1           memory chip enable
seq_mem_we          out 1           memory write enable
seq_mem_addr        out MEM_ADDR_W  word address
seq_mem_wdata       out 3 x WORD_W  write data
mem_rdata           in  3 x WORD_W  SRAM read data (unregistered)
seq_lift_valid      out 1           sample valid, to all three engines
seq_lift_ctx        out 2           context
seq_lift_first      out 1           first sample of a line
seq_lift_last       out 1           last sample of a line
seq_lift_data       out 3 x COEF_W  *comb* sample per lane: a half of the read
                                    register, selected by a flop
lift_lo, lift_hi    in  3 x COEF_W  engine outputs, lane i at
                                    ``[i*COEF_W +: COEF_W]``
seq_beat_lo_valid   out 1           *comb* lift_lo of this cycle is a beat
seq_beat_hi_valid   out 1           *comb* lift_hi of this cycle is a beat
seq_beat_band_lo    out 2           *comb* band of the lo beat
seq_beat_band_hi    out 2           *comb* band of the hi beat
seq_beat_level      out LEVEL_W     *comb* level of both beats
seq_beat_row        out POS_W       *comb* subband row of both beats
seq_beat_col        out POS_W       *comb* subband column of both beats
seq_beat_last       out 1           *comb* the hi beat is the tile's final beat
seq_beat_lanes      out 3           lane mask of the tile
seq_mark            out 1           pulse: write an abort marker
out_pop             in  1           pulse: a beat transferred on the port in
                                    the cycle before (one credit back)
=================== === =========== ===========================================

The seq_beat_* tags are decoded from the sequencer's own tag pipeline, in
the cycle the engines present the matching outputs; the engines' valid and
context outputs are only checked against them.

arbor_dwt_lift
--------------

=================== === =========== ===========================================
port                dir width       meaning
=================== === =========== ===========================================
seq_lift_valid      in  1           sample valid
seq_lift_ctx        in  2           context
seq_lift_first      in  1           first sample of a line (resets context)
seq_lift_last       in  1           last sample of a line
seq_lift_data       in  COEF_W      sample
lift_valid          out 1           output pair valid, LIFT_LAT after trigger
lift_ctx            out 2           context of the pair
lift_lo             out COEF_W      L[n]
lift_hi             out COEF_W      H[n]
=================== === =========== ===========================================

arbor_dwt_out
-------------

=================== === =========== ===========================================
port                dir width       meaning
=================== === =========== ===========================================
seq_beat_*          in  --          beat tags (see arbor_dwt_seq)
seq_mark            in  1           write an abort marker
lift_lo, lift_hi    in  3 x COEF_W  engine outputs
coef_*              --  --          output stream as at the top level, every
                                    port a flop of the output register
out_pop             out 1           pulse in the cycle after a transfer on
                                    the port: one credit back
out_tile_done       out 1           pulse with out_pop: the beat was a final
                                    beat (not a marker)
out_abort_done      out 1           pulse with out_pop: the beat was a marker
=================== === =========== ===========================================

When both beats of a cycle are valid the lo beat is written first.
seq_mark never coincides with a beat. Timing, for tags presented in cycle
t (see `Flow control and credits`_):

::

   cycle            t         t+1          t+2          t+3         t+4
   seq_beat_*       lo, hi
   input register             lo, hi
   FIFO                                    lo, hi       hi
   output register                                      lo          hi
   coef_valid                                           1           1
   coef_ready                                           1           1
   out_pop                                                          1 (lo)

The output register is loaded at a rising edge on which the FIFO holds a
beat and the register is empty or transfers its beat; coef_valid falls only
after a transfer with the FIFO empty.

arbor_sram_sp
-------------

Parameters ADDR_W, DATA_W. Ports ``clk``, ``mem_ce``, ``mem_we``,
``mem_addr``, ``mem_wdata``, ``mem_rdata``. On a rising edge with mem_ce:
write when mem_we, else read. mem_rdata is valid in the cycle after a read
and is used only then (after a write, or after a cycle with mem_ce low, it
is undefined; see `Tile memory`_). The default model is behavioral; with
``ARBOR_ASAP7`` defined the wrapper maps to the ASAP7 fakeram7_2048x39
macro and fails to build for a shape the macro cannot hold.

Checkers
========

==================== =======================================================
checker              asserts
==================== =======================================================
arbor_hs_chk         generic: valid held and payload stable until ready
                     (bound for the pixel and the coefficient stream)
arbor_dwt_apb_chk    APB: PENABLE only in an access phase after a setup
                     phase, address and write data stable in it; PSLVERR
                     exactly on an unmapped address; read data zero outside
                     the access phase of a read; ID and VERSION read their
                     constants; START forwarded only from idle; sticky bits
                     set only by their events, cleared only by a write of 1
arbor_dwt_cfg_chk    the active set stays legal and changes only when a
                     validation accepts; done CFG_LAT after a request
arbor_dwt_lift_chk   no adder result truncated (no wrap); outputs only
                     LIFT_LAT after a triggering sample, with its context
arbor_dwt_ingest_chk pixel handshake; no write while idle; one end event
                     per tile
arbor_dwt_seq_chk    FSM in a legal state; credits never above the credit
                     pool OUT_CREDITS; marker never with a beat; reads and
                     writes in their slots; no pass starts with a write
                     pending; the write queue never overflows
arbor_dwt_out_chk    FIFO never written when full nor read when empty;
                     coefficient handshake; beats leave in order with their
                     data (reference queue); output register: valid and
                     payload held until the transfer, loaded only when
                     empty or transferring, refilled in the cycle it is
                     emptied while the FIFO holds a beat (no bubble), its
                     beat counted against the credit pool
arbor_dwt_mem_chk    one owner drives the memory port; engine outputs agree
                     with the sequencer's tags; credits conserved (free
                     credits, reserved beats, input register, FIFO count,
                     output register and returns add up to OUT_CREDITS)
arbor_dwt_port_chk   per pass, from STATUS.PHASE and LEVEL and the
                     descriptor: every access inside the level array; no
                     word read twice or after it was written, none written
                     before it was read or twice; row-pass writes only to
                     words of the next level; a finished pass made
                     W_k x H_k / 2 reads and W_k x H_k / 2 (column pass),
                     W_k x H_k / 8 (row pass below the last level) or no
                     writes, so no write is pending when the next pass
                     starts; column-pass writes are the L and H words of the
                     engines' pairs (reference queue), in order, at the
                     addresses of `Tile memory`_, with at most COL_WQ_DEPTH
                     complete words waiting for the port
                     (in ``arbor_dwt_mem_chk.sv``, bound to the top level)
==================== =======================================================

Each checker file in ``rtl/arbor_dwt/chk`` ends with the ``bind`` statement that
attaches it to its unit, so a unit test compiles a unit with its own
checker and the top-level build compiles them all (``rtl/arbor_dwt/arbor_dwt_chk.f``).
Lint and simulation use them; the synthesized design does not contain them.

Coverage
========

``make coverage`` rebuilds every unit and top-level model with Verilator's
``--coverage-line --coverage-user`` (``ARBOR_COVERAGE=1``, separate build
folders), runs the unit and top-level tests, merges each run's data with
``verilator_coverage`` and runs ``tests/arbor_dwt/cover/report.py``. It counts the
line points (statement blocks, case items) and branch points (if/else and
``?:`` arms) of the design sources in ``rtl/arbor_dwt/arbor_dwt.f``; checkers and
testbench are not counted. A point is covered when any run of any build
reaches it in any instance.

The target fails below 90 % of lines or of branches, when a cover property
of ``rtl/arbor_dwt/chk/arbor_dwt_cover.sv`` is never hit, when a run leaves no data
file, when a file does not parse, or when an exclusion matches nothing or
an excluded point is hit. Exclusions, each with its reason, are in
``tests/arbor_dwt/cover/exclusions.txt``.

The cover points are the test plan:

=========================== =================================================
group                       cover points
=========================== =================================================
phases                      every PHASE reached; a column pass at LEVELS_MAX
ABORT                       in LOAD, on and after the last pixel, in the
                            cycle of ing_load_done, in ROW, COL, DRAIN,
                            after the last read; in the cycle of a column
                            pass's last read; in DRAIN with column-pass
                            words queued; ignored in IDLE, before the
                            first pixel and in DISCARD
errors                      SHORT, LONG, DISCARD ended, START while busy,
                            unmapped and unaligned APB, reset in LOAD and in
                            the passes
configuration               size or level change at a boundary; rejected at a
                            boundary and at START; ENABLE cleared; START with
                            UPDATE; UPDATE as a boundary consumes PENDING;
                            shadow write and UPDATE on the last pixel
flow control                coef_ready low for 64 cycles or more with a beat
                            waiting; every credit held in the output unit
                            (FIFO 31 beats and the output register); a read
                            waiting for credits; the column-pass write queue
                            at its peak of COL_WQ_DEPTH = 5 words
tiles                       RCT, bypass, GRAY, signed; 8 x 8 at two levels;
                            64 x 64 at LEVELS_MAX; non-square; 12-bit full
                            scale at three levels
=========================== =================================================
