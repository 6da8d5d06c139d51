// arbor_t1enc load checker: both handshakes (samples in, block token out);
// an independent sample count per popped descriptor that predicts the SHORT,
// LONG and RANGE pulses, the discard causes and the planes of every token,
// one token per block in pop order; buffer ownership (a popped block gets a
// free buffer, writes go only to a buffer still loading and never to one the
// modeller holds); the per-bank write queues never overflow.

module arbor_t1enc_load_chk (
    clk,
    rst_n,
    cb_valid,
    cb_ready,
    cb_data,
    cb_last,
    regs_desc_width,
    regs_desc_height,
    regs_desc_fmt,
    ld_desc_pop,
    ld_buf_q,
    ld_short_err,
    ld_long_err,
    ld_range_err,
    ctx_slot,
    ld_cbm_ce,
    ld_cbm_addr,
    ld_wq_push,
    ld_wq_count,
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
    ctx_buf_release_id
);
  parameter MAG_W = 17;
  `include "arbor_t1enc_defs.vh"

  localparam int WQ_CNT_W = 2;
  localparam int TOKEN_W = 1 + 2 * SIDE_W + ORIENT_W + STYLE_W + 1 + SEQ_W + PLANE_W + 1 + CAUSE_W;

  input logic clk;
  // disable iff samples the asynchronous reset on the clock, as a checker
  // should; Verilator reports that as mixed synchronous and async use.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic cb_valid;
  input logic cb_ready;
  input logic [SMP_W-1:0] cb_data;
  input logic cb_last;
  input logic [SIDE_W-1:0] regs_desc_width;
  input logic [SIDE_W-1:0] regs_desc_height;
  input logic regs_desc_fmt;
  input logic ld_desc_pop;
  input logic ld_buf_q;
  input logic ld_short_err;
  input logic ld_long_err;
  input logic ld_range_err;
  input logic ctx_slot;
  input logic [CBM_BANKS-1:0] ld_cbm_ce;
  input logic [CBM_BANKS*CBM_ADDR_W-1:0] ld_cbm_addr;
  input logic [CBM_BANKS-1:0] ld_wq_push;
  input logic [CBM_BANKS*WQ_CNT_W-1:0] ld_wq_count;
  input logic ld_blk_valid;
  input logic ctx_blk_ready;
  input logic ld_blk_buf;
  input logic [SIDE_W-1:0] ld_blk_width;
  input logic [SIDE_W-1:0] ld_blk_height;
  input logic [ORIENT_W-1:0] ld_blk_orient;
  input logic [STYLE_W-1:0] ld_blk_style;
  input logic ld_blk_fmt;
  input logic [SEQ_W-1:0] ld_blk_seq;
  input logic [PLANE_W-1:0] ld_blk_planes;
  input logic ld_blk_discard;
  input logic [CAUSE_W-1:0] ld_blk_cause;
  input logic ctx_buf_release;
  input logic ctx_buf_release_id;

  default clocking load_cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  arbor_hs_chk #(
      .PAYLOAD_W(SMP_W + 1)
  ) u_cb_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(cb_valid),
      .ready(cb_ready),
      .payload({cb_data, cb_last})
  );

  arbor_hs_chk #(
      .PAYLOAD_W(TOKEN_W)
  ) u_blk_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(ld_blk_valid),
      .ready(ctx_blk_ready),
      .payload({
        ld_blk_buf,
        ld_blk_width,
        ld_blk_height,
        ld_blk_orient,
        ld_blk_style,
        ld_blk_fmt,
        ld_blk_seq,
        ld_blk_planes,
        ld_blk_discard,
        ld_blk_cause
      })
  );

  // ---------------------------------------------------------------------------
  // Reference sample count
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    CHK_IDLE,
    CHK_BLOCK,
    CHK_DROP
  } chk_phase_t;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic buf_id;
    logic [SIDE_W-1:0] width;
    logic [SIDE_W-1:0] height;
    logic [CAUSE_W-1:0] cause;
    logic [PLANE_W-1:0] planes;
  } chk_end_t;

  function automatic logic [PLANE_W-1:0] planes_of(input logic [MAG_W-1:0] mag_or);
    planes_of = '0;
    for (int plane = 0; plane < MAG_W; plane++) begin
      if (mag_or[plane]) planes_of = PLANE_W'(plane + 1);
    end
  endfunction

  chk_phase_t chk_phase_q;
  int chk_total_q;
  int chk_count_q;
  logic chk_fmt_q;
  logic chk_buf_q;
  logic [SIDE_W-1:0] chk_width_q;
  logic [SIDE_W-1:0] chk_height_q;
  logic [SEQ_W-1:0] chk_seq_q;
  logic [SEQ_W-1:0] chk_seq_next_q;
  logic [MAG_W-1:0] chk_or_q;
  logic [CAUSE_W-1:0] chk_cause_q;
  chk_end_t chk_ends[$];

  // A token is offered in the first cycle of its valid; chk_tok_seen_q marks
  // the cycles after that until the take.
  logic chk_tok_seen_q;
  wire chk_offer = ld_blk_valid && !chk_tok_seen_q;
  wire chk_token_taken = ld_blk_valid && ctx_blk_ready;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_tok_seen_q <= 1'b0;
    end else begin
      chk_tok_seen_q <= ld_blk_valid && !ctx_blk_ready;
    end
  end

  // The pop pulse is the first cycle in which the new block can take a
  // sample, so the block's figures come from the queue head in that cycle.
  wire chk_fire = cb_valid && cb_ready;
  wire chk_starting = ld_desc_pop;
  wire chk_in_block = chk_starting || chk_phase_q == CHK_BLOCK;
  wire chk_fmt_now = chk_starting ? regs_desc_fmt : chk_fmt_q;
  wire [MAG_W-1:0] chk_or_now = chk_starting ? '0 : chk_or_q;
  wire [CAUSE_W-1:0] chk_cause_now = chk_starting ? '0 : chk_cause_q;
  int chk_total_now;
  int chk_sample_no;
  assign chk_total_now = chk_starting ? int'(regs_desc_width) * int'(regs_desc_height) : chk_total_q;
  assign chk_sample_no = (chk_starting ? 0 : chk_count_q) + 1;

  wire signed [SMP_W-1:0] chk_twos = cb_data;
  wire [MAG_W-1:0] chk_mag = (chk_fmt_now == FMT_TWOS && chk_twos < 0) ?
      MAG_W'(-chk_twos) : cb_data[MAG_W-1:0];
  wire chk_range = chk_fmt_now == FMT_TWOS && cb_data == {1'b1, {MAG_W{1'b0}}};
  wire chk_take = chk_fire && chk_in_block;
  wire chk_short = chk_take && cb_last && chk_sample_no < chk_total_now;
  wire chk_long = chk_take && !cb_last && chk_sample_no == chk_total_now;
  wire chk_block_end = chk_take && (cb_last || chk_sample_no == chk_total_now);
  wire [CAUSE_W-1:0] chk_cause_end = chk_cause_now | {chk_range, chk_long, chk_short};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_phase_q <= CHK_IDLE;
      chk_total_q <= 0;
      chk_count_q <= 0;
      chk_fmt_q <= FMT_SIGN_MAG;
      chk_buf_q <= 1'b0;
      chk_width_q <= '0;
      chk_height_q <= '0;
      chk_seq_q <= '0;
      chk_seq_next_q <= '0;
      chk_or_q <= '0;
      chk_cause_q <= '0;
      chk_ends.delete();
    end else begin
      if (chk_starting) begin
        chk_phase_q <= CHK_BLOCK;
        chk_total_q <= chk_total_now;
        chk_count_q <= 0;
        chk_fmt_q <= regs_desc_fmt;
        chk_buf_q <= ld_buf_q;
        chk_width_q <= regs_desc_width;
        chk_height_q <= regs_desc_height;
        chk_seq_q <= chk_seq_next_q;
        chk_seq_next_q <= chk_seq_next_q + 1'b1;
        chk_or_q <= '0;
        chk_cause_q <= '0;
      end
      if (chk_take) begin
        chk_count_q <= chk_sample_no;
        chk_or_q <= chk_or_now | chk_mag;
        chk_cause_q <= chk_cause_now | (chk_range ? CAUSE_W'(1 << CAUSE_RANGE_BIT) : '0);
      end
      if (chk_block_end) begin
        chk_phase_q <= chk_long ? CHK_DROP : CHK_IDLE;
        chk_ends.push_back('{seq: chk_starting ? chk_seq_next_q : chk_seq_q,
                           buf_id: chk_starting ? ld_buf_q : chk_buf_q,
                           width: chk_starting ? regs_desc_width : chk_width_q,
                           height: chk_starting ? regs_desc_height : chk_height_q,
                           cause: chk_cause_end, planes: planes_of(chk_or_now | chk_mag)});
      end
      if (chk_fire && chk_phase_q == CHK_DROP && cb_last) begin
        chk_phase_q <= CHK_IDLE;
      end
      if (chk_offer && chk_ends.size() > 0) begin
        void'(chk_ends.pop_front());
      end
    end
  end

  p_sample_needs_block :
  assert property (chk_fire |-> chk_in_block || chk_phase_q == CHK_DROP)
  else $error("load: sample taken with no block and no discard in progress");

  p_pop_only_between_blocks :
  assert property (chk_starting |-> chk_phase_q == CHK_IDLE)
  else $error("load: descriptor popped while a block or a discard is in progress");

  p_short_pulse :
  assert property (ld_short_err == $past(chk_short))
  else $error("load: SHORT pulse %b, the sample count says %b", ld_short_err, $past(chk_short));

  p_long_pulse :
  assert property (ld_long_err == $past(chk_long))
  else $error("load: LONG pulse %b, the sample count says %b", ld_long_err, $past(chk_long));

  p_range_pulse :
  assert property (ld_range_err == $past(chk_take && chk_range))
  else $error("load: RANGE pulse %b against the sample", ld_range_err);

  // ---------------------------------------------------------------------------
  // Tokens: one per ended block, in order, with the predicted contents
  // ---------------------------------------------------------------------------
  p_token_has_block :
  assert property (chk_offer |-> chk_ends.size() > 0)
  else $error("load: token offered for no ended block");

  p_token_contents :
  assert property (chk_offer && chk_ends.size() > 0 |->
      ld_blk_seq == chk_ends[0].seq && ld_blk_buf == chk_ends[0].buf_id
      && ld_blk_width == chk_ends[0].width && ld_blk_height == chk_ends[0].height
      && ld_blk_cause == chk_ends[0].cause && ld_blk_discard == |chk_ends[0].cause
      && (ld_blk_discard || ld_blk_planes == chk_ends[0].planes))
  else
    $error(
        "load: token seq %0d cause %b planes %0d, expected seq %0d cause %b planes %0d",
        ld_blk_seq,
        ld_blk_cause,
        ld_blk_planes,
        chk_ends[0].seq,
        chk_ends[0].cause,
        chk_ends[0].planes
    );

  // A block that ends with no earlier block still ahead of it is offered
  // within LD_DRAIN cycles of its last sample: only its own writes delay it.
  int   chk_drain_age_q;
  logic chk_drain_timed_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_drain_age_q   <= 0;
      chk_drain_timed_q <= 1'b0;
    end else if (chk_block_end) begin
      chk_drain_age_q   <= 1;
      chk_drain_timed_q <= chk_ends.size() == 0 && (!ld_blk_valid || ctx_blk_ready);
    end else if (chk_offer) begin
      chk_drain_timed_q <= 1'b0;
    end else begin
      chk_drain_age_q <= chk_drain_age_q + 1;
    end
  end

  p_token_within_drain :
  assert property (chk_offer && chk_drain_timed_q |-> chk_drain_age_q <= LD_DRAIN)
  else $error("load: token offered %0d cycles after the last sample", chk_drain_age_q);

  // At most the waiting front and the token register hold ended blocks.
  p_ended_blocks_bounded :
  assert property (chk_ends.size() <= 2)
  else $error("load: %0d ended blocks without a token", chk_ends.size());

  // ---------------------------------------------------------------------------
  // Buffer ownership: loading from the pop to the token offer; a block
  // token's buffer then waits for the modeller, which holds it from the take
  // to its release. A discarded block's buffer is free at its offer.
  // ---------------------------------------------------------------------------
  logic [1:0] chk_loading_q;
  logic [1:0] chk_waiting_q;
  logic [1:0] chk_coding_q;
  wire  [1:0] chk_held = chk_loading_q | chk_waiting_q | chk_coding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_loading_q <= '0;
      chk_waiting_q <= '0;
      chk_coding_q  <= '0;
    end else begin
      if (chk_starting) begin
        chk_loading_q[ld_buf_q] <= 1'b1;
      end
      if (chk_offer) begin
        chk_loading_q[ld_blk_buf] <= 1'b0;
        chk_waiting_q[ld_blk_buf] <= !ld_blk_discard;
      end
      if (chk_token_taken) begin
        chk_waiting_q[ld_blk_buf] <= 1'b0;
        chk_coding_q[ld_blk_buf]  <= !ld_blk_discard;
      end
      if (ctx_buf_release) begin
        chk_coding_q[ctx_buf_release_id] <= 1'b0;
      end
    end
  end

  p_pop_gets_free_buffer :
  assert property (chk_starting |-> !chk_held[ld_buf_q])
  else $error("load: block popped into buffer %0d, which is held", ld_buf_q);

  p_release_of_held :
  assert property (ctx_buf_release |-> chk_coding_q[ctx_buf_release_id])
  else $error("load: modeller released buffer %0d, which it does not hold", ctx_buf_release_id);

  genvar bank;
  generate
    for (bank = 0; bank < CBM_BANKS; bank++) begin : g_bank
      wire chk_wr_buf = ld_cbm_addr[bank*CBM_ADDR_W+CBM_BUF_BIT];
      wire [WQ_CNT_W-1:0] chk_wq_cnt = ld_wq_count[bank*WQ_CNT_W+:WQ_CNT_W];

      p_write_to_loading :
      assert property (ld_cbm_ce[bank] |-> chk_loading_q[chk_wr_buf])
      else $error("load: bank %0d write to buffer %0d, which is not loading", bank, chk_wr_buf);

      p_write_not_coding :
      assert property (ld_cbm_ce[bank] |-> !chk_coding_q[chk_wr_buf])
      else $error("load: bank %0d write to buffer %0d, which the modeller holds", bank, chk_wr_buf);

      p_queue_bounded :
      assert property (int'(chk_wq_cnt) <= LD_WQ_DEPTH)
      else $error("load: bank %0d write queue holds %0d", bank, chk_wq_cnt);

      // A full queue takes a word only at an edge that also pops it.
      p_queue_no_overflow :
      assert property (ld_wq_push[bank] && int'(chk_wq_cnt) == LD_WQ_DEPTH |->
          ctx_slot == SLOT_READ)
      else $error("load: bank %0d write queue overflows", bank);
    end
  endgenerate

endmodule

bind arbor_t1enc_load arbor_t1enc_load_chk #(
    .MAG_W(MAG_W)
) u_load_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cb_valid(cb_valid),
    .cb_ready(cb_ready),
    .cb_data(cb_data),
    .cb_last(cb_last),
    .regs_desc_width(regs_desc_width),
    .regs_desc_height(regs_desc_height),
    .regs_desc_fmt(regs_desc_fmt),
    .ld_desc_pop(ld_desc_pop),
    .ld_buf_q(ld_buf_q),
    .ld_short_err(ld_short_err),
    .ld_long_err(ld_long_err),
    .ld_range_err(ld_range_err),
    .ctx_slot(ctx_slot),
    .ld_cbm_ce(ld_cbm_ce),
    .ld_cbm_addr(ld_cbm_addr),
    .ld_wq_push(ld_wq_push),
    .ld_wq_count(ld_wq_count),
    .ld_blk_valid(ld_blk_valid),
    .ctx_blk_ready(ctx_blk_ready),
    .ld_blk_buf(ld_blk_buf),
    .ld_blk_width(ld_blk_width),
    .ld_blk_height(ld_blk_height),
    .ld_blk_orient(ld_blk_orient),
    .ld_blk_style(ld_blk_style),
    .ld_blk_fmt(ld_blk_fmt),
    .ld_blk_seq(ld_blk_seq),
    .ld_blk_planes(ld_blk_planes),
    .ld_blk_discard(ld_blk_discard),
    .ld_blk_cause(ld_blk_cause),
    .ctx_buf_release(ctx_buf_release),
    .ctx_buf_release_id(ctx_buf_release_id)
);
