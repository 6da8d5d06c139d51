===========================================
arbor_idwt: inverse 5/3 engine, release 1
===========================================

.. contents::
   :local:
   :depth: 1

Overview
========

arbor_idwt is the decode-side companion of arbor-dwt, an APB peripheral of
its own. Software decodes tier-2 and tier-1 and dequantizes, then streams
the coefficients of a tile in, in arbor-dwt's beat format and in any order.
The block writes each beat straight to its place in tile memory, runs the
inverse reversible 2-D 5/3 transform from level L down to 2 in place, runs
level 1 line by line (the row pass over tile memory, the column pass fused
behind it in the vertical unit), and streams the pixels out in raster order
through the inverse RCT (or bypass, or grayscale), the inverse DC level
shift and a clamp to the PIX_W range. arbor-dwt's coefficient port connects
straight to this block's input.

::

   APB ──► ireg ──shadow set──► cfg (arbor_dwt_cfg) ──active set──► iseq (tile FSM,
            ▲ status, sticky, irq, counters                    │   descriptor, passes,
            │                                                  │   addresses, port
   coef ──► ild ── beat writes ─────┐   bitmap (1R1W RF)       │   schedule, write
   (3 x COEF_W, lanes,              │    ▲ occupancy           │   queue, credits,
    level, band, row, col,          ▼    │ check/set           │   flush tokens)
    last, abort)      bank[lane][0..1] (six 1-port SRAMs,      │
                       │  ▲  one coefficient per word)         │
               read    ▼  │ write-back (ROW(k), COL(k), k >= 2)│
               pairs  ilift[0..2] (inverse 5/3, 2 contexts)    │
                       │ ROW(1) row pairs (x[2q], x[2q+1])     │
                       ▼                                       │
                     ivl (vertical inverse ◄── pair tags, ─────┤
                       │  of level 1,          flush tokens,   │
                       │  raster order)        marker          │
                       │  ▲ per-column state: vstate[0..2]     │
                       │  │ (one 1R1W RF per lane)             │
                       ▼  raster pixel pairs, marker           │
                     iout ─────────── credits back ───────────►┘
                       │ inverse RCT, level shift, clamp, FIFO
                       ▼
                 pix stream (3 x PIX_W, pix_last, pix_abort)

One clock (``clk``, 400 MHz target) drives everything, APB included. One
active-low asynchronous reset (``rst_n``) returns every control register to
its reset value; it may be asserted at any time and is released
synchronously to ``clk``. Datapath registers, the tile memory and the
bitmap are not reset; no unreset value reaches a valid output or a control
decision (the bitmap is cleared after reset before the first tile). There is
no clock-domain crossing in the block.

Release 1 holds one tile at a time: ``coef_ready`` is low during the
passes.

Parameters
----------

============ ======= ========= =============================================
parameter    default range     meaning
============ ======= ========= =============================================
PIX_W        8       8 to 12   bits per output sample
MAX_TILE     64      8 to 256  largest tile side, a power of two
LEVELS_MAX   3       1 to 6    most decomposition levels;
                               ``MAX_TILE >> LEVELS_MAX`` must be at least 2
============ ======= ========= =============================================

The ASAP7 build maps memories only at MAX_TILE = 64 (see `Tile memory`_ and
`Occupancy bitmap`_); other values build with the behavioural models.

Every other width is derived in ``rtl/arbor_idwt/arbor_idwt_defs.vh``:

============ ====================================== ======= ========
name         value                                  PIX_W=8 PIX_W=12
============ ====================================== ======= ========
COEF_BOUND   9^(L-1) (2^(PIX_W+2) + 2) / 4^(L-1)    5,188   82,948
             - 6, integer division, L = LEVELS_MAX
COEF_W       clog2(COEF_BOUND + 1) + 1              14      18
COEF_BUS_W   3 x COEF_W                             42      54
PIX_BUS_W    3 x PIX_W                              24      36
RCT_W        COEF_W + 2                             16      20
LEVEL_W      clog2(LEVELS_MAX + 1)                  2       2
POS_W        log2(MAX_TILE) - 1                     5       5
LOG2W_W      clog2(log2(MAX_TILE) + 1)              3       3
ROW_W, COL_W log2(MAX_TILE) (physical row, column)  6       6
BANK_ADDR_W  ROW_W + COL_W - 1                      11      11
BANK_DEPTH   MAX_TILE^2 / 2                         2048    2048
RF_ADDR_W    ROW_W                                  6       6
RF_DATA_W    MAX_TILE                               64      64
VL_RF_ADDR_W COL_W (one word per tile column)       6       6
VL_RF_DATA_W 64 (at least 3 x COEF_W for every      64      64
             legal parameter set)
BEAT_CNT_W   2 log2(MAX_TILE) + 1                   13      13
CTX_W        1 (two line contexts)                  1       1
============ ====================================== ======= ========

(Last two columns for MAX_TILE = 64, LEVELS_MAX = 3.)

COEF_W is arbor-dwt's coefficient width, derived by the same formula from
the same parameters: the bound on the largest coefficient (HH of the last
level) that the forward transform can produce from PIX_W-bit pixels, plus a
sign bit (12-bit input at four levels gives 186,640 and 19 bits). So an
arbor-dwt and an arbor_idwt built with the same PIX_W, MAX_TILE and
LEVELS_MAX have identical coefficient ports. Every value of the inverse of
a forward-produced tile is a value of the forward transform, so it fits
COEF_W; other inputs saturate (see `Widths and saturation`_).

Units
=====

============== ===================== ========================================
unit           module                role
============== ===================== ========================================
top            arbor_idwt            wiring and the memory-port ownership
                                     mux only
registers      arbor_idwt_regs       APB slave, register map, commands,
                                     status, sticky bits, interrupt, counters,
                                     PSLVERR on unmapped addresses
configuration  arbor_dwt_cfg         arbor-dwt's unit, instantiated
                                     unchanged: validates the shadow set on
                                     request, holds the active set
load           arbor_idwt_load       coefficient handshake, tag decode,
                                     range, lane-mask, count and duplicate
                                     checks, beat writes, bitmap, discard
sequencer      arbor_idwt_seq        tile FSM, descriptor, passes, addresses,
                                     port schedule, write queue, barriers,
                                     credits, pixel tags
lifting engine arbor_idwt_lift (x3)  streaming inverse 1-D 5/3, two line
                                     contexts, one sample per clock
vertical unit  arbor_idwt_vlift      level-1 column pass (VER_SR) line by
                                     line behind ROW(1), one unit for the
                                     three lanes: per-column state, raster
                                     pixel pairs, flush rows, marker and
                                     mode delay
output         arbor_idwt_out        inverse RCT, level shift, clamp, CLIP,
                                     pixel FIFO, marker, credits
tile memory    arbor_sram_sp (x6)    common single-port RAM wrapper, two
                                     banks per component
bitmap         arbor_rf_1r1w (x1)    common 1R1W register-file wrapper
vertical state arbor_rf_1r1w (x3)    the same wrapper, one per lane: the
                                     vertical unit's per-column state
checkers       rtl/arbor_idwt/chk/   bound SVA: handshakes, port ownership,
                                     FSM legality, credits, no truncation,
                                     state-file hazards
============== ===================== ========================================

Signals carry the prefix of the unit that drives them: ``ireg_``, ``cfg_``
(the reused configuration unit keeps its own port names), ``ild_``,
``iseq_``, ``ilift_``, ``ivl_`` (the vertical unit), ``iout_``. Pipeline
registers carry a stage suffix (``_s0``, ``_s1``, ...); plain state
registers may use ``_q``.

The configuration function is arbor-dwt's exactly: the same shadow set,
the same validation rules, the same latency and the same active-set
outputs. arbor_idwt therefore instantiates ``arbor_dwt_cfg`` with its own
PIX_W, MAX_TILE and LEVELS_MAX and does not copy it; the build puts
``rtl/arbor_dwt/`` on the include path for the unit's own include file.
Its checker, ``arbor_dwt_cfg_chk``, binds to the instance as well.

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
coef_valid     in    1                  beat valid
coef_ready     out   1                  beat ready
coef_data      in    3 x COEF_W         lane i at ``[i*COEF_W +: COEF_W]``,
                                        two's complement
coef_lanes     in    3                  lane mask
coef_level     in    LEVEL_W            level 1 to L
coef_band      in    2                  LL = 0, HL = 1, LH = 2, HH = 3
coef_row       in    POS_W              row inside the subband
coef_col       in    POS_W              column inside the subband
coef_last      in    1                  final beat of a tile
coef_abort     in    1                  abort marker
pix_valid      out   1                  pixel valid
pix_ready      in    1                  pixel ready
pix_data       out   3 x PIX_W          lane i at ``[i*PIX_W +: PIX_W]``:
                                        0 = R, 1 = G, 2 = B
pix_last       out   1                  last pixel of the tile, or marker
pix_abort      out   1                  abort marker
============== ===== ================== =====================================

The coefficient port is arbor-dwt's output port with the directions
reversed, name for name and width for width. Both streams follow the
valid/ready rule: a transfer happens on a rising edge with valid and ready
high; once valid is high it stays high, with the payload unchanged, until
the transfer. The block holds ``pix_*`` to it; the source must hold
``coef_*`` to it. Every output port comes from a flop (``apb_pready`` is a
constant); no input reaches an output combinationally.

Register map
============

APB4, 32-bit data, byte addresses, zero wait states, as arbor-dwt's. The
address is decoded and registered in the setup phase. An address that is
not listed, or not a multiple of 4, is unmapped: the access completes with
``apb_pslverr`` high, read data zero and no side effect. Writes honour
``apb_pstrb`` per byte. Writes to read-only registers are ignored without
error. Reserved bits read as zero.

====== ========== ====== =========================================== ========
offset name       access fields                                      reset
====== ========== ====== =========================================== ========
0x00   ID         RO     [31:0] 0x41494457 ("AIDW")                  const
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
0x20   STICKY     RW1C   [10:0], table below                         0
0x24   IRQ_EN     RW     [10:0] interrupt enable, STICKY layout      0
0x28   TILE_CNT   RO     tiles completed, wraps at 2^32              0
0x2C   ABORT_CNT  RO     pixel abort markers sent, wraps at 2^32     0
0x30   VERSION    RO     [15:8] major = 1, [7:0] minor = 0           0x100
====== ========== ====== =========================================== ========

Reset values of the shadow and the active set: ENABLE 0, SIGNED 0, RCT 1,
GRAY 0, LEVELS = LEVELS_MAX, WIDTH = HEIGHT = MAX_TILE. The shadow set reads
back as written (WIDTH and HEIGHT keep 16 bits, LEVELS 4 bits, so any
written value can be rejected). ACT_SIZE reads ``1 << log2`` of the active
sides. SIGNED selects signed output (no level shift) or unsigned output.

STATUS: BUSY is 1 whenever PHASE is not IDLE, and also in the one cycle
after a forwarded START, before the sequencer has left IDLE, so that a read
issued right after the START write already sees BUSY. PENDING is 1 from an
UPDATE until a boundary or START consumes it. LEVEL is the level of the pass
in progress (ROW, COL, DRAIN), else 0. PHASE codes are the tile FSM states:

===== ======== ================================================
code  phase    meaning
===== ======== ================================================
0     IDLE     not running; only START leaves it
1     BOUND    tile boundary, validation, bitmap clear wait
2     LOAD     taking beats into tile memory
3     DISCARD  the load drops beats through the tile's end
4     ROW      inverse row pass of LEVEL
5     COL      inverse column pass of LEVEL
6     DRAIN    pass barrier or abort flush
7     MARK     writing a pixel abort marker
===== ======== ================================================

STICKY bits are set by events and cleared by writing 1; a set on the same
cycle as a clear wins. An event pulse sets its bit at the rising edge that
ends the pulse; a clear takes effect at the edge of the write's access
phase. ``irq`` is a flop loaded with the next value of ``STICKY & IRQ_EN``,
so it is high in exactly the cycles in which ``STICKY & IRQ_EN`` is not
zero. A discarded tile sets exactly one of bits 4 to 9.

=== ========== ==============================================================
bit name       set when
=== ========== ==============================================================
0   TILE_DONE  the final pixel of a tile (``pix_last``, no abort) transfers
1   ABORT_DONE a pixel abort marker transfers
2   CFG_ERR    an illegal set is rejected at START or at a boundary
3   START_ERR  START is written while BUSY; set at the edge that ends that
               write's access phase, with BUSY as it stands in that cycle
4   DUP_ERR    a position is written twice in one tile
5   TAG_ERR    a tag outside the active set (level, band, row, col)
6   LANE_ERR   a lane mask that does not match the mode
7   SHORT_ERR  coef_last before beat W x H
8   LONG_ERR   beat W x H without coef_last
9   MARK_ERR   an incoming abort marker (coef_abort)
10  CLIP       an output sample was clamped to the PIX_W range, or a
               lifting result saturated to COEF_W
=== ========== ==============================================================

TILE_CNT counts TILE_DONE events and ABORT_CNT counts ABORT_DONE events.

Configuration
=============

Commands
--------

A CMD write pulses the commands whose bits are 1 in the cycle after the
access phase; PENDING rises in that same cycle. START, UPDATE and ABORT may
be written together; START is then taken first.

START
  From IDLE only. Validates the shadow set and, if legal, applies it at
  once; if ENABLE is set the block then takes tiles (BOUND, then LOAD). An
  illegal set is rejected: the active set stays, CFG_ERR is set, the block
  returns to IDLE. START clears PENDING; an UPDATE written with START leaves
  it set, for the tile boundary after the first tile (START's own
  validation does not consume it). START while BUSY is ignored and sets
  START_ERR.

UPDATE
  Sets PENDING. At the next tile boundary the shadow set is validated and
  applied, or rejected with CFG_ERR and the old set kept; PENDING is cleared
  either way. An UPDATE whose access phase ends on the edge at which a
  boundary consumes PENDING leaves it set for the next boundary (a set wins
  over the clear, as for STICKY); one whose pulse falls in the cycle the
  boundary consumes PENDING merges with that boundary. The shadow set is
  sampled at the boundary.

ABORT
  Drops the tile in flight and sends a pixel abort marker. A tile is in
  flight from its first accepted beat until the sequencer hands the final
  flush token of COL(1) to the vertical unit. ABORT with no tile in flight
  (IDLE, BOUND, LOAD before the first beat, DISCARD, MARK) has no effect. An
  ABORT after the last flush token is issued but before it is handed over
  lets the whole tile out, pix_last included, and still sends a marker.

ENABLE cleared by an UPDATE stops the block after the current tile: the
boundary applies the set and the block goes IDLE until START.

Validation
----------

The rules are arbor-dwt's, checked by the same unit. A set is legal when all
hold; otherwise it is rejected whole.

================================ ===========================================
rule                             why
================================ ===========================================
WIDTH is a power of two,         tile memory layout, column pairs
8 <= WIDTH <= MAX_TILE
HEIGHT likewise
1 <= LEVELS <= LEVELS_MAX        hardware holds LEVELS_MAX levels
(min(WIDTH, HEIGHT) >> LEVELS)   no LL band under 2 samples a side; the
>= 2                             smallest level array is 4 x 4
not (GRAY and RCT)               RCT needs three components
================================ ===========================================

A set with ENABLE = 0 is validated the same way.

Boundary timing
---------------

A tile boundary starts when the sequencer has handed the final flush token
of COL(1) to the vertical unit, or when a discarded or aborted tile has
written its marker and the load has seen the tile's end. If PENDING is set
the boundary asks cfg to validate the shadow set (CFG_LAT = 2 cycles), then
freezes the active set into the tile descriptor (log2 width, log2 height,
levels, signed, RCT, grayscale) and starts the load. Nothing is read from
the registers after LOAD begins.

With pix_ready high, the cycles from the transfer of a tile's final pixel
to the next cycle with ``coef_ready`` high are at most 16 whether or not a
change is applied (coef_ready may rise before that transfer: that counts as
0), and a change adds at most 16 cycles to the gap from a tile's last beat
to the next tile's first, against the same tiles without a change. After a
discarded tile the next tile may also wait for the bitmap clear, at most
H cycles of the discarded tile (see `Occupancy bitmap`_); the 16-cycle
figure is for completed tiles.

A configuration write on the cycle of a tile's last beat (the APB access
phase and the transfer of the beat with ``coef_last`` on the same rising
edge) changes only the shadow set or PENDING. The tile being loaded keeps
its descriptor; a legal change applies from the next tile on.

Coefficient input
=================

Beat format
-----------

arbor-dwt's beat format, taken as is:

============ ================================================================
field        value
============ ================================================================
coef_data    lane i = component i: Y, Cb, Cr with RCT; R, G, B bypassed;
             lane 0 only in GRAY (lanes 1 and 2 are ignored there)
coef_lanes   must be 3'b111 (RCT or bypass) or 3'b001 (GRAY)
coef_level   k, 1 .. L
coef_band    LL 0 (only at k = L), HL 1, LH 2, HH 3
coef_row     n, 0 .. (H >> k) - 1
coef_col     m, 0 .. (W >> k) - 1
coef_last    1 on the tile's final beat (beat number W x H)
coef_abort   1 on an abort marker (lanes 000, other fields 0, last 1)
============ ================================================================

A tile of W x H pixels is exactly W x H beats, one per subband position, in
any order. The load takes one beat per clock. Orders that matter to the
tests: arbor-dwt's emission order; resolution order (LL of level L, then
HL, LH, HH of level L, down to level 1, raster in each subband); any
permutation.

Load pipeline
-------------

``coef_ready`` is a flop. It is high from the cycle after ``iseq_ld_start``
until a beat with coef_last or coef_abort has been accepted (low from the
next cycle), and likewise in DISCARD. A beat is accepted on a rising edge
with coef_valid and coef_ready high; the edge is the accept edge, and the
cycles after it are s0, s1, ...:

===== ======================================================================
stage work
===== ======================================================================
s0    beat fields in flops; beat number b (1-based, of this tile); tag and
      lane-mask checks; physical row r and column c (formula below);
      count checks of b against W x H (an equality, not a compare)
s1    bitmap read: RF read address = r from a flop, read enable
s2    RF returns row r (registered at the end of s2)
s3    duplicate test: bit c of the registered row, or a match of (r, c)
      with any good beat that left s3 in the three previous cycles
      (DUP_FWD = 3: their bitmap writes land at or after this beat's
      read); the beat's verdict: good, or the first error of the tile
s4    good beat: tile-memory write of bank ``par(c)`` of all three
      components at word ``addr(r, c)``, and the bitmap write of row r with
      write mask ``1 << c`` (both from flops); error pulses to the
      registers and the sequencer
===== ======================================================================

A beat's write is performed LOAD_LAT = 5 cycles after its accept edge
(cycle s4). ``ild_done`` pulses in the cycle after the write of beat W x H,
when that beat was good and carried coef_last; the load drives no memory
access from that cycle. In GRAY the load writes zeros to lanes 1 and 2 so
that their engines run on defined data.

Checks, in priority order; the first that fails names the cause (one sticky
bit), and the beats behind the failing one in the pipeline are dropped:

======== ===================================================================
cause    fails when
======== ===================================================================
MARK_ERR coef_abort = 1 (whatever the other fields)
TAG_ERR  k = 0 or k > L; band LL with k < L; n >= H >> k or
         m >= W >> k (zero tests of ``n >> (log2 H - k)`` and
         ``m >> (log2 W - k)``)
LANE_ERR coef_lanes differs from 3'b001 in GRAY, from 3'b111 otherwise
DUP_ERR  the position's bitmap bit is set, or a good beat of this tile in
         flight has the same (r, c)
SHORT    coef_last = 1 and b < W x H
LONG     coef_last = 0 and b = W x H
======== ===================================================================

Discard: on the first error of a tile the load writes nothing more for it
and pulses ``ild_err`` with the cause. The tile's end is a beat with
coef_last or coef_abort. If the end has already been accepted (the failing
beat or a beat behind it), ``ild_discard_done`` pulses with ``ild_err``;
otherwise the load keeps coef_ready high, drops every beat without any check
through the next end beat (inclusive), and pulses ``ild_discard_done`` in
the cycle after that beat's accept edge. Dropped beats set no sticky bit and
cause no second marker.

ABORT during LOAD (``iseq_ld_abort``): with no beat of the tile accepted it
is ignored (a beat counts as accepted when its accept edge came before the
cycle of iseq_ld_abort). Otherwise the tile is dropped at the end of that
cycle (a beat in s3 then counts neither as done nor as an error),
``ild_abort_taken`` pulses in the next cycle, and the load discards through
the tile's end as above. An abort arriving in the cycle of ``ild_done`` or
``ild_err``, or later, is ignored by the load (the sequencer handles it).
Exactly one of ``ild_done``, ``ild_err`` and ``ild_abort_taken`` ends each
started tile.

Tile memory
===========

Per component two single-port banks, bank 0 and bank 1, each BANK_DEPTH =
MAX_TILE^2 / 2 words of COEF_W bits, one coefficient per word, one access
per clock, no write mask (``arbor_sram_sp``, ADDR_W = BANK_ADDR_W,
DATA_W = COEF_W). At the defaults each bank is one ASAP7 fakeram7_2048x39
under ``ARBOR_ASAP7`` (COEF_W = 18 at PIX_W = 12 fits its 39 bits): six
macros. All three components' banks of the same index share address, chip
enable and write enable; only the data differ.

Layout
------

The tile lives in place in the interleaved (Mallat in-place) order that
arbor-dwt's forward passes leave: the level-k array (W_k x H_k,
W_k = W >> (k-1)) occupies every 2^(k-1)-th physical row and column; in it,
even rows and columns are the low-pass halves. A beat of level k, band
(h, v) = horizontal and vertical high-pass flags (LL 0,0; HL 1,0; LH 0,1;
HH 1,1), subband row n and column m has

::

   physical row     r = (2n + v) << (k-1)
   physical column  c = (2m + h) << (k-1)
   bank             par(c) = XOR of the bits of c   (the column's parity)
   word address     addr(r, c) = r * (MAX_TILE / 2) + (c >> 1)
                               = {r[ROW_W-1:0], c[COL_W-1:1]}

The bank is the parity of the binary column index, not its low bit: at level
k the two columns 2j and 2j+1 of a level-array pair sit at physical columns
``(2j) << (k-1)`` and that plus ``1 << (k-1)``, which differ in exactly one
bit, so they are always in different banks, at every level. (The low bit
would put every column of levels 2 and up in bank 0.) ``c >> 1`` and
``par(c)`` together give c back, so each position has one word. The pitch
is MAX_TILE for every tile size.

Examples at MAX_TILE = 64 (any W, H that contain the position):

===== ==== === === ==== ==== ===== ===============
level band n   m   r    c    bank  word address
===== ==== === === ==== ==== ===== ===============
1     HL   0   0   0    1    1     0 (0x000)
1     LH   0   0   1    0    0     32 (0x020)
1     HH   0   0   1    1    1     32 (0x020)
1     HL   0   1   0    3    0     1 (0x001)
1     HH   5   9   11   19   1     361 (0x169)
1     HH   31  31  63   63   0     2047 (0x7FF)
2     HL   0   0   0    2    1     1 (0x001)
2     LH   3   2   14   8    1     452 (0x1C4)
2     HH   15  15  62   62   1     2015 (0x7DF)
3     LL   0   0   0    0    0     0 (0x000)
3     LL   0   1   0    8    1     4 (0x004)
3     HL   0   0   0    4    1     2 (0x002)
3     LH   2   3   20   24   0     652 (0x28C)
3     HH   7   7   60   60   0     1950 (0x79E)
3     LL   7   7   56   56   1     1820 (0x71C)
===== ==== === === ==== ==== ===== ===============

For a 64 x 64 tile at one, two and three levels these formulas place the
4,096 beats on 4,096 distinct (bank, word) pairs.

In the passes, a level-k pair of columns (2j, 2j+1) at physical row r has
even column ``ce = j << k`` and odd column ``co = ce | (1 << (k-1))``; the
even column is in bank ``par(j)`` and the odd one in the other bank.
Bank ``par(j)`` gets ``addr(r, ce)`` and the other bank ``addr(r, co)``
(equal addresses at k = 1).

Ownership
---------

The load drives the bank ports during LOAD (and DISCARD, where it writes
nothing), the sequencer during the passes. ``iseq_mem_own`` (a flop)
selects, in the top-level mux; it changes only in cycles in which neither
unit drives chip enable: in the first cycle with its new value no chip
enable is high (the old owner's last access may be in the cycle before; the
banks take it under the old select). Bank address, data, write enable and
chip enable come from flops through that mux. Read data is used only in the
cycle after a read.

Occupancy bitmap
================

One bit per physical position, set when a good beat is written: bit c of
word r of a 1R1W register file of RF_DEPTH = MAX_TILE words x RF_DATA_W =
MAX_TILE bits with a write mask. At the defaults that is the ASAP7
fakeregfile_64x64 macro, behind the common wrapper ``arbor_rf_1r1w``.

Register-file wrapper
---------------------

``rtl/common/arbor_rf_1r1w.v``, module ``arbor_rf_1r1w``, parameters
ADDR_W and DATA_W:

========== === ======= =====================================================
port       dir width   meaning
========== === ======= =====================================================
clk        in  1       clock of both ports
rf_ren     in  1       read enable
rf_raddr   in  ADDR_W  read address
rf_rdata   out DATA_W  read data, valid only in the cycle after a read
rf_wen     in  1       write enable
rf_waddr   in  ADDR_W  write address
rf_wdata   in  DATA_W  write data
rf_wmask   in  DATA_W  write mask: bit i = 1 writes bit i, 0 keeps it
========== === ======= =====================================================

On a rising edge with rf_wen, the masked bits of word rf_waddr take
rf_wdata; with rf_ren, rf_rdata shows word rf_raddr in the next cycle. A
read and a write of the same word on one edge: the bits the mask keeps read
their unchanged value, the masked bits read old or new (the behavioural
model returns the old word, the macro model X); the load never relies on
those bits, and the vertical unit never reads a word on the edge that
writes it. After a cycle without a read, rf_rdata is undefined (the
behavioural model holds it, the macro model reads X).

The wrapper has four instances in the block: the bitmap (ADDR_W =
RF_ADDR_W, DATA_W = RF_DATA_W, this section) and the vertical unit's three
state files, one per lane (ADDR_W = VL_RF_ADDR_W, DATA_W = VL_RF_DATA_W;
word c holds the state of tile column c, see `Level 1: row pass and
vertical unit`_). At the defaults all four are ``fakeregfile_64x64``
macros. The three state files share read enable, read address, write
enable, write address and write mask; only the data differ.

Behavioural model by default. With ``ARBOR_ASAP7`` defined, ADDR_W = 6 and
DATA_W = 64 map to ``fakeregfile_64x64``, and any other shape is a build
error (an instance of an undefined module, as in the SRAM wrapper). The
macro's pins, from its Liberty and LEF: ``rclk``, ``wclk`` (both tied to
clk), ``ren_in``, ``raddr_in[5:0]``, ``rdata_out[63:0]``, ``wen_in``,
``waddr_in[5:0]``, ``wdata_in[63:0]``, ``wmask_in[63:0]``; enables are
driven active high. Timing at the library's corner: rdata_out 0.218 ns after
the rclk edge, setup and hold 0.050 ns on every input, minimum period
0.157 ns, area 229.3 um^2 (8.36 x 28.0 um). The gate-level and macro
simulations use the project's own model, ``rtl/common/asap7/
fakeregfile_64x64.v``, written from the Liberty and LEF.

Use and clear
-------------

The load reads row r in s1 and writes it in s4 (mask ``1 << c``, data all
ones). The bitmap matters only during LOAD, so it is cleared while the
passes run: on its tile's end event (``ild_done``, ``ild_err``,
``ild_abort_taken``) the load writes zeros with a full mask to rows 0 .. H-1
of that tile, one row per cycle, and holds ``ild_clr_busy`` high meanwhile:
the write of row 0 is on the port in the cycle of the end event,
ild_clr_busy is high from that cycle through the cycle of the write of row
H-1. After reset it clears all MAX_TILE rows; the write of row 0 is already
on the port while reset is held, so ild_clr_busy falls MAX_TILE cycles after
reset release. The sequencer starts the next load only when ``ild_clr_busy``
is low. A completed tile's passes last at least 80 cycles (8 x 8 at one
level: ROW(1) and its flush) and H <= 64, so the clear never delays a tile
after a completed one; after a discarded tile the wait is at most H cycles.

Inverse transform
=================

Lifting equations
-----------------

The reversible 5/3 filter of JPEG 2000 Part 1 (ISO/IEC 15444-1, annex F,
the inverse lifting steps of the reversible filter), on a line of even
length N >= 4 starting at an even coordinate, in the interleaved order the
memory holds: y[2n] = L[n], y[2n+1] = H[n], n = 0 .. N/2-1:

::

   step 1   x[2n]   = L[n] - floor((H[n-1] + H[n] + 2) / 4)     n = 0 .. N/2-1
   step 2   x[2n+1] = H[n] + floor((x[2n] + x[2n+2]) / 2)       n = 0 .. N/2-1

   whole-sample symmetric extension:   H[-1] = H[0],   x[N] = x[N-2]

so x[0] = L[0] - floor((2 H[0] + 2) / 4) and x[N-1] = H[N/2-1] + x[N-2].
Floors are arithmetic right shifts of two's-complement sums computed wide
enough to hold them.

Worked example, N = 8, the line arbor-dwt makes from x = (10, 3, -4, 7, 0,
5, 12, -6): y = (10, 0, -2, 9, 2, -1, 7, -18), that is L = (10, -2, 2, 7),
H = (0, 9, -1, -18):

::

   x[0] = 10 - floor((0 + 0 + 2) / 4)      = 10
   x[2] = -2 - floor((0 + 9 + 2) / 4)      = -4
   x[1] =  0 + floor((10 + -4) / 2)        =  3
   x[4] =  2 - floor((9 + -1 + 2) / 4)     =  0
   x[3] =  9 + floor((-4 + 0) / 2)         =  7
   x[6] =  7 - floor((-1 + -18 + 2) / 4)   = 12
   x[5] = -1 + floor((0 + 12) / 2)         =  5
   x[7] = -18 + floor((12 + 12) / 2)       = -6     (x[8] = x[6])

In the engine, with the samples on cycles 0 .. 7 of one context: y[1]
yields x[0]; y[3] yields pair (x[0], x[1]) = (10, 3) at cycle 7; y[5] pair
(-4, 7) at 9; y[7] pair (0, 5) at 11 and the tail pair (12, -6) at 13.

A 2-D inverse level k works on the level-k array: first the row pass
(every row is a line: an even row holds LL, HL interleaved, an odd row LH,
HH), which rebuilds the columns of the forward column pass, then the column
pass (every column is a line), which rebuilds the level-k array, that is LL
of level k-1 (or the component samples at k = 1). Passes run ROW(L),
COL(L), ROW(L-1), ..., ROW(1), COL(1). This is the normative inverse of
JPEG 2000 Part 1, annex F (the 2D_SR procedure: HOR_SR, then VER_SR), so
the block rebuilds exactly the tiles of any encoder that follows the
standard's forward order (2D_SD: columns, then rows), arbor-dwt's
included. The integer lifting steps do not commute: the order is part of
bit-exactness. Smallest example, an 8 x 8 GRAY tile at one level whose only
non-zero coefficients are LL(0,0) = 2, HL(0,0) = -1, LH(0,0) = 0 and
HH(0,0) = 1: the row pass rebuilds 2 at (0, 0) and -1 at (1, 0), the
column pass then sample (0, 0) = 2 and every other sample 0.

Widths and saturation
---------------------

Every stored value, engine input and engine result is COEF_W bits. The
step-1 sum ``H[n-1] + H[n] + 2`` is formed in COEF_W + 2 bits, the
step-2 sum ``x[2n] + x[2n+2]`` in COEF_W + 1 bits, and each result
(``L - (sum >>> 2)``, ``H + (sum >>> 1)``) in COEF_W + 1 bits, then
saturated to ``[-2^(COEF_W-1), 2^(COEF_W-1) - 1]``:

::

   sat(v) = min(max(v, -2^(COEF_W-1)), 2^(COEF_W-1) - 1)
   x[2n]   = sat(L[n] - ((H[n-1] + H[n] + 2) >>> 2))
   x[2n+1] = sat(H[n] + ((x[2n] + x[2n+2]) >>> 1))      x[2n+2] already saturated

For coefficients that arbor-dwt produced, every result is a forward value,
within COEF_BOUND, and sat never acts. It acts only on coefficients that no
forward transform produced (after lossy quantization, say); each time it
acts the engine pulses ``ilift_sat`` and the CLIP sticky bit is set. The
model applies sat at the same two points.

Pass schedule
=============

A tile runs ROW(L), COL(L), ROW(L-1), COL(L-1), ..., ROW(2), COL(2) as
passes over tile memory, each read and written back in place, with a
barrier after each; then ROW(1), whose result rows go to the vertical unit
instead of back to memory, and COL(1), which is not a memory pass: the
vertical unit does the level-1 column lifting on ROW(1)'s rows as they come,
and the sequencer ends it with two flush rows of tokens (`Level 1: row pass
and vertical unit`_).

Slots and latencies
-------------------

A free-running toggle in the sequencer splits the cycles into read slots
(SLOT_READ) and write slots, alternating. In a read slot the sequencer may
read both banks (one level-array pair: two samples of each component) or
issue a flush token; in a write slot it may write both banks (one result
pair). Over two cycles that is two reads and two writes per component:
100 % of both ports at one sample per clock per component.

Cycle numbers below count from a pass's first read, which is a read slot;
"read at t" means the bank port flops hold the read in cycle t.

============ ===== ==========================================================
event        cycle meaning
============ ===== ==========================================================
read         t     port flops hold address, ce
read data    t+1   banks return the words
read reg     t+2   words registered (before any logic)
sample 0     t+3   first sample at the engines (SAMPLE_LAT = 3): the even
                   column (row pass) or column 2j (column pass)
sample 1     t+4   second sample: the odd column / column 2j+1
pair         +4    engine output LIFT_LAT = 4 after a trigger sample
tail pair    +6    LIFT_TAIL_LAT = 6 after a line's last sample
write        +1    port flops hold a write one cycle after the pair, or
                   later from the write queue, always in a write slot
============ ===== ==========================================================

Row pass, level k
-----------------

Rows i = 0 .. H_k - 1 in order, pairs p = 0 .. N/2 - 1 of each row in
order (N = W_k), one context (0). Pair p of row i is read at
``i N + 2p`` (both banks, addresses as in `Layout`_). The samples are
L[p] then H[p] (an even row of the level-k array holds LL and HL
interleaved, an odd row LH and HH). Pair q of the result row (x[2q],
x[2q+1]) leaves the engine at ``i N + 2q + 10`` (the tail, q = N/2 - 1, as
well) and is written back to the same two words at ``i N + 2q + 11``, a
write slot. Each pass cycle carries at most one read or one write per bank;
the write queue is not needed in the row pass. At k = 1 the pairs are not
written back: they go to the vertical unit in the cycle the engines present
them (`Level 1: row pass and vertical unit`_).

::

   cycle   0   1   2   3   4   5   6   7   8   9   10  11  12  13  14  15  (N = 8)
   slot    R   W   R   W   R   W   R   W   R   W   R   W   R   W   R   W
   access  r0  .   r1  .   r2  .   r3  .   r0' .   r1' w0  r2' w1  r3' w2
   sample  .   .   .   L0  H0  L1  H1  L2  H2  L3  H3  L0' H0' L1' H1' L2'
   pair    .   .   .   .   .   .   .   .   .   .   p0  .   p1  .   p2  .

(r_p: read pair p of row 0, r_p' of row 1; p_q: engine pair q of row 0,
written as w_q one cycle later; the tail p3 leaves at 16, w3 at 17.)

At k >= 2 the last write of the pass is at ``H_k N + 9``; the next pass's
first read is at ``H_k N + 10``: a row pass spans W_k x H_k + ROW_BARRIER
cycles (ROW_BARRIER = 10) from its first read to the next pass's first
read. The row pass rebuilds the columns of the forward column pass, so the
column pass of the same level follows it.

Column pass, level k (k >= 2)
-----------------------------

Column pairs g = 0 .. W_k/2 - 1 (level columns 2g and 2g+1, physical
``ce = g << k`` and ``co``), rows i = 0 .. N - 1 top to bottom
(N = H_k), contexts 0 (column 2g) and 1 (column 2g+1). Row i of pair g is
read at ``2(g N + i)``. The pair (x[2q], x[2q+1]) of a column is two
vertically adjacent samples, in one bank; the sequencer regroups the two
contexts' pairs into two row writes: row 2q + e (e = 0, 1) of pair g,
(ctx 0 sample, ctx 1 sample), written to both banks at

::

   2 g N + 4 q + 15 + 2 e        (q = 0 .. N/2 - 1, tail included)

Context 0 returns pair q at ``2gN + 4q + 13`` and context 1 at
``2gN + 4q + 14``; the tail pairs (q = N/2 - 1) return at ``2gN + 2N + 7``
and ``+ 8`` and wait in the write queue for their slots at ``2gN + 2N + 11``
and ``+ 13``. The writes of consecutive column pairs follow each other in
every write slot. The write queue (WQ_DEPTH = 4 row writes) holds at most
three, counting the row writes that join it in a cycle before the one that
leaves it for the port in that cycle (at the tail pairs); from one cycle
to the next it keeps at most two. In a read slot the port takes the
queue's head, or with the queue empty the first new row write straight
from the engines. The last write of the pass is at ``W_k H_k + 13``; the
next pass's first read is at ``W_k H_k + 14``: a column pass spans W_k x
H_k + COL_BARRIER cycles (COL_BARRIER = 14). COL(k) rebuilds the level-k
array, that is LL of level k-1, and ROW(k-1) follows it.

Level 1: row pass and vertical unit
-----------------------------------

COL(1) is the last pass of the standard's order, yet pixels must leave in
raster order. A column pass over tile memory in column-pair order followed
by a raster read-out pass would add about W x H cycles, so COL(1) is done
line-based instead: ROW(1) runs as a row pass (rows in raster order, one
context, the timing above, its credits as in `Credits`_), and its result
pairs go to the vertical unit ``arbor_idwt_vlift`` (one unit for the three
lanes), which does the inverse vertical lifting in raster order with the
per-column state in a 1R1W register file per lane.

After HOR_SR, level-1 row i = 2n is the vertical low-pass row L[n] of every
column and row i = 2n + 1 the high-pass row H[n] (n = 0 .. M - 1, M = H/2,
N = H). The rows reach the unit as L row 0, H row 0, L row 1, H row 1, ...,
then two flush rows A and B, and for each column c the unit does, with the
lifting equations of `Lifting equations`_ and the saturation of `Widths and
saturation`_ at the same two points:

=========== ================================================= ===========
input row   computes (column c)                               outputs
=========== ================================================= ===========
L row 0     nothing                                           nothing
H row 0     x[0] = sat(L[0] - ((H[0] + H[0] + 2) >>> 2))      nothing
L row n     nothing                                           x[2n-2]
(n >= 1)
H row n     x[2n] = sat(L[n] - ((H[n-1] + H[n] + 2) >>> 2)),  x[2n-1]
(n >= 1)    x[2n-1] = sat(H[n-1] + ((x[2n-2] + x[2n]) >>> 1))
flush A     nothing                                           x[N-2]
flush B     x[N-1] = sat(H[M-1] + ((x[N-2] + x[N-2]) >>> 1))  x[N-1]
=========== ================================================= ===========

So output row r leaves during input row r + 2 (the flush rows stand for
input rows N and N + 1), one output sample per input sample, two rows
behind, in raster order; flush B uses the symmetric extension x[N] =
x[N-2]. The output unit gets pairs (x[r][2q], x[r][2q+1]) as from a row
pass.

State. Per column c the unit keeps three COEF_W values in word c of its
lane's state file: ``xe`` (the latest even result x[2n], before H row n
has run x[2n-2]), ``hp`` (the latest H, H[n-1] before H row n) and ``lc``
(the latest L). Bits ``[COEF_W-1:0]`` hold xe, ``[2 COEF_W-1:COEF_W]`` hp,
``[3 COEF_W-1:2 COEF_W]`` lc; the bits above are never written (mask 0)
and never read. An L row writes lc (mask of the lc field); an H row writes
xe = x[2n] and hp = H[n] (mask of those two fields); flush rows write
nothing. Every value a row uses was written by an earlier row of the same
tile (L row 0 and H row 0 do not use xe or hp), so nothing is cleared
between tiles and an aborted tile leaves nothing the next tile reads.

Input. The sequencer marks every ROW(1) engine pair and every flush token
in the cycle the pair (or the token) is due at the unit (``iseq_vl_valid``
with the row kind, the pair index q and, for tokens, ``iseq_vl_flush``).
Pairs and tokens are at least two cycles apart (all of them follow odd
samples, or token slots, of one cycle parity). The unit splits a pair into
its two columns: column 2q issues in the pair's cycle u, column 2q + 1 at
u + 1.

Pipeline, per column issued at cycle a (a = u or u + 1), one
carry-propagate adder per stage (as in the engines, a 3:2 compressor for the
constant 2 in v3, the hl operand mux before it, and the overflow test and
saturation mux after the adder, are allowed):

===== ==== ================================================================
cycle name work
===== ==== ================================================================
a     v0   column issue: sample d (this lane's even, or the held odd,
           engine result; nothing for a token) and tag; the state file's
           read enable and read address c = 2q + e loaded into flops
a+1   v1   state-file read on the port
a+2   v2   the file returns word c; registered at the end of v2 (before
           any logic)
a+3   v3   usum = hl + d + 2 (COEF_W + 2 bits), hl = d in H row 0, else hp
a+4   v4   xn = sat(lc - (usum >>> 2)) (COEF_W + 1 bits, then sat); flush B
           takes xn = xe (x[N] = x[N-2]); the file's write enable, address
           c, data {d, d, xn} and mask loaded into flops (L and H rows)
a+5   v5   write on the port; psum = xe + xn (COEF_W + 1 bits)
a+6   v6   xo = sat(hp + (psum >>> 1)) (COEF_W + 1 bits, then sat); the
           column's output: xo for an H row (n >= 1) and flush B, xe for
           an L row (n >= 1) and flush A
a+7        column 2q's output held; column 2q + 1's output and the held one
           registered as the pixel pair
===== ==== ================================================================

The pixel pair of a pair or token marked at u reaches the output unit at
``u + VL_LAT`` (VL_LAT = 8, ``ivl_pix_valid``), with ``ivl_pix_last`` on the
tile's final pair. Rows 0 and 1 (L row 0, H row 0) create no pixel pair
(``iseq_pix_valid`` low); every later row pair and every token creates one.
The saturation flags count only results that are used: step 1 in every H
row, step 2 in H rows n >= 1 and flush B; each cycle in which one acted
pulses ``ivl_sat`` for its lane (CLIP).

Hazards. Column c is written on the port at a + 5 and read next at
a' + 1 with a' >= a + W >= a + 8 (a row takes W cycles at the unit), so
every read sees the previous row's write and no word is read on the edge
that writes it. Between tiles the next tile's first pair of a column comes
at least a row of the tile before (W >= 8 cycles) after its last token,
and after an ABORT a whole load later. The unit needs no enable and no
stall: pairs come at most one per two cycles and never wait.

Flush. After the last read of ROW(1) the sequencer goes to COL(1) at once
(no barrier: the flush reads no bank) and issues W flush tokens, those of
flush row A (q = 0 .. W/2 - 1) then those of flush row B, one per read slot,
decided in write slots like reads and each with the credit check of two
pixels. A token issued at t (the cycle its read would be on the port)
reaches the unit at ``t + TOKEN_LAT`` (TOKEN_LAT = 10), as the pair of a
read issued at t would, so the first token follows the last row's tail pair
by two cycles and the unit sees one gap-free stream of rows. The flush
costs 2W cycles. ``iseq_pix_last`` marks the tile's final token (flush B,
q = W/2 - 1); handing it to the vertical unit is handing over the tile's
final pixel pair.

Marker and mode. The unit delays ``iseq_mark`` and the descriptor's SIGNED,
RCT and GRAY by VL_LAT as well, so a marker stays behind every pair handed
over before it and each pair reaches the output unit with its own tile's
mode (the next tile's descriptor may be frozen while the unit still holds
the final pairs).

Example, 64 x 64, counted from ROW(1)'s first read R: row i pair q at the
unit at ``R + 64 i + 2q + 10``; the last ROW(1) read at ``R + 4094``; tokens
at ``R + 4096`` .. ``R + 4222``; the final token at the unit at ``R + 4232``;
the final pixel pair at the output unit at ``R + 4240``.

Barriers and hazards
--------------------

Within a pass every write goes to words the pass has already read and will
not read again. Between passes the sequencer issues the first read of a
pass only in the cycle after the previous pass's last write was performed,
so no read sees a stale word (DRAIN covers these cycles). The first pass,
ROW(L), starts after ``ild_done``, so after the load's last write. Between
ROW(1) and COL(1) there is no barrier: ROW(1) writes nothing and the flush
reads nothing. The engine rule (no trigger sample two cycles after a last
sample) holds in both schedules: the sample two cycles after a line's last
is the next line's first or second sample.

Credits
-------

Only the level-1 passes and markers put entries in the output FIFO. The
sequencer keeps a count of free FIFO entries (``OUT_FIFO_DEPTH = 32``,
OUT_CREDIT_W bits). When it issues a read of pair p of row i in ROW(1) it
reserves the pixels that read creates at the vertical unit's output: none
for rows 0 and 1; for i >= 2, 0 for p = 0, 4 for p = W/2 - 1 (its own pair
and the tail), 2 otherwise. A flush token reserves 2, a marker 1. A read,
token or marker is issued only when the registered count covers its
reservation (tests of the count's upper bits, no magnitude compare). The
output unit returns one credit per pixel that leaves the FIFO
(``iout_pop``). The count is updated by one adder. ``iout_pop`` is a flop,
high in the cycle after the pixel moved, so a credit is in flight for one
cycle: credits + reserved pixels not yet in the FIFO + FIFO occupancy +
``iout_pop`` = OUT_FIFO_DEPTH at all times, the FIFO never overflows, the
path from the banks through the engines and the vertical unit to the FIFO
has no enable, and pix_ready low for any time, whole rows included, stalls
the reads and tokens and loses nothing. The round trip (a read's decision
to the return of its last credit) is about 24 cycles (10 to the vertical
unit, 8 through it, 4 into the FIFO, 2 out of it), so with a consumer
taking one pixel per clock about 24 pixels are reserved at a time and the
pass is never throttled.

Lifting engine
==============

``arbor_idwt_lift`` takes one sample per clock with its context (0 or 1),
first-of-line and last-of-line flags, and returns result pairs (x[2q],
x[2q+1]) with the same context. Per context it holds the latest even input
L, the latest odd input H, the latest step-1 result x[2n], its sample parity
and a first-pair flag; a first-of-line sample resets the context, and any
other sample of a context whose line is closed (after its last sample or
reset) is ignored. Bubbles
are allowed anywhere. Samples of one context may arrive on consecutive
cycles (row pass).

Trigger samples are the odd samples y[2n+1] with n >= 1. A trigger returns
pair n - 1 exactly LIFT_LAT = 4 cycles later. The line's last sample (odd,
n = N/2 - 1) also returns the tail pair N/2 - 1 exactly LIFT_TAIL_LAT = 6
cycles after it, with ``ilift_tail`` set. y[1] returns nothing. No trigger
of any context may arrive LIFT_TAIL_GAP = 2 cycles after a last sample (the
tail reuses stages s2 and s3 then); the sequencer's schedules never do so
and a checker asserts it.

At most one carry-propagate adder per stage (a 3:2 compressor for the
constant 2 in s0, and the overflow test and saturation mux after the adder,
are allowed):

::

   trigger at cycle τ, context c, sample H[n]:
   τ    s0  usum = H[n-1] + H[n] + 2             (H[n-1] = H[n] for n = 0)
   τ+1  s1  x[2n] = sat(L[n] - (usum >>> 2));    read x[2n-2] from context,
            write x[2n] to context
   τ+2  s2  psum = x[2n-2] + x[2n]
   τ+3  s3  x[2n-1] = sat(H[n-1] + (psum >>> 1))
   τ+4      ilift_valid, pair (x[2n-2], x[2n-1]) = pair n-1
   tail after a last sample at τ:  s2 at τ+4 with psum = x[N-2] + x[N-2],
            s3 at τ+5, pair (x[N-2], x[N-1]) at τ+6

The tail carries x[N-2] and H[N/2-1] in its own registers: by τ+4 the
context may already hold the next line.

Output path
===========

The vertical unit produces each component's samples in raster order, two
pixels per pair (`Level 1: row pass and vertical unit`_), so the output
hangs off that unit. ``iout`` takes the pair of all three lanes in the cycle
the vertical unit marks it (``ivl_pix_valid``, on the output unit's
``iseq_pix_valid`` port: the unit is unchanged, its ports keep the names
they had when the sequencer and the engines drove them) and handles its two
pixels in two parallel datapaths:

::

   u     s0  RCT: cbcr = Cb + Cr                      (lanes 1, 2)
   u+1   s1  RCT: G = Y - (cbcr >>> 2)
   u+2   s2  RCT: R = Cr + G,  B = Cb + G             (RCT_W bits)
             bypass: R, G, B = lanes 0, 1, 2;  GRAY: lane 0, 0, 0
   u+3   s3  clamp each lane to [-2^(PIX_W-1), 2^(PIX_W-1) - 1];
             unsigned (SIGNED = 0): invert the MSB, which adds 2^(PIX_W-1);
             write the FIFO (even pixel first)
   u+4       the pixels are in the FIFO (OUT_LAT = 4)

This is the inverse of the reversible component transform of JPEG 2000
Part 1 (ISO/IEC 15444-1, annex G): G = Y - floor((Cb + Cr) / 4),
R = Cr + G, B = Cb + G. The clamp is an all-zeros / all-ones test of the
bits above the PIX_W range, not a compare. A clamped lane pulses
``iout_clip`` (CLIP). In GRAY, lanes 1 and 2 of pix_data are zero and are
not clamped or counted for CLIP. The latency is the same in every mode.
SIGNED, RCT and GRAY are taken in the cycle the pair is handed over, from
the vertical unit's copy of the descriptor (delayed VL_LAT with the pairs),
and travel with it through s0 .. s3: the next tile's descriptor may be
frozen while a tile's final pair is still in the vertical or the output
unit.

The FIFO holds OUT_FIFO_DEPTH = 32 entries of {pix_abort, pix_last, 3 x
PIX_W}, takes up to two per clock and gives one. Its head moves into the
output register (pix_valid, pix_data, pix_last, pix_abort, all flops) when
that register is empty or transfers in the same cycle; each move pulses
``iout_pop``. pix_ready reaches only flops. With pix_ready high the FIFO
stays nearly empty: the pass makes exactly two pixels every two cycles.

pix_last is set on pixel (H-1, W-1) of a tile. A pixel abort marker is one
entry with pix_abort = 1, pix_last = 1 and pix_data zero; ``iseq_mark``,
delayed VL_LAT by the vertical unit (``ivl_mark``), enters it at s0, behind
every pair handed over before, never in the same cycle as a pair.
``iout_tile_done`` and ``iout_abort_done`` pulse when the final pixel and a
marker transfer.

Errors
======

============================== ==============================================
event                          response
============================== ==============================================
position written twice         tile discarded, DUP_ERR, one marker; beats
                               dropped through the tile's end
tag outside the active set     likewise, TAG_ERR
lane mask not of the mode      likewise, LANE_ERR
coef_last before beat W x H    tile discarded at that beat, SHORT_ERR,
                               marker; the next beat starts a new tile
beat W x H without coef_last   tile discarded, LONG_ERR, marker; beats
                               dropped through the next coef_last
incoming abort marker          tile discarded, MARK_ERR, marker (the
                               incoming marker is the tile's end)
ABORT during LOAD              tile discarded, marker; beats dropped through
                               the tile's end
ABORT during COL, ROW, DRAIN   no further reads or flush tokens; every
                               pixel of a read or token already issued
                               leaves; then the marker
unmapped APB address           PSLVERR, read data zero, no side effect
START while BUSY               ignored, START_ERR
illegal set at START or        rejected whole, old set stays, CFG_ERR
boundary
pix_ready low                  the block stalls, nothing lost or reordered
output out of the PIX_W range  clamped, CLIP (also on a saturated lifting
                               result)
reset at any time              idle with reset values on the next clock
                               after release; the bitmap clear runs first
============================== ==============================================

A source that stops inside a tile holds the block in LOAD, or after an
error or an ABORT in DISCARD, until its beats resume; ABORT and ENABLE 0
do not end that wait, only rst_n does.

What the pixel stream shows: a tile discarded during LOAD sends no pixel,
only its marker. A tile aborted during the passes before ROW(1) sends only
the marker; during ROW(1) or its flush (COL(1)) it sends a prefix of its
raster pixel stream (whole pairs, values exact, no pix_last) and then the
marker; its length depends on the ABORT's cycle: the vertical unit lets out
row r only once input row r + 2 (or a flush row) has come, so an ABORT in
the first two rows of ROW(1) sends the marker alone (the empty prefix), and
the pixels of every read and token issued before the ABORT leave. Every
discarded or aborted tile sends exactly one marker, after all its pixels,
before any pixel of the next tile. After a discard or abort the block passes
through a boundary (a pending UPDATE applies there) and, if enabled, loads
the next tile.

Tile FSM
========

The sequencer's tile FSM, one state per STATUS.PHASE code (state localparams
``PHASE_*`` in the defs):

::

   IDLE ─START─► BOUND ─► LOAD ─ild_done─► ROW(L) ► DRAIN ► COL(L) ► DRAIN ► ROW(L-1) ... ROW(1) ► COL(1) ► DRAIN ─┐
    ▲              ▲  │     │                                                                                    │
    └── !ENABLE ───┘  │     └─ ild_err / ild_abort_taken ─► MARK ─► (DISCARD) ─► BOUND                           │
                   ▲  └── ENABLE ─► LOAD        ▲                                                                │
                   │                            └── DRAIN ◄── ABORT in ROW / COL / DRAIN                         │
                   └─────────────────────────────────────────────────────────────────────────────────────────────┘

================ ===================================== =====================
state            leaves when                           to
================ ===================================== =====================
IDLE             START                                 BOUND (validation)
BOUND            set applied or rejected (or nothing   LOAD (iseq_ld_start)
                 pending) and ild_clr_busy low         if the active ENABLE,
                                                       else IDLE
LOAD             ild_done                              ROW, level L
LOAD             ild_err, ild_abort_taken              MARK
LOAD             ABORT in the cycle of ild_done        MARK
ROW(k), k >= 2;  last read of the pass issued          DRAIN
COL(k), k >= 2
ROW(1)           last read of the pass issued          COL, level 1 (the
                                                       flush, no barrier)
COL(1)           last flush token issued               DRAIN
DRAIN            barrier cycle reached                 COL(k) after ROW(k),
                                                       ROW(k-1) after COL(k)
DRAIN            after COL(1): the final token handed  BOUND
                 to the vertical unit (iseq_pix_last)
ROW, COL, DRAIN  ABORT (tile in flight)                DRAIN (flush: all
                                                       issued reads and
                                                       tokens done), then
                                                       MARK
MARK             marker issued (credit available)      DISCARD if the load
                                                       has not seen the end,
                                                       else BOUND
DISCARD          ild_discard_done                      BOUND
================ ===================================== =====================

The level-1 column pass has no pass over tile memory of its own: ROW(1)
(phase ROW, level 1) carries it in the vertical unit, and COL(1) (phase
COL, level 1) is the two flush rows that finish it, so every phase code
keeps its meaning. The tile's final pixel pair is handed over when the
sequencer hands the final flush token to the vertical unit
(``iseq_pix_valid`` with ``iseq_pix_last``); its pixels reach the output
unit VL_LAT later, without any further decision. An ABORT in that cycle
still finds the tile in flight: the whole tile goes out, pix_last
included, then its marker. An ABORT after the last flush token is issued
and before the final token is handed over (TOKEN_LAT cycles) likewise lets
the whole tile out and then sends a marker. ABORT in LOAD reaches the load
one cycle later (``iseq_ld_abort``); when that cycle carries ``ild_done``
the sequencer drops the tile itself (LOAD to MARK, no DISCARD: the load has
seen the end).

A rejected START returns to IDLE. A START runs BOUND with validation
whether or not PENDING is set. The descriptor is frozen in BOUND, in the
cycle the load is started.

Cycle budget
============

For a 64 x 64 tile at three levels, one beat per clock and pix_ready high:

=============================== ================== ========================
phase                           cycles             measured by
=============================== ================== ========================
load                            4,096              ``make test``, budget
last beat to first read         <= 9               (design figure)
level 3 row + column pass       256 + 256          (passes, not measured
                                                   apart)
level 2                         1,024 + 1,024
level 1 row pass, flush         4,096 + 128
barriers, flush to final token  2x10 + 2x14 + 8
at the vertical unit
vertical unit (VL_LAT)          8
final pair to final pixel       about 6
last beat to last pixel         <= 12,000 (about   ``make test``, budget
                                6,860 by the
                                above)
final pixel to coef_ready, with <= 16              ``make test``, budget
a configuration change
cycles a change adds between    <= 16              ``make test``, budget
two tiles
=============================== ================== ========================

"Last beat to last pixel" counts from the rising edge on which the beat with
coef_last transfers to the one on which the pixel with pix_last transfers.
The tests print the measured figures beside these targets.

Pipelining rules for 400 MHz
============================

At the ASAP7 slow corner a 32-bit add takes about 1.1 ns of the 2.5 ns
cycle, so:

- at most one carry-propagate adder or one magnitude compare per stage
  (beat-count and size tests are equalities or zero tests; credit tests look
  at upper count bits);
- bank and register-file address, data, write mask, write enable and chip
  or read enable from flops (banks through the flop-selected ownership
  mux); bank and register-file read data registered before any logic;
- APB address decode registered in the setup phase;
- no combinational path from pix_ready to coef_ready, or from any input
  port to any output port; every output port from a flop;
- the lifting engine's saturation and the output clamp are an overflow test
  and a mux after the stage's adder, not a second adder.

Unit interfaces
===============

Widths refer to ``rtl/arbor_idwt/arbor_idwt_defs.vh``. Every unit has
``clk`` and ``rst_n`` (the wrappers only ``clk``) and the parameters PIX_W,
MAX_TILE and LEVELS_MAX. "Pulse" means high for one cycle. All unit outputs
are flops unless marked *comb*. Bank-indexed buses put bank b at
``[b*X +: X]``; bank data buses put bank b, lane l at
``[(b*3 + l)*COEF_W +: COEF_W]``; lane buses put lane l at
``[l*COEF_W +: COEF_W]``.

arbor_idwt (top)
----------------

Top-level ports as listed above. It instantiates ``arbor_idwt_regs``,
``arbor_dwt_cfg``, ``arbor_idwt_load``, ``arbor_idwt_seq``, three
``arbor_idwt_lift`` (``u_lift0`` .. ``u_lift2``, lane l gets slice l of
``iseq_lift_data``), ``arbor_idwt_vlift``, ``arbor_idwt_out``, six
``arbor_sram_sp`` (lane l, bank b; ADDR_W = BANK_ADDR_W, DATA_W = COEF_W)
and four ``arbor_rf_1r1w``: the bitmap (ADDR_W = RF_ADDR_W, DATA_W =
RF_DATA_W) and three state files (ADDR_W = VL_RF_ADDR_W, DATA_W =
VL_RF_DATA_W). Instance names: ``u_regs``, ``u_cfg``, ``u_load``,
``u_bitmap`` (the bitmap register file), ``u_seq``, ``u_lift0`` ..
``u_lift2``, ``u_vlift``, ``u_out``; bank b of lane l is
``g_bank[b].g_lane[l].u_bank`` and the state file of lane l
``g_vstate[l].u_vstate``. Its only logic is the bank-port mux: for each
bank b, ce, we, addr and the three lanes' wdata come from ``iseq_mem_*``
when ``iseq_mem_own`` is 1, else from ``ild_mem_*``; ``mem_rdata`` (2 x
COEF_BUS_W) collects the six macros' read data for the sequencer and
``vl_rf_rdata`` (3 x VL_RF_DATA_W, lane l at ``[l*VL_RF_DATA_W +:
VL_RF_DATA_W]``) the state files' for the vertical unit. The output unit's
pair, marker and mode inputs are wired to the vertical unit (its
``iseq_pix_valid`` port to ``ivl_pix_valid``, ``iseq_pix_last`` to
``ivl_pix_last``, ``iseq_mark`` to ``ivl_mark``, ``iseq_desc_signed``,
``_rct``, ``_gray`` to ``ivl_desc_signed``, ``_rct``, ``_gray``,
``ilift_even`` and ``ilift_odd`` to ``ivl_even`` and ``ivl_odd``), and the
register unit's ``ilift_sat`` port to ``ivl_sat``.

arbor_idwt_regs
---------------

=================== === =========== ===========================================
port                dir width       meaning
=================== === =========== ===========================================
apb_psel ..         in  --          APB slave inputs as at the top level
apb_pstrb
apb_prdata,         out --          APB slave outputs as at the top level
apb_pready,                         (pready a constant 1)
apb_pslverr
ireg_shd_enable     out 1           shadow ENABLE
ireg_shd_signed     out 1           shadow SIGNED
ireg_shd_rct        out 1           shadow RCT
ireg_shd_gray       out 1           shadow GRAY
ireg_shd_levels     out 4           shadow LEVELS
ireg_shd_width      out 16          shadow WIDTH
ireg_shd_height     out 16          shadow HEIGHT
ireg_start          out 1           pulse: START, only when iseq_busy was low
ireg_abort          out 1           pulse: ABORT
ireg_pending        out 1           UPDATE pending
iseq_pending_clr    in  1           pulse: a boundary consumed PENDING
iseq_busy           in  1           STATUS.BUSY
iseq_phase          in  3           STATUS.PHASE
iseq_level          in  LEVEL_W     STATUS.LEVEL
cfg_act_enable,     in  1           active set for ACT_CFG
cfg_act_signed,
cfg_act_rct,
cfg_act_gray
cfg_act_levels      in  LEVEL_W     active LEVELS
cfg_act_log2w,      in  LOG2W_W     active sides, ACT_SIZE = 1 << log2
cfg_act_log2h
cfg_reject          in  1           pulse: CFG_ERR
ild_dup_err,        in  1 each      pulses: DUP_ERR, TAG_ERR, LANE_ERR,
ild_tag_err,                        SHORT_ERR, LONG_ERR, MARK_ERR
ild_lane_err,
ild_short_err,
ild_long_err,
ild_mark_err
ilift_sat           in  3           pulses, one per lane: CLIP (ivl_sat: the
                                    engines' and the vertical unit's)
iout_clip           in  1           pulse: CLIP
iout_tile_done      in  1           pulse: TILE_DONE, TILE_CNT + 1
iout_abort_done     in  1           pulse: ABORT_DONE, ABORT_CNT + 1
irq                 out 1           interrupt
=================== === =========== ===========================================

START while iseq_busy is high sets START_ERR and is not forwarded. A
forwarded START clears PENDING in its own write; an UPDATE in the same write
sets it again.

arbor_dwt_cfg (reused)
----------------------

Instantiated unchanged, ports exactly as arbor-dwt's unit (connected net in
brackets):

=================== === =========== ===========================================
port                dir width       meaning
=================== === =========== ===========================================
clk, rst_n          in  1           clock, reset
regs_shd_enable     in  1           shadow ENABLE (ireg_shd_enable)
regs_shd_signed     in  1           (ireg_shd_signed)
regs_shd_rct        in  1           (ireg_shd_rct)
regs_shd_gray       in  1           (ireg_shd_gray)
regs_shd_levels     in  4           (ireg_shd_levels)
regs_shd_width      in  16          (ireg_shd_width)
regs_shd_height     in  16          (ireg_shd_height)
seq_cfg_req         in  1           pulse: validate now (iseq_cfg_req)
cfg_done            out 1           pulse, CFG_LAT = 2 cycles after the
                                    request
cfg_reject          out 1           pulse with cfg_done: the set was illegal
cfg_act_enable      out 1           active ENABLE
cfg_act_signed      out 1           active SIGNED
cfg_act_rct         out 1           active RCT
cfg_act_gray        out 1           active GRAY
cfg_act_levels      out LEVEL_W     active LEVELS
cfg_act_log2w       out LOG2W_W     log2 of the active width
cfg_act_log2h       out LOG2W_W     log2 of the active height
=================== === =========== ===========================================

The shadow set is sampled in the cycle of the request; the active set
changes in the cycle cfg_done rises (when legal) and at no other time.

arbor_idwt_load
---------------

=================== === =========== ===========================================
port                dir width       meaning
=================== === =========== ===========================================
coef_valid,         in  --          coefficient stream as at the top level
coef_data ..
coef_abort
coef_ready          out 1           flop
iseq_ld_start       in  1           pulse: take a tile with the descriptor
iseq_ld_abort       in  1           pulse: ABORT in LOAD
iseq_desc_log2w     in  LOG2W_W     descriptor, stable from iseq_ld_start
iseq_desc_log2h     in  LOG2W_W     until the tile's end event and the
iseq_desc_levels    in  LEVEL_W     bitmap clear are over
iseq_desc_gray      in  1
ild_done            out 1           pulse: beat W x H (with last) written,
                                    all writes performed
ild_err             out 1           pulse: tile discarded by a beat error
ild_dup_err ..      out 1 each      pulse with ild_err: the cause (one of six,
ild_mark_err                        names as at arbor_idwt_regs)
ild_abort_taken     out 1           pulse: iseq_ld_abort dropped the tile
ild_discard_done    out 1           pulse: the discarded tile's end was
                                    accepted (with ild_err or ild_abort_taken
                                    when it already was)
ild_clr_busy        out 1           bitmap clear in progress (high from
                                    reset release until the first clear ends)
ild_mem_ce          out 2           per bank chip enable (writes only)
ild_mem_we          out 2           per bank write enable
ild_mem_addr        out 2 x         per bank word address (both slices carry
                        BANK_ADDR_W     the write's word; ce selects the bank)
ild_mem_wdata       out 2 x         bank b, lane l (zero lanes 1, 2 in GRAY;
                        COEF_BUS_W      both banks' slices carry the data)
ild_rf_ren          out 1           bitmap read enable
ild_rf_raddr        out RF_ADDR_W   bitmap read row
rf_rdata            in  RF_DATA_W   bitmap read data (unregistered)
ild_rf_wen          out 1           bitmap write enable (set or clear)
ild_rf_waddr        out RF_ADDR_W   bitmap write row
ild_rf_wdata        out RF_DATA_W   all ones (set) or zeros (clear)
ild_rf_wmask        out RF_DATA_W   ``1 << c`` (set) or all ones (clear)
=================== === =========== ===========================================

arbor_idwt_seq
--------------

=================== === =========== ===========================================
port                dir width       meaning
=================== === =========== ===========================================
ireg_start          in  1           START (from IDLE)
ireg_abort          in  1           ABORT
ireg_pending        in  1           UPDATE pending
iseq_pending_clr    out 1           pulse: a boundary consumed PENDING
iseq_busy           out 1           phase is not IDLE
iseq_phase          out 3           FSM state = phase code
iseq_level          out LEVEL_W     level of the pass in progress, else 0
iseq_cfg_req        out 1           pulse to cfg
cfg_done,           in  1           cfg answer
cfg_reject
cfg_act_*           in  --          active set (widths as at cfg)
iseq_ld_start       out 1           pulse to the load, from BOUND
iseq_ld_abort       out 1           pulse: ireg_abort registered, in LOAD
iseq_desc_log2w,    out LOG2W_W     tile descriptor, frozen at iseq_ld_start
iseq_desc_log2h
iseq_desc_levels    out LEVEL_W
iseq_desc_signed,   out 1
iseq_desc_rct,
iseq_desc_gray
ild_done, ild_err,  in  1           load events
ild_abort_taken,
ild_discard_done,
ild_clr_busy
iseq_mem_own        out 1           1: the sequencer owns the bank ports
iseq_mem_ce         out 2           per bank chip enable
iseq_mem_we         out 2           per bank write enable
iseq_mem_addr       out 2 x         per bank word address
                        BANK_ADDR_W
iseq_mem_wdata      out 2 x         write data, bank b, lane l
                        COEF_BUS_W
mem_rdata           in  2 x         bank read data (unregistered)
                        COEF_BUS_W
iseq_lift_valid     out 1           sample valid, to all three engines
iseq_lift_ctx       out CTX_W       context
iseq_lift_first     out 1           first sample of a line
iseq_lift_last      out 1           last sample of a line
iseq_lift_data      out COEF_BUS_W  sample per lane
ilift_even,         in  COEF_BUS_W  engine pairs, lane l (write-back data)
ilift_odd
iseq_vl_valid       out 1           the engines' pair of this cycle (ROW(1))
                                    or a flush token goes to the vertical unit
iseq_vl_flush       out 1           with iseq_vl_valid: a flush token (no
                                    engine data)
iseq_vl_odd         out 1           with iseq_vl_valid: an odd level-1 row (an
                                    H row), or flush row B
iseq_vl_pair        out POS_W       with iseq_vl_valid: the pair index q
                                    (columns 2q, 2q + 1)
iseq_pix_valid      out 1           with iseq_vl_valid: the pair or token
                                    creates a pixel pair (all but rows 0, 1)
iseq_pix_last       out 1           with iseq_pix_valid: the tile's final
                                    token
iseq_mark           out 1           pulse: enter a pixel abort marker (through
                                    the vertical unit)
iout_pop            in  1           pulse: one pixel left the FIFO (a credit)
=================== === =========== ===========================================

The sequencer knows from its own tag pipeline which cycle carries which
engine pair (pass, row, pair, context, tail) and, from a TOKEN_LAT delay
line, which cycle carries which flush token, and drives the ``iseq_vl_*``
and ``iseq_pix_*`` outputs in that cycle; the engines' valid, context and
tail outputs are only checked against it.

arbor_idwt_lift
---------------

=================== === =========== ===========================================
port                dir width       meaning
=================== === =========== ===========================================
iseq_lift_valid     in  1           sample valid
iseq_lift_ctx       in  CTX_W       context
iseq_lift_first     in  1           first sample of a line (resets context)
iseq_lift_last      in  1           last sample of a line
iseq_lift_data      in  COEF_W      sample (this engine's lane)
ilift_valid         out 1           pair valid, LIFT_LAT after a trigger or
                                    LIFT_TAIL_LAT after a last sample
ilift_ctx           out CTX_W       context of the pair
ilift_tail          out 1           the pair is a line's last
ilift_even          out COEF_W      x[2q]
ilift_odd           out COEF_W      x[2q+1]
ilift_sat           out 1           pulse: a result saturated (within
                                    LIFT_TAIL_LAT of its sample)
=================== === =========== ===========================================

At the top the three instances' outputs are concatenated: ilift_valid,
ilift_ctx, ilift_tail and ilift_sat are 3 bits (bit l = lane l), ilift_even
and ilift_odd are COEF_BUS_W.

arbor_idwt_vlift
----------------

One unit for the three lanes: shared control, three lane datapaths, one
state file per lane on shared port controls. No enable and no stall.

=================== === ============== ===========================================
port                dir width          meaning
=================== === ============== ===========================================
iseq_vl_valid,      in  --             pair or token of this cycle, as at
iseq_vl_flush,                         arbor_idwt_seq
iseq_vl_odd,
iseq_vl_pair,
iseq_pix_valid,
iseq_pix_last
iseq_mark           in  1              marker, delayed VL_LAT to ivl_mark
iseq_desc_signed,   in  1              descriptor, delayed VL_LAT to
iseq_desc_rct,                         ivl_desc_signed, _rct, _gray
iseq_desc_gray
ilift_even,         in  COEF_BUS_W     engine pairs, lane l (ROW(1) rows)
ilift_odd
ilift_sat           in  3              engine saturation pulses, merged into
                                       ivl_sat one cycle later
ivl_rf_ren          out 1              state files: read enable
ivl_rf_raddr        out VL_RF_ADDR_W   read word (tile column)
vl_rf_rdata         in  3 x            read data, lane l (unregistered)
                        VL_RF_DATA_W
ivl_rf_wen          out 1              write enable
ivl_rf_waddr        out VL_RF_ADDR_W   write word (tile column)
ivl_rf_wdata        out 3 x            write data, lane l: {zero, lc, hp, xe}
                        VL_RF_DATA_W   fields, each COEF_W
ivl_rf_wmask        out VL_RF_DATA_W   write mask: the lc field (L row) or the
                                       xe and hp fields (H row), all lanes
ivl_pix_valid       out 1              pixel pair valid, VL_LAT after
                                       iseq_pix_valid
ivl_pix_last        out 1              with ivl_pix_valid: the tile's final pair
ivl_even, ivl_odd   out COEF_BUS_W     x[r][2q], x[r][2q+1], lane l
ivl_mark            out 1              marker, VL_LAT after iseq_mark
ivl_desc_signed,    out 1              descriptor of the pair in this cycle
ivl_desc_rct,
ivl_desc_gray
ivl_sat             out 3              pulses, one per lane: a vertical-unit
                                       result saturated, or ilift_sat (CLIP)
=================== === ============== ===========================================

arbor_idwt_out
--------------

=================== === =========== ===========================================
port                dir width       meaning
=================== === =========== ===========================================
iseq_pix_valid      in  1           pair of this cycle is two pixels
                                    (ivl_pix_valid)
iseq_pix_last       in  1           it holds the tile's final pixel
                                    (ivl_pix_last)
iseq_mark           in  1           enter a marker (ivl_mark)
iseq_desc_signed,   in  1           descriptor (ivl_desc_signed, _rct,
iseq_desc_rct,                      _gray)
iseq_desc_gray
ilift_even,         in  COEF_BUS_W  pixel pairs, lane l (ivl_even, ivl_odd)
ilift_odd
pix_valid ..        --  --          pixel stream as at the top level
pix_abort
iout_pop            out 1           pulse: a pixel left the FIFO
iout_clip           out 1           pulse: a lane was clamped
iout_tile_done      out 1           pulse: a final pixel (not a marker)
                                    transferred
iout_abort_done     out 1           pulse: a marker transferred
=================== === =========== ===========================================

arbor_sram_sp and arbor_rf_1r1w
-------------------------------

The common wrappers, as described in `Tile memory`_ (``clk``, ``mem_ce``,
``mem_we``, ``mem_addr``, ``mem_wdata``, ``mem_rdata``; read data valid
only in the cycle after a read) and `Register-file wrapper`_.

Checkers
========

========================= ==================================================
checker                   asserts
========================= ==================================================
arbor_hs_chk (common)     valid held and payload stable until ready;
                          instantiated on the coefficient stream (the
                          source's duty) and the pixel stream
arbor_dwt_cfg_chk         arbor-dwt's, bound to the reused unit: answers
(reused)                  CFG_LAT after a request, rejects exactly the
                          illegal sets, the active set stays legal
arbor_idwt_regs_chk       APB protocol (PENABLE after a setup phase, stable
                          address and data), PSLVERR exactly on unmapped
                          addresses, sticky set/clear rule, irq equals the
                          registered STICKY & IRQ_EN, START only from idle
arbor_idwt_load_chk       coef_ready low after an end beat; one end event
                          per started tile, one cause with ild_err; no bank
                          write outside the tile's area or for a dropped
                          beat; RF read data used only after a read; the
                          clear covers rows 0 .. H-1 before ild_clr_busy
                          falls
arbor_idwt_lift_chk       no truncated adder result: each stage's result
                          equals the full-width value recomputed from the
                          stage's operands, or ilift_sat is due and the
                          result is the saturation bound of its sign;
                          outputs exactly LIFT_LAT after a trigger and
                          LIFT_TAIL_LAT after a last sample, with its
                          context; no trigger LIFT_TAIL_GAP after a last
arbor_idwt_seq_chk        FSM in a legal state and only the table's
                          transitions; passes in the order ROW(L), COL(L),
                          .., ROW(1), COL(1), COL(1) straight after ROW(1)
                          and a boundary only after COL(1)'s final token;
                          reads only in read slots, writes only in write
                          slots, no bank access for a token; no read while a
                          write of the previous pass is pending; write queue
                          never over WQ_DEPTH; credits never negative or
                          above OUT_FIFO_DEPTH, a read, token or marker only
                          when covered, reservations equal to the pixels
                          still to come (tokens included); an engine pair
                          and a token never for the same cycle; marker never
                          with a pair
arbor_idwt_vlift_chk      no truncated adder result: each stage's result
                          equals the full-width value recomputed from its
                          operands, or ivl_sat is due and the result is the
                          saturation bound of its sign; pairs and tokens at
                          least two cycles apart; no state-file read of a
                          word whose write is pending or on the port, every
                          row that updates a column writes it exactly once,
                          read data used only in the cycle after a read,
                          every read returns the fields last written (a
                          shadow of the files);
                          exactly one pixel pair VL_LAT after each pair or
                          token with iseq_pix_valid, and at no other time,
                          ivl_pix_last and ivl_mark VL_LAT after theirs;
                          the state fits VL_RF_DATA_W
arbor_idwt_out_chk        FIFO never written when full; pixels leave in
                          order with their data (reference queue); pix_abort
                          only with pix_last and zero data; no truncated RCT
                          result (full-width recompute)
arbor_idwt_mem_chk        one owner drives each bank port; ownership
                          changes only when neither drives ce; engine
                          valid, context and tail agree with the sequencer's
                          tags; credits conserved (credits, reserved pixels
                          not yet in the FIFO and FIFO occupancy add up to
                          OUT_FIFO_DEPTH); the vertical unit's ROW(1)
                          pairs are engine pairs of context 0. It reads, by
                          hierarchical name,
                          ``u_seq.iseq_otag_valid``, ``_ctx``, ``_tail``
                          (the tag of this cycle's engine pair),
                          ``u_seq.iseq_credit_q`` and
                          ``u_seq.iseq_credit_take`` (pixels reserved this
                          cycle), ``u_out.iout_first_wr``,
                          ``u_out.iout_second_wr`` and ``u_out.iout_fill_q``
========================= ==================================================

Each checker file in ``rtl/arbor_idwt/chk`` ends with the ``bind`` that
attaches it to its unit (``arbor_idwt_mem_chk`` to the top), so a unit test
compiles a unit with its checker and the top-level build compiles them all
(``rtl/arbor_idwt/arbor_idwt_chk.f``). Every formal property is an
immediate assertion or a clocked ``assert property`` of one expression, and
also concurrent SVA for Verilator; no sequence operators ``or``,
``within`` or ``[->N]``. Lint and simulation use the checkers; the
synthesized design does not contain them.

Test plan and cover points
==========================

The model (NumPy, written from this document) gives the expected pixel
stream with markers and the sticky bits: any beat order, saturation, clamp,
every error case. Unit tests: the engine on random lines of every legal
length, one and two contexts, with bubbles; the load (addressing, range,
lane mask, duplicates, forwarding distances 1 to 4); the vertical unit (row
streams of every legal width and height in the ROW(1) order with flush
tokens, pairs at two-cycle spacing and with gaps, expected values computed
in the test from the lifting equations, saturation at both steps, a stream
cut short and the next tile's, the marker and the mode delay); the output
unit (inverse RCT, level shift, clamp). Top level: sizes and level counts
over the legal pairs (sampled; full sweep by a make variable), every mode,
PIX_W 8 and 12, the three beat orders, errors, backpressure, tiles back to
back with UPDATE, reset in operation, random initial state, the cycle
budget. Round trip: arbor_dwt's RTL output port into arbor_idwt's RTL input
gives every pixel back.

The cover points (``rtl/arbor_idwt/chk/arbor_idwt_cover.sv``) are the test
plan:

=========================== =================================================
group                       cover points
=========================== =================================================
phases                      every PHASE reached; COL and ROW at LEVELS_MAX
                            and at level 1 (COL(1): the flush)
beat order                  emission order, resolution order, random
                            permutation; a duplicate at forwarding distance
                            1, 2, 3 and 4; a beat of every band at every
                            level; both banks written by the load
errors                      each of the six causes; a cause with the end
                            already seen and with DISCARD; an incoming
                            marker as the first beat; START while busy;
                            unmapped and unaligned APB; reset in LOAD and in
                            the passes
ABORT                       in LOAD before the first beat (ignored), mid-
                            tile, in the cycle of ild_done, with an error in
                            flight; in COL(k > 1), ROW(k > 1), ROW(1),
                            COL(1) (the flush), DRAIN; after the last flush
                            token; ignored in IDLE, DISCARD, MARK
configuration               size or level change at a boundary; rejected at
                            a boundary and at START; ENABLE cleared; START
                            with UPDATE; UPDATE as a boundary consumes
                            PENDING; shadow write and UPDATE on the last beat
bitmap                      BOUND waiting for the clear (after a discard
                            and after reset)
clamp                       CLIP from the output clamp (each sign), from
                            engine saturation (each step) and from
                            vertical-unit saturation (each step)
flow control                pix_ready low for a whole tile row with a pixel
                            waiting; FIFO full; a read waiting for credits;
                            a flush token waiting for credits; write queue
                            holding three
tiles                       RCT, bypass, GRAY, signed, unsigned; 8 x 8 at two
                            levels; 64 x 64 at LEVELS_MAX; non-square; 12-bit
                            full scale at three levels
=========================== =================================================
