// arbor_t1enc MQ coder checker: A in 0x8000..0xFFFF after every decision, CT
// in 1..12, C within 28 bits, context indices below 47, the state a decision
// uses in s2 equal to the in-order context table (forwarding), no carry into
// the dummy byte, no output entry lost or reordered, the output handshake.
module arbor_t1enc_mq_chk (
    clk,
    rst_n,
    ctx_mq_valid,
    mq_ctx_ready,
    ctx_mq_op,
    ctx_mq_cx,
    mq_out_valid,
    out_mq_ready,
    mq_out_kind,
    mq_out_byte,
    mq_out_info,
    mq_a_q,
    mq_c_q,
    mq_ct_q,
    mq_b_q,
    mq_b_valid_q,
    mq_seg_open_q,
    mq_tbl_q,
    mq_adv,
    mq_dec_s2,
    mq_cx_s2,
    mq_idx_s2,
    mq_mps_s2,
    mq_qe_s2,
    mq_nmps_s2,
    mq_nlps_s2,
    mq_sw_s2,
    mq_s3_go,
    mq_s3_done,
    mq_op_s3,
    mq_add_s3,
    mq_c1_s3,
    mq_r_s3,
    mq_hit_s3,
    mq_carry_s3,
    mq_raw_cnt_q,
    mq_raw_held_q,
    mq_push0,
    mq_push1,
    mq_push0_s3,
    mq_push1_s3,
    mq_oq_cnt_q
);
  parameter MAG_W = 17;
  `include "arbor_t1enc_defs.vh"

  localparam integer CXS_W = QE_IDX_W + 1;
  localparam integer OQ_W = KIND_W + INFO_W;
  localparam integer OQ_CNT_W = 3;
  localparam integer OQ_DEPTH = 4;
  localparam integer RAW_CNT_W = 4;
  // A decision has at most three byte-outs (a 15-bit shift that meets CT = 0
  // at 1, 8 and 15), so it spends at most three clocks in s3.
  localparam int S3_CLOCKS_MAX = 3;

  input wire clk;
  input wire rst_n;
  input wire ctx_mq_valid;
  input wire mq_ctx_ready;
  input wire [OP_W-1:0] ctx_mq_op;
  input wire [CX_W-1:0] ctx_mq_cx;
  input wire mq_out_valid;
  input wire out_mq_ready;
  input wire [KIND_W-1:0] mq_out_kind;
  input wire [7:0] mq_out_byte;
  input wire [INFO_W-1:0] mq_out_info;
  input wire [MQ_A_W-1:0] mq_a_q;
  input wire [MQ_C_W-1:0] mq_c_q;
  input wire [MQ_CT_W-1:0] mq_ct_q;
  input wire [7:0] mq_b_q;
  input wire mq_b_valid_q;
  input wire mq_seg_open_q;
  input wire [CX_COUNT*CXS_W-1:0] mq_tbl_q;
  input wire mq_adv;
  input wire mq_dec_s2;
  input wire [CX_W-1:0] mq_cx_s2;
  input wire [QE_IDX_W-1:0] mq_idx_s2;
  input wire mq_mps_s2;
  input wire [QE_W-1:0] mq_qe_s2;
  input wire [QE_IDX_W-1:0] mq_nmps_s2;
  input wire [QE_IDX_W-1:0] mq_nlps_s2;
  input wire mq_sw_s2;
  input wire mq_s3_go;
  input wire mq_s3_done;
  input wire [OP_W-1:0] mq_op_s3;
  input wire [QE_W-1:0] mq_add_s3;
  input wire [MQ_C_W-1:0] mq_c1_s3;
  input wire [MQ_CT_W-1:0] mq_r_s3;
  input wire mq_hit_s3;
  input wire mq_carry_s3;
  input wire [RAW_CNT_W-1:0] mq_raw_cnt_q;
  input wire mq_raw_held_q;
  input wire mq_push0;
  input wire mq_push1;
  input wire [OQ_W-1:0] mq_push0_s3;
  input wire [OQ_W-1:0] mq_push1_s3;
  input wire [OQ_CNT_W-1:0] mq_oq_cnt_q;

  // ---------------------------------------------------------------------------
  // Coder registers (annex C): A is renormalised within s2 and initialised at
  // reset, block start and termination, so its interval holds at all times;
  // CT is reloaded with 12 when a segment closes. A is 16 bits wide, so
  // 0x8000 <= A <= 0xFFFF is its top bit.
  // ---------------------------------------------------------------------------
  a_a_interval :
  assert property (@(posedge clk) disable iff (!rst_n) mq_a_q[MQ_A_W-1])
  else $error("A = %h outside 0x8000..0xFFFF (segment open %0d)", mq_a_q, mq_seg_open_q);

  a_ct_range :
  assert property (@(posedge clk) disable iff (!rst_n) mq_ct_q >= 4'd1 && mq_ct_q <= 4'd12)
  else $error("CT = %0d outside 1..12", mq_ct_q);

  wire chk_c_op = mq_s3_go && (mq_op_s3 == OP_MQ || mq_op_s3 == OP_MQ_TERM);
  wire [MQ_C_W:0] chk_c_sum = {1'b0, mq_c_q} + {{(MQ_C_W + 1 - QE_W) {1'b0}}, mq_add_s3};
  // The shift of this clock: up to the byte-out at CT = 0, or all of it.
  wire [MQ_CT_W-1:0] chk_shift = mq_hit_s3 ? mq_ct_q : mq_r_s3;
  // The bits of C1 that the shift moves above bit 27.
  wire [MQ_C_W-1:0] chk_c_lost = MQ_C_W'({{MQ_C_W{1'b0}}, mq_c1_s3} >> (MQ_C_W - int'(chk_shift)));

  a_c_add_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_c_op && mq_op_s3 == OP_MQ) |-> !chk_c_sum[MQ_C_W])
  else $error("C + Qe carries out of 28 bits");

  a_c_shift_fits :
  assert property (@(posedge clk) disable iff (!rst_n) chk_c_op |-> chk_c_lost == '0)
  else $error("C shifted by %0d loses bits above bit 27", chk_shift);

  // The dummy byte is held as zero, so it never reads as 0xFF or 0xFE.
  a_dummy_byte_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !mq_b_valid_q |-> mq_b_q == 8'h00)
  else $error("dummy byte B = %h", mq_b_q);

  a_no_carry_into_dummy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_c_op && mq_hit_s3 && mq_carry_s3) |-> mq_b_valid_q)
  else $error("carry into the dummy byte of INITENC");

  // ---------------------------------------------------------------------------
  // Context states and forwarding
  // ---------------------------------------------------------------------------
  genvar cx;
  generate
    for (cx = 0; cx < CX_COUNT; cx = cx + 1) begin : g_cx
      a_index_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          mq_tbl_q[cx*CXS_W+:QE_IDX_W] < QE_STATES[QE_IDX_W-1:0])
      else $error("context %0d index %0d beyond the Qe table", cx, mq_tbl_q[cx*CXS_W+:QE_IDX_W]);
    end
  endgenerate

  // Every item ahead of the decision in s2 has written the table in order,
  // so the state it codes with (read in s0, forwarded in s1) must be the
  // table's, and the Qe row must be that of its index.
  logic [CXS_W-1:0] chk_tbl_state;
  always_comb begin
    chk_tbl_state = '0;
    for (int index = 0; index < CX_COUNT; index++) begin
      if (mq_cx_s2 == CX_W'(index)) chk_tbl_state = mq_tbl_q[index*CXS_W+:CXS_W];
    end
  end

  wire [CXS_W-1:0] chk_s2_state = {mq_mps_s2, mq_idx_s2};
  wire [QE_W-1:0] chk_rom_qe = mq_qe(mq_idx_s2);
  wire [QE_IDX_W-1:0] chk_rom_nmps = mq_nmps(mq_idx_s2);
  wire [QE_IDX_W-1:0] chk_rom_nlps = mq_nlps(mq_idx_s2);
  wire chk_rom_sw = mq_switch(mq_idx_s2);
  wire chk_row_ok = (mq_qe_s2 == chk_rom_qe) && (mq_nmps_s2 == chk_rom_nmps)
      && (mq_nlps_s2 == chk_rom_nlps) && (mq_sw_s2 == chk_rom_sw);

  a_forwarded_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mq_adv && mq_dec_s2) |-> chk_s2_state == chk_tbl_state)
  else
    $error(
        "context %0d coded with state %h, the in-order state is %h",
        mq_cx_s2,
        chk_s2_state,
        chk_tbl_state
    );

  a_qe_row :
  assert property (@(posedge clk) disable iff (!rst_n) (mq_adv && mq_dec_s2) |-> chk_row_ok)
  else $error("Qe row in s2 does not belong to index %0d", mq_idx_s2);

  // ---------------------------------------------------------------------------
  // Input contract: contexts in range; raw and MQ segments do not overlap
  // ---------------------------------------------------------------------------
  a_input_cx_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctx_mq_valid && mq_ctx_ready && ctx_mq_op == OP_MQ) |-> ctx_mq_cx < CX_W'(CX_COUNT))
  else $error("decision in context %0d", ctx_mq_cx);

  a_input_op_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctx_mq_valid && mq_ctx_ready) |-> ctx_mq_op <= OP_BLOCK_END)
  else $error("item op %0d is not defined", ctx_mq_op);

  a_raw_outside_mq_segment :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mq_s3_go && (mq_op_s3 == OP_RAW || mq_op_s3 == OP_RAW_TERM)) |-> !mq_seg_open_q)
  else $error("raw item while an MQ segment is open");

  a_mq_outside_raw_segment :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_c_op |-> (mq_raw_cnt_q == '0 && !mq_raw_held_q))
  else $error("MQ item while raw bits are pending");

  // ---------------------------------------------------------------------------
  // s3 occupancy: one clock per byte-out beyond the first, two for a flush
  // ---------------------------------------------------------------------------
  int chk_s3_clocks;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_s3_clocks <= 0;
    else if (mq_s3_done) chk_s3_clocks <= 0;
    else if (mq_s3_go) chk_s3_clocks <= chk_s3_clocks + 1;
  end

  a_s3_clocks :
  assert property (@(posedge clk) disable iff (!rst_n) mq_s3_go |-> chk_s3_clocks < S3_CLOCKS_MAX)
  else $error("item held in s3 for more than %0d clocks", S3_CLOCKS_MAX);

  a_push_order :
  assert property (@(posedge clk) disable iff (!rst_n) mq_push1 |-> mq_push0)
  else $error("second output entry pushed without the first");

  a_queue_depth :
  assert property (@(posedge clk) disable iff (!rst_n) mq_oq_cnt_q <= OQ_CNT_W'(OQ_DEPTH))
  else $error("output queue holds %0d entries", mq_oq_cnt_q);

  // ---------------------------------------------------------------------------
  // No entry lost: every byte released by byte-out or the raw packer and
  // every pass and block item pushed by s3 leaves on mq_out in order. The
  // reference queue holds what the output queue and register hold.
  // ---------------------------------------------------------------------------
  localparam int REF_DEPTH = 8;
  localparam int REF_PTR_W = 3;
  localparam int REF_CNT_W = 4;

  logic [OQ_W-1:0] ref_queue[REF_DEPTH];
  logic [REF_PTR_W-1:0] ref_wr_q;
  logic [REF_PTR_W-1:0] ref_rd_q;
  logic [REF_CNT_W-1:0] ref_cnt_q;
  wire chk_out_xfer = mq_out_valid && out_mq_ready;
  wire [REF_CNT_W-1:0] ref_pushes = REF_CNT_W'(mq_push0) + REF_CNT_W'(mq_push1);
  wire [OQ_W-1:0] ref_head = ref_queue[ref_rd_q];
  wire chk_head_byte = (ref_head[OQ_W-1-:KIND_W] == KIND_BYTE);
  // A byte item carries only its byte; other items carry only their info.
  wire chk_out_match = (mq_out_kind == ref_head[OQ_W-1-:KIND_W]) && (chk_head_byte ?
      (mq_out_byte == ref_head[7:0] && mq_out_info == '0) : (mq_out_info == ref_head[INFO_W-1:0]));

  always_ff @(posedge clk) begin
    if (mq_push0) ref_queue[ref_wr_q] <= mq_push0_s3;
    if (mq_push1) ref_queue[ref_wr_q+REF_PTR_W'(1)] <= mq_push1_s3;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_wr_q  <= '0;
      ref_rd_q  <= '0;
      ref_cnt_q <= '0;
    end else begin
      ref_wr_q  <= ref_wr_q + REF_PTR_W'(ref_pushes);
      ref_rd_q  <= ref_rd_q + REF_PTR_W'(chk_out_xfer);
      ref_cnt_q <= ref_cnt_q + ref_pushes - REF_CNT_W'(chk_out_xfer);
    end
  end

  a_entries_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_cnt_q == REF_CNT_W'(mq_oq_cnt_q) + REF_CNT_W'(mq_out_valid))
  else
    $error(
        "%0d entries pushed and not taken, %0d in the queue and register",
        ref_cnt_q,
        mq_oq_cnt_q + mq_out_valid
    );

  a_output_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      mq_out_valid |-> (ref_cnt_q != '0 && chk_out_match))
  else
    $error(
        "mq_out offers kind %0d byte %h info %h, the reference expects %h",
        mq_out_kind,
        mq_out_byte,
        mq_out_info,
        ref_head
    );

  arbor_hs_chk #(
      .PAYLOAD_W(KIND_W + 8 + INFO_W)
  ) u_out_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(mq_out_valid),
      .ready(out_mq_ready),
      .payload({mq_out_kind, mq_out_byte, mq_out_info})
  );

endmodule

bind arbor_t1enc_mq arbor_t1enc_mq_chk #(
    .MAG_W(MAG_W)
) u_mq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ctx_mq_valid(ctx_mq_valid),
    .mq_ctx_ready(mq_ctx_ready),
    .ctx_mq_op(ctx_mq_op),
    .ctx_mq_cx(ctx_mq_cx),
    .mq_out_valid(mq_out_valid),
    .out_mq_ready(out_mq_ready),
    .mq_out_kind(mq_out_kind),
    .mq_out_byte(mq_out_byte),
    .mq_out_info(mq_out_info),
    .mq_a_q(mq_a_q),
    .mq_c_q(mq_c_q),
    .mq_ct_q(mq_ct_q),
    .mq_b_q(mq_b_q),
    .mq_b_valid_q(mq_b_valid_q),
    .mq_seg_open_q(mq_seg_open_q),
    .mq_tbl_q(mq_tbl_q),
    .mq_adv(mq_adv),
    .mq_dec_s2(mq_dec_s2),
    .mq_cx_s2(mq_cx_s2),
    .mq_idx_s2(mq_idx_s2),
    .mq_mps_s2(mq_mps_s2),
    .mq_qe_s2(mq_qe_s2),
    .mq_nmps_s2(mq_nmps_s2),
    .mq_nlps_s2(mq_nlps_s2),
    .mq_sw_s2(mq_sw_s2),
    .mq_s3_go(mq_s3_go),
    .mq_s3_done(mq_s3_done),
    .mq_op_s3(mq_op_s3),
    .mq_add_s3(mq_add_s3),
    .mq_c1_s3(mq_c1_s3),
    .mq_r_s3(mq_r_s3),
    .mq_hit_s3(mq_hit_s3),
    .mq_carry_s3(mq_carry_s3),
    .mq_raw_cnt_q(mq_raw_cnt_q),
    .mq_raw_held_q(mq_raw_held_q),
    .mq_push0(mq_push0),
    .mq_push1(mq_push1),
    .mq_push0_s3(mq_push0_s3),
    .mq_push1_s3(mq_push1_s3),
    .mq_oq_cnt_q(mq_oq_cnt_q)
);
