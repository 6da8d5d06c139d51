==============================================
arbor_t1enc: tier-1 block encoder, release 1.0
==============================================

.. contents::
   :local:
   :depth: 1

Overview
========

arbor_t1enc codes one code block at a time with the embedded block coder
of JPEG 2000 Part 1 (ISO/IEC 15444-1): the coefficient bit modelling of
annex D (bit-planes from the most significant non-zero one down, stripes
of four rows, significance-propagation, magnitude-refinement and cleanup
passes) and the MQ arithmetic coder of annex C. It is an APB peripheral
with a sample input stream and a 32-bit output stream; it is usable
alone or behind arbor-dwt's coefficient port.

Firmware writes one descriptor per code block (size, orientation,
code-block style, input format) into a queue. Samples of the block arrive
in raster order; the block is loaded into one half of a double-buffered
code-block memory while the previous block is coded from the other half.
Each block leaves as its codeword bytes packed into words, followed by a
record (bit-planes, passes, the truncation length of every pass) from
which software builds the packet headers.

::

   APB ──► regs ──descriptor queue──► load ◄── cb_valid/ready, cb_data, cb_last
            ▲ status, sticky, irq      │  format, range, OR of magnitudes,
            │                          │  sample count, write queues
            │                          ▼ writes (write slots)
            │          code-block memory: 4 banks x 2048 x 2(MAG_W+1),
            │          two buffers ──────────────┐
            │                                    │ reads (read slots),
            │          state memory: 2 banks ◄──►│ one column pair
            │          (significance, visited,   ▼
            │           refined, sign)          ctx (passes, window,
            │                                    │  contexts, run length)
            │                                    │ items: decision / raw bit /
            │                                    ▼ terminate / pass / block
            │                                   mq (A/C/CT/B, Qe ROM,
            │                                    │  byte-out, raw packer)
            │                                    │ bytes, pass and block items
            │                                    ▼
            └──────── events ────────────────── out (words, pass table,
                                                 │  record, output register)
                                                 ▼
                                  cw_valid/ready, cw_data, cw_rec, cw_bytes,
                                  cw_last

One clock (``clk``, 400 MHz target) drives everything, APB included. One
active-low asynchronous reset (``rst_n``), asserted at any time and
released synchronously to ``clk``, returns every control register to its
reset value. Datapath registers and the memories are not reset; no
unreset value reaches a valid output or a control decision. There is no
clock-domain crossing.

Parameters
----------

======= ======= ======== ================================================
name    default range    meaning
======= ======= ======== ================================================
MAG_W   17      8 to 18  magnitude bits of a sample; a stored sample is
                         MAG_W + 1 bits (sign and magnitude)
======= ======= ======== ================================================

MAG_W = 17 holds arbor-dwt's widest coefficients: at PIX_W = 12 and three
levels arbor-dwt's COEF_W is 18 bits two's complement with a magnitude
bound of 82,948 < 2^17. The upper limit 18 comes from the memory word:
two samples of MAG_W + 1 bits must fit the 39-bit word of the ASAP7
2048 x 39 macro. Every other width is fixed or derived in
``rtl/arbor_t1enc/arbor_t1enc_defs.vh``:

============== =========================== ======= ======================
name           value                       MAG_W17 meaning
============== =========================== ======= ======================
SMP_W          MAG_W + 1                   18      stored sample
CBM_DATA_W     2 x SMP_W                   36      code-block memory word
CBM_ADDR_W     11                          11      wrapper address
STM_DATA_W     32                          32      state memory word
STM_ADDR_W     11                          11      wrapper address
PASS_MAX       3 x MAG_W - 2               49      passes of a block
LEN_W          20                          20      codeword length, bytes
PLANE_W        5                           5       plane index or count
PASS_W         6                           6       pass index or count
SIDE_W         7                           7       width, height 1..64
QUEUE_DEPTH    4                           4       descriptor queue
============== =========================== ======= ======================

LEN_W = 20 covers any block: a 64 x 64 block has at most about 140,000
coded symbols and a symbol adds at most 15 bits, under 2^18 bytes.

Units
=====

=============== =================== =========================================
unit            module              role
=============== =================== =========================================
top             arbor_t1enc         wiring, the six memory instances and the
                                    code-block memory slot multiplexer
registers       arbor_t1enc_regs    APB slave, descriptor queue, status,
                                    sticky bits, interrupt, counters
load            arbor_t1enc_load    sample handshake, format conversion,
                                    range check, OR of magnitudes, sample
                                    count, write queues, buffer ownership
modeller        arbor_t1enc_ctx     pass schedule, state memory, context
                                    window, contexts, run length, sign
                                    coding, style flags, item stream
MQ coder        arbor_t1enc_mq      context states, Qe ROM, A/C/CT/B,
                                    renormalisation, byte-out, flush, raw
                                    packer
packer, output  arbor_t1enc_out     bytes into words, pass table, record,
                                    output register, done events
memories        arbor_sram_sp (x6)  common single-port wrapper: four
                                    code-block banks, two state banks
checkers        chk/\*_chk.sv       bound SVA (see `Checkers`_)
=============== =================== =========================================

Signals carry the prefix of the unit that drives them (``regs_``, ``ld_``,
``ctx_``, ``mq_``, ``out_``); pipeline registers carry a stage suffix
(``_s0``, ``_s1``, ...).

Top-level ports
===============

============== ===== ============ ===========================================
port           dir   width        meaning
============== ===== ============ ===========================================
clk            in    1            clock
rst_n          in    1            asynchronous reset, active low
apb_psel       in    1            APB select
apb_penable    in    1            APB enable (access phase)
apb_pwrite     in    1            APB write
apb_paddr      in    8            APB byte address
apb_pwdata     in    32           APB write data
apb_pstrb      in    4            APB write byte strobes
apb_prdata     out   32           APB read data
apb_pready     out   1            always 1: no wait states
apb_pslverr    out   1            error response
irq            out   1            level interrupt
cb_valid       in    1            sample valid
cb_ready       out   1            sample ready
cb_data        in    MAG_W + 1    sample: sign-magnitude, ``[MAG_W]`` sign
                                  (1 = negative), ``[MAG_W-1:0]``
                                  magnitude; or two's complement, by the
                                  block's FORMAT
cb_last        in    1            last sample of the code block
cw_valid       out   1            output word valid
cw_ready       in    1            output word ready
cw_data        out   32           codeword bytes or a record word
cw_rec         out   1            1: record word
cw_bytes       out   3            codeword bytes in this word: 4, or 1..4
                                  on a block's last codeword word; 0 on
                                  record words
cw_last        out   1            final word of a block's record
============== ===== ============ ===========================================

Both streams follow the valid/ready rule: a beat transfers on a rising
edge with valid and ready high; once valid is high it stays high, with
the payload unchanged, until the transfer. The block holds ``cw_*`` to
it; the source must hold ``cb_*`` to it. Every output port comes from a
flop; no input port reaches an output port combinationally.

Samples of a block arrive in raster order: row 0 columns 0..W-1, then row
1, and so on, one sample per beat, W x H beats, the last with
``cb_last``. Samples with no descriptor queued wait (``cb_ready`` low);
this is not an error.

Register map
============

APB4, 32-bit data, byte addresses, zero wait states. The address is
decoded and registered in the setup phase. An address that is not
listed, or not a multiple of 4, is unmapped: the access completes with
``apb_pslverr`` high, read data zero and no side effect. Writes honour
``apb_pstrb`` per byte (a DESC write needs all four). Writes to
read-only registers are ignored without error. Reserved bits read as
zero.

====== ========== ====== =========================================== ==========
offset name       access fields                                      reset
====== ========== ====== =========================================== ==========
0x00   ID         RO     [31:0] 0x41543145 ("AT1E")                  const
0x04   PARAM      RO     [4:0] MAG_W, [11:8] QUEUE_DEPTH, [22:16]    const
                         largest side (64), [29:24] PASS_MAX
0x08   VERSION    RO     [15:8] major = 1, [7:0] minor = 0           0x00000100
0x0C   DESC       WO     push a descriptor (below); reads 0          --
0x10   STATUS     RO     [0] BUSY, [1] LOAD, [2] CODE, [3] QFULL,    0
                         [6:4] QCOUNT, [12:8] PLANE, [17:16] PASS
0x14   STICKY     RW1C   [0] BLOCK_DONE, [1] MARKER_DONE,            0
                         [2] SHORT_ERR, [3] LONG_ERR, [4] RANGE_ERR,
                         [5] DESC_ERR, [6] QFULL_ERR
0x18   IRQ_EN     RW     interrupt enable, STICKY layout             0
0x1C   BLOCK_CNT  RO     block records sent, wraps at 2^32           0
0x20   ERROR_CNT  RO     marker records sent, wraps at 2^32          0
====== ========== ====== =========================================== ==========

DESC fields:

======= ======== ==========================================================
bits    field    meaning
======= ======== ==========================================================
[6:0]   WIDTH    code-block width in samples, 1 to 64
[14:8]  HEIGHT   code-block height in samples, 1 to 64
[17:16] ORIENT   LL 0, HL 1, LH 2, HH 3 (arbor-dwt's band codes)
[23:18] STYLE    code-block style, bit i of the COD marker's code-block
                 style at bit 18 + i: [18] BYPASS, [19] RESET, [20]
                 TERMALL, [21] VCAUSAL, [22] PTERM, [23] SEGMARK
[24]    FORMAT   0: sign-magnitude; 1: two's complement of MAG_W + 1 bits
others  --       reserved, must be 0
======= ======== ==========================================================

Width x height is at most 4,096 by these ranges. A DESC write is
answered with PSLVERR and pushes nothing when:

- the descriptor is illegal: WIDTH or HEIGHT is 0 or above 64, PTERM is
  set (predictable termination is not in this release), a reserved bit
  is set, or any ``apb_pstrb`` bit is 0. DESC_ERR is set.
- the queue is full (legal descriptor): QFULL_ERR is set. Full is judged
  at the rising edge that ends the setup phase, counting a pop at that
  edge; the push happens at the edge that ends the access phase.

An illegal descriptor sets DESC_ERR only, whether or not the queue is
full. Both bits are set at the edge that ends the rejected access phase.

STATUS: BUSY = QCOUNT > 0 or LOAD or CODE or the output unit holds any
part of a block. LOAD = the load unit holds a block (from its descriptor
pop to its block token being taken). CODE = the context modeller holds a
block. QFULL = QCOUNT = QUEUE_DEPTH. QCOUNT = descriptors queued and not
yet popped by the load. PLANE and PASS: bit-plane index and pass type
(CUP 0, SPP 1, MRP 2) of the pass the modeller was in one cycle earlier,
0 in the cycle after one in which it is in no pass (not CODE, or between
two passes, a gap that often lasts a single cycle).

STICKY bits are set by events and cleared by writing 1; a set on the same
cycle as a clear wins. An event pulse sets its bit at the rising edge
that ends the pulse; a clear takes effect at the edge of the write's
access phase. ``irq`` is a flop loaded with the next value of
``|(STICKY & IRQ_EN)``.

=========== ==============================================================
bit         set when
=========== ==============================================================
BLOCK_DONE  the final word (``cw_last``) of a block record transfers
MARKER_DONE the final word of a marker record transfers
SHORT_ERR   ``cb_last`` arrives before sample W x H
LONG_ERR    sample W x H arrives without ``cb_last``
RANGE_ERR   a two's complement sample equals -2^MAG_W (magnitude does not
            fit MAG_W bits)
DESC_ERR    an illegal descriptor write is rejected
QFULL_ERR   a descriptor write finds the queue full
=========== ==============================================================

BLOCK_CNT counts BLOCK_DONE events, ERROR_CNT counts MARKER_DONE events.

Block flow
==========

::

   descriptor queue ──pop──► load (buffer b) ──token──► ctx (buffer b) ──►
   mq ──► out ──► codeword words, record

- The load pops the queue head when the queue is not empty, a buffer is
  free and no block is in its front (the previous block has moved to the
  token register); it assigns the block the next sequence number (8 bits,
  counting every popped descriptor from 0 after reset) and takes buffer 0
  when both are free. ``ld_desc_pop`` and ``cb_ready`` rise one cycle
  after the decision, so the first sample can be taken in the pop cycle.
  ``cb_ready`` rises at most LD_GAP = 4 cycles after the previous block's
  last sample if these hold (as built: one idle cycle), so consecutive
  blocks load at one sample per clock with at most 4 idle cycles between
  them.
- At the block's end the block moves from the front to the single token
  register. If that still holds the previous block's token, the block
  waits in the front with ``cb_ready`` low until the token is taken. In
  the token register it waits until its writes have been performed (at
  most LD_DRAIN = 4 cycles after its last sample) and is offered: buffer,
  descriptor, sequence number, number of bit-planes, and for a discarded
  block the discard flag and cause (planes 0). The number of bit-planes is
  registered from the OR while the writes drain.
- The modeller takes the token when idle, codes the block from the
  buffer, and releases the buffer after its last read. A zero-plane block
  and a discarded block are never read: the load frees a discarded
  block's buffer itself, the modeller frees a zero-plane block's buffer
  when it takes the token.
- Two buffers: one block codes while the next loads. The load stalls
  (``cb_ready`` low) only when both buffers are held.

Sample input and load
=====================

Format conversion: with FORMAT = 0 the sample is taken as sign
``cb_data[MAG_W]`` and magnitude ``cb_data[MAG_W-1:0]`` (a magnitude of
zero with sign 1 is stored as is and never coded). With FORMAT = 1 the
sample is a two's complement value v of MAG_W + 1 bits: sign = (v < 0),
magnitude = ``abs(v)``; v = -2^MAG_W has no MAG_W-bit magnitude: RANGE_ERR, the
block is loaded to its end and discarded (cause RANGE).

The load ORs the magnitudes of the block; the number of bit-planes is
``planes = bit length of the OR`` (0 to MAG_W; 0 for an all-zero block).

Sample count: samples are counted against W x H. ``cb_last`` on sample
k < W x H: the block is discarded at that sample (SHORT), the next sample
belongs to the next block. Sample W x H without ``cb_last``: the block
is discarded (LONG) and the following samples are taken and dropped up
to and including the next ``cb_last``. A RANGE error does not change the
count rules; the causes found are reported together.

Conversion, range check, sample count, the OR and the word pairing all
act at the edge that takes the sample; the two's complement negation is
that stage's one adder. ``ld_range_err`` pulses for every offending
sample. A LONG block's marker token is issued at sample W x H; the
samples dropped after it belong to no block and set no sticky bit,
RANGE_ERR included (STATUS.LOAD is low while only dropping). Words of a
discarded block already queued are still written into its buffer before
its token is offered, which frees it.

Code-block memory
=================

Four banks, one ``arbor_sram_sp`` each (ADDR_W = 11, DATA_W = 2 x SMP_W),
mapped to fakeram7_2048x39 under ``ARBOR_ASAP7``. Bank j holds the rows
r with r mod 4 = j. A word holds two horizontally adjacent samples of one
row, the even column in bits ``[SMP_W-1:0]``; a sample is ``{sign,
magnitude}`` with the sign in its top bit.

::

   sample (r, c) of buffer b:  bank  = r[1:0]
                               addr  = {1'b0, b, r[5:2], c[5:1]}
                               half  = c[0]   (0: bits [SMP_W-1:0])

A read at one address in all four banks returns the two stripe columns
2k and 2k+1 of stripe s: eight samples. Half of each macro is used; the
number of macros is set by the port bandwidth, not by capacity (see
`Memory choice`_).

Load writes: a word is complete when its odd-column sample arrives, or at
the last sample of a row when W is odd (the odd half is then written as
zero). Each bank has a two-word write queue (LD_WQ_DEPTH = 2) and writes
only in write slots. Two entries suffice at one sample per clock: words of
one bank complete at most one per two samples, except that for odd W a
row's last word completes one sample after the word before it; the next
three rows go to the other banks, so the second entry drains. Samples of rows beyond H or columns beyond W are
never written, and the modeller masks them. A completed word enters its
bank's queue, or goes straight to the bank's port flops when the queue is
empty and the next cycle is a write slot; each queue entry carries its
buffer bit, so a token waits only for its own buffer's words while the
next block already writes the other buffer.

Slots: the modeller owns a free-running toggle ``ctx_slot`` (a flop).
In read slots (``ctx_slot`` = 0) the top connects the modeller's
code-block port flops to all four banks; in write slots (1) the load's
per-bank port flops. Both sides hold their flops idle (ce = 0) in the
other's slot.

State memory
============

Two banks, one ``arbor_sram_sp`` each (ADDR_W = 11, DATA_W = 32), bank
``s[0]`` holding stripe s. One word holds the state of a column pair
(2k, 2k+1) of one stripe; address ``{3'b000, s[3:1], k[4:0]}`` (256
words used). Only the block being coded has state, so the state memory
is not double-buffered.

============ =========================================================
bits         field (column 2k in [15:0], column 2k+1 in [31:16])
============ =========================================================
[3:0]        SIG: significant, rows 0..3 of the stripe
[7:4]        VIS: coded in this bit-plane's SPP (reset by every CUP)
[11:8]       REF: refined at least once (MRP context 16)
[15:12]      SGN: sign, 1 = negative, valid where SIG = 1
============ =========================================================

Neighbourhood at one stripe column per clock: while coding stripe s at
column pair k the modeller reads, in one read slot,

- word (s, k) from bank ``s[0]``: the current state of the pair;
- word (s+1, k) from bank ``~s[0]``: row 0 of the next stripe (SIG and
  SGN), the "below" neighbours, not yet changed in this pass;
- the four code-block banks at (buffer, s, k): magnitudes and signs;

and in one write slot writes word (s, k) back after both its columns are
coded. Row 3 of stripe s-1 (the "above" neighbours, SIG and SGN, final
for this pass) comes from a 64-entry line buffer of flops, 2 bits per
column, written as each column of a stripe is coded. At one column per
clock a pair takes two clocks: one read slot and one write slot per bank,
100 % of the state ports and 50 % of the code-block read port.

Rules that keep the state exact:

- In the first pass of a block every state read is taken as zero, so no
  clearing pass is needed; the first pass writes every pair.
- A pass starts its reads only after the previous pass's last write-back
  has been performed (at most two pairs are in flight).
- Rows at or beyond H, columns at or beyond W, and anything outside the
  block read as insignificant; their state bits are written as zero.
- With VCAUSAL the "below" row is taken as insignificant.

Memory choice
-------------

The common wrapper maps one shape, 2048 words of at most 39 bits, to
fakeram7_2048x39. A block is at most 4,096 samples of 18 bits (73,728
bits, one macro's worth), but one stripe column per clock needs four rows
in one read, and the next block must load without taking the coder's
cycles: four row banks with alternating read and write slots give both,
at half occupancy. The state needs a read and a write per pair plus a
read of the stripe below; two banks split by stripe parity give that
with single-port macros. Six fakeram7_2048x39 macros (about 20,300 um2)
are the cost of the single mapped shape; fakeram7_256x32 would hold a
state bank exactly (256 x 32) at a tenth of the area, and
fakeregfile_64x64 (1R1W) would allow a read and a write per cycle, but
neither is mapped by the wrapper. The addresses and word layouts above
do not change if the wrapper later maps those shapes.

Pass schedule
=============

With ``planes`` = P > 0 bit-planes, plane P-1 is coded by a cleanup pass
only, then each lower plane p = P-2 .. 0 by SPP, MRP, CUP in that order.
Passes are numbered k = 0 .. 3P-3 in coding order; a block codes
``passes = 3P - 2`` passes. P = 0 (all samples zero) codes no pass.

Every pass scans stripes s = 0 .. ceil(H/4)-1 top to bottom, in each
stripe the columns c = 0 .. W-1 left to right, in each column the rows
4s .. min(4s+3, H-1) top to bottom.

Coefficient bit modelling
=========================

Neighbours of sample (r, c) while coding stripe s: horizontal
(r, c-1), (r, c+1); vertical (r-1, c), (r+1, c); diagonal (r-1, c-1),
(r-1, c+1), (r+1, c-1), (r+1, c+1). A neighbour outside the block, or in
row 4s+4 under VCAUSAL, is insignificant. Significance is always the
current state, including samples that became significant earlier in the
same pass. h, v, d count the significant horizontal, vertical and
diagonal neighbours (0..2, 0..2, 0..4).

Zero coding contexts (annex D, table D.1)
-----------------------------------------

LL and LH (and HL with h and v exchanged):

== ===== ===== =======
h  v     d     context
== ===== ===== =======
2  any   any   8
1  >= 1  any   7
1  0     >= 1  6
1  0     0     5
0  2     any   4
0  1     any   3
0  0     >= 2  2
0  0     1     1
0  0     0     0
== ===== ===== =======

HH:

===== ====== =======
d     h + v  context
===== ====== =======
>= 3  any    8
2     >= 1   7
2     0      6
1     >= 2   5
1     1      4
1     0      3
0     >= 2   2
0     1      1
0     0      0
===== ====== =======

Sign coding contexts (annex D, tables D.2 and D.3)
--------------------------------------------------

Each horizontal neighbour contributes +1 if significant and positive, -1
if significant and negative, 0 if insignificant; H = the sum clamped to
-1..1. V likewise from the two vertical neighbours. The coded decision is
``sign XOR xorbit`` with sign 1 for negative.

== == ======= ======
H  V  context xorbit
== == ======= ======
1  1  13      0
1  0  12      0
1  -1 11      0
0  1  10      0
0  0  9       0
0  -1 10      1
-1 1  11      1
-1 0  12      1
-1 -1 13      1
== == ======= ======

Magnitude refinement contexts (annex D, table D.4)
--------------------------------------------------

======================================= =======
condition                               context
======================================= =======
REF = 0 and h + v + d = 0               14
REF = 0 and h + v + d > 0               15
REF = 1                                 16
======================================= =======

Run-length context 17, uniform context 18.

Initial MQ states (annex D, table D.7)
--------------------------------------

Context 0: index 4; context 17: index 3; context 18: index 46; all others
index 0. MPS = 0 for all.

Passes
------

Let bit(r, c) = bit p of the magnitude. "Code b in x" appends the item
(context x, decision b); "sign-code" appends the sign decision in the
context and with the xorbit of the tables above, computed at that moment.

SPP, for each sample in scan order with SIG = 0 and ZC context > 0 (at
least one significant neighbour): code bit in its ZC context; set VIS; if
bit = 1, sign-code it and set SIG and SGN.

MRP, for each sample with SIG = 1 and VIS = 0 (significant before this
plane): code bit in its MR context; set REF.

CUP, for each stripe column:

- Run-length mode when the column has four rows (4s + 3 < H) and all
  four samples have SIG = 0, VIS = 0 and ZC context 0. Then: if all four
  bits are 0, code 0 in context 17 and the column is done. Otherwise code
  1 in 17, then the row offset j (0..3) of the first 1 bit as two
  decisions in context 18, j[1] first then j[0]; sign-code that sample,
  set SIG and SGN; continue with the rows below it as below.
- Otherwise, and for the rows after a run-length hit, each sample with
  SIG = 0 and VIS = 0: code bit in its ZC context; if 1, sign-code it and
  set SIG and SGN.
- After the last column, with SEGMARK, code 1, 0, 1, 0 in context 18.
- The CUP clears VIS of every sample.

Style flags
-----------

============ ================================================================
flag         effect
============ ================================================================
BYPASS       passes k >= 10 that are SPP or MRP (planes below the fourth
             coded one) are raw: each decision the pass would code (ZC bit,
             sign, MR bit; the sign raw as 1 = negative, no xorbit) is one
             raw bit; the same samples are selected and the same state
             updates happen. CUP passes stay MQ coded. Terminations: MQ
             after CUP k = 9 and every later CUP; raw after every raw MRP.
RESET        after every pass the 19 contexts return to their initial states
TERMALL      every pass is terminated: an MQ pass with a flush, a raw pass
             with a raw termination
VCAUSAL      row 4s + 4 is insignificant while coding stripe s, for every
             context (ZC, sign, MR, run-length eligibility)
SEGMARK      1, 0, 1, 0 in context 18 at the end of every CUP, before its
             termination
PTERM        not in this release: a descriptor with PTERM is rejected
============ ================================================================

The last pass of a block (CUP of plane 0) is always terminated. A
terminated MQ segment is followed, at the next MQ decision, by INITENC
(contexts keep their states unless RESET). A raw segment starts at its
first raw bit with an empty byte.

MQ coder
========

The encoder of JPEG 2000 Part 1, annex C: registers A (16 bits), C (28
bits), CT (4 bits), B (the byte held for carry, 8 bits), and per context
an index I(cx) (6 bits) and MPS(cx).

Probability estimation (annex C, table C.2)
-------------------------------------------

===== ====== ==== ==== ====== === ===== ====== ==== ==== ======
index Qe     NMPS NLPS SWITCH     index Qe     NMPS NLPS SWITCH
===== ====== ==== ==== ====== === ===== ====== ==== ==== ======
0     0x5601 1    1    1          24    0x1C01 25   22   0
1     0x3401 2    6    0          25    0x1801 26   23   0
2     0x1801 3    9    0          26    0x1601 27   24   0
3     0x0AC1 4    12   0          27    0x1401 28   25   0
4     0x0521 5    29   0          28    0x1201 29   26   0
5     0x0221 38   33   0          29    0x1101 30   27   0
6     0x5601 7    6    1          30    0x0AC1 31   28   0
7     0x5401 8    14   0          31    0x09C1 32   29   0
8     0x4801 9    14   0          32    0x08A1 33   30   0
9     0x3801 10   14   0          33    0x0521 34   31   0
10    0x3001 11   17   0          34    0x0441 35   32   0
11    0x2401 12   18   0          35    0x02A1 36   33   0
12    0x1C01 13   20   0          36    0x0221 37   34   0
13    0x1601 29   21   0          37    0x0141 38   35   0
14    0x5601 15   14   1          38    0x0111 39   36   0
15    0x5401 16   14   0          39    0x0085 40   37   0
16    0x5101 17   15   0          40    0x0049 41   38   0
17    0x4801 18   16   0          41    0x0025 42   39   0
18    0x3801 19   17   0          42    0x0015 43   40   0
19    0x3401 20   18   0          43    0x0009 44   41   0
20    0x3001 21   19   0          44    0x0005 45   42   0
21    0x2801 22   19   0          45    0x0001 45   43   0
22    0x2401 23   20   0          46    0x5601 46   46   0
23    0x2201 24   21   0
===== ====== ==== ==== ====== === ===== ====== ==== ==== ======

The table is ROM functions ``mq_qe``, ``mq_nmps``, ``mq_nlps``,
``mq_switch`` in the definitions file.

Procedures
----------

::

   INITENC   A = 0x8000; C = 0; CT = 12; B = none (a dummy byte that is
             never output; no carry can reach it)

   ENCODE(cx, d)
     qe = Qe(I(cx)); A = A - qe
     if d == MPS(cx):                              (CODEMPS)
       if A & 0x8000 == 0:
         if A < qe: A = qe  else: C = C + qe
         I(cx) = NMPS(I(cx)); RENORME
       else: C = C + qe
     else:                                         (CODELPS)
       if A < qe: C = C + qe  else: A = qe
       if SWITCH(I(cx)): MPS(cx) = 1 - MPS(cx)
       I(cx) = NLPS(I(cx)); RENORME

   RENORME   repeat: A = A << 1; C = C << 1; CT = CT - 1;
                     if CT == 0: BYTEOUT
             until A & 0x8000

   BYTEOUT   if B == 0xFF:
               output B; B = C >> 20; C = C & 0xFFFFF; CT = 7
             elif C < 0x8000000:
               output B; B = C >> 19; C = C & 0x7FFFF; CT = 8
             else:                                 (carry into B)
               B = B + 1
               if B == 0xFF:
                 C = C & 0x7FFFFFF; output B; B = C >> 20;
                 C = C & 0xFFFFF; CT = 7
               else:
                 output B; B = (C >> 19) & 0xFF; C = C & 0x7FFFF; CT = 8
             ("output B" outputs nothing for the dummy)

   FLUSH     (SETBITS) t = C + A; C = C | 0xFFFF; if C >= t: C = C - 0x8000
             C = C << CT; BYTEOUT; C = C << CT; BYTEOUT
             if B != 0xFF: output B     (a segment never ends with 0xFF)

After every RENORME, 0x8000 <= A <= 0xFFFF. An MQ segment opens (INITENC)
at its first OP_MQ or OP_MQ_TERM item after a block start, an MQ
termination or a raw segment; a termination of a segment with no decision
runs INITENC then FLUSH (two bytes, 0xFF 0x7F).

Raw packer
----------

Raw bits fill a byte from its MSB. A completed byte is output; if it is
0xFF, it is held back and the next byte has 7 bit positions (its MSB is a
stuffed 0). Termination: if the byte in progress holds at least one bit,
first output a held 0xFF, then fill the remaining positions with 0, 1,
0, 1, ... (first pad bit 0) and output the byte; a held 0xFF with no bit
after it is dropped, so a raw segment never ends with 0xFF. A raw segment
with no bit is empty.

Pipeline
--------

One item per clock at the input (``mq_ctx_ready`` is a flop, with one
skid register behind it). s0 to s2 advance together, whenever the s3 skid
register is empty:

====== ========================================================================
stage  work
====== ========================================================================
s0     item register (op, cx, bit, info); context-state read (19 x {I, MPS},
       flops) for cx, with the state that s2 writes in the same cycle passed
       through
s1     the Qe rows {Qe, NMPS, NLPS, SWITCH} of the index read in s0, of its
       NMPS and NLPS successors and of the context's initial state; the
       decision in s2 selects one (forwarding, below) into the s2 registers
s2     the A loop: A - qe and A < 2 qe side by side (both operands from
       flops); MPS/LPS path, conditional exchange; the shift count n =
       leading zeros of the new A (1..15, or 0), A - qe and qe shifted side
       by side and selected; the new context state written to the context
       table at the end of the cycle; C addend (qe or 0) and n registered
       for s3; a termination takes A to s3 and reloads A = 0x8000
s3     the C loop: C = (C + addend) << n with CT, at most one BYTEOUT per
       clock; a decision whose renormalisation reaches CT = 0 again holds s3
       one more clock per additional byte-out (its item register plus one
       skid register, then the stages before stall and ``mq_ctx_ready``
       drops); the flush takes two clocks (SETBITS, C << CT and the first
       byte-out; the second byte-out and the last B); the raw packer
s4     output queue of four entries and the output register: s3 pushes up to
       two entries per clock (a completed raw byte after a held 0xFF, a
       padded raw byte after one, the last flush byte after the second
       byte-out) and only while two are free; the register takes the queue
       head, or the first pushed entry when the queue is empty
====== ========================================================================

From an item taken to its first byte offered to out: MQ_LAT = 4 cycles.
Whether a decision stays in s3 for a further byte-out is decided from
flops (n, CT, B), not from the carry of the cycle's add: a remaining shift
of exactly 7 after a byte-out of B = 0xFE is taken as stuffed, which costs
one clock without a byte when no carry comes (C, CT and the bytes follow
annex C exactly; only that rare clock is beyond X in the cycle model).
SETBITS needs no compare of C with C + A: ``C | 0xFFFF >= C + A`` holds
exactly when ``C[15:0] + A`` does not carry out of 16 bits, so C becomes
``{C[27:16], that carry, 0x7FFF}``.

Forwarding for back-to-back decisions of one context: a decision in s1
read the context table before the decision ahead of it (in s2) wrote it.
When both have the same context, the later decision takes the state the
earlier one produces: its index is one of I, NMPS(I), NLPS(I) of the
earlier decision's input state and its MPS flips on an LPS with SWITCH,
so s1 looks up all three rows and the earlier decision's outcome in s2
(keep, NMPS, NLPS) selects among them as the s2 registers load. A decision
two items behind reads the table in s0 in the cycle the write happens and
takes the written state through. Context resets (RESET, block start) take
effect for the next item: they select the initial-state row in s1 and
the initial state in s0 in the same way.

The MQ coder forwards OP_PASS_END items as KIND_PASS after every byte of
the pass has been output, adding the truncation allowance EXTRA:

======================================== =====
segment state at the pass end            EXTRA
======================================== =====
terminated (flush or raw termination)    0
MQ segment open                          5
raw segment open                         (held 0xFF ? 1 : 0) + (byte in
                                         progress has a bit ? 1 : 0)
no segment open                          0
======================================== =====

OP_BLOCK_START and OP_BLOCK_END are forwarded as KIND_BLOCK_START and
KIND_BLOCK_END in order, with their info unchanged. OP_BLOCK_START resets
all contexts to their initial states and closes any segment state.
``mq_out_info`` is zero on KIND_BYTE items and ``mq_out_byte`` is
meaningful only on them.

Truncation lengths
==================

Let N_k be the codeword bytes output at the end of pass k and
V_k = N_k + EXTRA_k. The length reported for pass k is::

   L_last = V_last                        (exact: the last pass is terminated)
   L_k    = min(V_k, L_(k+1))             k = last-1 .. 0

So L_k is exact for a terminated pass and never exceeds the length of
the next terminated pass. For an open MQ segment, the N_k bytes plus B
and the four bytes that will hold C's 27 pending bits give a prefix from
which the decoder (padding with 0xFF, annex C) decodes every decision of
passes 0..k. For a raw segment the prefix holds every bit coded. Any
longer prefix is also a valid truncation point; software that cuts at
L_k and finds 0xFF as the last byte cuts one byte later.

Output words and records
========================

Codeword words: codeword byte i goes to bits ``[8(i mod 4)+7 : 8(i mod
4)]`` of word i / 4 (little-endian: the first byte in bits [7:0]);
``cw_rec`` = 0, ``cw_bytes`` = 4, and on the block's last codeword word
1..4 with the unused high bytes zero. A block with an empty codeword has
no codeword word.

Then the record, ``cw_rec`` = 1, ``cw_bytes`` = 0, ``cw_last`` on its
final word:

===== ======================================================================
word  fields
===== ======================================================================
R0    [7:0] sequence number, [15:8] planes, [23:16] passes, [26:24] cause
      (marker only: [24] SHORT, [25] LONG, [26] RANGE), [31:28] type
      (1 = block, 2 = marker), others 0
R1    [19:0] codeword length in bytes (0 for a marker), [21:20] ORIENT,
      [27:22] STYLE, [28] FORMAT (the descriptor's), others 0
P_k   one word per pass, from the last pass k = passes-1 down to k = 0:
      [19:0] L_k, [25:20] k, [27:26] pass type (CUP 0, SPP 1, MRP 2),
      [28] raw, [29] terminated, others 0
===== ======================================================================

A block record has 2 + passes words. An all-zero block sends R0 with
planes = passes = 0 and R1 with length 0: two words, no codeword. A
discarded block sends a marker record: R0 (type 2, cause, planes and
passes 0) and R1 (length 0), two words, and no codeword word; it comes
in order after the records of the blocks before it.

Worked examples
===============

Computed from the tables and procedures above. Decisions are listed as
(context, bit).

2 x 2 block, LL, style 0, samples row 0: 5, -3; row 1: 0, 1. Planes 3,
passes 7.

::

   pass 0 CUP p=2   (0,1) (9,0) (3,0) (5,0) (1,0)
   pass 1 SPP p=1   (3,0) (5,1) (12,1) (3,0)
   pass 2 MRP p=1   (15,0)
   pass 3 CUP p=1   (none)
   pass 4 SPP p=0   (3,0) (3,1) (10,1)
   pass 5 MRP p=0   (16,1) (15,1)
   pass 6 CUP p=0   (none)
   codeword  04 EA 4F          L_0 .. L_6 = 3 3 3 3 3 3 3
   words     0x004FEA04 (cw_bytes 3), R0 0x10070300, R1 0x00000003,
             then P_6 .. P_0

The same samples as HH:

::

   pass 0 CUP p=2   (0,1) (9,0) (1,0) (1,0) (3,0)
   pass 1 SPP p=1   (1,0) (1,1) (12,1) (4,0)
   pass 2 MRP p=1   (15,0)
   pass 3 CUP p=1   (none)
   pass 4 SPP p=0   (4,0) (4,1) (10,1)
   pass 5 MRP p=0   (16,1) (15,1)
   pass 6 CUP p=0   (none)
   codeword  04 6D D3

1 x 4 block (W = 1, H = 4), LL, samples 0, 0, -2, 0 top to bottom.
Planes 2, passes 4.

::

   pass 0 CUP p=1   (17,1) (18,1) (18,0) (9,1) (3,0)
   pass 1 SPP p=0   (3,0) (3,0)
   pass 2 MRP p=0   (14,0)
   pass 3 CUP p=0   (0,0)

   style 0         codeword 07               L = 1 1 1 1
   style SEGMARK   + (18,1) (18,0) (18,1) (18,0) after each CUP;
                   codeword 07 32            L = 2 2 2 2
   style TERMALL   codeword 07 FF 7F 7F FF 7F   L = 1 3 4 6

Context modeller
================

The modeller runs the pass schedule of a block and emits an item stream
to the MQ coder, one item per clock at most.

Per-stripe-column pipeline
--------------------------

::

   stage  F    read slot: issue reads of pair (s, k): code-block banks, state
               word (s, k), state word (s+1, k)
          M    SRAM access
          R    read data registered; then bit p, sign, state and the
               "below" row of both columns extracted into a pair queue of
               four entries (entries 0 and 1 feed the window)
          W    window: columns c-1, c, c+1 of rows 4s-1 .. 4s+4 (SIG, SGN),
               column c's VIS, REF, bit p and sign; row 4s-1 from the line
               buffer, row 4s+4 from the "below" word
          D    decide: the column's items (at most COL_ITEMS_MAX = 10: four
               ZC and four signs, or a run-length decision, two uniform,
               one sign and three ZC and signs) and its new state, all four
               rows chained in one cycle; registered
          S    serialiser: one item per clock, lowest slot first; loads the
               next column's items when it sends its last one or is empty
          WB   write slot: pair (s, k) written back when both columns are
               decided; line buffer entries of row 4s+3 written

The new SIG and SGN of column c feed the window for column c+1 in the
next cycle (the only feedback loop of the modeller). A column with n > 0
items spends n clocks in S and holds D and W for n - 1 clocks; a column
with no item spends one clock. Between passes the modeller emits the
pass's tail items (segmentation symbols, the termination, OP_PASS_END)
and refills F..W: at most PASS_OVH = 8 cycles per pass beyond the
column and item clocks.

Window and queue depths as built:

- The window is the pair queue's entry 0 (the centre column, and the
  right one for an even column), entry 1 (the right column of an odd
  column), a register of column c-1 as decided (rows 4s-1 .. 4s+4), and
  two registers of row 4s-1 for columns c and c+1, loaded from the line
  buffer as the window moves (with a bypass when a stripe of width 1 or 2
  reads the entry written in the same cycle). Nothing is read above
  stripe 0 or right of column W-1.
- Four queue entries keep one read in every read slot: a pair popped at
  one edge frees the entry whose read arrives six cycles later, two pairs
  on at one column per clock. Reads are issued against credits (free
  entries not yet reserved).
- Write-back goes through a two-word queue, drained one word per write
  slot; the first read of a pass, and of a block, waits until it is
  empty.
- The serialiser holds one group of up to 11 slots: the run-length
  decision, the two uniform decisions, then per row j the ZC or MR item
  (slot 3 + 2j) and its sign (slot 4 + 2j). OP_BLOCK_START, each pass
  tail (four segmentation symbols, the termination, OP_PASS_END) and
  OP_BLOCK_END are groups of their own.

Odd widths: the last pair of a stripe then holds one column, so the reads
of a stripe need 2 ceil(W/2) = W + 1 clocks. A pass in which most columns
have no item is read-bound and spends up to one clock per stripe more
than its column visits: for odd W up to ceil(H/4) cycles per pass beyond
the cycle model's bound (for example W = 1, H = 64: 16 per pass). Even
widths are not affected.

Item order
----------

For each block: OP_BLOCK_START (info: ORIENT, STYLE, FORMAT), then for
each pass its decisions (OP_MQ or OP_RAW), then with SEGMARK after a CUP
four OP_MQ in context 18, then OP_MQ_TERM or OP_RAW_TERM if the pass is
terminated, then OP_PASS_END (info: pass type, raw, terminated, reset =
RESET flag); finally OP_BLOCK_END (info: sequence, planes, passes, cause,
marker). A discarded block and a zero-plane block send OP_BLOCK_START
and OP_BLOCK_END only.

Packer and output
=================

The out unit takes one item per clock (``out_mq_ready`` a flop), packs
KIND_BYTE bytes into words, counts the block's bytes (N), stores V_k =
N + EXTRA and the pass flags for each KIND_PASS in the pass table
(PASS_MAX entries of LEN_W + 4 bits, flops), and at KIND_BLOCK_END sends
the partial last codeword word, R0, R1 and the pass words from the last
pass down with the running minimum. It takes items into its item
register and one skid register, and processes none while it sends a
record. The pass index k of a pass word is the position of its KIND_PASS
item in the block (0 first). ``cw_*`` come from an output register; a
word moves to it in the cycle it empties or transfers, so ``cw_ready``
high gives one word per clock with no bubble after a stall; a byte that
completes a word waits in the item register while the output register is
full. ``out_active`` (a flop, one cycle behind) is high while a block is
open (KIND_BLOCK_START taken, KIND_BLOCK_END not yet), a record is being
sent, a word is in the output register or an item is in the item or skid
register. A record for more than PASS_MAX passes keeps the first PASS_MAX
entries (the checker flags it; the modeller never sends one).

Errors
======

============================== ==============================================
event                          response
============================== ==============================================
cb_last before sample W x H    block discarded at that sample, SHORT_ERR,
                               marker record (cause SHORT); the next sample
                               starts the next block
sample W x H without cb_last   block discarded, LONG_ERR, marker (LONG);
                               samples dropped through the next cb_last
two's complement -2^MAG_W      RANGE_ERR; loading continues to the block's
                               end, then discarded with a marker (RANGE,
                               with SHORT or LONG if also found)
samples, no descriptor         cb_ready low until a descriptor is queued and
                               a buffer is free; not an error
illegal descriptor write       PSLVERR, not pushed, DESC_ERR
descriptor write, queue full   PSLVERR, dropped, QFULL_ERR
unmapped or unaligned address  PSLVERR, read data zero, no side effect
cw_ready low                   the block stalls (out, then mq, ctx, load as
                               buffers fill); nothing is lost or reordered
reset at any time              queue empty, buffers free, all units idle,
                               registers at reset values after release
============================== ==============================================

A source that stops inside a block holds the load in that block
(STATUS.LOAD stays 1), or after a LONG error in its drop through
``cb_last`` (STATUS.LOAD 0), until its samples resume; there is no ABORT,
and no register write ends that wait, only rst_n does.

Cycle model
===========

For a block let D = items that code a symbol (MQ decisions including
run-length, uniform and segmentation symbols, and raw bits), E = stripe
column visits with no symbol (every pass visits ceil(H/4) x W columns),
P = passes, T = terminations, X = byte-outs beyond the first within one
decision. With ``cw_ready`` high, from the cycle the modeller takes the
block token to the cycle the MQ coder takes its OP_BLOCK_END:

::

   cycles <= D + E + PASS_OVH x P + MQ_TERM_CYC x T + X + BLOCK_OVH
             (PASS_OVH = 8, MQ_TERM_CYC = 4, BLOCK_OVH = 16)

plus, from the second block on, the words of the previous block's record
beyond what the pipeline hides (at most 2 + PASS_MAX cycles). The tests
print each block's cycles beside D + E and the bound, with D, E, T and X
from the model. Loading overlaps coding: while a block codes, the next
block's samples are taken at one per clock. The MQ coder takes one
decision per clock except for X and terminations.

Pipelining rules for 400 MHz
============================

At the ASAP7 slow corner a 32-bit add takes about 1.1 ns of the 2.5 ns
cycle, so:

- at most one carry-propagate adder or one magnitude compare in series
  per stage. The MQ A loop (s2) computes A - qe and A < 2 qe side by side
  from flops, then a multiplexer and a 16-bit leading-zero shift; the C
  loop (s3) is one 28-bit add followed by a shift and the byte-out
  selection. These two loops are the paths to watch in the trial
  synthesis;
- SRAM address, data, write enable and chip enable from flops (through
  the slot multiplexer whose select is a flop); SRAM read data registered
  before any logic;
- APB address decode and the descriptor checks registered in the setup
  phase;
- every output port from a flop; every unit's ready output is a flop
  (skid registers where needed), so no combinational path crosses more
  than one unit boundary;
- the modeller's D stage chains four rows of small logic (no adder); if
  the trial synthesis finds it long, D may be split as long as the
  column-to-column SIG/SGN feedback stays one cycle.

Unit interfaces
===============

Widths refer to ``rtl/arbor_t1enc/arbor_t1enc_defs.vh``. Every unit has
``clk``, ``rst_n`` and the parameter MAG_W. "Pulse" means high for one
cycle. Every unit output is a flop. Streams between units follow the
valid/ready rule.

arbor_t1enc_regs
----------------

==================== === ============ =========================================
port                 dir width        meaning
==================== === ============ =========================================
apb_psel ..          in  --           APB slave inputs as at the top level
apb_prdata,          out --           APB slave outputs as at the top level
apb_pready,
apb_pslverr
regs_desc_valid      out 1            the queue is not empty
regs_desc_width      out SIDE_W       head descriptor WIDTH
regs_desc_height     out SIDE_W       head HEIGHT
regs_desc_orient     out ORIENT_W     head ORIENT
regs_desc_style      out STYLE_W      head STYLE
regs_desc_fmt        out 1            head FORMAT
ld_desc_pop          in  1            pulse: pop the head (only when valid)
ld_active            in  1            STATUS.LOAD
ctx_active           in  1            STATUS.CODE
ctx_plane            in  PLANE_W      STATUS.PLANE
ctx_ptype            in  PTYPE_W      STATUS.PASS
out_active           in  1            out holds part of a block (for BUSY)
ld_short_err         in  1            pulse: SHORT_ERR
ld_long_err          in  1            pulse: LONG_ERR
ld_range_err         in  1            pulse: RANGE_ERR
out_block_done       in  1            pulse: BLOCK_DONE, BLOCK_CNT + 1
out_marker_done      in  1            pulse: MARKER_DONE, ERROR_CNT + 1
irq                  out 1            interrupt
==================== === ============ =========================================

The head fields are valid while regs_desc_valid is high and change only
at a pop or at the push into an empty queue.

arbor_t1enc_load
----------------

==================== === ============ =========================================
port                 dir width        meaning
==================== === ============ =========================================
cb_valid, cb_data,   in  --           sample stream
cb_last
cb_ready             out 1            flop
regs_desc_*          in  --           queue head
ld_desc_pop          out 1            pulse: head taken for a new block
ld_active            out 1            a block is held (pop to token taken)
ld_short_err         out 1            pulse, at the offending sample
ld_long_err          out 1            pulse, at sample W x H
ld_range_err         out 1            pulse, at the offending sample
ctx_slot             in  1            memory slot (SLOT_READ / SLOT_WRITE)
ld_cbm_ce            out 4            per-bank chip enable, write slots only
ld_cbm_addr          out 4 x 11       bank j at ``[j*11 +: 11]``
ld_cbm_wdata         out 4 x          bank j at ``[j*CBM_DATA_W +:
                         CBM_DATA_W   CBM_DATA_W]``
ld_blk_valid         out 1            block token valid
ctx_blk_ready        in  1            token taken
ld_blk_buf           out 1            buffer holding the block
ld_blk_width         out SIDE_W       descriptor
ld_blk_height        out SIDE_W
ld_blk_orient        out ORIENT_W
ld_blk_style         out STYLE_W
ld_blk_fmt           out 1
ld_blk_seq           out SEQ_W        sequence number
ld_blk_planes        out PLANE_W      bit-planes (0 to MAG_W)
ld_blk_discard       out 1            1: discarded block (marker)
ld_blk_cause         out CAUSE_W      discard causes
ctx_buf_release      in  1            pulse: the modeller frees a buffer
ctx_buf_release_id   in  1            which buffer
==================== === ============ =========================================

The write enable of the banks is implied (the load only writes); the top
drives ``mem_we`` = 1 in write slots. The token is offered only after the
block's last write has been performed. A discarded block's buffer is
free again when its token is offered.

arbor_t1enc_ctx
---------------

==================== === ============ =========================================
port                 dir width        meaning
==================== === ============ =========================================
ld_blk_*             in  --           block token (see load)
ctx_blk_ready        out 1            token taken (flop)
ctx_buf_release      out 1            pulse: buffer free (after the last
                                      read of the block's last pass, or at
                                      once for a zero-plane block)
ctx_buf_release_id   out 1            which buffer
ctx_active           out 1            a block is held
ctx_plane            out PLANE_W      plane of the current pass
ctx_ptype            out PTYPE_W      type of the current pass
ctx_slot             out 1            free-running slot toggle
ctx_cbm_ce           out 1            code-block read, all four banks, read
                                      slots only
ctx_cbm_addr         out 11           {0, buf, stripe, pair}
cbm_rdata            in  4 x          bank j at ``[j*CBM_DATA_W +:
                         CBM_DATA_W   CBM_DATA_W]``, unregistered
ctx_stm_ce           out 2            state bank chip enables
ctx_stm_we           out 2            state bank write enables (write slots)
ctx_stm_addr         out 2 x 11       bank i at ``[i*11 +: 11]``
ctx_stm_wdata        out 2 x 32       bank i at ``[i*32 +: 32]``
stm_rdata            in  2 x 32       unregistered
ctx_mq_valid         out 1            item valid
mq_ctx_ready         in  1            item taken
ctx_mq_op            out OP_W         OP_* code
ctx_mq_cx            out CX_W         context (OP_MQ)
ctx_mq_bit           out 1            decision or raw bit
ctx_mq_info          out INFO_W       PINFO_* / SINFO_* / EINFO_* fields
==================== === ============ =========================================

arbor_t1enc_mq
--------------

==================== === ============ =========================================
port                 dir width        meaning
==================== === ============ =========================================
ctx_mq_*             in  --           item stream (see ctx)
mq_ctx_ready         out 1            flop
mq_out_valid         out 1            output item valid
out_mq_ready         in  1            output item taken
mq_out_kind          out KIND_W       KIND_BYTE / PASS / BLOCK_START /
                                      BLOCK_END
mq_out_byte          out 8            codeword byte (KIND_BYTE)
mq_out_info          out INFO_W       item info; for KIND_PASS with
                                      ``[10:8]`` = EXTRA
==================== === ============ =========================================

arbor_t1enc_out
---------------

==================== === ============ =========================================
port                 dir width        meaning
==================== === ============ =========================================
mq_out_*             in  --           item stream (see mq)
out_mq_ready         out 1            flop
cw_valid, cw_data,   out --           output stream as at the top level
cw_rec, cw_bytes,
cw_last
cw_ready             in  1
out_active           out 1            holds part of a block
out_block_done       out 1            pulse: a block record's final word
                                      transferred
out_marker_done      out 1            pulse: a marker's final word
                                      transferred
==================== === ============ =========================================

arbor_t1enc (top)
-----------------

Instantiates the five units, four code-block banks ``g_cbm[0..3].u_cbm``
(``arbor_sram_sp``, ADDR_W = 11, DATA_W = CBM_DATA_W) and two state banks
``u_stm0..1`` (ADDR_W = 11, DATA_W = 32). Bank j's inputs are the
modeller's flops when ``ctx_slot`` = SLOT_READ (we = 0) and the load's
flops when SLOT_WRITE (we = 1). No other logic.

Checkers
========

===================== ========================================================
checker               asserts
===================== ========================================================
arbor_hs_chk          valid held and payload stable until ready; bound on
                      cb_*, cw_*, ld_blk_*, ctx_mq_*, mq_out_*
arbor_t1enc_apb_chk   APB: PENABLE only after a setup phase, address and data
                      stable in the access phase; PREADY always 1
arbor_t1enc_regs_chk  queue count 0..QUEUE_DEPTH, never pushed when full nor
                      popped when empty; count = pushes - pops; head stable
                      between pops
arbor_t1enc_load_chk  no write while both buffers idle; one end event per
                      block (token or discard); no write to a buffer the
                      modeller holds; write queue never overflows
arbor_t1enc_ctx_chk   FSM in a legal state; pass order CUP, then SPP, MRP,
                      CUP; passes = 3 planes - 2; reads only in read slots,
                      state writes only in write slots; item count of a
                      column <= COL_ITEMS_MAX
arbor_t1enc_mq_chk    0x8000 <= A <= 0xFFFF at all times (A is renormalised
                      within its own stage and reloaded at reset, block start
                      and termination); CT in 1..12; C within 28 bits; no
                      carry into the dummy byte; context indices < 47; the
                      state a decision codes with equals the in-order table
                      (forwarding); no entry lost or reordered (entries
                      pushed by s3 = entries taken by out + entries in the
                      s4 queue and register, in order)
arbor_t1enc_out_chk   bytes in = codeword bytes out per block; record length
                      2 + passes; cw_last only on a record word; pass table
                      never overrun
arbor_t1enc_mem_chk   only one side drives each bank per slot; the load never
                      writes the buffer the modeller holds
===================== ========================================================

The MQ checker reads the coder's registers by these names inside
``arbor_t1enc_mq``: ``mq_a_q``, ``mq_c_q``, ``mq_ct_q``, ``mq_b_q`` and
``mq_seg_open_q`` (an MQ segment is open in the C loop). Each checker in ``rtl/arbor_t1enc/chk`` ends with its bind; the list is
``rtl/arbor_t1enc/arbor_t1enc_chk.f``. Formal properties are immediate
assertions or a clocked ``assert property`` of one expression.

Test plan and coverage
======================

The model (Python) implements this document: the context modeller and MQ
encoder with every built style flag, and its own MQ decoder and context
decoder, which rebuild every coded block's samples exactly on every block
a test uses. Cover points (``arbor_t1enc_cover.sv``):

================ ==============================================================
group            cover points
================ ==============================================================
contexts         every context 0..18 coded with 0 and with 1; every ZC row of
                 both tables per orientation; every sign (H, V) pair
MQ               carry into B; B = 0xFF then stuffing; carry making B = 0xFF;
                 a decision with two and three byte-outs; back-to-back
                 decisions of one context (MPS then LPS, LPS then LPS,
                 SWITCH); every Qe index reached; a flush with B = 0xFF
run length       hit at rows 0, 1, 2, 3; miss; partial last stripe
styles           each flag alone and BYPASS+TERMALL, BYPASS+RESET,
                 VCAUSAL+SEGMARK, all five; raw segment ending on 0xFF;
                 raw byte stuffing; empty MQ and raw segments
blocks           64x64, 32x32, 64x1, 1x64, 1x1, 4x4, 37x5; all zero; one
                 non-zero sample; full-scale MAG_W; every orientation;
                 sign-magnitude and two's complement
flow             back-to-back blocks with the next loading while one codes;
                 both buffers held; queue full; cw_ready low 64 cycles with a
                 word waiting; random backpressure
errors           SHORT, LONG, RANGE, SHORT+RANGE; illegal descriptor; push to
                 a full queue; unmapped and unaligned APB; reset while
                 loading, coding and sending a record
================ ==============================================================
