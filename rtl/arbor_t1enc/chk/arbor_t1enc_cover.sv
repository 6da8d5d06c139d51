// arbor_t1enc test-plan cover points, read from the unit streams and a few
// named registers: contexts and decisions, MQ corner cases, run-length
// outcomes, style sets, block shapes, flow and the error table. Counted by
// the coverage build; the design does not use them.

module arbor_t1enc_cover (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_paddr,
    apb_pslverr,
    cb_valid,
    cb_ready,
    cb_data,
    cb_last,
    cw_valid,
    cw_ready,
    cw_rec,
    ld_fmt_q,
    ld_busy_q,
    ld_active,
    ld_blk_valid,
    ctx_blk_ready,
    ld_blk_width,
    ld_blk_height,
    ld_blk_orient,
    ld_blk_style,
    ld_blk_fmt,
    ld_blk_planes,
    ld_blk_discard,
    ld_blk_cause,
    ctx_active,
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
    mq_out_info,
    mq_b_q,
    mq_dec_s2,
    mq_idx_s2,
    mq_s3_go,
    mq_s3_mq_op,
    mq_s3_term_op,
    mq_hit_s3,
    mq_carry_s3,
    mq_b_fe_s3,
    mq_step_done_s3,
    regs_qcount_q,
    regs_desc_err_evt,
    regs_qfull_err_evt
);
  parameter MAG_W = 17;
  `include "arbor_t1enc_defs.vh"

  localparam int STALL_CYCLES = 64;

  input logic clk;
  input logic rst_n;
  input logic apb_psel;
  input logic apb_penable;
  input logic [APB_ADDR_W-1:0] apb_paddr;
  input logic apb_pslverr;
  input logic cb_valid;
  input logic cb_ready;
  input logic [SMP_W-1:0] cb_data;
  input logic cb_last;
  input logic cw_valid;
  input logic cw_ready;
  input logic cw_rec;
  input logic ld_fmt_q;
  input logic [1:0] ld_busy_q;
  input logic ld_active;
  input logic ld_blk_valid;
  input logic ctx_blk_ready;
  input logic [SIDE_W-1:0] ld_blk_width;
  input logic [SIDE_W-1:0] ld_blk_height;
  input logic [ORIENT_W-1:0] ld_blk_orient;
  input logic [STYLE_W-1:0] ld_blk_style;
  input logic ld_blk_fmt;
  input logic [PLANE_W-1:0] ld_blk_planes;
  input logic ld_blk_discard;
  input logic [CAUSE_W-1:0] ld_blk_cause;
  input logic ctx_active;
  input logic ctx_mq_valid;
  input logic mq_ctx_ready;
  input logic [OP_W-1:0] ctx_mq_op;
  input logic [CX_W-1:0] ctx_mq_cx;
  input logic ctx_mq_bit;
  // Only the orientation field of OP_BLOCK_START and the raw flag of
  // KIND_PASS are read from the info words.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [INFO_W-1:0] ctx_mq_info;
  input logic mq_out_valid;
  input logic out_mq_ready;
  input logic [KIND_W-1:0] mq_out_kind;
  input logic [7:0] mq_out_byte;
  input logic [INFO_W-1:0] mq_out_info;
  /* verilator lint_on UNUSEDSIGNAL */
  // The coder's B register and the s2/s3 signals its own checker reads.
  input logic [7:0] mq_b_q;
  input logic mq_dec_s2;
  input logic [QE_IDX_W-1:0] mq_idx_s2;
  input logic mq_s3_go;
  input logic mq_s3_mq_op;
  input logic mq_s3_term_op;
  input logic mq_hit_s3;
  input logic mq_carry_s3;
  input logic mq_b_fe_s3;
  input logic mq_step_done_s3;
  input logic [QCOUNT_W-1:0] regs_qcount_q;
  input logic regs_desc_err_evt;
  input logic regs_qfull_err_evt;

  // ---------------------------------------------------------------------------
  // Stream events
  // ---------------------------------------------------------------------------
  wire item_fire = ctx_mq_valid && mq_ctx_ready;
  wire decision = item_fire && ctx_mq_op == OP_MQ;
  wire raw_bit = item_fire && ctx_mq_op == OP_RAW;
  wire byte_fire = mq_out_valid && out_mq_ready && mq_out_kind == KIND_BYTE;
  wire pass_fire = mq_out_valid && out_mq_ready && mq_out_kind == KIND_PASS;
  wire token_take = ld_blk_valid && ctx_blk_ready;
  wire coded_take = token_take && !ld_blk_discard && ld_blk_planes != '0;
  wire sample_fire = cb_valid && cb_ready;

  // Orientation of the block on the item stream, from its OP_BLOCK_START.
  logic [ORIENT_W-1:0] item_orient_q;
  // Previous transferred decision, for back-to-back pairs of one context.
  logic prev_dec_q;
  logic [CX_W-1:0] prev_cx_q;
  logic prev_bit_q;
  // Run length: a hit, then the two uniform decisions of its row offset.
  logic [1:0] rl_uni_left_q;
  logic rl_row_hi_q;
  // Symbols since the segment opened, per coder.
  logic mq_seg_used_q;
  logic raw_seg_used_q;
  // A 0xFF byte since the previous pass end (stuffing in that pass).
  logic ff_in_pass_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_orient_q <= ORIENT_LL;
      prev_dec_q <= 1'b0;
      prev_cx_q <= '0;
      prev_bit_q <= 1'b0;
      rl_uni_left_q <= '0;
      rl_row_hi_q <= 1'b0;
      mq_seg_used_q <= 1'b0;
      raw_seg_used_q <= 1'b0;
      ff_in_pass_q <= 1'b0;
    end else begin
      if (item_fire) begin
        prev_dec_q <= decision;
        prev_cx_q  <= ctx_mq_cx;
        prev_bit_q <= ctx_mq_bit;
        case (ctx_mq_op)
          OP_BLOCK_START: begin
            item_orient_q  <= ctx_mq_info[SINFO_ORIENT_LSB+:ORIENT_W];
            mq_seg_used_q  <= 1'b0;
            raw_seg_used_q <= 1'b0;
          end
          OP_MQ: mq_seg_used_q <= 1'b1;
          OP_RAW: raw_seg_used_q <= 1'b1;
          OP_MQ_TERM: mq_seg_used_q <= 1'b0;
          OP_RAW_TERM: raw_seg_used_q <= 1'b0;
          default: ;
        endcase
        if (decision && ctx_mq_cx == CX_RL && ctx_mq_bit) begin
          rl_uni_left_q <= 2'd2;
        end else if (decision && ctx_mq_cx == CX_UNI && rl_uni_left_q != '0) begin
          rl_uni_left_q <= rl_uni_left_q - 1'b1;
          rl_row_hi_q   <= ctx_mq_bit;
        end
      end
      if (pass_fire) begin
        ff_in_pass_q <= 1'b0;
      end else if (byte_fire && mq_out_byte == 8'hFF) begin
        ff_in_pass_q <= 1'b1;
      end
    end
  end

  default clocking cover_cb @(posedge clk);
  endclocking

  // ---------------------------------------------------------------------------
  // Indexed families as covergroups, so that every bin is counted on its own
  // ---------------------------------------------------------------------------
  // Each covergroup is built with members of its own (option,
  // type_option, get_coverage locals) that nothing here reads.
  /* verilator lint_off UNUSEDSIGNAL */
  // Every context with 0 and with 1.
  covergroup cg_context;
    cp_cx: coverpoint ctx_mq_cx {bins cx[] = {[0 : CX_COUNT - 1]};}
    cp_bit: coverpoint ctx_mq_bit;
    x_cx_bit: cross cp_cx, cp_bit;
  endgroup

  // Zero-coding contexts per orientation: each ZC context is one row of its
  // table (table D.1), so this covers every row of both tables.
  covergroup cg_zc_row;
    cp_zc: coverpoint ctx_mq_cx {bins zc[] = {[0 : CX_ZC_LAST]};}
    cp_orient: coverpoint item_orient_q;
    x_zc_orient: cross cp_zc, cp_orient;
  endgroup

  // Back-to-back decisions of one context, by their two decision values.
  covergroup cg_same_context;
    cp_pair: coverpoint {prev_bit_q, ctx_mq_bit};
  endgroup

  // Every Qe index used by a decision.
  covergroup cg_qe_index;
    cp_idx: coverpoint mq_idx_s2 {bins idx[] = {[0 : QE_STATES - 1]};}
  endgroup

  // Run-length hit at rows 0 to 3: the two uniform decisions after the hit.
  covergroup cg_rl_row;
    cp_row: coverpoint {rl_row_hi_q, ctx_mq_bit};
  endgroup

  // Style sets of the plan, orientations and formats of coded blocks.
  covergroup cg_coded_block;
    cp_style: coverpoint ld_blk_style {
      bins set[] = {6'h01, 6'h02, 6'h04, 6'h08, 6'h20, 6'h05, 6'h03, 6'h28, 6'h2F};
    }
    cp_orient: coverpoint ld_blk_orient;
    cp_fmt: coverpoint ld_blk_fmt;
  endgroup

  // Block shapes of the plan (width, height).
  covergroup cg_shape;
    cp_shape: coverpoint {
      ld_blk_width, ld_blk_height
    } {
      bins w64_h64 = {{7'd64, 7'd64}};
      bins w32_h32 = {{7'd32, 7'd32}};
      bins w64_h1 = {{7'd64, 7'd1}};
      bins w1_h64 = {{7'd1, 7'd64}};
      bins w1_h1 = {{7'd1, 7'd1}};
      bins w4_h4 = {{7'd4, 7'd4}};
      bins w37_h5 = {{7'd37, 7'd5}};
    }
  endgroup

  /* verilator lint_on UNUSEDSIGNAL */

  cg_context u_cg_context = new();
  cg_zc_row u_cg_zc_row = new();
  cg_same_context u_cg_same_context = new();
  cg_qe_index u_cg_qe_index = new();
  cg_rl_row u_cg_rl_row = new();
  cg_coded_block u_cg_coded_block = new();
  cg_shape u_cg_shape = new();

  wire same_context_pair = decision && prev_dec_q && $past(item_fire) && ctx_mq_cx == prev_cx_q;
  wire rl_row_known = decision && ctx_mq_cx == CX_UNI && rl_uni_left_q == 2'd1;

  always @(posedge clk) begin
    if (rst_n) begin
      if (decision) u_cg_context.sample();
      if (decision && ctx_mq_cx <= CX_ZC_LAST) u_cg_zc_row.sample();
      if (same_context_pair) u_cg_same_context.sample();
      if (mq_dec_s2) u_cg_qe_index.sample();
      if (rl_row_known) u_cg_rl_row.sample();
      if (coded_take) u_cg_coded_block.sample();
      if (token_take && !ld_blk_discard) u_cg_shape.sample();
    end
  end

  // ---------------------------------------------------------------------------
  // MQ coder byte-out corners
  // ---------------------------------------------------------------------------
  wire byte_out = mq_s3_go && (mq_s3_mq_op || mq_s3_term_op) && mq_hit_s3;

  c_carry_into_b :
  cover property (disable iff (!rst_n) byte_out && mq_carry_s3);

  c_carry_makes_ff :
  cover property (disable iff (!rst_n) byte_out && mq_carry_s3 && mq_b_fe_s3);

  c_ff_byte :
  cover property (disable iff (!rst_n) byte_fire && mq_out_byte == 8'hFF);

  // B = 0xFF while the flush runs (the flush then ends without it).
  c_flush_with_ff :
  cover property (disable iff (!rst_n) mq_s3_go && mq_s3_term_op && mq_b_q == 8'hFF);

  // A decision that stays in s3 for a further byte-out: two byte-outs, and
  // two clocks in a row: three.
  c_two_byteouts :
  cover property (disable iff (!rst_n) mq_s3_go && mq_s3_mq_op && !mq_step_done_s3);

  c_three_byteouts :
  cover property (disable iff (!rst_n)
      mq_s3_go && mq_s3_mq_op && !mq_step_done_s3 ##1 mq_s3_go && mq_s3_mq_op && !mq_step_done_s3);

  // ---------------------------------------------------------------------------
  // Run length
  // ---------------------------------------------------------------------------
  c_rl_miss :
  cover property (disable iff (!rst_n) decision && ctx_mq_cx == CX_RL && !ctx_mq_bit);

  c_partial_last_stripe :
  cover property (disable iff (!rst_n) coded_take && ld_blk_height[1:0] != 2'b00);

  // ---------------------------------------------------------------------------
  // Styles and segments
  // ---------------------------------------------------------------------------
  c_raw_stuffing :
  cover property (disable iff (!rst_n) pass_fire && mq_out_info[PINFO_RAW_BIT] && ff_in_pass_q);

  c_empty_mq_segment :
  cover property (disable iff (!rst_n) item_fire && ctx_mq_op == OP_MQ_TERM && !mq_seg_used_q);

  c_empty_raw_segment :
  cover property (disable iff (!rst_n) item_fire && ctx_mq_op == OP_RAW_TERM && !raw_seg_used_q);

  c_raw_bits :
  cover property (disable iff (!rst_n) raw_bit);

  // ---------------------------------------------------------------------------
  // Blocks
  // ---------------------------------------------------------------------------
  c_all_zero :
  cover property (disable iff (!rst_n) token_take && !ld_blk_discard && ld_blk_planes == '0);

  c_full_scale :
  cover property (disable iff (!rst_n) coded_take && int'(ld_blk_planes) == MAG_W);

  // Non-zero samples of the block being loaded, saturating at 2.
  logic [1:0] nonzero_q;
  wire [MAG_W-1:0] sample_low = cb_data[MAG_W-1:0];
  wire sample_nonzero = (ld_fmt_q == FMT_TWOS) ? (cb_data != '0) : (sample_low != '0);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonzero_q <= '0;
    end else if (sample_fire) begin
      if (cb_last) begin
        nonzero_q <= '0;
      end else if (sample_nonzero && nonzero_q != 2'd2) begin
        nonzero_q <= nonzero_q + 1'b1;
      end
    end
  end

  c_single_nonzero :
  cover property (disable iff (!rst_n)
      sample_fire && cb_last && ld_active && (nonzero_q + 2'(sample_nonzero)) == 2'd1);

  // ---------------------------------------------------------------------------
  // Flow
  // ---------------------------------------------------------------------------
  c_load_while_coding :
  cover property (disable iff (!rst_n) sample_fire && ctx_active && ld_active);

  c_both_buffers_held :
  cover property (disable iff (!rst_n) ld_busy_q == 2'b11);

  c_queue_full :
  cover property (disable iff (!rst_n) int'(regs_qcount_q) == QUEUE_DEPTH);

  int stall_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= 0;
    end else if (cw_valid && !cw_ready) begin
      stall_q <= (stall_q < STALL_CYCLES) ? stall_q + 1 : stall_q;
    end else begin
      stall_q <= 0;
    end
  end

  c_output_stall_long :
  cover property (disable iff (!rst_n) cw_valid && cw_ready && stall_q >= STALL_CYCLES);

  c_output_backpressure :
  cover property (disable iff (!rst_n) cw_valid && !cw_ready ##1 cw_valid && cw_ready);

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------
  localparam logic [CAUSE_W-1:0] CAUSE_SHORT = 1 << CAUSE_SHORT_BIT;
  localparam logic [CAUSE_W-1:0] CAUSE_LONG = 1 << CAUSE_LONG_BIT;
  localparam logic [CAUSE_W-1:0] CAUSE_RANGE = 1 << CAUSE_RANGE_BIT;

  c_short :
  cover property (disable iff (!rst_n) token_take && ld_blk_cause == CAUSE_SHORT);

  c_long :
  cover property (disable iff (!rst_n) token_take && ld_blk_cause == CAUSE_LONG);

  c_range :
  cover property (disable iff (!rst_n) token_take && ld_blk_cause == CAUSE_RANGE);

  c_short_range :
  cover property (disable iff (!rst_n) token_take && ld_blk_cause == (CAUSE_SHORT | CAUSE_RANGE));

  c_illegal_descriptor :
  cover property (disable iff (!rst_n) regs_desc_err_evt);

  c_push_to_full :
  cover property (disable iff (!rst_n) regs_qfull_err_evt);

  c_unmapped_aligned :
  cover property (disable iff (!rst_n)
      apb_psel && apb_penable && apb_pslverr && apb_paddr[1:0] == 2'b00 && apb_paddr != REG_DESC);

  c_unaligned :
  cover property (disable iff (!rst_n) apb_psel && apb_penable && apb_pslverr && apb_paddr[1:0] != 2'b00);

  // Reset while busy: the state of the cycle before reset, held by flops
  // that reset does not touch.
  logic was_loading_q;
  logic was_coding_q;
  logic was_sending_record_q;
  always_ff @(posedge clk) begin
    was_loading_q <= ld_active;
    was_coding_q <= ctx_active;
    was_sending_record_q <= cw_valid && cw_rec;
  end

  c_reset_loading :
  cover property (!rst_n && was_loading_q);

  c_reset_coding :
  cover property (!rst_n && was_coding_q);

  c_reset_sending_record :
  cover property (!rst_n && was_sending_record_q);

endmodule

bind arbor_t1enc arbor_t1enc_cover #(
    .MAG_W(MAG_W)
) u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_paddr(apb_paddr),
    .apb_pslverr(apb_pslverr),
    .cb_valid(cb_valid),
    .cb_ready(cb_ready),
    .cb_data(cb_data),
    .cb_last(cb_last),
    .cw_valid(cw_valid),
    .cw_ready(cw_ready),
    .cw_rec(cw_rec),
    .ld_fmt_q(u_load.ld_fmt_q),
    .ld_busy_q(u_load.ld_busy_q),
    .ld_active(ld_active),
    .ld_blk_valid(ld_blk_valid),
    .ctx_blk_ready(ctx_blk_ready),
    .ld_blk_width(ld_blk_width),
    .ld_blk_height(ld_blk_height),
    .ld_blk_orient(ld_blk_orient),
    .ld_blk_style(ld_blk_style),
    .ld_blk_fmt(ld_blk_fmt),
    .ld_blk_planes(ld_blk_planes),
    .ld_blk_discard(ld_blk_discard),
    .ld_blk_cause(ld_blk_cause),
    .ctx_active(ctx_active),
    .ctx_mq_valid(ctx_mq_valid),
    .mq_ctx_ready(mq_ctx_ready),
    .ctx_mq_op(ctx_mq_op),
    .ctx_mq_cx(ctx_mq_cx),
    .ctx_mq_bit(ctx_mq_bit),
    .ctx_mq_info(ctx_mq_info),
    .mq_out_valid(mq_out_valid),
    .out_mq_ready(out_mq_ready),
    .mq_out_kind(mq_out_kind),
    .mq_out_byte(mq_out_byte),
    .mq_out_info(mq_out_info),
    .mq_b_q(u_mq.mq_b_q),
    .mq_dec_s2(u_mq.mq_dec_s2),
    .mq_idx_s2(u_mq.mq_idx_s2),
    .mq_s3_go(u_mq.mq_s3_go),
    .mq_s3_mq_op(u_mq.mq_s3_mq_op),
    .mq_s3_term_op(u_mq.mq_s3_term_op),
    .mq_hit_s3(u_mq.mq_hit_s3),
    .mq_carry_s3(u_mq.mq_carry_s3),
    .mq_b_fe_s3(u_mq.mq_b_fe_s3),
    .mq_step_done_s3(u_mq.mq_step_done_s3),
    .regs_qcount_q(u_regs.regs_qcount_q),
    .regs_desc_err_evt(u_regs.regs_desc_err_evt),
    .regs_qfull_err_evt(u_regs.regs_qfull_err_evt)
);
