// arbor_t1enc context modeller checker: FSM legal; the item stream's
// handshake, block framing and pass order (CUP, then SPP, MRP, CUP; passes =
// 3 planes - 2); reads only in read slots and state writes only in write
// slots; pair-queue credits and write-back queue bounds; a pass's first read
// after the previous pass's write-back; items of a column <= COL_ITEMS_MAX.

module arbor_t1enc_ctx_chk (
    clk,
    rst_n,
    ctx_state_q,
    ld_blk_valid,
    ld_blk_discard,
    ctx_blk_ready,
    ctx_buf_release,
    ctx_slot,
    ctx_cbm_ce,
    ctx_stm_ce,
    ctx_stm_we,
    ctx_mq_valid,
    mq_ctx_ready,
    ctx_mq_op,
    ctx_mq_cx,
    ctx_mq_bit,
    ctx_mq_info,
    ctx_d_fire,
    ctx_d_mask,
    ctx_rd_issue,
    ctx_rd_stripe_q,
    ctx_rd_pair_q,
    ctx_rd_valid_s0,
    ctx_rd_valid_s1,
    ctx_rd_valid_s2,
    ctx_pq_cnt_q,
    ctx_pq_credit_q,
    ctx_wq_cnt_q,
    ctx_wq_push,
    ctx_wq_pop
);
  parameter MAG_W = 17;
  `include "arbor_t1enc_defs.vh"

  // State encoding and queue shapes: the bind passes the modeller's own. The
  // state defaults are deliberately all equal, so that an instance without
  // them fails the distinct-codes check below at elaboration.
  parameter integer STATE_W = 1;
  parameter logic [STATE_W-1:0] ST_IDLE = '0;
  parameter logic [STATE_W-1:0] ST_START = '0;
  parameter logic [STATE_W-1:0] ST_PASS = '0;
  parameter logic [STATE_W-1:0] ST_TAIL = '0;
  parameter logic [STATE_W-1:0] ST_END = '0;
  parameter integer SLOTS = 1;
  parameter integer PQ_DEPTH = 1;
  parameter integer PQ_CNT_W = 1;
  parameter integer WQ_DEPTH = 1;
  parameter integer WQ_CNT_W = 1;

  localparam integer STATE_COUNT = 5;
  localparam logic [STATE_COUNT*STATE_W-1:0] STATE_CODES = {
    ST_IDLE, ST_START, ST_PASS, ST_TAIL, ST_END
  };
  localparam integer ITEM_W = OP_W + CX_W + 1 + INFO_W;

  function automatic bit codes_distinct(input logic [STATE_COUNT*STATE_W-1:0] codes);
    codes_distinct = 1'b1;
    for (int first = 0; first < STATE_COUNT; first++) begin
      for (int second = first + 1; second < STATE_COUNT; second++) begin
        if (codes[first*STATE_W+:STATE_W] == codes[second*STATE_W+:STATE_W]) begin
          codes_distinct = 1'b0;
        end
      end
    end
  endfunction

  if (!codes_distinct(STATE_CODES)) begin : g_state_codes_clash
    $error("arbor_t1enc_ctx_chk: state codes are not distinct; bind the modeller's ST_* codes");
  end

  input logic clk;
  // disable iff samples the asynchronous reset on the clock, as a checker
  // should; Verilator reports that as mixed synchronous and async use.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic [STATE_W-1:0] ctx_state_q;
  input logic ld_blk_valid;
  input logic ld_blk_discard;
  input logic ctx_blk_ready;
  input logic ctx_buf_release;
  input logic ctx_slot;
  input logic ctx_cbm_ce;
  input logic [STM_BANKS-1:0] ctx_stm_ce;
  input logic [STM_BANKS-1:0] ctx_stm_we;
  input logic ctx_mq_valid;
  input logic mq_ctx_ready;
  input logic [OP_W-1:0] ctx_mq_op;
  input logic [CX_W-1:0] ctx_mq_cx;
  input logic ctx_mq_bit;
  input logic [INFO_W-1:0] ctx_mq_info;
  input logic ctx_d_fire;
  input logic [SLOTS-1:0] ctx_d_mask;
  input logic ctx_rd_issue;
  input logic [STRIPE_W-1:0] ctx_rd_stripe_q;
  input logic [PAIR_W-1:0] ctx_rd_pair_q;
  input logic ctx_rd_valid_s0;
  input logic ctx_rd_valid_s1;
  input logic ctx_rd_valid_s2;
  input logic [PQ_CNT_W-1:0] ctx_pq_cnt_q;
  input logic [PQ_CNT_W-1:0] ctx_pq_credit_q;
  input logic [WQ_CNT_W-1:0] ctx_wq_cnt_q;
  input logic ctx_wq_push;
  input logic ctx_wq_pop;

  wire chk_item_take = ctx_mq_valid && mq_ctx_ready;
  wire chk_blk_take = ld_blk_valid && ctx_blk_ready;
  wire chk_state_read = |(ctx_stm_ce & ~ctx_stm_we);
  wire chk_state_write = |(ctx_stm_ce & ctx_stm_we);

  // ---------------------------------------------------------------------------
  // FSM and the block token
  // ---------------------------------------------------------------------------
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_state_q inside {ST_IDLE, ST_START, ST_PASS, ST_TAIL, ST_END})
  else $error("modeller FSM in an illegal state %0d", ctx_state_q);

  a_token_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_blk_ready |-> ctx_state_q == ST_IDLE)
  else $error("block token offered ready outside IDLE");

  a_release_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_buf_release |=> !ctx_buf_release)
  else $error("buffer release longer than one cycle");

  // ---------------------------------------------------------------------------
  // Memory slots
  // ---------------------------------------------------------------------------
  a_cbm_read_in_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_cbm_ce |-> ctx_slot == SLOT_READ)
  else $error("code-block read outside a read slot");

  a_state_read_in_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n) chk_state_read |-> ctx_slot == SLOT_READ)
  else $error("state read outside a read slot");

  a_state_write_in_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n) chk_state_write |-> ctx_slot == SLOT_WRITE)
  else $error("state write outside a write slot");

  a_state_we_with_ce :
  assert property (@(posedge clk) disable iff (!rst_n) (ctx_stm_we & ~ctx_stm_ce) == '0)
  else $error("state write enable without chip enable");

  a_one_state_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ctx_stm_ce & ctx_stm_we))
  else $error("both state banks written in one slot");

  // A pair read takes the code-block banks and both state banks together.
  a_pair_read_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctx_cbm_ce || chk_state_read) |-> ctx_cbm_ce && (ctx_stm_ce == '1) && (ctx_stm_we == '0))
  else $error("partial pair read: cbm ce %0b, state ce %0b", ctx_cbm_ce, ctx_stm_ce);

  // ---------------------------------------------------------------------------
  // Pair queue and write-back queue
  // ---------------------------------------------------------------------------
  a_pq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_pq_cnt_q <= PQ_CNT_W'(PQ_DEPTH))
  else $error("pair queue holds %0d entries", ctx_pq_cnt_q);

  // Every queue entry is free, in flight (read on the ports, data on the
  // ports, data registered) or filled.
  wire [PQ_CNT_W+1:0] chk_pq_total = (PQ_CNT_W + 2)'(ctx_pq_credit_q) + (PQ_CNT_W + 2)'(ctx_pq_cnt_q)
      + (PQ_CNT_W + 2)'(ctx_rd_valid_s0) + (PQ_CNT_W + 2)'(ctx_rd_valid_s1)
      + (PQ_CNT_W + 2)'(ctx_rd_valid_s2);

  a_pq_credits :
  assert property (@(posedge clk) disable iff (!rst_n) chk_pq_total == (PQ_CNT_W + 2)'(PQ_DEPTH))
  else $error("pair-queue credits %0d, entries %0d", ctx_pq_credit_q, ctx_pq_cnt_q);

  a_wq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_wq_cnt_q <= WQ_CNT_W'(WQ_DEPTH))
  else $error("write-back queue holds %0d words", ctx_wq_cnt_q);

  a_wq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_wq_push && (ctx_wq_cnt_q == WQ_CNT_W'(WQ_DEPTH)) |-> ctx_wq_pop)
  else $error("state word pushed into a full write-back queue");

  // Pass barrier: the first read of a pass (pair 0 of stripe 0) finds the
  // previous pass fully decided and written back: no entry, no read in
  // flight, no state word queued. A word on the ports now is performed at
  // this edge, before the read reaches them.
  a_pass_reads_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_rd_issue && (ctx_rd_stripe_q == '0) && (ctx_rd_pair_q == '0) |->
          (ctx_wq_cnt_q == '0) && !ctx_wq_push && (ctx_pq_cnt_q == '0) && !ctx_rd_valid_s0
          && !ctx_rd_valid_s1 && !ctx_rd_valid_s2)
  else $error("first read of a pass while the previous pass is still in flight");

  wire [$clog2(SLOTS+1)-1:0] chk_col_items = $countones(ctx_d_mask);

  a_column_items :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_d_fire |-> int'(chk_col_items) <= COL_ITEMS_MAX)
  else $error("%0d items in one stripe column", chk_col_items);

  // ---------------------------------------------------------------------------
  // Item stream: handshake, block framing, pass order
  // ---------------------------------------------------------------------------
  arbor_hs_chk #(
      .PAYLOAD_W(ITEM_W)
  ) u_item_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(ctx_mq_valid),
      .ready(mq_ctx_ready),
      .payload({ctx_mq_op, ctx_mq_cx, ctx_mq_bit, ctx_mq_info})
  );

  a_op_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_mq_valid |-> ctx_mq_op inside {OP_MQ, OP_RAW, OP_MQ_TERM, OP_RAW_TERM, OP_PASS_END,
                                         OP_BLOCK_START, OP_BLOCK_END})
  else $error("illegal item op %0d", ctx_mq_op);

  a_context_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_mq_valid && (ctx_mq_op == OP_MQ) |-> ctx_mq_cx < CX_W'(CX_COUNT))
  else $error("context %0d out of range", ctx_mq_cx);

  logic chk_in_block_q;  // between a transferred OP_BLOCK_START and its OP_BLOCK_END
  logic [PTYPE_W-1:0] chk_next_ptype_q;
  int chk_passes_q;
  int chk_takes_q;  // tokens taken that are not discarded
  int chk_releases_q;
  int chk_ends_q;  // OP_BLOCK_END of blocks that were not discarded

  wire [PTYPE_W-1:0] chk_pass_ptype = ctx_mq_info[PINFO_PTYPE_LSB+:PTYPE_W];
  wire [7:0] chk_end_planes = ctx_mq_info[EINFO_PLANES_LSB+:8];
  wire [7:0] chk_end_passes = ctx_mq_info[EINFO_PASSES_LSB+:8];
  wire chk_end_marker = ctx_mq_info[EINFO_MARKER_BIT];
  wire [PTYPE_W-1:0] chk_ptype_after = (chk_pass_ptype == PASS_CUP) ? PASS_SPP
      : (chk_pass_ptype == PASS_SPP) ? PASS_MRP : PASS_CUP;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_in_block_q <= 1'b0;
      chk_next_ptype_q <= PASS_CUP;
      chk_passes_q <= 0;
      chk_takes_q <= 0;
      chk_releases_q <= 0;
      chk_ends_q <= 0;
    end else begin
      if (chk_blk_take && !ld_blk_discard) begin
        chk_takes_q <= chk_takes_q + 1;
      end
      if (ctx_buf_release) begin
        chk_releases_q <= chk_releases_q + 1;
      end
      if (chk_item_take) begin
        if (ctx_mq_op == OP_BLOCK_START) begin
          chk_in_block_q <= 1'b1;
          chk_next_ptype_q <= PASS_CUP;
          chk_passes_q <= 0;
        end else if (ctx_mq_op == OP_PASS_END) begin
          chk_next_ptype_q <= chk_ptype_after;
          chk_passes_q <= chk_passes_q + 1;
        end else if (ctx_mq_op == OP_BLOCK_END) begin
          chk_in_block_q <= 1'b0;
          if (!chk_end_marker) begin
            chk_ends_q <= chk_ends_q + 1;
          end
        end
      end
    end
  end

  a_block_start_outside_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_item_take && (ctx_mq_op == OP_BLOCK_START) |-> !chk_in_block_q)
  else $error("OP_BLOCK_START inside a block");

  a_items_inside_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_item_take && (ctx_mq_op != OP_BLOCK_START) |-> chk_in_block_q)
  else $error("item op %0d outside a block", ctx_mq_op);

  a_pass_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_item_take && (ctx_mq_op == OP_PASS_END) |-> chk_pass_ptype == chk_next_ptype_q)
  else $error("pass type %0d where %0d is due", chk_pass_ptype, chk_next_ptype_q);

  a_pass_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_item_take && (ctx_mq_op == OP_BLOCK_END) |-> int'(chk_end_passes) == chk_passes_q)
  else $error("OP_BLOCK_END says %0d passes, %0d were sent", chk_end_passes, chk_passes_q);

  a_passes_of_planes :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_item_take && (ctx_mq_op == OP_BLOCK_END) |->
          ((chk_end_planes == 0) ? (chk_end_passes == 0)
                                 : (int'(chk_end_passes) == 3 * int'(chk_end_planes) - 2)))
  else $error("%0d passes for %0d planes", chk_end_passes, chk_end_planes);

  a_marker_no_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_item_take && (ctx_mq_op == OP_BLOCK_END) && chk_end_marker |-> chk_passes_q == 0)
  else $error("a discarded block sent passes");

  // Buffers: never more releases than coded blocks taken, and a coded
  // block's buffer is released before its OP_BLOCK_END leaves.
  a_release_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) chk_releases_q <= chk_takes_q)
  else $error("%0d buffer releases for %0d blocks", chk_releases_q, chk_takes_q);

  a_release_before_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_item_take && (ctx_mq_op == OP_BLOCK_END) && !chk_end_marker |->
          chk_releases_q > chk_ends_q)
  else $error("block ended before its buffer was released");

endmodule

bind arbor_t1enc_ctx arbor_t1enc_ctx_chk #(
    .MAG_W(MAG_W),
    .STATE_W(STATE_W),
    .ST_IDLE(ST_IDLE),
    .ST_START(ST_START),
    .ST_PASS(ST_PASS),
    .ST_TAIL(ST_TAIL),
    .ST_END(ST_END),
    .SLOTS(SLOTS),
    .PQ_DEPTH(PQ_DEPTH),
    .PQ_CNT_W(PQ_CNT_W),
    .WQ_DEPTH(WQ_DEPTH),
    .WQ_CNT_W(WQ_CNT_W)
) u_ctx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ctx_state_q(ctx_state_q),
    .ld_blk_valid(ld_blk_valid),
    .ld_blk_discard(ld_blk_discard),
    .ctx_blk_ready(ctx_blk_ready),
    .ctx_buf_release(ctx_buf_release),
    .ctx_slot(ctx_slot),
    .ctx_cbm_ce(ctx_cbm_ce),
    .ctx_stm_ce(ctx_stm_ce),
    .ctx_stm_we(ctx_stm_we),
    .ctx_mq_valid(ctx_mq_valid),
    .mq_ctx_ready(mq_ctx_ready),
    .ctx_mq_op(ctx_mq_op),
    .ctx_mq_cx(ctx_mq_cx),
    .ctx_mq_bit(ctx_mq_bit),
    .ctx_mq_info(ctx_mq_info),
    .ctx_d_fire(ctx_d_fire),
    .ctx_d_mask(ctx_d_mask),
    .ctx_rd_issue(ctx_rd_issue),
    .ctx_rd_stripe_q(ctx_rd_stripe_q),
    .ctx_rd_pair_q(ctx_rd_pair_q),
    .ctx_rd_valid_s0(ctx_rd_valid_s0),
    .ctx_rd_valid_s1(ctx_rd_valid_s1),
    .ctx_rd_valid_s2(ctx_rd_valid_s2),
    .ctx_pq_cnt_q(ctx_pq_cnt_q),
    .ctx_pq_credit_q(ctx_pq_credit_q),
    .ctx_wq_cnt_q(ctx_wq_cnt_q),
    .ctx_wq_push(ctx_wq_push),
    .ctx_wq_pop(ctx_wq_pop)
);
