// arbor_t1enc context modeller: pass schedule of a code block, code-block and
// state memory reads at one column pair per read slot, the neighbourhood
// window, the annex D contexts of one stripe column per clock, state
// write-back, and the item stream to the MQ coder (the specification,
// sections Pass schedule, Coefficient bit modelling and Context modeller).

module arbor_t1enc_ctx (
    clk,
    rst_n,
    ld_blk_valid,
    ctx_blk_ready,
    ld_blk_buf,
    ld_blk_width,
    ld_blk_height,
    ld_blk_orient,
    ld_blk_style,
    ld_blk_fmt,
    ld_blk_seq,
    ld_blk_planes,
    ld_blk_discard,
    ld_blk_cause,
    ctx_buf_release,
    ctx_buf_release_id,
    ctx_active,
    ctx_plane,
    ctx_ptype,
    ctx_slot,
    ctx_cbm_ce,
    ctx_cbm_addr,
    cbm_rdata,
    ctx_stm_ce,
    ctx_stm_we,
    ctx_stm_addr,
    ctx_stm_wdata,
    stm_rdata,
    ctx_mq_valid,
    mq_ctx_ready,
    ctx_mq_op,
    ctx_mq_cx,
    ctx_mq_bit,
    ctx_mq_info
);
  parameter MAG_W = 17;
  `include "arbor_t1enc_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire ld_blk_valid;
  output reg ctx_blk_ready;
  input wire ld_blk_buf;
  input wire [SIDE_W-1:0] ld_blk_width;
  input wire [SIDE_W-1:0] ld_blk_height;
  input wire [ORIENT_W-1:0] ld_blk_orient;
  input wire [STYLE_W-1:0] ld_blk_style;
  input wire ld_blk_fmt;
  input wire [SEQ_W-1:0] ld_blk_seq;
  input wire [PLANE_W-1:0] ld_blk_planes;
  input wire ld_blk_discard;
  input wire [CAUSE_W-1:0] ld_blk_cause;
  output reg ctx_buf_release;
  output reg ctx_buf_release_id;
  output reg ctx_active;
  output reg [PLANE_W-1:0] ctx_plane;
  output reg [PTYPE_W-1:0] ctx_ptype;
  output reg ctx_slot;
  output reg ctx_cbm_ce;
  output reg [CBM_ADDR_W-1:0] ctx_cbm_addr;
  input wire [CBM_BANKS*CBM_DATA_W-1:0] cbm_rdata;
  output reg [STM_BANKS-1:0] ctx_stm_ce;
  output reg [STM_BANKS-1:0] ctx_stm_we;
  output reg [STM_BANKS*STM_ADDR_W-1:0] ctx_stm_addr;
  output reg [STM_BANKS*STM_DATA_W-1:0] ctx_stm_wdata;
  input wire [STM_BANKS*STM_DATA_W-1:0] stm_rdata;
  output reg ctx_mq_valid;
  input wire mq_ctx_ready;
  output reg [OP_W-1:0] ctx_mq_op;
  output reg [CX_W-1:0] ctx_mq_cx;
  output reg ctx_mq_bit;
  output reg [INFO_W-1:0] ctx_mq_info;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  // Block FSM: the block's items are loaded into the serialiser group by
  // group; START, TAIL and END each load one group, PASS one per column.
  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_START = 3'd1;  // OP_BLOCK_START
  localparam [STATE_W-1:0] ST_PASS = 3'd2;  // stripe columns of a pass
  localparam [STATE_W-1:0] ST_TAIL = 3'd3;  // segmentation symbols, termination, OP_PASS_END
  localparam [STATE_W-1:0] ST_END = 3'd4;  // OP_BLOCK_END

  // Pair queue between the read pipeline and the window. Four entries keep
  // one read per read slot going while the window holds two pairs: a pair
  // popped at edge t frees the entry whose read reaches the queue at t + 6
  // at the latest, two pairs later at one column per clock.
  localparam integer PQ_DEPTH = 4;
  localparam integer PQ_CNT_W = 3;
  localparam [PQ_CNT_W-1:0] PQ_FULL = PQ_DEPTH[PQ_CNT_W-1:0];
  localparam [PQ_CNT_W-1:0] PQ_EMPTY = {PQ_CNT_W{1'b0}};
  localparam [PQ_CNT_W-1:0] PQ_ONE = {{(PQ_CNT_W - 1) {1'b0}}, 1'b1};
  // State write-back queue: two words, as an odd width completes the last
  // single-column pair of a stripe one clock after the pair before it.
  localparam integer WQ_DEPTH = 2;
  localparam integer WQ_CNT_W = 2;
  localparam [WQ_CNT_W-1:0] WQ_FULL = WQ_DEPTH[WQ_CNT_W-1:0];
  localparam [WQ_CNT_W-1:0] WQ_EMPTY = {WQ_CNT_W{1'b0}};
  localparam [WQ_CNT_W-1:0] WQ_ONE = {{(WQ_CNT_W - 1) {1'b0}}, 1'b1};

  // Serialiser slots. A column: the run-length decision, the two uniform
  // decisions of the run's row, then per row j the coding item at 3 + 2j and
  // its sign at 4 + 2j; at most COL_ITEMS_MAX are used at once. A pass tail:
  // four segmentation symbols, the termination, OP_PASS_END.
  localparam integer SLOTS = 11;
  localparam integer SLOT_RL = 0;
  localparam integer SLOT_UNI_HI = 1;
  localparam integer SLOT_UNI_LO = 2;
  localparam integer SLOT_ROW_BASE = 3;
  localparam integer SLOT_SINGLE = 0;  // OP_BLOCK_START, OP_BLOCK_END
  localparam integer SLOT_SEG_FIRST = 0;
  localparam integer SEG_SYMBOLS = 4;
  localparam integer SLOT_TERM = 4;
  localparam integer SLOT_PASS_END = 5;
  // Segmentation symbol: 1, 0, 1, 0 in the uniform context, slot 0 first.
  localparam [SEG_SYMBOLS-1:0] SEG_BITS = 4'b0101;

  // Rows of a stripe column and the six-row window column (rows -1 .. 4).
  localparam integer ROWS = 4;
  localparam integer WROWS = 6;
  localparam [ROWS-1:0] ROWS_ALL = 4'b1111;
  localparam [ROWS-1:0] ROWS_NONE = 4'b0000;
  localparam [WROWS-1:0] WCOL_NONE = 6'b000000;
  localparam integer LB_ENTRIES = 64;  // line buffer: row 4s - 1 of every column

  // Zero-coding contexts (table D.1).
  localparam [CX_W-1:0] ZC_CX_0 = 5'd0;
  localparam [CX_W-1:0] ZC_CX_1 = 5'd1;
  localparam [CX_W-1:0] ZC_CX_2 = 5'd2;
  localparam [CX_W-1:0] ZC_CX_3 = 5'd3;
  localparam [CX_W-1:0] ZC_CX_4 = 5'd4;
  localparam [CX_W-1:0] ZC_CX_5 = 5'd5;
  localparam [CX_W-1:0] ZC_CX_6 = 5'd6;
  localparam [CX_W-1:0] ZC_CX_7 = 5'd7;
  localparam [CX_W-1:0] ZC_CX_8 = 5'd8;
  // Sign-coding contexts (tables D.2 and D.3).
  localparam [CX_W-1:0] SC_CX_9 = 5'd9;
  localparam [CX_W-1:0] SC_CX_10 = 5'd10;
  localparam [CX_W-1:0] SC_CX_11 = 5'd11;
  localparam [CX_W-1:0] SC_CX_12 = 5'd12;
  localparam [CX_W-1:0] SC_CX_13 = 5'd13;
  localparam [CX_W-1:0] CX_NONE = 5'd0;

  // Pair-queue entry: per column h the rows j at bit 4h + j of each 8-bit
  // field; the "below" row and the pair's position flags.
  localparam integer PE_SIG = 0;
  localparam integer PE_VIS = 8;
  localparam integer PE_REF = 16;
  localparam integer PE_SGN = 24;
  localparam integer PE_BIT = 32;  // bit p of the magnitude
  localparam integer PE_SIGN = 40;  // sample sign
  localparam integer PE_BSIG = 48;  // row 4s + 4, both columns
  localparam integer PE_BSGN = 50;
  localparam integer PE_TAG = 52;  // the read tag below
  // Read tag, carried from the read issue into the queue entry.
  localparam integer TG_ROWV = 0;  // rows inside the block
  localparam integer TG_COL1V = 4;  // the odd column is inside the block
  localparam integer TG_LPAIR = 5;  // last pair of the stripe
  localparam integer TG_LSTRIPE = 6;  // last stripe of the block
  localparam integer TG_FSTRIPE = 7;  // stripe 0
  localparam integer TG_PAIR = 8;
  localparam integer TG_STRIPE = TG_PAIR + PAIR_W;
  localparam integer TAG_W = TG_STRIPE + STRIPE_W;
  localparam integer PE_W = PE_TAG + TAG_W;
  // Write-back queue entry: the state word and its pair.
  localparam integer WE_DATA = 0;
  localparam integer WE_PAIR = STM_DATA_W;
  localparam integer WE_STRIPE = WE_PAIR + PAIR_W;
  localparam integer WE_W = WE_STRIPE + STRIPE_W;

  localparam [STRIPE_W-1:0] STRIPE_ZERO = {STRIPE_W{1'b0}};
  localparam [STRIPE_W-1:0] STRIPE_ONE = {{(STRIPE_W - 1) {1'b0}}, 1'b1};
  localparam [PAIR_W-1:0] PAIR_ZERO = {PAIR_W{1'b0}};
  localparam [PAIR_W-1:0] PAIR_ONE = {{(PAIR_W - 1) {1'b0}}, 1'b1};
  localparam [COL_W-1:0] COL_ZERO = {COL_W{1'b0}};
  localparam [COL_W-1:0] COL_ONE = {{(COL_W - 1) {1'b0}}, 1'b1};
  localparam [SIDE_W-1:0] SIDE_ONE = {{(SIDE_W - 1) {1'b0}}, 1'b1};
  localparam [PLANE_W-1:0] PLANE_ZERO = {PLANE_W{1'b0}};
  localparam [PLANE_W-1:0] PLANE_ONE = {{(PLANE_W - 1) {1'b0}}, 1'b1};
  localparam [PASS_W-1:0] PASS_ZERO = {PASS_W{1'b0}};
  localparam [PASS_W-1:0] PASS_ONE = {{(PASS_W - 1) {1'b0}}, 1'b1};
  // The last MQ-only pass under BYPASS and the one before it.
  localparam integer PASS_LAST_MQ_K = BYPASS_FIRST_RAW_PASS - 1;
  localparam integer PASS_BEFORE_LAST_MQ_K = BYPASS_FIRST_RAW_PASS - 2;
  localparam [PASS_W-1:0] PASS_LAST_MQ = PASS_LAST_MQ_K[PASS_W-1:0];
  localparam [PASS_W-1:0] PASS_BEFORE_LAST_MQ = PASS_BEFORE_LAST_MQ_K[PASS_W-1:0];
  localparam [MAG_W:0] PLANE_MASK_ONE = {{MAG_W{1'b0}}, 1'b1};
  localparam [STM_ADDR_W-STRIPE_W-PAIR_W:0] STM_ADDR_PAD = 0;
  localparam [STM_COL_W-1:0] STM_COL_ZERO = {STM_COL_W{1'b0}};

  // ---------------------------------------------------------------------------
  // Context functions (annex D), small logic without adders
  // ---------------------------------------------------------------------------
  function at_least_two;
    input [3:0] bits;
    begin
      at_least_two = (bits[0] & bits[1]) | (bits[0] & bits[2]) | (bits[0] & bits[3])
          | (bits[1] & bits[2]) | (bits[1] & bits[3]) | (bits[2] & bits[3]);
    end
  endfunction

  function at_least_three;
    input [3:0] bits;
    begin
      at_least_three = (bits[0] & bits[1] & bits[2]) | (bits[0] & bits[1] & bits[3])
          | (bits[0] & bits[2] & bits[3]) | (bits[1] & bits[2] & bits[3]);
    end
  endfunction

  // Zero coding, table D.1: one bit per significant neighbour. HL exchanges
  // the horizontal and vertical counts; HH has its own table.
  function [CX_W-1:0] zc_context;
    input [ORIENT_W-1:0] orient;
    input [1:0] horiz;
    input [1:0] vert;
    input [3:0] diag;
    reg [1:0] h_bits;
    reg [1:0] v_bits;
    reg d_ge1;
    reg d_ge2;
    reg d_ge3;
    reg hv_ge1;
    reg hv_ge2;
    begin
      h_bits = (orient == ORIENT_HL) ? vert : horiz;
      v_bits = (orient == ORIENT_HL) ? horiz : vert;
      d_ge1  = |diag;
      d_ge2  = at_least_two(diag);
      d_ge3  = at_least_three(diag);
      hv_ge1 = |{horiz, vert};
      hv_ge2 = at_least_two({horiz, vert});
      if (orient == ORIENT_HH) begin
        if (d_ge3) begin
          zc_context = ZC_CX_8;
        end else if (d_ge2) begin
          zc_context = hv_ge1 ? ZC_CX_7 : ZC_CX_6;
        end else if (d_ge1) begin
          zc_context = hv_ge2 ? ZC_CX_5 : hv_ge1 ? ZC_CX_4 : ZC_CX_3;
        end else begin
          zc_context = hv_ge2 ? ZC_CX_2 : hv_ge1 ? ZC_CX_1 : ZC_CX_0;
        end
      end else if (&h_bits) begin
        zc_context = ZC_CX_8;
      end else if (|h_bits) begin
        zc_context = (|v_bits) ? ZC_CX_7 : d_ge1 ? ZC_CX_6 : ZC_CX_5;
      end else if (&v_bits) begin
        zc_context = ZC_CX_4;
      end else if (|v_bits) begin
        zc_context = ZC_CX_3;
      end else begin
        zc_context = d_ge2 ? ZC_CX_2 : d_ge1 ? ZC_CX_1 : ZC_CX_0;
      end
    end
  endfunction

  // Sign coding, tables D.2 and D.3: {xorbit, context}. A neighbour adds +1
  // when significant and positive, -1 when significant and negative; each
  // sum is clamped to -1 .. 1.
  function [CX_W:0] sc_context;
    input [1:0] horiz_sig;
    input [1:0] horiz_neg;
    input [1:0] vert_sig;
    input [1:0] vert_neg;
    reg [1:0] h_pos;
    reg [1:0] h_negative;
    reg [1:0] v_pos;
    reg [1:0] v_negative;
    reg h_up;
    reg h_down;
    reg v_up;
    reg v_down;
    begin
      h_pos = horiz_sig & ~horiz_neg;
      h_negative = horiz_sig & horiz_neg;
      v_pos = vert_sig & ~vert_neg;
      v_negative = vert_sig & vert_neg;
      h_up = (h_pos[0] & ~h_negative[1]) | (h_pos[1] & ~h_negative[0]);
      h_down = (h_negative[0] & ~h_pos[1]) | (h_negative[1] & ~h_pos[0]);
      v_up = (v_pos[0] & ~v_negative[1]) | (v_pos[1] & ~v_negative[0]);
      v_down = (v_negative[0] & ~v_pos[1]) | (v_negative[1] & ~v_pos[0]);
      if (h_up) begin
        sc_context = {1'b0, v_up ? SC_CX_13 : v_down ? SC_CX_11 : SC_CX_12};
      end else if (h_down) begin
        sc_context = {1'b1, v_down ? SC_CX_13 : v_up ? SC_CX_11 : SC_CX_12};
      end else begin
        sc_context = {v_down, (v_up | v_down) ? SC_CX_10 : SC_CX_9};
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Block registers (the token) and pass registers
  // ---------------------------------------------------------------------------
  reg [STATE_W-1:0] ctx_state_q;
  reg [STATE_W-1:0] ctx_state_d;
  reg ctx_blk_buf_q;
  reg [ORIENT_W-1:0] ctx_blk_orient_q;
  reg [STYLE_W-1:0] ctx_blk_style_q;
  reg ctx_blk_fmt_q;
  reg [SEQ_W-1:0] ctx_blk_seq_q;
  reg [PLANE_W-1:0] ctx_blk_planes_q;
  reg ctx_blk_discard_q;
  reg [CAUSE_W-1:0] ctx_blk_cause_q;
  reg ctx_blk_empty_q;  // discarded or zero planes: no pass
  reg [COL_W-1:0] ctx_last_col_q;  // W - 1
  reg [STRIPE_W-1:0] ctx_last_stripe_q;  // ceil(H / 4) - 1
  reg [ROWS-1:0] ctx_last_rows_q;  // rows of the last stripe inside the block

  reg [PTYPE_W-1:0] ctx_pass_ptype_q;
  reg [PLANE_W-1:0] ctx_pass_plane_q;
  reg [MAG_W-1:0] ctx_pass_plane_mask_q;  // one-hot bit p
  reg [PASS_W-1:0] ctx_pass_k_q;  // pass index; the pass count after the last
  reg ctx_pass_raw_zone_q;  // k >= BYPASS_FIRST_RAW
  reg ctx_pass_raw_q;
  reg ctx_pass_term_q;
  reg ctx_pass_last_q;
  reg ctx_pass_first_q;  // first pass of the block: state reads as zero

  // Tail of the pass just decided.
  reg [PTYPE_W-1:0] ctx_tail_ptype_q;
  reg ctx_tail_raw_q;
  reg ctx_tail_term_q;
  reg ctx_tail_seg_q;
  reg ctx_tail_last_q;

  wire ctx_style_bypass = ctx_blk_style_q[STYLE_BYPASS_BIT];
  wire ctx_style_reset = ctx_blk_style_q[STYLE_RESET_BIT];
  wire ctx_style_termall = ctx_blk_style_q[STYLE_TERMALL_BIT];
  wire ctx_style_vcausal = ctx_blk_style_q[STYLE_VCAUSAL_BIT];
  wire ctx_style_segmark = ctx_blk_style_q[STYLE_SEGMARK_BIT];

  // ---------------------------------------------------------------------------
  // Read side (F, M, R) registers
  // ---------------------------------------------------------------------------
  reg ctx_rd_on_q;  // reads of the current pass remain
  reg ctx_rd_barrier_q;  // a new pass waits for the last write-back of the previous one
  reg [STRIPE_W-1:0] ctx_rd_stripe_q;
  reg [PAIR_W-1:0] ctx_rd_pair_q;
  reg [PQ_CNT_W-1:0] ctx_pq_credit_q;  // queue entries neither filled nor reserved
  reg ctx_rd_valid_s0;  // the read is on the ports (M)
  reg ctx_rd_valid_s1;  // read data on the ports
  reg ctx_rd_valid_s2;  // read data registered (R)
  reg [TAG_W-1:0] ctx_rd_tag_s0;
  reg [TAG_W-1:0] ctx_rd_tag_s1;
  reg [TAG_W-1:0] ctx_rd_tag_s2;
  reg [CBM_BANKS*CBM_DATA_W-1:0] ctx_rd_cbm_s2;
  reg [STM_BANKS*STM_DATA_W-1:0] ctx_rd_stm_s2;
  reg ctx_rel_s0;  // the block's last read is on the ports
  reg ctx_rel_id_s0;

  // Pair queue (shift register, entry 0 is the window's current pair).
  reg [PE_W-1:0] ctx_pq_q[0:PQ_DEPTH-1];
  reg [PQ_CNT_W-1:0] ctx_pq_cnt_q;

  // Window: column half of entry 0, the left column (final state), the
  // "above" row of the centre and right columns, the line buffer.
  reg ctx_w_half_q;
  reg [WROWS-1:0] ctx_w_left_sig_q;
  reg [WROWS-1:0] ctx_w_left_sgn_q;
  reg [1:0] ctx_w_above_c_q;  // {sgn, sig} of row 4s - 1, centre column
  reg [1:0] ctx_w_above_r_q;  // right column
  reg [LB_ENTRIES-1:0] ctx_lb_sig_q;
  reg [LB_ENTRIES-1:0] ctx_lb_sgn_q;
  reg [STM_COL_W-1:0] ctx_wb_even_q;  // new state of the pair's even column

  // Write-back queue.
  reg [WE_W-1:0] ctx_wq_q[0:WQ_DEPTH-1];
  reg [WQ_CNT_W-1:0] ctx_wq_cnt_q;

  // Serialiser (S): slots of one group and the item info of the group.
  reg [SLOTS-1:0] ctx_ser_mask_q;
  reg [SLOTS*OP_W-1:0] ctx_ser_op_q;
  reg [SLOTS*CX_W-1:0] ctx_ser_cx_q;
  reg [SLOTS-1:0] ctx_ser_bit_q;
  reg [INFO_W-1:0] ctx_ser_info_q;

  // ---------------------------------------------------------------------------
  // Token
  // ---------------------------------------------------------------------------
  wire ctx_blk_take = ld_blk_valid & ctx_blk_ready;
  wire ctx_take_empty = ld_blk_discard | (ld_blk_planes == PLANE_ZERO);
  /* verilator lint_off UNUSEDSIGNAL */
  // W - 1 and H - 1 are at most 63: the top bit is always zero.
  wire [SIDE_W-1:0] ctx_take_wm1 = ld_blk_width - SIDE_ONE;
  wire [SIDE_W-1:0] ctx_take_hm1 = ld_blk_height - SIDE_ONE;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PLANE_W-1:0] ctx_take_top = ld_blk_planes - PLANE_ONE;
  // Bit P - 1 as a one-hot mask: 2^P / 2, a decode without a subtraction.
  /* verilator lint_off UNUSEDSIGNAL */
  // Bit 0 falls off the halving; the mask of P = 0 is never used.
  wire [MAG_W:0] ctx_take_planes_hot = PLANE_MASK_ONE << ld_blk_planes;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MAG_W-1:0] ctx_take_plane_mask = ctx_take_planes_hot[MAG_W:1];
  wire ctx_take_single_plane = (ld_blk_planes == PLANE_ONE);

  // ---------------------------------------------------------------------------
  // Window and decide stage (W, D)
  // ---------------------------------------------------------------------------
  wire [PE_W-1:0] ctx_pq0 = ctx_pq_q[0];
  wire [PE_W-1:0] ctx_pq1 = ctx_pq_q[1];
  wire ctx_pq0_valid = (ctx_pq_cnt_q != PQ_EMPTY);
  wire ctx_pq1_valid = (ctx_pq_cnt_q != PQ_EMPTY) && (ctx_pq_cnt_q != PQ_ONE);
  wire [TAG_W-1:0] ctx_w_tag = ctx_pq0[PE_TAG+:TAG_W];
  wire [ROWS-1:0] ctx_w_rowv = ctx_w_tag[TG_ROWV+:ROWS];
  wire [PAIR_W-1:0] ctx_w_pair = ctx_w_tag[TG_PAIR+:PAIR_W];
  wire [STRIPE_W-1:0] ctx_w_stripe = ctx_w_tag[TG_STRIPE+:STRIPE_W];
  wire ctx_w_first_stripe = ctx_w_tag[TG_FSTRIPE];
  wire ctx_w_half = ctx_w_half_q;
  wire [COL_W-1:0] ctx_w_col = {ctx_w_pair, ctx_w_half};
  // The centre column is the last of its stripe: the odd column of the last
  // pair, or the even one when the odd one is outside the block.
  wire ctx_w_last_col = ctx_w_tag[TG_LPAIR] & (ctx_w_half | ~ctx_w_tag[TG_COL1V]);
  wire ctx_w_last_of_pass = ctx_w_last_col & ctx_w_tag[TG_LSTRIPE];
  wire ctx_w_pair_done = ctx_w_half | ctx_w_last_col;
  // The odd column's right neighbour is the next pair's even column.
  wire ctx_w_need_next = ctx_w_half & ~ctx_w_last_col;

  // Centre column (4 rows) from entry 0.
  wire [ROWS-1:0] ctx_c_sig = ctx_pq0[PE_SIG+ROWS*ctx_w_half+:ROWS];
  wire [ROWS-1:0] ctx_c_vis = ctx_pq0[PE_VIS+ROWS*ctx_w_half+:ROWS];
  wire [ROWS-1:0] ctx_c_ref = ctx_pq0[PE_REF+ROWS*ctx_w_half+:ROWS];
  wire [ROWS-1:0] ctx_c_sgn = ctx_pq0[PE_SGN+ROWS*ctx_w_half+:ROWS];
  wire [ROWS-1:0] ctx_c_bit = ctx_pq0[PE_BIT+ROWS*ctx_w_half+:ROWS];
  wire [ROWS-1:0] ctx_c_sign = ctx_pq0[PE_SIGN+ROWS*ctx_w_half+:ROWS];
  wire ctx_c_bsig = ctx_pq0[PE_BSIG+ctx_w_half];
  wire ctx_c_bsgn = ctx_pq0[PE_BSGN+ctx_w_half];
  // Row 4s - 1: nothing above stripe 0.
  wire ctx_c_asig = ctx_w_above_c_q[0] & ~ctx_w_first_stripe;
  wire ctx_c_asgn = ctx_w_above_c_q[1] & ~ctx_w_first_stripe;

  // Right column: the odd half of entry 0, or the even half of entry 1;
  // nothing right of the stripe's last column.
  wire [ROWS-1:0] ctx_r_sig_in = ctx_w_half ? ctx_pq1[PE_SIG+:ROWS] : ctx_pq0[PE_SIG+ROWS+:ROWS];
  wire [ROWS-1:0] ctx_r_sgn_in = ctx_w_half ? ctx_pq1[PE_SGN+:ROWS] : ctx_pq0[PE_SGN+ROWS+:ROWS];
  wire ctx_r_bsig_in = ctx_w_half ? ctx_pq1[PE_BSIG] : ctx_pq0[PE_BSIG+1];
  wire ctx_r_bsgn_in = ctx_w_half ? ctx_pq1[PE_BSGN] : ctx_pq0[PE_BSGN+1];
  wire ctx_r_asig_in = ctx_w_above_r_q[0] & ~ctx_w_first_stripe;
  wire ctx_r_asgn_in = ctx_w_above_r_q[1] & ~ctx_w_first_stripe;
  wire [WROWS-1:0] ctx_r_sig = ctx_w_last_col ? WCOL_NONE
      : {ctx_r_bsig_in, ctx_r_sig_in, ctx_r_asig_in};
  wire [WROWS-1:0] ctx_r_sgn = ctx_w_last_col ? WCOL_NONE
      : {ctx_r_bsgn_in, ctx_r_sgn_in, ctx_r_asgn_in};
  wire [WROWS-1:0] ctx_l_sig = ctx_w_left_sig_q;
  wire [WROWS-1:0] ctx_l_sgn = ctx_w_left_sgn_q;

  wire ctx_pass_cup = (ctx_pass_ptype_q == PASS_CUP);
  wire ctx_pass_spp = (ctx_pass_ptype_q == PASS_SPP);
  wire ctx_pass_mrp = (ctx_pass_ptype_q == PASS_MRP);
  wire [OP_W-1:0] ctx_col_op = ctx_pass_raw_q ? OP_RAW : OP_MQ;

  // Run-length mode: four rows in the block, none significant or visited,
  // and no significant neighbour (the rows of the column itself are all
  // insignificant, so only the left, right, above and below ones count).
  wire ctx_d_rl_mode = ctx_pass_cup & (ctx_w_rowv == ROWS_ALL) & ~|ctx_c_sig & ~|ctx_c_vis
      & ~|ctx_l_sig & ~|ctx_r_sig & ~ctx_c_asig & ~ctx_c_bsig;
  wire ctx_d_rl_hit = |ctx_c_bit;
  // Rows up to the first 1 bit (all four on a miss), and the first 1 bit.
  wire [ROWS-1:0] ctx_d_rl_cover = {~|ctx_c_bit[2:0], ~|ctx_c_bit[1:0], ~ctx_c_bit[0], 1'b1};
  wire [ROWS-1:0] ctx_d_rl_first = ctx_c_bit & ctx_d_rl_cover;
  wire [1:0] ctx_d_rl_row = {
    ctx_d_rl_first[2] | ctx_d_rl_first[3], ctx_d_rl_first[1] | ctx_d_rl_first[3]
  };

  // The column's items and new state: the four rows chained, each row
  // seeing the rows above it as this pass left them.
  reg [SLOTS-1:0] ctx_d_mask;
  reg [SLOTS-1:0] ctx_d_bit;
  reg [SLOTS*CX_W-1:0] ctx_d_cx;
  reg [WROWS-1:0] ctx_d_col_sig;
  reg [WROWS-1:0] ctx_d_col_sgn;
  reg [ROWS-1:0] ctx_d_new_vis;
  reg [ROWS-1:0] ctx_d_new_ref;
  reg [CX_W-1:0] ctx_d_zc;
  reg [CX_W-1:0] ctx_d_mr;
  reg [CX_W:0] ctx_d_sc;
  reg ctx_d_any_nb;
  reg [1:0] ctx_d_horiz;  // significant neighbours of the row: left, right
  reg [1:0] ctx_d_horiz_neg;  // their signs
  reg [1:0] ctx_d_vert;  // above, below
  reg [1:0] ctx_d_vert_neg;
  reg [3:0] ctx_d_diag;
  reg ctx_d_code;
  reg ctx_d_sign_now;
  integer row;

  always @(*) begin
    ctx_d_mask = {SLOTS{1'b0}};
    ctx_d_bit = {SLOTS{1'b0}};
    ctx_d_cx = {(SLOTS * CX_W) {1'b0}};
    ctx_d_col_sig = {ctx_c_bsig, ctx_c_sig, ctx_c_asig};
    ctx_d_col_sgn = {ctx_c_bsgn, ctx_c_sgn, ctx_c_asgn};
    ctx_d_new_vis = ctx_c_vis;
    ctx_d_new_ref = ctx_c_ref;
    ctx_d_zc = CX_NONE;
    ctx_d_mr = CX_NONE;
    ctx_d_sc = {1'b0, CX_NONE};
    ctx_d_any_nb = 1'b0;
    ctx_d_horiz = 2'b00;
    ctx_d_horiz_neg = 2'b00;
    ctx_d_vert = 2'b00;
    ctx_d_vert_neg = 2'b00;
    ctx_d_diag = 4'b0000;
    ctx_d_code = 1'b0;
    ctx_d_sign_now = 1'b0;
    if (ctx_d_rl_mode) begin
      ctx_d_mask[SLOT_RL] = 1'b1;
      ctx_d_bit[SLOT_RL] = ctx_d_rl_hit;
      ctx_d_cx[SLOT_RL*CX_W+:CX_W] = CX_RL;
      ctx_d_mask[SLOT_UNI_HI] = ctx_d_rl_hit;
      ctx_d_bit[SLOT_UNI_HI] = ctx_d_rl_row[1];
      ctx_d_cx[SLOT_UNI_HI*CX_W+:CX_W] = CX_UNI;
      ctx_d_mask[SLOT_UNI_LO] = ctx_d_rl_hit;
      ctx_d_bit[SLOT_UNI_LO] = ctx_d_rl_row[0];
      ctx_d_cx[SLOT_UNI_LO*CX_W+:CX_W] = CX_UNI;
    end
    for (row = 0; row < ROWS; row = row + 1) begin
      // Window index row + 1 is the row itself, row above, row + 2 below.
      ctx_d_horiz = {ctx_l_sig[row+1], ctx_r_sig[row+1]};
      ctx_d_horiz_neg = {ctx_l_sgn[row+1], ctx_r_sgn[row+1]};
      ctx_d_vert = {ctx_d_col_sig[row], ctx_d_col_sig[row+2]};
      ctx_d_vert_neg = {ctx_d_col_sgn[row], ctx_d_col_sgn[row+2]};
      ctx_d_diag = {ctx_l_sig[row], ctx_l_sig[row+2], ctx_r_sig[row], ctx_r_sig[row+2]};
      ctx_d_zc = zc_context(ctx_blk_orient_q, ctx_d_horiz, ctx_d_vert, ctx_d_diag);
      ctx_d_any_nb = |{ctx_d_horiz, ctx_d_vert, ctx_d_diag};
      ctx_d_sc = sc_context(ctx_d_horiz, ctx_d_horiz_neg, ctx_d_vert, ctx_d_vert_neg);
      ctx_d_mr = ctx_c_ref[row] ? CX_MR_LATER : ctx_d_any_nb ? CX_MR_FIRST_SOME : CX_MR_FIRST_NONE;
      if (ctx_pass_spp) begin
        ctx_d_code = ctx_w_rowv[row] & ~ctx_d_col_sig[row+1] & ctx_d_any_nb;
      end else if (ctx_pass_mrp) begin
        ctx_d_code = ctx_w_rowv[row] & ctx_d_col_sig[row+1] & ~ctx_c_vis[row];
      end else begin
        ctx_d_code = ctx_w_rowv[row] & ~ctx_d_col_sig[row+1] & ~ctx_c_vis[row]
            & ~(ctx_d_rl_mode & ctx_d_rl_cover[row]);
      end
      ctx_d_sign_now = ~ctx_pass_mrp & ((ctx_d_code & ctx_c_bit[row])
          | (ctx_d_rl_mode & ctx_d_rl_first[row]));
      if (ctx_d_code) begin
        ctx_d_mask[SLOT_ROW_BASE+2*row] = 1'b1;
        ctx_d_bit[SLOT_ROW_BASE+2*row]  = ctx_c_bit[row];
        if (!ctx_pass_raw_q) begin
          ctx_d_cx[(SLOT_ROW_BASE+2*row)*CX_W+:CX_W] = ctx_pass_mrp ? ctx_d_mr : ctx_d_zc;
        end
        if (ctx_pass_spp) begin
          ctx_d_new_vis[row] = 1'b1;
        end
        if (ctx_pass_mrp) begin
          ctx_d_new_ref[row] = 1'b1;
        end
      end
      if (ctx_d_sign_now) begin
        // A raw sign is the sign itself, 1 = negative, without the xorbit.
        ctx_d_mask[SLOT_ROW_BASE+2*row+1] = 1'b1;
        ctx_d_bit[SLOT_ROW_BASE+2*row+1]  = ctx_c_sign[row] ^ (ctx_d_sc[CX_W] & ~ctx_pass_raw_q);
        if (!ctx_pass_raw_q) begin
          ctx_d_cx[(SLOT_ROW_BASE+2*row+1)*CX_W+:CX_W] = ctx_d_sc[CX_W-1:0];
        end
        ctx_d_col_sig[row+1] = 1'b1;
        ctx_d_col_sgn[row+1] = ctx_c_sign[row];
      end
    end
    // The cleanup pass ends the bit-plane: no sample stays visited.
    if (ctx_pass_cup) begin
      ctx_d_new_vis = ROWS_NONE;
    end
  end

  wire [ROWS-1:0] ctx_d_new_sig = ctx_d_col_sig[ROWS:1];
  wire [ROWS-1:0] ctx_d_new_sgn = ctx_d_col_sgn[ROWS:1];
  wire [STM_COL_W-1:0] ctx_d_new_state = {
    ctx_d_new_sgn, ctx_d_new_ref, ctx_d_new_vis, ctx_d_new_sig
  };

  // ---------------------------------------------------------------------------
  // Serialiser (S) and the item register
  // ---------------------------------------------------------------------------
  wire ctx_out_free = ~ctx_mq_valid | mq_ctx_ready;

  reg [SLOTS-1:0] ctx_ser_pick;  // lowest slot still to send, one-hot
  reg ctx_ser_found;
  reg [OP_W-1:0] ctx_ser_pick_op;
  reg [CX_W-1:0] ctx_ser_pick_cx;
  reg ctx_ser_pick_bit;
  integer slot;

  always @(*) begin
    ctx_ser_pick = {SLOTS{1'b0}};
    ctx_ser_found = 1'b0;
    ctx_ser_pick_op = OP_MQ;
    ctx_ser_pick_cx = CX_NONE;
    ctx_ser_pick_bit = 1'b0;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (ctx_ser_mask_q[slot] && !ctx_ser_found) begin
        ctx_ser_found = 1'b1;
        ctx_ser_pick[slot] = 1'b1;
        ctx_ser_pick_op = ctx_ser_op_q[slot*OP_W+:OP_W];
        ctx_ser_pick_cx = ctx_ser_cx_q[slot*CX_W+:CX_W];
        ctx_ser_pick_bit = ctx_ser_bit_q[slot];
      end
    end
  end

  wire [SLOTS-1:0] ctx_ser_left = ctx_out_free ? (ctx_ser_mask_q & ~ctx_ser_pick) : ctx_ser_mask_q;
  // The serialiser takes a new group when its last item moves to the item
  // register in this cycle, or when it is empty.
  wire ctx_ser_load_ok = ~|ctx_ser_left;

  // ---------------------------------------------------------------------------
  // Decide-stage firing, pair queue pop, write-back push
  // ---------------------------------------------------------------------------
  wire ctx_wq_room = (ctx_wq_cnt_q != WQ_FULL);
  wire ctx_d_window_ok = ctx_pq0_valid & (~ctx_w_need_next | ctx_pq1_valid);
  wire ctx_d_fire = (ctx_state_q == ST_PASS) & ctx_d_window_ok & ctx_ser_load_ok
      & (~ctx_w_pair_done | ctx_wq_room);
  wire ctx_pq_pop = ctx_d_fire & ctx_w_pair_done;
  wire ctx_wq_push = ctx_pq_pop;
  wire [STM_DATA_W-1:0] ctx_wq_push_data = ctx_w_half ? {ctx_d_new_state, ctx_wb_even_q}
      : {STM_COL_ZERO, ctx_d_new_state};
  wire [WE_W-1:0] ctx_wq_push_entry = {ctx_w_stripe, ctx_w_pair, ctx_wq_push_data};
  wire ctx_pass_done = ctx_d_fire & ctx_w_last_of_pass;

  // ---------------------------------------------------------------------------
  // Block FSM
  // ---------------------------------------------------------------------------
  always @(*) begin
    ctx_state_d = ctx_state_q;
    case (ctx_state_q)
      ST_IDLE: begin
        if (ctx_blk_take) begin
          ctx_state_d = ST_START;
        end
      end
      ST_START: begin
        if (ctx_ser_load_ok) begin
          ctx_state_d = ctx_blk_empty_q ? ST_END : ST_PASS;
        end
      end
      ST_PASS: begin
        if (ctx_pass_done) begin
          ctx_state_d = ST_TAIL;
        end
      end
      ST_TAIL: begin
        if (ctx_ser_load_ok) begin
          ctx_state_d = ctx_tail_last_q ? ST_END : ST_PASS;
        end
      end
      ST_END: begin
        if (ctx_ser_load_ok) begin
          ctx_state_d = ST_IDLE;
        end
      end
      default: ctx_state_d = ST_IDLE;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_state_q <= ST_IDLE;
      ctx_blk_ready <= 1'b0;
      ctx_active <= 1'b0;
      ctx_plane <= PLANE_ZERO;
      ctx_ptype <= PASS_CUP;
    end else begin
      ctx_state_q <= ctx_state_d;
      ctx_blk_ready <= (ctx_state_d == ST_IDLE);
      ctx_active <= (ctx_state_d != ST_IDLE);
      ctx_plane <= (ctx_state_q == ST_PASS) ? ctx_pass_plane_q : PLANE_ZERO;
      ctx_ptype <= (ctx_state_q == ST_PASS) ? ctx_pass_ptype_q : PASS_CUP;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_blk_buf_q <= 1'b0;
      ctx_blk_orient_q <= ORIENT_LL;
      ctx_blk_style_q <= {STYLE_W{1'b0}};
      ctx_blk_fmt_q <= FMT_SIGN_MAG;
      ctx_blk_seq_q <= {SEQ_W{1'b0}};
      ctx_blk_planes_q <= PLANE_ZERO;
      ctx_blk_discard_q <= 1'b0;
      ctx_blk_cause_q <= {CAUSE_W{1'b0}};
      ctx_blk_empty_q <= 1'b1;
      ctx_last_col_q <= COL_ZERO;
      ctx_last_stripe_q <= STRIPE_ZERO;
      ctx_last_rows_q <= ROWS_ALL;
    end else if (ctx_blk_take) begin
      ctx_blk_buf_q <= ld_blk_buf;
      ctx_blk_orient_q <= ld_blk_orient;
      ctx_blk_style_q <= ld_blk_style;
      ctx_blk_fmt_q <= ld_blk_fmt;
      ctx_blk_seq_q <= ld_blk_seq;
      ctx_blk_planes_q <= ld_blk_discard ? PLANE_ZERO : ld_blk_planes;
      ctx_blk_discard_q <= ld_blk_discard;
      ctx_blk_cause_q <= ld_blk_cause;
      ctx_blk_empty_q <= ctx_take_empty;
      ctx_last_col_q <= ctx_take_wm1[COL_W-1:0];
      ctx_last_stripe_q <= ctx_take_hm1[ROW_W-1:2];
      // Rows 4s .. H - 1 of the last stripe, (H - 1) mod 4 + 1 of them.
      ctx_last_rows_q <= {&ctx_take_hm1[1:0], ctx_take_hm1[1], |ctx_take_hm1[1:0], 1'b1};
    end
  end

  // ---------------------------------------------------------------------------
  // Pass schedule: CUP on the top plane, then SPP, MRP, CUP per lower plane
  // ---------------------------------------------------------------------------
  wire [PTYPE_W-1:0] ctx_next_ptype = ctx_pass_cup ? PASS_SPP : ctx_pass_spp ? PASS_MRP : PASS_CUP;
  wire ctx_next_raw_zone = ctx_pass_raw_zone_q | (ctx_pass_k_q == PASS_LAST_MQ);
  wire ctx_next_last = ctx_pass_mrp & (ctx_pass_plane_q == PLANE_ZERO);
  // BYPASS: the SPP and MRP passes from BYPASS_FIRST_RAW on are raw; the MQ
  // segment ends after the CUP before them and after every later CUP, a raw
  // segment after every raw MRP.
  wire ctx_next_raw = ctx_style_bypass & ctx_next_raw_zone & (ctx_next_ptype != PASS_CUP);
  wire ctx_next_term = ctx_style_termall | ctx_next_last
      | (ctx_style_bypass & (ctx_pass_k_q == PASS_BEFORE_LAST_MQ))
      | (ctx_style_bypass & ctx_next_raw_zone & (ctx_next_ptype != PASS_SPP));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_pass_ptype_q <= PASS_CUP;
      ctx_pass_plane_q <= PLANE_ZERO;
      ctx_pass_plane_mask_q <= {MAG_W{1'b0}};
      ctx_pass_k_q <= PASS_ZERO;
      ctx_pass_raw_zone_q <= 1'b0;
      ctx_pass_raw_q <= 1'b0;
      ctx_pass_term_q <= 1'b0;
      ctx_pass_last_q <= 1'b0;
      ctx_pass_first_q <= 1'b0;
      ctx_tail_ptype_q <= PASS_CUP;
      ctx_tail_raw_q <= 1'b0;
      ctx_tail_term_q <= 1'b0;
      ctx_tail_seg_q <= 1'b0;
      ctx_tail_last_q <= 1'b0;
    end else if (ctx_blk_take) begin
      ctx_pass_ptype_q <= PASS_CUP;
      ctx_pass_plane_q <= ctx_take_top;
      ctx_pass_plane_mask_q <= ctx_take_plane_mask;
      ctx_pass_k_q <= PASS_ZERO;
      ctx_pass_raw_zone_q <= 1'b0;
      ctx_pass_raw_q <= 1'b0;
      ctx_pass_term_q <= ld_blk_style[STYLE_TERMALL_BIT] | ctx_take_single_plane;
      ctx_pass_last_q <= ctx_take_single_plane;
      ctx_pass_first_q <= 1'b1;
    end else if (ctx_pass_done) begin
      ctx_tail_ptype_q <= ctx_pass_ptype_q;
      ctx_tail_raw_q <= ctx_pass_raw_q;
      ctx_tail_term_q <= ctx_pass_term_q;
      ctx_tail_seg_q <= ctx_pass_cup & ctx_style_segmark;
      ctx_tail_last_q <= ctx_pass_last_q;
      // After the last pass k holds the number of passes.
      ctx_pass_k_q <= ctx_pass_k_q + PASS_ONE;
      ctx_pass_first_q <= 1'b0;
      if (!ctx_pass_last_q) begin
        ctx_pass_ptype_q <= ctx_next_ptype;
        if (ctx_pass_cup) begin
          ctx_pass_plane_q <= ctx_pass_plane_q - PLANE_ONE;
          ctx_pass_plane_mask_q <= ctx_pass_plane_mask_q >> 1;
        end
        ctx_pass_raw_zone_q <= ctx_next_raw_zone;
        ctx_pass_raw_q <= ctx_next_raw;
        ctx_pass_term_q <= ctx_next_term;
        ctx_pass_last_q <= ctx_next_last;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read issue (F): one column pair per read slot
  // ---------------------------------------------------------------------------
  wire ctx_rd_last_pair = (ctx_rd_pair_q == ctx_last_col_q[COL_W-1:1]);
  wire ctx_rd_last_stripe = (ctx_rd_stripe_q == ctx_last_stripe_q);
  wire ctx_rd_first_stripe = (ctx_rd_stripe_q == STRIPE_ZERO);
  // A read goes to the ports in the next cycle, a read slot, so it is
  // decided in a write slot. The first read of a pass waits until the
  // previous pass's last state word has left the write-back queue: that
  // word is on the ports in this write slot, before the read.
  wire ctx_rd_issue = (ctx_slot == SLOT_WRITE) & ctx_rd_on_q & (ctx_pq_credit_q != PQ_EMPTY)
      & (~ctx_rd_barrier_q | (ctx_wq_cnt_q == WQ_EMPTY));
  wire ctx_rd_last = ctx_rd_last_pair & ctx_rd_last_stripe;
  wire [TAG_W-1:0] ctx_rd_tag = {
    ctx_rd_stripe_q,
    ctx_rd_pair_q,
    ctx_rd_first_stripe,
    ctx_rd_last_stripe,
    ctx_rd_last_pair,
    ~(ctx_rd_last_pair & ~ctx_last_col_q[0]),
    ctx_rd_last_stripe ? ctx_last_rows_q : ROWS_ALL
  };
  // The state word of stripe s + 1 (the "below" row) in the other bank.
  // Its address holds (s + 1) / 2 = s[3:1] + s[0].
  wire [STRIPE_W-2:0] ctx_rd_below_half = ctx_rd_stripe_q[STRIPE_W-1:1]
      + {{(STRIPE_W - 2) {1'b0}}, ctx_rd_stripe_q[0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_rd_on_q <= 1'b0;
      ctx_rd_barrier_q <= 1'b0;
      ctx_rd_stripe_q <= STRIPE_ZERO;
      ctx_rd_pair_q <= PAIR_ZERO;
    end else if (ctx_blk_take) begin
      ctx_rd_on_q <= ~ctx_take_empty;
      // The previous block's last state word may still be queued.
      ctx_rd_barrier_q <= 1'b1;
      ctx_rd_stripe_q <= STRIPE_ZERO;
      ctx_rd_pair_q <= PAIR_ZERO;
    end else if (ctx_pass_done) begin
      ctx_rd_on_q <= ~ctx_pass_last_q;
      ctx_rd_barrier_q <= 1'b1;
      ctx_rd_stripe_q <= STRIPE_ZERO;
      ctx_rd_pair_q <= PAIR_ZERO;
    end else begin
      if (ctx_wq_cnt_q == WQ_EMPTY) begin
        ctx_rd_barrier_q <= 1'b0;
      end
      if (ctx_rd_issue) begin
        if (ctx_rd_last_pair) begin
          ctx_rd_pair_q   <= PAIR_ZERO;
          ctx_rd_stripe_q <= ctx_rd_stripe_q + STRIPE_ONE;
        end else begin
          ctx_rd_pair_q <= ctx_rd_pair_q + PAIR_ONE;
        end
        if (ctx_rd_last) begin
          ctx_rd_on_q <= 1'b0;
        end
      end
    end
  end

  // Queue credits: taken by a read, returned by a pop.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_pq_credit_q <= PQ_FULL;
    end else if (ctx_rd_issue && !ctx_pq_pop) begin
      ctx_pq_credit_q <= ctx_pq_credit_q - PQ_ONE;
    end else if (!ctx_rd_issue && ctx_pq_pop) begin
      ctx_pq_credit_q <= ctx_pq_credit_q + PQ_ONE;
    end
  end

  // Memory ports, loaded for the next cycle: reads for a read slot, the
  // head of the write-back queue for a write slot.
  wire ctx_wq_pop = (ctx_slot == SLOT_READ) & (ctx_wq_cnt_q != WQ_EMPTY);
  wire [WE_W-1:0] ctx_wq_head = ctx_wq_q[0];
  wire [STRIPE_W-1:0] ctx_wq_head_stripe = ctx_wq_head[WE_STRIPE+:STRIPE_W];
  wire [PAIR_W-1:0] ctx_wq_head_pair = ctx_wq_head[WE_PAIR+:PAIR_W];
  wire [STM_ADDR_W-1:0] ctx_wr_addr = {
    STM_ADDR_PAD, ctx_wq_head_stripe[STRIPE_W-1:1], ctx_wq_head_pair
  };
  wire [STM_ADDR_W-1:0] ctx_rd_addr_cur = {
    STM_ADDR_PAD, ctx_rd_stripe_q[STRIPE_W-1:1], ctx_rd_pair_q
  };
  wire [STM_ADDR_W-1:0] ctx_rd_addr_below = {STM_ADDR_PAD, ctx_rd_below_half, ctx_rd_pair_q};
  wire [STM_BANKS-1:0] ctx_wr_bank = ctx_wq_head_stripe[0] ? 2'b10 : 2'b01;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_slot <= SLOT_READ;
      ctx_cbm_ce <= 1'b0;
      ctx_cbm_addr <= {CBM_ADDR_W{1'b0}};
      ctx_stm_ce <= {STM_BANKS{1'b0}};
      ctx_stm_we <= {STM_BANKS{1'b0}};
      ctx_stm_addr <= {(STM_BANKS * STM_ADDR_W) {1'b0}};
    end else begin
      ctx_slot <= ~ctx_slot;
      if (ctx_slot == SLOT_WRITE) begin
        ctx_cbm_ce <= ctx_rd_issue;
        ctx_stm_ce <= {STM_BANKS{ctx_rd_issue}};
        ctx_stm_we <= {STM_BANKS{1'b0}};
        if (ctx_rd_issue) begin
          ctx_cbm_addr <= {1'b0, ctx_blk_buf_q, ctx_rd_stripe_q, ctx_rd_pair_q};
          if (ctx_rd_stripe_q[0]) begin
            ctx_stm_addr <= {ctx_rd_addr_cur, ctx_rd_addr_below};
          end else begin
            ctx_stm_addr <= {ctx_rd_addr_below, ctx_rd_addr_cur};
          end
        end
      end else begin
        ctx_cbm_ce <= 1'b0;
        ctx_stm_ce <= ctx_wq_pop ? ctx_wr_bank : {STM_BANKS{1'b0}};
        ctx_stm_we <= ctx_wq_pop ? ctx_wr_bank : {STM_BANKS{1'b0}};
        if (ctx_wq_pop) begin
          ctx_stm_addr <= {ctx_wr_addr, ctx_wr_addr};
        end
      end
    end
  end

  // Write data: datapath, used only under the enables above.
  always @(posedge clk) begin
    if (ctx_wq_pop) begin
      ctx_stm_wdata <= {ctx_wq_head[WE_DATA+:STM_DATA_W], ctx_wq_head[WE_DATA+:STM_DATA_W]};
    end
  end

  // Buffer release: one cycle after the block's last read was on the ports,
  // or at once for a zero-plane block (never read).
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_rel_s0 <= 1'b0;
      ctx_rel_id_s0 <= 1'b0;
      ctx_buf_release <= 1'b0;
      ctx_buf_release_id <= 1'b0;
    end else begin
      ctx_rel_s0 <= ctx_rd_issue & ctx_rd_last & ctx_pass_last_q;
      ctx_rel_id_s0 <= ctx_blk_buf_q;
      if (ctx_blk_take && !ld_blk_discard && (ld_blk_planes == PLANE_ZERO)) begin
        ctx_buf_release <= 1'b1;
        ctx_buf_release_id <= ld_blk_buf;
      end else begin
        ctx_buf_release <= ctx_rel_s0;
        ctx_buf_release_id <= ctx_rel_id_s0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read pipeline (M, R) and the queue entry
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_rd_valid_s0 <= 1'b0;
      ctx_rd_valid_s1 <= 1'b0;
      ctx_rd_valid_s2 <= 1'b0;
      ctx_rd_tag_s0   <= {TAG_W{1'b0}};
      ctx_rd_tag_s1   <= {TAG_W{1'b0}};
      ctx_rd_tag_s2   <= {TAG_W{1'b0}};
    end else begin
      ctx_rd_valid_s0 <= ctx_rd_issue;
      ctx_rd_valid_s1 <= ctx_rd_valid_s0;
      ctx_rd_valid_s2 <= ctx_rd_valid_s1;
      if (ctx_rd_issue) begin
        ctx_rd_tag_s0 <= ctx_rd_tag;
      end
      ctx_rd_tag_s1 <= ctx_rd_tag_s0;
      ctx_rd_tag_s2 <= ctx_rd_tag_s1;
    end
  end

  // SRAM read data registered before any logic, in the cycle after the read.
  always @(posedge clk) begin
    if (ctx_rd_valid_s1) begin
      ctx_rd_cbm_s2 <= cbm_rdata;
      ctx_rd_stm_s2 <= stm_rdata;
    end
  end

  // Queue entry from the registered words: bit p and sign of every sample,
  // the pair's state and the "below" row. State reads as zero in the first
  // pass; rows and columns outside the block and, under VCAUSAL or in the
  // last stripe, the "below" row read as insignificant.
  wire [ROWS-1:0] ctx_x_rowv = ctx_rd_tag_s2[TG_ROWV+:ROWS];
  wire ctx_x_col1v = ctx_rd_tag_s2[TG_COL1V];
  wire ctx_x_bank = ctx_rd_tag_s2[TG_STRIPE];  // bank of stripe s: s[0]
  wire [STM_DATA_W-1:0] ctx_x_word_cur = ctx_x_bank ? ctx_rd_stm_s2[STM_DATA_W+:STM_DATA_W]
      : ctx_rd_stm_s2[0+:STM_DATA_W];
  wire [STM_DATA_W-1:0] ctx_x_word_below = ctx_x_bank ? ctx_rd_stm_s2[0+:STM_DATA_W]
      : ctx_rd_stm_s2[STM_DATA_W+:STM_DATA_W];
  wire ctx_x_state_on = ~ctx_pass_first_q;
  wire ctx_x_below_on = ~ctx_pass_first_q & ~ctx_rd_tag_s2[TG_LSTRIPE] & ~ctx_style_vcausal;
  wire [2*ROWS-1:0] ctx_x_valid = {ctx_x_rowv & {ROWS{ctx_x_col1v}}, ctx_x_rowv};

  reg [2*ROWS-1:0] ctx_x_sig;
  reg [2*ROWS-1:0] ctx_x_vis;
  reg [2*ROWS-1:0] ctx_x_ref;
  reg [2*ROWS-1:0] ctx_x_sgn;
  reg [2*ROWS-1:0] ctx_x_bit;
  reg [2*ROWS-1:0] ctx_x_sign;
  reg [1:0] ctx_x_bsig;
  reg [1:0] ctx_x_bsgn;
  reg [SMP_W-1:0] ctx_x_sample;
  integer half;
  integer bank;

  always @(*) begin
    ctx_x_sample = {SMP_W{1'b0}};
    for (half = 0; half < 2; half = half + 1) begin
      ctx_x_sig[ROWS*half+:ROWS] = ctx_x_word_cur[STM_COL_W*half+STM_SIG_LSB+:ROWS];
      ctx_x_vis[ROWS*half+:ROWS] = ctx_x_word_cur[STM_COL_W*half+STM_VIS_LSB+:ROWS];
      ctx_x_ref[ROWS*half+:ROWS] = ctx_x_word_cur[STM_COL_W*half+STM_REF_LSB+:ROWS];
      ctx_x_sgn[ROWS*half+:ROWS] = ctx_x_word_cur[STM_COL_W*half+STM_SGN_LSB+:ROWS];
      ctx_x_bsig[half] = ctx_x_word_below[STM_COL_W*half+STM_SIG_LSB] & ctx_x_below_on;
      ctx_x_bsgn[half] = ctx_x_word_below[STM_COL_W*half+STM_SGN_LSB] & ctx_x_below_on;
      for (bank = 0; bank < CBM_BANKS; bank = bank + 1) begin
        ctx_x_sample = ctx_rd_cbm_s2[bank*CBM_DATA_W+half*SMP_W+:SMP_W];
        ctx_x_bit[ROWS*half+bank] = |(ctx_x_sample[MAG_W-1:0] & ctx_pass_plane_mask_q);
        ctx_x_sign[ROWS*half+bank] = ctx_x_sample[MAG_W];
      end
    end
  end

  wire [2*ROWS-1:0] ctx_x_state_mask = ctx_x_valid & {(2 * ROWS) {ctx_x_state_on}};
  wire [PE_W-1:0] ctx_pq_push_entry = {
    ctx_rd_tag_s2,
    ctx_x_bsgn & {ctx_x_col1v, 1'b1},
    ctx_x_bsig & {ctx_x_col1v, 1'b1},
    ctx_x_sign & ctx_x_valid,
    ctx_x_bit & ctx_x_valid,
    ctx_x_sgn & ctx_x_state_mask,
    ctx_x_ref & ctx_x_state_mask,
    ctx_x_vis & ctx_x_state_mask,
    ctx_x_sig & ctx_x_state_mask
  };
  wire ctx_pq_push = ctx_rd_valid_s2;
  // A push goes behind the entries that stay.
  wire [PQ_CNT_W-1:0] ctx_pq_wr_pos = ctx_pq_pop ? ctx_pq_cnt_q - PQ_ONE : ctx_pq_cnt_q;
  integer entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_pq_cnt_q <= PQ_EMPTY;
    end else if (ctx_pq_push && !ctx_pq_pop) begin
      ctx_pq_cnt_q <= ctx_pq_cnt_q + PQ_ONE;
    end else if (!ctx_pq_push && ctx_pq_pop) begin
      ctx_pq_cnt_q <= ctx_pq_cnt_q - PQ_ONE;
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < PQ_DEPTH; entry = entry + 1) begin
      if (ctx_pq_push && (ctx_pq_wr_pos == entry[PQ_CNT_W-1:0])) begin
        ctx_pq_q[entry] <= ctx_pq_push_entry;
      end else if (ctx_pq_pop && (entry < PQ_DEPTH - 1)) begin
        ctx_pq_q[entry] <= ctx_pq_q[(entry+1)%PQ_DEPTH];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window registers, line buffer, write-back queue
  // ---------------------------------------------------------------------------
  // Next "above" entries: within a stripe the column two to the right, at a
  // stripe's end columns 0 and 1, which the column decided now may be.
  wire [COL_W-1:0] ctx_lb_rd_idx = ctx_w_last_col ? COL_ONE : {ctx_w_pair + PAIR_ONE, ctx_w_half};
  wire [1:0] ctx_d_row3 = {ctx_d_new_sgn[ROWS-1], ctx_d_new_sig[ROWS-1]};
  wire [1:0] ctx_lb_rd_right = (ctx_w_last_col && (ctx_w_col == COL_ONE)) ? ctx_d_row3
      : {ctx_lb_sgn_q[ctx_lb_rd_idx], ctx_lb_sig_q[ctx_lb_rd_idx]};
  wire [1:0] ctx_lb_rd_first = (ctx_w_col == COL_ZERO) ? ctx_d_row3
      : {ctx_lb_sgn_q[0], ctx_lb_sig_q[0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_w_half_q <= 1'b0;
      ctx_w_left_sig_q <= WCOL_NONE;
      ctx_w_left_sgn_q <= WCOL_NONE;
    end else if (ctx_blk_take) begin
      ctx_w_half_q <= 1'b0;
      ctx_w_left_sig_q <= WCOL_NONE;
      ctx_w_left_sgn_q <= WCOL_NONE;
    end else if (ctx_d_fire) begin
      ctx_w_half_q <= ~ctx_w_pair_done;
      if (ctx_w_last_col) begin
        ctx_w_left_sig_q <= WCOL_NONE;
        ctx_w_left_sgn_q <= WCOL_NONE;
      end else begin
        ctx_w_left_sig_q <= {ctx_c_bsig, ctx_d_new_sig, ctx_c_asig};
        ctx_w_left_sgn_q <= {ctx_c_bsgn, ctx_d_new_sgn, ctx_c_asgn};
      end
    end
  end

  // Line buffer and "above" registers: datapath, masked in stripe 0.
  always @(posedge clk) begin
    if (ctx_d_fire) begin
      ctx_lb_sig_q[ctx_w_col] <= ctx_d_new_sig[ROWS-1];
      ctx_lb_sgn_q[ctx_w_col] <= ctx_d_new_sgn[ROWS-1];
      ctx_w_above_c_q <= ctx_w_last_col ? ctx_lb_rd_first : ctx_w_above_r_q;
      ctx_w_above_r_q <= ctx_lb_rd_right;
    end
    if (ctx_d_fire && !ctx_w_half) begin
      ctx_wb_even_q <= ctx_d_new_state;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_wq_cnt_q <= WQ_EMPTY;
    end else if (ctx_wq_push && !ctx_wq_pop) begin
      ctx_wq_cnt_q <= ctx_wq_cnt_q + WQ_ONE;
    end else if (!ctx_wq_push && ctx_wq_pop) begin
      ctx_wq_cnt_q <= ctx_wq_cnt_q - WQ_ONE;
    end
  end

  wire [WQ_CNT_W-1:0] ctx_wq_wr_pos = ctx_wq_pop ? ctx_wq_cnt_q - WQ_ONE : ctx_wq_cnt_q;

  always @(posedge clk) begin
    if (ctx_wq_push && (ctx_wq_wr_pos == WQ_EMPTY)) begin
      ctx_wq_q[0] <= ctx_wq_push_entry;
    end else if (ctx_wq_pop) begin
      ctx_wq_q[0] <= ctx_wq_q[1];
    end
    if (ctx_wq_push && (ctx_wq_wr_pos == WQ_ONE)) begin
      ctx_wq_q[1] <= ctx_wq_push_entry;
    end
  end

  // ---------------------------------------------------------------------------
  // Serialiser groups and the item register
  // ---------------------------------------------------------------------------
  wire [INFO_W-1:0] ctx_start_info = {
    {(INFO_W - SINFO_FMT_BIT - 1) {1'b0}}, ctx_blk_fmt_q, ctx_blk_style_q, ctx_blk_orient_q
  };
  wire [INFO_W-1:0] ctx_end_info = {
    {(INFO_W - EINFO_MARKER_BIT - 1) {1'b0}},
    ctx_blk_discard_q,
    ctx_blk_cause_q,
    {(EINFO_CAUSE_LSB - EINFO_PASSES_LSB - PASS_W) {1'b0}},
    ctx_pass_k_q & {PASS_W{~ctx_blk_empty_q}},
    {(EINFO_PASSES_LSB - EINFO_PLANES_LSB - PLANE_W) {1'b0}},
    ctx_blk_planes_q,
    ctx_blk_seq_q
  };
  wire [INFO_W-1:0] ctx_pass_info = {
    {(INFO_W - PINFO_RESET_BIT - 1) {1'b0}},
    ctx_style_reset,
    ctx_tail_term_q,
    ctx_tail_raw_q,
    ctx_tail_ptype_q
  };
  wire [OP_W-1:0] ctx_term_op = ctx_tail_raw_q ? OP_RAW_TERM : OP_MQ_TERM;

  reg ctx_ser_load;
  reg [SLOTS-1:0] ctx_ser_mask_d;
  reg [SLOTS*OP_W-1:0] ctx_ser_op_d;
  reg [SLOTS*CX_W-1:0] ctx_ser_cx_d;
  reg [SLOTS-1:0] ctx_ser_bit_d;
  reg [INFO_W-1:0] ctx_ser_info_d;
  integer seg;

  always @(*) begin
    ctx_ser_load   = 1'b0;
    ctx_ser_mask_d = {SLOTS{1'b0}};
    ctx_ser_op_d   = {SLOTS{ctx_col_op}};
    ctx_ser_cx_d   = ctx_d_cx;
    ctx_ser_bit_d  = ctx_d_bit;
    ctx_ser_info_d = {INFO_W{1'b0}};
    case (ctx_state_q)
      ST_START: begin
        ctx_ser_load = ctx_ser_load_ok;
        ctx_ser_mask_d[SLOT_SINGLE] = 1'b1;
        ctx_ser_op_d[SLOT_SINGLE*OP_W+:OP_W] = OP_BLOCK_START;
        ctx_ser_info_d = ctx_start_info;
      end
      ST_END: begin
        ctx_ser_load = ctx_ser_load_ok;
        ctx_ser_mask_d[SLOT_SINGLE] = 1'b1;
        ctx_ser_op_d[SLOT_SINGLE*OP_W+:OP_W] = OP_BLOCK_END;
        ctx_ser_info_d = ctx_end_info;
      end
      ST_TAIL: begin
        ctx_ser_load = ctx_ser_load_ok;
        for (seg = 0; seg < SEG_SYMBOLS; seg = seg + 1) begin
          ctx_ser_mask_d[SLOT_SEG_FIRST+seg] = ctx_tail_seg_q;
          ctx_ser_op_d[(SLOT_SEG_FIRST+seg)*OP_W+:OP_W] = OP_MQ;
          ctx_ser_cx_d[(SLOT_SEG_FIRST+seg)*CX_W+:CX_W] = CX_UNI;
          ctx_ser_bit_d[SLOT_SEG_FIRST+seg] = SEG_BITS[seg];
        end
        ctx_ser_mask_d[SLOT_TERM] = ctx_tail_term_q;
        ctx_ser_op_d[SLOT_TERM*OP_W+:OP_W] = ctx_term_op;
        ctx_ser_mask_d[SLOT_PASS_END] = 1'b1;
        ctx_ser_op_d[SLOT_PASS_END*OP_W+:OP_W] = OP_PASS_END;
        ctx_ser_info_d = ctx_pass_info;
      end
      ST_PASS: begin
        ctx_ser_load   = ctx_d_fire;
        ctx_ser_mask_d = ctx_d_mask;
      end
      default: ctx_ser_load = 1'b0;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_ser_mask_q <= {SLOTS{1'b0}};
    end else if (ctx_ser_load) begin
      ctx_ser_mask_q <= ctx_ser_mask_d;
    end else begin
      ctx_ser_mask_q <= ctx_ser_left;
    end
  end

  always @(posedge clk) begin
    if (ctx_ser_load) begin
      ctx_ser_op_q   <= ctx_ser_op_d;
      ctx_ser_cx_q   <= ctx_ser_cx_d;
      ctx_ser_bit_q  <= ctx_ser_bit_d;
      ctx_ser_info_q <= ctx_ser_info_d;
    end
  end

  // Item register: only OP_PASS_END, OP_BLOCK_START and OP_BLOCK_END
  // (op[2] set) carry info.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_mq_valid <= 1'b0;
      ctx_mq_op <= OP_MQ;
      ctx_mq_cx <= CX_NONE;
      ctx_mq_bit <= 1'b0;
      ctx_mq_info <= {INFO_W{1'b0}};
    end else if (ctx_out_free) begin
      ctx_mq_valid <= ctx_ser_found;
      if (ctx_ser_found) begin
        ctx_mq_op   <= ctx_ser_pick_op;
        ctx_mq_cx   <= ctx_ser_pick_cx;
        ctx_mq_bit  <= ctx_ser_pick_bit;
        ctx_mq_info <= ctx_ser_pick_op[OP_W-1] ? ctx_ser_info_q : {INFO_W{1'b0}};
      end
    end
  end

endmodule
