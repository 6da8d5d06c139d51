// arbor_t1enc MQ coder (JPEG 2000 Part 1, annex C) and raw packer: the 19
// context states, the Qe table, A/C/CT/B with renormalisation, byte-out with
// bit stuffing and carry, the flush and the raw segments of bypass passes.
// Five stages (the specification, section MQ coder, Pipeline): item and
// context read, Qe lookup, the A loop, the C loop, the output queue.

module arbor_t1enc_mq (
    clk,
    rst_n,
    ctx_mq_valid,
    mq_ctx_ready,
    ctx_mq_op,
    ctx_mq_cx,
    ctx_mq_bit,
    ctx_mq_info,
    mq_out_valid,
    out_mq_ready,
    mq_out_kind,
    mq_out_byte,
    mq_out_info
);
  parameter MAG_W = 17;
  `include "arbor_t1enc_defs.vh"

  // One context's state as stored in the table: {MPS, index}.
  localparam integer CXS_W = QE_IDX_W + 1;
  localparam integer CXS_MPS_BIT = QE_IDX_W;
  // One Qe table row as looked up in s1: {Qe, NMPS, NLPS, SWITCH}.
  localparam integer ROM_W = QE_W + 2 * QE_IDX_W + 1;
  localparam integer ROM_SW_BIT = 0;
  localparam integer ROM_NLPS_LSB = 1;
  localparam integer ROM_NMPS_LSB = ROM_NLPS_LSB + QE_IDX_W;
  localparam integer ROM_QE_LSB = ROM_NMPS_LSB + QE_IDX_W;
  // An item as it travels the stages: {op, cx, bit, info}.
  localparam integer ITEM_W = OP_W + CX_W + 1 + INFO_W;

  // Effective state of a decision relative to the table read it made: the
  // read itself, or the state the decision ahead of it in s2 produced (its
  // NMPS or NLPS successor), or the initial state after a context reset.
  localparam integer FWD_W = 2;
  localparam [FWD_W-1:0] FWD_KEEP = 2'd0;
  localparam [FWD_W-1:0] FWD_NMPS = 2'd1;
  localparam [FWD_W-1:0] FWD_NLPS = 2'd2;
  localparam [FWD_W-1:0] FWD_INIT = 2'd3;

  // Byte-out (annex C): the carry bit of C, the masks that keep the bits
  // below the byte just taken, the CT reload after a stuffed or plain byte.
  localparam integer C_CARRY_BIT = MQ_C_W - 1;
  localparam [MQ_C_W-1:0] C_ZERO = {MQ_C_W{1'b0}};
  localparam [MQ_C_W-1:0] C_ONES = {MQ_C_W{1'b1}};
  localparam [MQ_C_W-1:0] C_MASK_STUFFED = 28'h00F_FFFF;  // 20 bits after 0xFF
  localparam [MQ_C_W-1:0] C_MASK_PLAIN = 28'h007_FFFF;  // 19 bits
  localparam [MQ_CT_W-1:0] CT_STUFFED = 4'd7;
  localparam [MQ_CT_W-1:0] CT_PLAIN = 4'd8;
  localparam [MQ_CT_W-1:0] CT_ZERO = 4'd0;
  localparam [MQ_CT_W-1:0] LZC_TOP = 4'd15;  // leading zeros when only bit 0 is set
  localparam [7:0] BYTE_FF = 8'hFF;
  localparam [7:0] BYTE_FE = 8'hFE;
  localparam [7:0] BYTE_ZERO = 8'h00;
  localparam [QE_W-1:0] QE_ZERO = {QE_W{1'b0}};
  // SETBITS of the flush: C | 0xFFFF with bit 15 kept only when C + A
  // carries out of the low 16 bits (C >= C + A otherwise).
  localparam integer SETBITS_W = 15;
  localparam [SETBITS_W-1:0] SETBITS_ONES = 15'h7FFF;

  // Raw packer: byte capacity after a held 0xFF, the termination's pad
  // pattern 0, 1, 0, 1, ... (its top k bits pad k positions).
  localparam integer RAW_CNT_W = 4;
  localparam [RAW_CNT_W-1:0] RAW_CNT_ZERO = 4'd0;
  localparam [RAW_CNT_W-1:0] RAW_CAP_STUFFED = 4'd7;
  localparam [RAW_CNT_W-1:0] RAW_CAP_PLAIN = 4'd8;
  localparam [7:0] RAW_PAD = 8'h55;

  // Output queue between the C loop and the output register: s3 pushes up
  // to two entries per clock and only when two are free.
  localparam integer OQ_DEPTH = 4;
  localparam integer OQ_PTR_W = 2;
  localparam integer OQ_CNT_W = 3;
  localparam integer OQ_W = KIND_W + INFO_W;  // {kind, payload}
  localparam [OQ_CNT_W-1:0] OQ_ROOM_MAX = OQ_DEPTH[OQ_CNT_W-1:0] - 3'd2;
  localparam [OQ_CNT_W-1:0] OQ_CNT_ZERO = {OQ_CNT_W{1'b0}};
  localparam [PINFO_EXTRA_W-1:0] EXTRA_OPEN = MQ_EXTRA_OPEN[PINFO_EXTRA_W-1:0];
  localparam [PINFO_EXTRA_W-1:0] EXTRA_ONE = 3'd1;
  localparam [PINFO_EXTRA_W-1:0] EXTRA_ZERO = 3'd0;

  input wire clk;
  input wire rst_n;
  input wire ctx_mq_valid;
  output wire mq_ctx_ready;
  input wire [OP_W-1:0] ctx_mq_op;
  input wire [CX_W-1:0] ctx_mq_cx;
  input wire ctx_mq_bit;
  input wire [INFO_W-1:0] ctx_mq_info;
  output wire mq_out_valid;
  input wire out_mq_ready;
  output wire [KIND_W-1:0] mq_out_kind;
  output wire [7:0] mq_out_byte;
  output wire [INFO_W-1:0] mq_out_info;

  integer cx_rd;
  integer cx_wr;

  // Initial state of a context (annex D, table D.7).
  function automatic [QE_IDX_W-1:0] mq_init_idx;
    input [CX_W-1:0] cx;
    begin
      if (cx == CX_ZC_FIRST) mq_init_idx = INIT_IDX_ZC0;
      else if (cx == CX_RL) mq_init_idx = INIT_IDX_RL;
      else if (cx == CX_UNI) mq_init_idx = INIT_IDX_UNI;
      else mq_init_idx = INIT_IDX_OTHER;
    end
  endfunction

  // One row of the Qe table.
  function automatic [ROM_W-1:0] mq_rom_row;
    input [QE_IDX_W-1:0] idx;
    begin
      mq_rom_row = {mq_qe(idx), mq_nmps(idx), mq_nlps(idx), mq_switch(idx)};
    end
  endfunction

  // Leading zeros of a non-zero 16-bit A: the renormalisation shift.
  function automatic [MQ_CT_W-1:0] mq_lzc;
    input [MQ_A_W-1:0] value;
    integer bit_index;
    begin
      mq_lzc = CT_ZERO;
      for (bit_index = 0; bit_index < MQ_A_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) mq_lzc = LZC_TOP - bit_index[MQ_CT_W-1:0];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Input: a registered ready and one skid register, so an item offered in
  // the cycle the pipeline stalls is kept.
  // ---------------------------------------------------------------------------
  reg mq_ctx_ready_q;
  reg mq_in_skid_v_q;
  reg [ITEM_W-1:0] mq_in_skid_q;
  wire mq_in_take = ctx_mq_valid & mq_ctx_ready_q;
  wire [ITEM_W-1:0] mq_in_item = {ctx_mq_op, ctx_mq_cx, ctx_mq_bit, ctx_mq_info};
  // s0 to s3 move together; s2 hands its item to s3 only when the s3 skid
  // register is empty, which is a flop.
  wire mq_adv;

  // ---------------------------------------------------------------------------
  // Stage registers s0 .. s2
  // ---------------------------------------------------------------------------
  reg mq_v_s0;
  reg [OP_W-1:0] mq_op_s0;
  reg [CX_W-1:0] mq_cx_s0;
  reg mq_bit_s0;
  reg [INFO_W-1:0] mq_info_s0;

  reg mq_v_s1;
  reg [OP_W-1:0] mq_op_s1;
  reg [CX_W-1:0] mq_cx_s1;
  reg mq_bit_s1;
  reg [INFO_W-1:0] mq_info_s1;
  reg [QE_IDX_W-1:0] mq_idx_s1;
  reg mq_mps_s1;

  reg mq_v_s2;
  reg [OP_W-1:0] mq_op_s2;
  reg [CX_W-1:0] mq_cx_s2;
  reg mq_bit_s2;
  reg [INFO_W-1:0] mq_info_s2;
  reg [QE_IDX_W-1:0] mq_idx_s2;
  reg mq_mps_s2;
  reg [QE_W-1:0] mq_qe_s2;
  reg [QE_IDX_W-1:0] mq_nmps_s2;
  reg [QE_IDX_W-1:0] mq_nlps_s2;
  reg mq_sw_s2;

  // Context table: {MPS, index} of the 19 contexts, flops.
  reg [CX_COUNT*CXS_W-1:0] mq_tbl_q;
  // Interval register A, renormalised within s2.
  reg [MQ_A_W-1:0] mq_a_q;

  // ---------------------------------------------------------------------------
  // s2: the A loop. Both operands of the subtraction and of the compare are
  // flops; the two renormalised candidates (A - Qe and Qe) are shifted side
  // by side and selected at the end.
  // ---------------------------------------------------------------------------
  wire mq_dec_s2 = mq_v_s2 & (mq_op_s2 == OP_MQ);
  wire mq_reset_s2 = mq_v_s2 & ((mq_op_s2 == OP_BLOCK_START)
      | ((mq_op_s2 == OP_PASS_END) & mq_info_s2[PINFO_RESET_BIT]));
  wire mq_init_a_s2 = mq_v_s2 & ((mq_op_s2 == OP_BLOCK_START) | (mq_op_s2 == OP_MQ_TERM));
  wire mq_is_mps_s2 = (mq_bit_s2 == mq_mps_s2);
  wire [MQ_A_W-1:0] mq_a_sub_s2 = mq_a_q - mq_qe_s2;
  // A - Qe < Qe, taken as A < 2 Qe so that it does not wait for the subtraction.
  wire mq_a_lt_s2 = ({1'b0, mq_a_q} < {mq_qe_s2, 1'b0});
  // CODEMPS keeps A - Qe unless A - Qe < Qe (conditional exchange); CODELPS
  // takes Qe unless A - Qe < Qe. When Qe is taken, C is not incremented.
  wire mq_take_qe_s2 = (mq_is_mps_s2 == mq_a_lt_s2);
  wire [MQ_CT_W-1:0] mq_sub_shift_s2 = mq_lzc(mq_a_sub_s2);
  wire [MQ_CT_W-1:0] mq_qe_shift_s2 = mq_lzc(mq_qe_s2);
  wire [MQ_A_W-1:0] mq_sub_norm_s2 = mq_a_sub_s2 << mq_sub_shift_s2;
  wire [MQ_A_W-1:0] mq_qe_norm_s2 = mq_qe_s2 << mq_qe_shift_s2;
  wire [MQ_A_W-1:0] mq_a_next_s2 = mq_take_qe_s2 ? mq_qe_norm_s2 : mq_sub_norm_s2;
  wire [MQ_CT_W-1:0] mq_shift_s2 = mq_take_qe_s2 ? mq_qe_shift_s2 : mq_sub_shift_s2;
  // The decision's outcome on its context: an MPS that renormalises moves to
  // NMPS, an MPS that does not keeps its index, an LPS moves to NLPS and
  // flips the MPS where SWITCH is set.
  wire [FWD_W-1:0] mq_outcome_s2 = !mq_is_mps_s2 ? FWD_NLPS
      : (mq_a_sub_s2[MQ_A_W-1] ? FWD_KEEP : FWD_NMPS);
  wire mq_flip_s2 = !mq_is_mps_s2 & mq_sw_s2;
  reg [QE_IDX_W-1:0] mq_new_idx_s2;
  always @(*) begin
    case (mq_outcome_s2)
      FWD_NMPS: mq_new_idx_s2 = mq_nmps_s2;
      FWD_NLPS: mq_new_idx_s2 = mq_nlps_s2;
      default:  mq_new_idx_s2 = mq_idx_s2;
    endcase
  end
  wire [CXS_W-1:0] mq_new_state_s2 = {mq_mps_s2 ^ mq_flip_s2, mq_new_idx_s2};
  // The C addend and shift of a decision; a termination carries A to the
  // flush in the addend field.
  wire [QE_W-1:0] mq_add_s2 = (mq_op_s2 == OP_MQ_TERM) ? mq_a_q
      : (mq_take_qe_s2 ? QE_ZERO : mq_qe_s2);
  wire [MQ_CT_W-1:0] mq_n_s2 = (mq_op_s2 == OP_MQ) ? mq_shift_s2 : CT_ZERO;

  // ---------------------------------------------------------------------------
  // s0: context read, with the state s2 writes at the end of this cycle
  // passed through (reads are in order with the writes of items two or more
  // ahead).
  // ---------------------------------------------------------------------------
  reg [CXS_W-1:0] mq_tbl_rd_s0;
  always @(*) begin
    mq_tbl_rd_s0 = {CXS_W{1'b0}};
    for (cx_rd = 0; cx_rd < CX_COUNT; cx_rd = cx_rd + 1) begin
      if (mq_cx_s0 == cx_rd[CX_W-1:0]) begin
        mq_tbl_rd_s0 = mq_tbl_q[cx_rd*CXS_W+:CXS_W];
      end
    end
  end
  wire [QE_IDX_W-1:0] mq_idx_init_s0 = mq_init_idx(mq_cx_s0);
  wire [CXS_W-1:0] mq_state_s0 = mq_reset_s2 ? {INIT_MPS, mq_idx_init_s0}
      : ((mq_dec_s2 && mq_cx_s2 == mq_cx_s0) ? mq_new_state_s2 : mq_tbl_rd_s0);

  // ---------------------------------------------------------------------------
  // s1: Qe table rows of the index read in s0, of its two successors and of
  // the context's initial state; the decision ahead (in s2 now) picks one.
  // ---------------------------------------------------------------------------
  wire [QE_IDX_W-1:0] mq_idx_nmps_s1 = mq_nmps(mq_idx_s1);
  wire [QE_IDX_W-1:0] mq_idx_nlps_s1 = mq_nlps(mq_idx_s1);
  wire [QE_IDX_W-1:0] mq_idx_init_s1 = mq_init_idx(mq_cx_s1);
  wire [ROM_W-1:0] mq_row_keep_s1 = mq_rom_row(mq_idx_s1);
  wire [ROM_W-1:0] mq_row_nmps_s1 = mq_rom_row(mq_idx_nmps_s1);
  wire [ROM_W-1:0] mq_row_nlps_s1 = mq_rom_row(mq_idx_nlps_s1);
  wire [ROM_W-1:0] mq_row_init_s1 = mq_rom_row(mq_idx_init_s1);
  wire mq_same_cx_s1 = mq_dec_s2 & (mq_cx_s2 == mq_cx_s1);
  wire [FWD_W-1:0] mq_fwd_s1 = mq_reset_s2 ? FWD_INIT : (mq_same_cx_s1 ? mq_outcome_s2 : FWD_KEEP);
  wire mq_mps_flip_s1 = mq_same_cx_s1 & mq_flip_s2;
  wire mq_mps_eff_s1 = (mq_fwd_s1 == FWD_INIT) ? INIT_MPS : (mq_mps_s1 ^ mq_mps_flip_s1);
  reg [QE_IDX_W-1:0] mq_idx_eff_s1;
  reg [ROM_W-1:0] mq_row_eff_s1;
  always @(*) begin
    case (mq_fwd_s1)
      FWD_NMPS: begin
        mq_idx_eff_s1 = mq_idx_nmps_s1;
        mq_row_eff_s1 = mq_row_nmps_s1;
      end
      FWD_NLPS: begin
        mq_idx_eff_s1 = mq_idx_nlps_s1;
        mq_row_eff_s1 = mq_row_nlps_s1;
      end
      FWD_INIT: begin
        mq_idx_eff_s1 = mq_idx_init_s1;
        mq_row_eff_s1 = mq_row_init_s1;
      end
      default: begin
        mq_idx_eff_s1 = mq_idx_s1;
        mq_row_eff_s1 = mq_row_keep_s1;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Input skid and stage advance
  // ---------------------------------------------------------------------------
  wire mq_in_skid_v_d = !mq_adv & (mq_in_skid_v_q | mq_in_take);
  wire [ITEM_W-1:0] mq_s0_item_d = mq_in_skid_v_q ? mq_in_skid_q : mq_in_item;
  wire mq_v_s0_d = mq_in_skid_v_q | mq_in_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mq_ctx_ready_q <= 1'b0;
      mq_in_skid_v_q <= 1'b0;
      mq_v_s0 <= 1'b0;
      mq_v_s1 <= 1'b0;
      mq_v_s2 <= 1'b0;
      mq_op_s0 <= OP_MQ;
      mq_op_s1 <= OP_MQ;
      mq_op_s2 <= OP_MQ;
      mq_cx_s0 <= CX_ZC_FIRST;
      mq_cx_s1 <= CX_ZC_FIRST;
      mq_cx_s2 <= CX_ZC_FIRST;
      mq_bit_s0 <= 1'b0;
      mq_bit_s1 <= 1'b0;
      mq_bit_s2 <= 1'b0;
      mq_idx_s1 <= INIT_IDX_OTHER;
      mq_mps_s1 <= INIT_MPS;
      mq_idx_s2 <= INIT_IDX_OTHER;
      mq_mps_s2 <= INIT_MPS;
      mq_qe_s2 <= mq_qe(INIT_IDX_OTHER);
      mq_nmps_s2 <= INIT_IDX_OTHER;
      mq_nlps_s2 <= INIT_IDX_OTHER;
      mq_sw_s2 <= 1'b0;
      mq_a_q <= MQ_A_INIT;
    end else begin
      mq_ctx_ready_q <= !mq_in_skid_v_d;
      mq_in_skid_v_q <= mq_in_skid_v_d;
      if (mq_adv) begin
        mq_v_s0 <= mq_v_s0_d;
        {mq_op_s0, mq_cx_s0} <= mq_s0_item_d[ITEM_W-1-:OP_W+CX_W];
        mq_bit_s0 <= mq_s0_item_d[INFO_W];
        mq_v_s1 <= mq_v_s0;
        mq_op_s1 <= mq_op_s0;
        mq_cx_s1 <= mq_cx_s0;
        mq_bit_s1 <= mq_bit_s0;
        mq_idx_s1 <= mq_state_s0[QE_IDX_W-1:0];
        mq_mps_s1 <= mq_state_s0[CXS_MPS_BIT];
        mq_v_s2 <= mq_v_s1;
        mq_op_s2 <= mq_op_s1;
        mq_cx_s2 <= mq_cx_s1;
        mq_bit_s2 <= mq_bit_s1;
        mq_idx_s2 <= mq_idx_eff_s1;
        mq_mps_s2 <= mq_mps_eff_s1;
        mq_qe_s2 <= mq_row_eff_s1[ROM_QE_LSB+:QE_W];
        mq_nmps_s2 <= mq_row_eff_s1[ROM_NMPS_LSB+:QE_IDX_W];
        mq_nlps_s2 <= mq_row_eff_s1[ROM_NLPS_LSB+:QE_IDX_W];
        mq_sw_s2 <= mq_row_eff_s1[ROM_SW_BIT];
        if (mq_dec_s2) begin
          mq_a_q <= mq_a_next_s2;
        end else if (mq_init_a_s2) begin
          mq_a_q <= MQ_A_INIT;
        end
      end
    end
  end

  // Decision bit and info are payload, used only under their stage's valid.
  always @(posedge clk) begin
    if (!mq_adv && mq_in_take) begin
      mq_in_skid_q <= mq_in_item;
    end
    if (mq_adv) begin
      mq_info_s0 <= mq_s0_item_d[INFO_W-1:0];
      mq_info_s1 <= mq_info_s0;
      mq_info_s2 <= mq_info_s1;
    end
  end

  // Context table: written by the decision leaving s2, or returned to the
  // initial states by a block start or a pass end with RESET.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (cx_wr = 0; cx_wr < CX_COUNT; cx_wr = cx_wr + 1) begin
        mq_tbl_q[cx_wr*CXS_W+:CXS_W] <= {INIT_MPS, mq_init_idx(cx_wr[CX_W-1:0])};
      end
    end else if (mq_adv) begin
      for (cx_wr = 0; cx_wr < CX_COUNT; cx_wr = cx_wr + 1) begin
        if (mq_reset_s2) begin
          mq_tbl_q[cx_wr*CXS_W+:CXS_W] <= {INIT_MPS, mq_init_idx(cx_wr[CX_W-1:0])};
        end else if (mq_dec_s2 && mq_cx_s2 == cx_wr[CX_W-1:0]) begin
          mq_tbl_q[cx_wr*CXS_W+:CXS_W] <= mq_new_state_s2;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // s3: current item and one skid register. A decision with more than one
  // byte-out stays here one clock per extra byte-out; the flush takes two.
  // ---------------------------------------------------------------------------
  reg mq_v_s3;
  reg [OP_W-1:0] mq_op_s3;
  reg mq_bit_s3;
  reg [INFO_W-1:0] mq_info_s3;
  reg [QE_W-1:0] mq_add_s3;
  reg [MQ_CT_W-1:0] mq_n_s3;
  reg mq_flush_last_s3;  // second clock of the flush
  reg mq_s3_skid_v_q;
  reg [OP_W-1:0] mq_s3_skid_op_q;
  reg mq_s3_skid_bit_q;
  reg [INFO_W-1:0] mq_s3_skid_info_q;
  reg [QE_W-1:0] mq_s3_skid_add_q;
  reg [MQ_CT_W-1:0] mq_s3_skid_n_q;

  reg [MQ_C_W-1:0] mq_c_q;
  reg [MQ_CT_W-1:0] mq_ct_q;
  reg [7:0] mq_b_q;
  reg mq_b_valid_q;  // 0: the dummy byte of INITENC
  reg mq_seg_open_q;  // an MQ segment is open in the C loop
  reg [7:0] mq_raw_acc_q;
  reg [RAW_CNT_W-1:0] mq_raw_cnt_q;
  reg mq_raw_stuffed_q;  // the byte in progress has 7 positions
  reg mq_raw_held_q;  // a completed 0xFF waits for the next bit

  reg mq_oq_room_q;

  assign mq_adv = !mq_s3_skid_v_q;
  wire mq_s3_go = mq_v_s3 & mq_oq_room_q;
  wire mq_s3_mq_op = (mq_op_s3 == OP_MQ);
  wire mq_s3_term_op = (mq_op_s3 == OP_MQ_TERM);
  wire mq_s3_setbits = mq_s3_term_op & !mq_flush_last_s3;

  // The C loop: one 28-bit add, then the shift. The flush shifts by CT, so
  // CT reaches zero on every clock of the flush.
  wire [MQ_CT_W-1:0] mq_r_s3 = mq_s3_term_op ? mq_ct_q : mq_n_s3;
  wire [MQ_C_W-1:0] mq_c_sum_s3 = mq_c_q + {{(MQ_C_W - QE_W) {1'b0}}, mq_add_s3};
  wire [QE_W:0] mq_low_sum_s3 = {1'b0, mq_c_q[QE_W-1:0]} + {1'b0, mq_add_s3};
  wire [MQ_C_W-1:0] mq_c_set_s3 = {mq_c_q[MQ_C_W-1:QE_W], mq_low_sum_s3[QE_W], SETBITS_ONES};
  wire [MQ_C_W-1:0] mq_c1_s3 = mq_s3_setbits ? mq_c_set_s3 : mq_c_sum_s3;
  wire mq_hit_s3 = (mq_r_s3 >= mq_ct_q);
  wire [MQ_CT_W-1:0] mq_r_rem_s3 = mq_r_s3 - mq_ct_q;
  wire [MQ_C_W-1:0] mq_c2_s3 = mq_c1_s3 << mq_ct_q;
  wire mq_carry_s3 = mq_c2_s3[C_CARRY_BIT];
  wire mq_b_ff_s3 = mq_b_valid_q & (mq_b_q == BYTE_FF);
  wire mq_b_fe_s3 = mq_b_valid_q & (mq_b_q == BYTE_FE);
  // A stuffed byte follows: B was 0xFF, or the carry makes it 0xFF.
  wire mq_stuff_s3 = mq_b_ff_s3 | (mq_carry_s3 & mq_b_fe_s3);
  wire [MQ_CT_W-1:0] mq_ct_bo_s3 = mq_stuff_s3 ? CT_STUFFED : CT_PLAIN;
  wire [MQ_C_W-1:0] mq_mask_bo_s3 = mq_stuff_s3 ? C_MASK_STUFFED : C_MASK_PLAIN;
  // Whether the decision stays for a further byte-out is decided from flops
  // (CT, the shift, B), not from the carry of this clock's add: a remaining
  // shift of 7 after a byte-out of B = 0xFE is taken as stuffed (CT = 7)
  // whether or not the carry comes, costing one clock and no byte when it
  // does not. The shift itself, CT and C follow the exact rule.
  wire mq_step_done_s3 = !mq_hit_s3 | (mq_r_rem_s3 < CT_STUFFED)
      | ((mq_r_rem_s3 == CT_STUFFED) & !mq_b_ff_s3 & !mq_b_fe_s3);
  wire [MQ_C_W-1:0] mq_mask_done_s3 = mq_hit_s3 ? (mq_mask_bo_s3 << mq_r_rem_s3) : C_ONES;
  wire [MQ_C_W-1:0] mq_c_done_s3 = (mq_c1_s3 << mq_r_s3) & mq_mask_done_s3;
  wire [MQ_C_W-1:0] mq_c_next_s3 = mq_step_done_s3 ? mq_c_done_s3 : (mq_c2_s3 & mq_mask_bo_s3);
  wire [MQ_CT_W-1:0] mq_ct_next_s3 = !mq_hit_s3 ? (mq_ct_q - mq_r_s3)
      : (mq_step_done_s3 ? (mq_ct_bo_s3 - mq_r_rem_s3) : mq_ct_bo_s3);
  wire [7:0] mq_b_next_s3 = mq_stuff_s3 ? {mq_b_ff_s3 & mq_c2_s3[C_CARRY_BIT], mq_c2_s3[26:20]}
      : mq_c2_s3[26:19];
  // The byte released by this byte-out: B, or B + 1 on a carry.
  wire [7:0] mq_b_out_s3 = (mq_carry_s3 & !mq_b_ff_s3) ? (mq_b_q + 8'd1) : mq_b_q;

  // Raw packer
  wire [RAW_CNT_W-1:0] mq_raw_cap_s3 = mq_raw_stuffed_q ? RAW_CAP_STUFFED : RAW_CAP_PLAIN;
  wire [7:0] mq_raw_acc_in_s3 = {mq_raw_acc_q[6:0], mq_bit_s3};
  wire mq_raw_full_s3 = (mq_raw_cnt_q + 4'd1 == mq_raw_cap_s3);
  wire mq_raw_in_ff_s3 = (mq_raw_acc_in_s3 == BYTE_FF);
  wire [RAW_CNT_W-1:0] mq_raw_pad_cnt_s3 = mq_raw_cap_s3 - mq_raw_cnt_q;
  wire [7:0] mq_raw_padded_s3 = (mq_raw_acc_q << mq_raw_pad_cnt_s3)
      | (RAW_PAD >> (RAW_CAP_PLAIN - mq_raw_pad_cnt_s3));
  wire mq_raw_any_s3 = (mq_raw_cnt_q != RAW_CNT_ZERO);
  // A held 0xFF goes out ahead of the byte that follows it.
  wire [7:0] mq_raw_first_s3 = mq_raw_held_q ? BYTE_FF : mq_raw_acc_in_s3;
  wire [7:0] mq_raw_term_first_s3 = mq_raw_held_q ? BYTE_FF : mq_raw_padded_s3;

  // Truncation allowance of the segment state at a pass end.
  wire [PINFO_EXTRA_W-1:0] mq_extra_s3 = mq_seg_open_q ? EXTRA_OPEN
      : ((mq_raw_held_q ? EXTRA_ONE : EXTRA_ZERO) + (mq_raw_any_s3 ? EXTRA_ONE : EXTRA_ZERO));
  wire [INFO_W-1:0] mq_pass_info_s3 = {
    mq_info_s3[INFO_W-1:PINFO_EXTRA_LSB+PINFO_EXTRA_W], mq_extra_s3, mq_info_s3[PINFO_EXTRA_LSB-1:0]
  };

  // Up to two output entries per clock, the first always used when the
  // second is.
  reg mq_push0_v_s3;
  reg mq_push1_v_s3;
  reg [OQ_W-1:0] mq_push0_s3;
  reg [OQ_W-1:0] mq_push1_s3;
  reg mq_s3_finish;
  always @(*) begin
    mq_push0_v_s3 = 1'b0;
    mq_push1_v_s3 = 1'b0;
    mq_push0_s3   = {KIND_BYTE, {(INFO_W - 8) {1'b0}}, mq_b_out_s3};
    mq_push1_s3   = {KIND_BYTE, {(INFO_W - 8) {1'b0}}, mq_b_next_s3};
    mq_s3_finish  = 1'b1;
    case (mq_op_s3)
      OP_MQ: begin
        mq_push0_v_s3 = mq_hit_s3 & mq_b_valid_q;
        mq_s3_finish  = mq_step_done_s3;
      end
      OP_MQ_TERM: begin
        // Both flush byte-outs; the last B unless it is 0xFF.
        mq_push0_v_s3 = mq_b_valid_q;
        mq_push1_v_s3 = mq_flush_last_s3 & (mq_b_next_s3 != BYTE_FF);
        mq_s3_finish  = mq_flush_last_s3;
      end
      OP_RAW: begin
        // A completed byte releases a held 0xFF before it; a completed 0xFF
        // is held itself.
        mq_push0_v_s3 = mq_raw_full_s3 & (mq_raw_held_q | !mq_raw_in_ff_s3);
        mq_push1_v_s3 = mq_raw_full_s3 & mq_raw_held_q;
        mq_push0_s3   = {KIND_BYTE, {(INFO_W - 8) {1'b0}}, mq_raw_first_s3};
        mq_push1_s3   = {KIND_BYTE, {(INFO_W - 8) {1'b0}}, mq_raw_acc_in_s3};
      end
      OP_RAW_TERM: begin
        // A held 0xFF with no bit after it is dropped.
        mq_push0_v_s3 = mq_raw_any_s3;
        mq_push1_v_s3 = mq_raw_any_s3 & mq_raw_held_q;
        mq_push0_s3   = {KIND_BYTE, {(INFO_W - 8) {1'b0}}, mq_raw_term_first_s3};
        mq_push1_s3   = {KIND_BYTE, {(INFO_W - 8) {1'b0}}, mq_raw_padded_s3};
      end
      OP_PASS_END: begin
        mq_push0_v_s3 = 1'b1;
        mq_push0_s3   = {KIND_PASS, mq_pass_info_s3};
      end
      OP_BLOCK_START: begin
        mq_push0_v_s3 = 1'b1;
        mq_push0_s3   = {KIND_BLOCK_START, mq_info_s3};
      end
      OP_BLOCK_END: begin
        mq_push0_v_s3 = 1'b1;
        mq_push0_s3   = {KIND_BLOCK_END, mq_info_s3};
      end
      default: begin
        mq_push0_v_s3 = 1'b0;
      end
    endcase
  end

  wire mq_s3_done = mq_s3_go & mq_s3_finish;
  wire mq_s3_free = !mq_v_s3 | mq_s3_done;
  wire mq_s2_push = mq_adv & mq_v_s2;
  wire mq_push0 = mq_s3_go & mq_push0_v_s3;
  wire mq_push1 = mq_s3_go & mq_push1_v_s3;
  // Closing the segment: INITENC values for the next MQ segment.
  wire mq_s3_close = mq_s3_go & ((mq_s3_term_op & mq_flush_last_s3) | (mq_op_s3 == OP_BLOCK_START));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mq_v_s3 <= 1'b0;
      mq_op_s3 <= OP_MQ;
      mq_flush_last_s3 <= 1'b0;
      mq_n_s3 <= CT_ZERO;
      mq_s3_skid_v_q <= 1'b0;
      mq_s3_skid_op_q <= OP_MQ;
      mq_s3_skid_n_q <= CT_ZERO;
    end else begin
      if (mq_s3_free) begin
        mq_v_s3 <= mq_s3_skid_v_q | mq_s2_push;
        mq_op_s3 <= mq_s3_skid_v_q ? mq_s3_skid_op_q : mq_op_s2;
        mq_n_s3 <= mq_s3_skid_v_q ? mq_s3_skid_n_q : mq_n_s2;
        mq_flush_last_s3 <= 1'b0;
        mq_s3_skid_v_q <= 1'b0;
      end else begin
        if (mq_s3_go) begin
          mq_n_s3 <= mq_r_rem_s3;
          mq_flush_last_s3 <= mq_s3_term_op;
        end
        if (mq_s2_push) begin
          mq_s3_skid_v_q  <= 1'b1;
          mq_s3_skid_op_q <= mq_op_s2;
          mq_s3_skid_n_q  <= mq_n_s2;
        end
      end
    end
  end

  // Payload of s3 and its skid register, used only under their valid bits.
  // A continued decision or flush adds nothing more to C.
  always @(posedge clk) begin
    if (mq_s3_free) begin
      mq_bit_s3  <= mq_s3_skid_v_q ? mq_s3_skid_bit_q : mq_bit_s2;
      mq_info_s3 <= mq_s3_skid_v_q ? mq_s3_skid_info_q : mq_info_s2;
      mq_add_s3  <= mq_s3_skid_v_q ? mq_s3_skid_add_q : mq_add_s2;
    end else if (mq_s3_go) begin
      mq_add_s3 <= QE_ZERO;
    end
    if (!mq_s3_free && mq_s2_push) begin
      mq_s3_skid_bit_q  <= mq_bit_s2;
      mq_s3_skid_info_q <= mq_info_s2;
      mq_s3_skid_add_q  <= mq_add_s2;
    end
  end

  // Coder registers C, CT, B and the raw packer.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mq_c_q <= C_ZERO;
      mq_ct_q <= MQ_CT_INIT;
      mq_b_q <= BYTE_ZERO;
      mq_b_valid_q <= 1'b0;
      mq_seg_open_q <= 1'b0;
      mq_raw_acc_q <= BYTE_ZERO;
      mq_raw_cnt_q <= RAW_CNT_ZERO;
      mq_raw_stuffed_q <= 1'b0;
      mq_raw_held_q <= 1'b0;
    end else if (mq_s3_close) begin
      mq_c_q <= C_ZERO;
      mq_ct_q <= MQ_CT_INIT;
      mq_b_q <= BYTE_ZERO;
      mq_b_valid_q <= 1'b0;
      mq_seg_open_q <= 1'b0;
      mq_raw_acc_q <= BYTE_ZERO;
      mq_raw_cnt_q <= RAW_CNT_ZERO;
      mq_raw_stuffed_q <= 1'b0;
      mq_raw_held_q <= 1'b0;
    end else if (mq_s3_go) begin
      if (mq_s3_mq_op || mq_s3_term_op) begin
        mq_seg_open_q <= 1'b1;
        mq_c_q <= mq_c_next_s3;
        mq_ct_q <= mq_ct_next_s3;
        if (mq_hit_s3) begin
          mq_b_q <= mq_b_next_s3;
          mq_b_valid_q <= 1'b1;
        end
      end
      if (mq_op_s3 == OP_RAW) begin
        if (mq_raw_full_s3) begin
          mq_raw_acc_q <= BYTE_ZERO;
          mq_raw_cnt_q <= RAW_CNT_ZERO;
          mq_raw_stuffed_q <= mq_raw_in_ff_s3;
          mq_raw_held_q <= mq_raw_in_ff_s3;
        end else begin
          mq_raw_acc_q <= mq_raw_acc_in_s3;
          mq_raw_cnt_q <= mq_raw_cnt_q + 4'd1;
        end
      end
      if (mq_op_s3 == OP_RAW_TERM) begin
        mq_raw_acc_q <= BYTE_ZERO;
        mq_raw_cnt_q <= RAW_CNT_ZERO;
        mq_raw_stuffed_q <= 1'b0;
        mq_raw_held_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // s4: output queue and output register. The register takes the queue head,
  // or the first entry s3 pushes when the queue is empty, in the cycle it is
  // empty or transfers.
  // ---------------------------------------------------------------------------
  reg [OQ_W-1:0] mq_oq_q[0:OQ_DEPTH-1];
  reg [OQ_PTR_W-1:0] mq_oq_wr_q;
  reg [OQ_PTR_W-1:0] mq_oq_rd_q;
  reg [OQ_CNT_W-1:0] mq_oq_cnt_q;
  reg mq_out_valid_q;
  reg [KIND_W-1:0] mq_out_kind_q;
  reg [7:0] mq_out_byte_q;
  reg [INFO_W-1:0] mq_out_info_q;

  wire mq_out_load = !mq_out_valid_q | out_mq_ready;
  wire mq_oq_nonempty = (mq_oq_cnt_q != OQ_CNT_ZERO);
  wire mq_oq_pop = mq_out_load & mq_oq_nonempty;
  wire mq_out_direct = mq_out_load & !mq_oq_nonempty & mq_push0;
  // Entries written to the queue: the pushed ones not taken directly.
  wire mq_oq_wr0 = mq_out_direct ? mq_push1 : mq_push0;
  wire mq_oq_wr1 = !mq_out_direct & mq_push1;
  wire [OQ_W-1:0] mq_oq_wr0_data = mq_out_direct ? mq_push1_s3 : mq_push0_s3;
  wire [OQ_PTR_W-1:0] mq_oq_wr_next = mq_oq_wr_q + 2'd1;
  wire [OQ_CNT_W-1:0] mq_oq_cnt_d = mq_oq_cnt_q + {2'b00, mq_oq_wr0} + {2'b00, mq_oq_wr1}
      - {2'b00, mq_oq_pop};
  wire [OQ_W-1:0] mq_out_entry = mq_oq_pop ? mq_oq_q[mq_oq_rd_q] : mq_push0_s3;
  wire mq_out_entry_byte = (mq_out_entry[OQ_W-1-:KIND_W] == KIND_BYTE);

  always @(posedge clk) begin
    if (mq_oq_wr0) begin
      mq_oq_q[mq_oq_wr_q] <= mq_oq_wr0_data;
    end
    if (mq_oq_wr1) begin
      mq_oq_q[mq_oq_wr_next] <= mq_push1_s3;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mq_oq_wr_q <= {OQ_PTR_W{1'b0}};
      mq_oq_rd_q <= {OQ_PTR_W{1'b0}};
      mq_oq_cnt_q <= OQ_CNT_ZERO;
      mq_oq_room_q <= 1'b1;
      mq_out_valid_q <= 1'b0;
      mq_out_kind_q <= KIND_BYTE;
    end else begin
      mq_oq_wr_q <= mq_oq_wr_q + {1'b0, mq_oq_wr0} + {1'b0, mq_oq_wr1};
      mq_oq_rd_q <= mq_oq_rd_q + {1'b0, mq_oq_pop};
      mq_oq_cnt_q <= mq_oq_cnt_d;
      mq_oq_room_q <= (mq_oq_cnt_d <= OQ_ROOM_MAX);
      mq_out_valid_q <= mq_oq_pop | mq_out_direct | (mq_out_valid_q & !out_mq_ready);
      if (mq_oq_pop || mq_out_direct) begin
        mq_out_kind_q <= mq_out_entry[OQ_W-1-:KIND_W];
      end
    end
  end

  // Payload of the output register, only seen with mq_out_valid.
  always @(posedge clk) begin
    if (mq_oq_pop || mq_out_direct) begin
      mq_out_byte_q <= mq_out_entry[7:0];
      mq_out_info_q <= mq_out_entry_byte ? {INFO_W{1'b0}} : mq_out_entry[INFO_W-1:0];
    end
  end

  assign mq_ctx_ready = mq_ctx_ready_q;
  assign mq_out_valid = mq_out_valid_q;
  assign mq_out_kind  = mq_out_kind_q;
  assign mq_out_byte  = mq_out_byte_q;
  assign mq_out_info  = mq_out_info_q;

endmodule
