// arbor_t1enc output unit checker: codeword bytes conserved (bytes taken =
// bytes held + bytes sent, and a block's record follows exactly its bytes),
// record order and length (R0, R1, 2 + passes words, cw_last on the final
// one), truncation lengths non-increasing, the pass table never overrun, the
// done events and the output handshake.
module arbor_t1enc_out_chk (
    clk,
    rst_n,
    mq_out_valid,
    out_mq_ready,
    mq_out_kind,
    cw_valid,
    cw_ready,
    cw_data,
    cw_rec,
    cw_bytes,
    cw_last,
    out_block_done,
    out_marker_done,
    out_v_s0,
    out_kind_s0,
    out_skid_v_q,
    out_skid_kind_q,
    out_pack_cnt_q,
    out_pass_cnt_q,
    out_c_pass
);
  parameter MAG_W = 17;
  `include "arbor_t1enc_defs.vh"

  localparam int CNT_W = 32;
  localparam int PACK_CNT_W = 2;
  localparam [CW_BYTES_W-1:0] CW_BYTES_FULL = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire mq_out_valid;
  input wire out_mq_ready;
  input wire [KIND_W-1:0] mq_out_kind;
  input wire cw_valid;
  input wire cw_ready;
  input wire [CW_W-1:0] cw_data;
  input wire cw_rec;
  input wire [CW_BYTES_W-1:0] cw_bytes;
  input wire cw_last;
  input wire out_block_done;
  input wire out_marker_done;
  input wire out_v_s0;
  input wire [KIND_W-1:0] out_kind_s0;
  input wire out_skid_v_q;
  input wire [KIND_W-1:0] out_skid_kind_q;
  input wire [PACK_CNT_W-1:0] out_pack_cnt_q;
  input wire [PASS_W-1:0] out_pass_cnt_q;
  input wire out_c_pass;

  wire chk_in_xfer = mq_out_valid && out_mq_ready;
  wire chk_in_byte = chk_in_xfer && mq_out_kind == KIND_BYTE;
  wire chk_in_end = chk_in_xfer && mq_out_kind == KIND_BLOCK_END;
  wire chk_cw_xfer = cw_valid && cw_ready;
  wire chk_cw_code = chk_cw_xfer && !cw_rec;

  // ---------------------------------------------------------------------------
  // Word format
  // ---------------------------------------------------------------------------
  a_last_on_record :
  assert property (@(posedge clk) disable iff (!rst_n) (cw_valid && cw_last) |-> cw_rec)
  else $error("cw_last on a codeword word");

  a_record_bytes_zero :
  assert property (@(posedge clk) disable iff (!rst_n) (cw_valid && cw_rec) |-> cw_bytes == '0)
  else $error("record word with cw_bytes %0d", cw_bytes);

  a_code_bytes_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cw_valid && !cw_rec) |-> (cw_bytes >= 3'd1 && cw_bytes <= CW_BYTES_FULL))
  else $error("codeword word with cw_bytes %0d", cw_bytes);

  // The bytes above cw_bytes of a partial word are zero.
  wire [CW_W-1:0] chk_unused_mask = ~((CW_W'(1) << (8 * int'(cw_bytes))) - CW_W'(1));
  a_partial_word_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cw_valid && !cw_rec && cw_bytes != CW_BYTES_FULL) |-> (cw_data & chk_unused_mask) == '0)
  else $error("unused bytes of a partial codeword word are not zero: %h", cw_data);

  arbor_hs_chk #(
      .PAYLOAD_W(CW_W + 1 + CW_BYTES_W + 1)
  ) u_cw_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(cw_valid),
      .ready(cw_ready),
      .payload({cw_data, cw_rec, cw_bytes, cw_last})
  );

  // ---------------------------------------------------------------------------
  // Byte conservation: every byte taken is in the input registers, the
  // packer, the output register or already sent.
  // ---------------------------------------------------------------------------
  logic [CNT_W-1:0] chk_bytes_in_q;
  logic [CNT_W-1:0] chk_bytes_out_q;
  wire [CNT_W-1:0] chk_bytes_held = CNT_W'(out_v_s0 && out_kind_s0 == KIND_BYTE)
      + CNT_W'(out_skid_v_q && out_skid_kind_q == KIND_BYTE) + CNT_W'(out_pack_cnt_q)
      + ((cw_valid && !cw_rec) ? CNT_W'(cw_bytes) : '0);

  a_bytes_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_bytes_in_q == chk_bytes_out_q + chk_bytes_held)
  else
    $error(
        "%0d bytes taken, %0d sent and %0d held", chk_bytes_in_q, chk_bytes_out_q, chk_bytes_held
    );

  // Cumulative byte count at each block end taken, in order: the block's
  // R1 must come when exactly that many bytes have been sent.
  localparam int END_DEPTH = 4;
  logic [CNT_W-1:0] chk_end_q[END_DEPTH];
  logic [1:0] chk_end_wr_q;
  logic [1:0] chk_end_rd_q;
  logic [2:0] chk_end_cnt_q;

  // Position in the record: 0 for R0 next, 1 for R1 next, 2 + j for the
  // j-th pass word next.
  int chk_pos_q;
  int chk_passes_q;
  logic chk_marker_q;
  logic [LEN_W-1:0] chk_prev_len_q;
  logic [LEN_W-1:0] chk_cw_len_q;
  logic [CNT_W-1:0] chk_blk_bytes_q;  // codeword bytes sent since the last record
  logic chk_partial_seen_q;  // a word of fewer than 4 bytes was the last

  wire [3:0] chk_r0_type = cw_data[REC0_TYPE_LSB+:4];
  wire [7:0] chk_r0_passes = cw_data[REC0_PASSES_LSB+:8];
  wire [7:0] chk_r0_planes = cw_data[REC0_PLANES_LSB+:8];
  wire [LEN_W-1:0] chk_r1_len = cw_data[REC1_LEN_LSB+:LEN_W];
  wire [LEN_W-1:0] chk_p_len = cw_data[RECP_LEN_LSB+:LEN_W];
  wire [PASS_W-1:0] chk_p_index = cw_data[RECP_INDEX_LSB+:PASS_W];

  always_ff @(posedge clk) begin
    if (chk_in_end) chk_end_q[chk_end_wr_q] <= chk_bytes_in_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_bytes_in_q <= '0;
      chk_bytes_out_q <= '0;
      chk_end_wr_q <= '0;
      chk_end_rd_q <= '0;
      chk_end_cnt_q <= '0;
      chk_pos_q <= 0;
      chk_passes_q <= 0;
      chk_marker_q <= 1'b0;
      chk_prev_len_q <= '0;
      chk_cw_len_q <= '0;
      chk_blk_bytes_q <= '0;
      chk_partial_seen_q <= 1'b0;
    end else begin
      chk_bytes_in_q <= chk_bytes_in_q + CNT_W'(chk_in_byte);
      chk_bytes_out_q <= chk_bytes_out_q + (chk_cw_code ? CNT_W'(cw_bytes) : '0);
      chk_end_wr_q <= chk_end_wr_q + 2'(chk_in_end);
      chk_end_cnt_q <= chk_end_cnt_q + 3'(chk_in_end) - 3'(chk_cw_xfer && cw_rec && chk_pos_q == 1);
      if (chk_cw_code) begin
        chk_blk_bytes_q <= chk_blk_bytes_q + CNT_W'(cw_bytes);
        chk_partial_seen_q <= (cw_bytes != CW_BYTES_FULL);
      end
      if (chk_cw_xfer && cw_rec) begin
        if (cw_last) begin
          chk_pos_q <= 0;
          chk_blk_bytes_q <= '0;
          chk_partial_seen_q <= 1'b0;
        end else begin
          chk_pos_q <= chk_pos_q + 1;
        end
        if (chk_pos_q == 0) begin
          chk_passes_q <= int'(chk_r0_passes);
          chk_marker_q <= (chk_r0_type == REC_TYPE_MARKER);
        end
        if (chk_pos_q == 1) begin
          chk_end_rd_q <= chk_end_rd_q + 2'd1;
          chk_cw_len_q <= chk_r1_len;
        end
        if (chk_pos_q >= 2) chk_prev_len_q <= chk_p_len;
      end
    end
  end

  a_end_queue_depth :
  assert property (@(posedge clk) disable iff (!rst_n) chk_end_cnt_q <= 3'(END_DEPTH))
  else $error("more than %0d block ends taken ahead of their records", END_DEPTH);

  // ---------------------------------------------------------------------------
  // Record order and contents
  // ---------------------------------------------------------------------------
  a_no_codeword_inside_record :
  assert property (@(posedge clk) disable iff (!rst_n) (cw_valid && !cw_rec) |-> chk_pos_q == 0)
  else $error("codeword word inside a record (word %0d)", chk_pos_q);

  a_partial_word_is_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cw_valid && !cw_rec) |-> !chk_partial_seen_q)
  else $error("codeword word after a partial word of the same block");

  a_r0_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cw_valid && cw_rec && chk_pos_q == 0) |->
      (chk_r0_type == REC_TYPE_BLOCK || chk_r0_type == REC_TYPE_MARKER))
  else $error("record starts with type %0d", chk_r0_type);

  a_marker_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cw_valid && cw_rec && chk_pos_q == 0 && chk_r0_type == REC_TYPE_MARKER) |->
      (chk_r0_passes == 0 && chk_r0_planes == 0 && chk_blk_bytes_q == '0))
  else $error("marker record with passes, planes or codeword bytes");

  a_pass_count_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cw_valid && cw_rec && chk_pos_q == 0) |-> int'(chk_r0_passes) <= PASS_MAX)
  else $error("record of %0d passes, more than PASS_MAX", chk_r0_passes);

  // R1 follows exactly the block's bytes, and names their number.
  a_r1_after_all_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cw_valid && cw_rec && chk_pos_q == 1) |->
      (chk_end_cnt_q != 0 && chk_bytes_out_q == chk_end_q[chk_end_rd_q]))
  else $error("record R1 with %0d bytes sent, the block ended at another count", chk_bytes_out_q);

  a_r1_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cw_valid && cw_rec && chk_pos_q == 1) |->
      (CNT_W'(chk_r1_len) == chk_blk_bytes_q && (!chk_marker_q || chk_r1_len == '0)))
  else $error("R1 length %0d, the block sent %0d bytes", chk_r1_len, chk_blk_bytes_q);

  // 2 + passes words, cw_last on the final one only.
  a_record_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cw_valid && cw_rec && chk_pos_q >= 1) |-> (cw_last == (chk_pos_q == 1 + chk_passes_q)))
  else $error("cw_last at record word %0d of %0d", chk_pos_q, 2 + chk_passes_q);

  a_r0_not_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cw_valid && cw_rec && chk_pos_q == 0) |-> !cw_last)
  else $error("cw_last on R0");

  // Pass words from the last pass down; L never increases and the last
  // pass's length is the codeword length.
  a_pass_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cw_valid && cw_rec && chk_pos_q >= 2) |->
      int'(chk_p_index) == chk_passes_q - 1 - (chk_pos_q - 2))
  else $error("pass word %0d names pass %0d", chk_pos_q, chk_p_index);

  a_last_pass_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cw_valid && cw_rec && chk_pos_q == 2) |-> chk_p_len == chk_cw_len_q)
  else $error("last pass length %0d, codeword length %0d", chk_p_len, chk_cw_len_q);

  a_lengths_non_increasing :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cw_valid && cw_rec && chk_pos_q >= 3) |-> chk_p_len <= chk_prev_len_q)
  else $error("pass length %0d above the next pass's %0d", chk_p_len, chk_prev_len_q);

  // ---------------------------------------------------------------------------
  // Pass table and events
  // ---------------------------------------------------------------------------
  a_pass_table_not_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_c_pass |-> int'(out_pass_cnt_q) < PASS_MAX)
  else $error("pass end with the pass table full (%0d entries)", PASS_MAX);

  wire chk_final_xfer = chk_cw_xfer && cw_last;
  wire chk_block_final = chk_final_xfer && !chk_marker_q;
  wire chk_marker_final = chk_final_xfer && chk_marker_q;

  a_block_done :
  assert property (@(posedge clk) disable iff (!rst_n) out_block_done == $past(chk_block_final))
  else $error("out_block_done does not match a block record's final word");

  a_marker_done :
  assert property (@(posedge clk) disable iff (!rst_n) out_marker_done == $past(chk_marker_final))
  else $error("out_marker_done does not match a marker record's final word");

endmodule

bind arbor_t1enc_out arbor_t1enc_out_chk #(
    .MAG_W(MAG_W)
) u_out_chk (
    .clk(clk),
    .rst_n(rst_n),
    .mq_out_valid(mq_out_valid),
    .out_mq_ready(out_mq_ready),
    .mq_out_kind(mq_out_kind),
    .cw_valid(cw_valid),
    .cw_ready(cw_ready),
    .cw_data(cw_data),
    .cw_rec(cw_rec),
    .cw_bytes(cw_bytes),
    .cw_last(cw_last),
    .out_block_done(out_block_done),
    .out_marker_done(out_marker_done),
    .out_v_s0(out_v_s0),
    .out_kind_s0(out_kind_s0),
    .out_skid_v_q(out_skid_v_q),
    .out_skid_kind_q(out_skid_kind_q),
    .out_pack_cnt_q(out_pack_cnt_q),
    .out_pass_cnt_q(out_pass_cnt_q),
    .out_c_pass(out_c_pass)
);
