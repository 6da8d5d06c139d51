// arbor-dwt sequencer checker: tile FSM legal, loads started from a boundary;
// credits within the pool, never overspent, reserved exactly for the beats in
// the pipeline; marker alone; reads and writes in their slots; write buffer
// and queue never overflow; no pass starts with a write pending; port driven
// only while owned. arbor_dwt_port_chk checks each pass's accesses.

module arbor_dwt_seq_chk (
    clk,
    rst_n,
    seq_state_q,
    seq_phase,
    seq_credit_q,
    seq_rd_issue,
    seq_rd_beats,
    seq_mark_send,
    seq_read_slot_q,
    seq_mem_own,
    seq_mem_ce,
    seq_mem_we,
    seq_wr_now,
    seq_wbuf_valid_q,
    seq_wq_push,
    seq_wq_valid_q,
    seq_tag_writes,
    seq_rd_valid_s0,
    seq_rd_valid_s1,
    seq_rd_valid_s2,
    seq_rd_line_start_s0,
    seq_rd_line_start_s1,
    seq_rd_line_end_s0,
    seq_rd_line_end_s1,
    seq_rd_line_end_s2,
    seq_rd_odd_row_s0,
    seq_rd_odd_row_s1,
    seq_rd_odd_row_s2,
    seq_col_pass_q,
    seq_last_level,
    seq_tag_lo_beats,
    seq_tag_hi_beats,
    seq_beat_lo_valid,
    seq_beat_hi_valid,
    seq_beat_last,
    seq_mark,
    seq_ing_start,
    seq_cfg_req,
    seq_pending_clr
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  `include "arbor_dwt_defs.vh"

  // State encoding: the bind passes the sequencer's own codes. The defaults
  // are deliberately all equal, so that an instance without them fails the
  // distinct-codes check below at elaboration.
  parameter integer STATE_W = 1;
  parameter logic [STATE_W-1:0] ST_IDLE = '0;
  parameter logic [STATE_W-1:0] ST_BOUND_CHECK = '0;
  parameter logic [STATE_W-1:0] ST_BOUND_WAIT = '0;
  parameter logic [STATE_W-1:0] ST_LOAD = '0;
  parameter logic [STATE_W-1:0] ST_DISCARD = '0;
  parameter logic [STATE_W-1:0] ST_ROW = '0;
  parameter logic [STATE_W-1:0] ST_COL = '0;
  parameter logic [STATE_W-1:0] ST_DRAIN = '0;
  parameter logic [STATE_W-1:0] ST_FLUSH = '0;
  parameter logic [STATE_W-1:0] ST_MARK = '0;

  localparam integer STATE_COUNT = 10;
  localparam logic [STATE_COUNT*STATE_W-1:0] STATE_CODES = {
    ST_IDLE,
    ST_BOUND_CHECK,
    ST_BOUND_WAIT,
    ST_LOAD,
    ST_DISCARD,
    ST_ROW,
    ST_COL,
    ST_DRAIN,
    ST_FLUSH,
    ST_MARK
  };
  localparam logic [OUT_CREDIT_W-1:0] CREDIT_FULL = OUT_CREDITS[OUT_CREDIT_W-1:0];
  // Pair-tag stages ahead of the engine outputs (s0 .. s3).
  localparam integer TAG_STAGES = LIFT_LAT;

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
    $error("arbor_dwt_seq_chk: state codes are not distinct; bind the sequencer's ST_* codes");
  end

  input logic clk;
  // disable iff samples the asynchronous reset on the clock, as a checker
  // should; Verilator reports that as mixed synchronous and async use.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic [STATE_W-1:0] seq_state_q;
  input logic [PHASE_W-1:0] seq_phase;
  input logic [OUT_CREDIT_W-1:0] seq_credit_q;
  input logic seq_rd_issue;
  input logic [2:0] seq_rd_beats;
  input logic seq_mark_send;
  input logic seq_read_slot_q;
  input logic seq_mem_own;
  input logic seq_mem_ce;
  input logic seq_mem_we;
  input logic seq_wr_now;
  input logic seq_wbuf_valid_q;
  input logic seq_wq_push;
  input logic [COL_WQ_DEPTH-1:0] seq_wq_valid_q;
  // Bit k: pair-tag stage k holds a pair that will be written back.
  input logic [TAG_STAGES-1:0] seq_tag_writes;
  input logic seq_rd_valid_s0;
  input logic seq_rd_valid_s1;
  input logic seq_rd_valid_s2;
  // Read pipeline: the word starts or ends its lines, and its level row is
  // odd.
  input logic seq_rd_line_start_s0;
  input logic seq_rd_line_start_s1;
  input logic seq_rd_line_end_s0;
  input logic seq_rd_line_end_s1;
  input logic seq_rd_line_end_s2;
  input logic seq_rd_odd_row_s0;
  input logic seq_rd_odd_row_s1;
  input logic seq_rd_odd_row_s2;
  input logic seq_col_pass_q;
  input logic seq_last_level;
  // Bit k: pair-tag stage k (s0 .. s4) holds a pair whose lo or hi is a beat.
  input logic [TAG_STAGES:0] seq_tag_lo_beats;
  input logic [TAG_STAGES:0] seq_tag_hi_beats;
  input logic seq_beat_lo_valid;
  input logic seq_beat_hi_valid;
  input logic seq_beat_last;
  input logic seq_mark;
  input logic seq_ing_start;
  input logic seq_cfg_req;
  input logic seq_pending_clr;

  wire seq_read_on_port = seq_mem_ce && !seq_mem_we;
  wire seq_write_on_port = seq_mem_ce && seq_mem_we;
  wire seq_any_beat = seq_beat_lo_valid || seq_beat_hi_valid;
  wire seq_reading_state = (seq_state_q == ST_ROW) || (seq_state_q == ST_COL);

  // ---------------------------------------------------------------------------
  // Tile FSM and status
  // ---------------------------------------------------------------------------
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_state_q inside {ST_IDLE, ST_BOUND_CHECK, ST_BOUND_WAIT, ST_LOAD, ST_DISCARD, ST_ROW,
                          ST_COL, ST_DRAIN, ST_FLUSH, ST_MARK})
  else $error("sequencer FSM in an illegal state %0d", seq_state_q);

  a_ing_start_from_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_ing_start |-> (seq_state_q == ST_LOAD)
          && (($past(
      seq_state_q
  ) == ST_BOUND_CHECK) || ($past(
      seq_state_q
  ) == ST_BOUND_WAIT)))
  else $error("seq_ing_start outside a boundary");

  a_pending_clr_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) seq_pending_clr |-> seq_cfg_req)
  else $error("PENDING consumed without a validation request");

  a_cfg_req_into_wait :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cfg_req |-> seq_state_q == ST_BOUND_WAIT)
  else $error("validation requested outside BOUND");

  // ---------------------------------------------------------------------------
  // Credits and the marker
  // ---------------------------------------------------------------------------
  a_credit_within_pool :
  assert property (@(posedge clk) disable iff (!rst_n) seq_credit_q <= CREDIT_FULL)
  else $error("credit count %0d above the credit pool (or below zero)", seq_credit_q);

  a_read_covered_by_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_rd_issue |-> {{(OUT_CREDIT_W - 3) {1'b0}}, seq_rd_beats} <= seq_credit_q)
  else $error("read issued with %0d credits for %0d beats", seq_credit_q, seq_rd_beats);

  // Credits taken in this cycle, by a read's beats and by a marker, never
  // exceed the free count: a credit returned by out_pop in the same cycle is
  // not free yet.
  wire [OUT_CREDIT_W:0] chk_credit_take = (seq_rd_issue ? (OUT_CREDIT_W + 1)'(seq_rd_beats) : '0)
      + (OUT_CREDIT_W + 1)'(seq_mark_send);

  a_credit_take_within_free :
  assert property (@(posedge clk) disable iff (!rst_n) chk_credit_take <= {1'b0, seq_credit_q})
  else $error("%0d credits taken with %0d free", chk_credit_take, seq_credit_q);

  // Every credit taken and not yet handed to the output unit is held for a
  // beat still in the pipeline (the specification, section Flow control and
  // credits): a row-pass read of word p > 0 completes a pair with its even
  // sample, the last word another with its odd sample, and a pair makes HL
  // alone on an even row below the last level, else two beats; a
  // column-pass read makes none. In the sample stage the even sample has
  // entered the pair tags, the odd one's beats are still to come.
  localparam int PAIR_BEATS = 2;
  localparam int PAIR_BEATS_LL_KEPT = 1;

  function automatic int pair_beats(input logic odd_row);
    pair_beats = (!odd_row && !seq_last_level) ? PAIR_BEATS_LL_KEPT : PAIR_BEATS;
  endfunction

  function automatic int read_beats(input logic even_pair, input logic odd_pair,
                                    input logic odd_row);
    read_beats = seq_col_pass_q ? 0 : (int'(even_pair) + int'(odd_pair)) * pair_beats(odd_row);
  endfunction

  wire [1:0] chk_beats_sent = 2'(seq_beat_lo_valid) + 2'(seq_beat_hi_valid) + 2'(seq_mark);
  int chk_reserved_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_reserved_q <= 0;
    end else begin
      chk_reserved_q <= chk_reserved_q + int'(chk_credit_take) - int'(chk_beats_sent);
    end
  end

  int chk_tag_beats;
  int chk_pipeline_beats;
  assign chk_tag_beats = $countones({seq_tag_lo_beats, seq_tag_hi_beats});
  assign chk_pipeline_beats = (seq_rd_valid_s0 ? read_beats(
      !seq_rd_line_start_s0, seq_rd_line_end_s0, seq_rd_odd_row_s0
  ) : 0) + (seq_rd_valid_s1 ? read_beats(
      !seq_rd_line_start_s1, seq_rd_line_end_s1, seq_rd_odd_row_s1
  ) : 0) + (seq_rd_valid_s2 ? read_beats(
      1'b0, seq_rd_line_end_s2, seq_rd_odd_row_s2
  ) : 0) + chk_tag_beats + int'(seq_mark);

  a_no_beat_in_column_pass :
  assert property (@(posedge clk) disable iff (!rst_n) seq_any_beat |-> !seq_col_pass_q)
  else $error("beat tagged in a column pass");

  a_reserved_in_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n) chk_reserved_q == chk_pipeline_beats)
  else
    $error("%0d credits reserved, %0d beats in the pipeline", chk_reserved_q, chk_pipeline_beats);

  a_marker_needs_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_state_q == ST_MARK) && !seq_mark && (seq_credit_q == 0) |=> !seq_mark)
  else $error("marker sent without a credit");

  a_marker_without_beat :
  assert property (@(posedge clk) disable iff (!rst_n) seq_mark |-> !seq_any_beat)
  else $error("abort marker in a cycle with a beat");

  a_marker_in_mark :
  assert property (@(posedge clk) disable iff (!rst_n) seq_mark |-> seq_state_q == ST_MARK)
  else $error("abort marker outside MARK");

  a_marker_one_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) seq_mark |=> !seq_mark)
  else $error("abort marker longer than one cycle");

  a_last_on_hi_beat :
  assert property (@(posedge clk) disable iff (!rst_n) seq_beat_last |-> seq_beat_hi_valid)
  else $error("final-beat flag without a hi beat");

  // ---------------------------------------------------------------------------
  // Memory port
  // ---------------------------------------------------------------------------
  a_read_in_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n) seq_read_on_port |-> seq_read_slot_q)
  else $error("read on the port in a write slot");

  a_write_in_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n) seq_write_on_port |-> !seq_read_slot_q)
  else $error("write on the port in a read slot");

  a_port_owned :
  assert property (@(posedge clk) disable iff (!rst_n) seq_mem_ce |-> seq_mem_own)
  else $error("memory chip enable while the ingest owns the port");

  a_write_buffer_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_wbuf_valid_q && seq_wr_now |-> seq_read_slot_q)
  else $error("write-back while the one-entry write buffer is full");

  // The column pass's write queue: two words pushed only where two entries
  // are free, pushes only in write slots (the queue pops only in read
  // slots, so the two never meet), and words held only in a column pass or
  // its drain. Its words and their order: arbor_dwt_port_chk.
  a_write_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_wq_push |-> !seq_wq_valid_q[COL_WQ_DEPTH-2])
  else
    $error(
        "two words pushed into the write queue with %0d of %0d entries taken",
        $countones(
            seq_wq_valid_q
        ),
        COL_WQ_DEPTH
    );

  a_write_queue_push_in_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n) seq_wq_push |-> !seq_read_slot_q)
  else $error("write queue pushed in a read slot, where it may pop");

  a_write_queue_only_in_column_pass :
  assert property (@(posedge clk) disable iff (!rst_n) seq_wq_valid_q[0] |-> seq_col_pass_q)
  else $error("write queue holds words outside a column pass");

  a_write_buffer_only_in_row_pass :
  assert property (@(posedge clk) disable iff (!rst_n) seq_wbuf_valid_q |-> !seq_col_pass_q)
  else $error("row-pass write buffer holds a word in a column pass");

  a_one_sample_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(seq_rd_valid_s1 && seq_rd_valid_s2))
  else $error("reads closer than two cycles: even and odd samples collide");

  a_no_beat_outside_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_any_beat |-> (seq_phase == PHASE_ROW) || (seq_phase == PHASE_DRAIN))
  else $error("beat outside a row pass or its drain");

  // Pass barrier (the specification, section Port schedule): the first read
  // of a pass is decided only when no write of the previous pass is still
  // pending: none in the write buffer or the write queue, none presented by
  // the engines, none in the pair tags, and no read whose pairs are still to
  // come. A write on the port now is performed at this edge, before the read
  // reaches the port.
  logic chk_pass_unread_q;  // no read issued yet in this pass, or not in a pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_pass_unread_q <= 1'b1;
    end else if (!seq_reading_state) begin
      chk_pass_unread_q <= 1'b1;
    end else if (seq_rd_issue) begin
      chk_pass_unread_q <= 1'b0;
    end
  end

  wire seq_write_pending = seq_wbuf_valid_q || seq_wr_now || seq_wq_push || seq_wq_valid_q[0]
      || (seq_tag_writes != '0) || seq_rd_valid_s0 || seq_rd_valid_s1 || seq_rd_valid_s2;

  a_pass_starts_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_rd_issue && chk_pass_unread_q |-> !seq_write_pending)
  else $error("first read of a pass issued while a write of the previous pass is pending");

endmodule

bind arbor_dwt_seq arbor_dwt_seq_chk #(
    .PIX_W(PIX_W),
    .MAX_TILE(MAX_TILE),
    .LEVELS_MAX(LEVELS_MAX),
    .STATE_W(STATE_W),
    .ST_IDLE(ST_IDLE),
    .ST_BOUND_CHECK(ST_BOUND_CHECK),
    .ST_BOUND_WAIT(ST_BOUND_WAIT),
    .ST_LOAD(ST_LOAD),
    .ST_DISCARD(ST_DISCARD),
    .ST_ROW(ST_ROW),
    .ST_COL(ST_COL),
    .ST_DRAIN(ST_DRAIN),
    .ST_FLUSH(ST_FLUSH),
    .ST_MARK(ST_MARK)
) u_seq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_state_q(seq_state_q),
    .seq_phase(seq_phase),
    .seq_credit_q(seq_credit_q),
    .seq_rd_issue(seq_rd_issue),
    .seq_rd_beats(seq_rd_beats),
    .seq_mark_send(seq_mark_send),
    .seq_read_slot_q(seq_read_slot_q),
    .seq_mem_own(seq_mem_own),
    .seq_mem_ce(seq_mem_ce),
    .seq_mem_we(seq_mem_we),
    .seq_wr_now(seq_wr_now),
    .seq_wbuf_valid_q(seq_wbuf_valid_q),
    .seq_wq_push(seq_wq_push),
    .seq_wq_valid_q(seq_wq_valid_q),
    .seq_tag_writes({
      seq_pair_tag_s3[PT_VALID] & seq_pair_tag_s3[PT_WRITE],
      seq_pair_tag_s2[PT_VALID] & seq_pair_tag_s2[PT_WRITE],
      seq_pair_tag_s1[PT_VALID] & seq_pair_tag_s1[PT_WRITE],
      seq_pair_tag_s0[PT_VALID] & seq_pair_tag_s0[PT_WRITE]
    }),
    .seq_rd_valid_s0(seq_rd_valid_s0),
    .seq_rd_valid_s1(seq_rd_valid_s1),
    .seq_rd_valid_s2(seq_rd_valid_s2),
    .seq_rd_line_start_s0(seq_rd_line_start_s0),
    .seq_rd_line_start_s1(seq_rd_line_start_s1),
    .seq_rd_line_end_s0(seq_rd_line_end_s0),
    .seq_rd_line_end_s1(seq_rd_line_end_s1),
    .seq_rd_line_end_s2(seq_rd_line_end_s2),
    .seq_rd_odd_row_s0(seq_rd_row_s0[0]),
    .seq_rd_odd_row_s1(seq_rd_row_s1[0]),
    .seq_rd_odd_row_s2(seq_rd_row_s2[0]),
    .seq_col_pass_q(seq_col_pass_q),
    .seq_last_level(seq_last_level),
    .seq_tag_lo_beats({
      seq_pair_tag_s4[PT_VALID] & seq_pair_tag_s4[PT_LO_BEAT],
      seq_pair_tag_s3[PT_VALID] & seq_pair_tag_s3[PT_LO_BEAT],
      seq_pair_tag_s2[PT_VALID] & seq_pair_tag_s2[PT_LO_BEAT],
      seq_pair_tag_s1[PT_VALID] & seq_pair_tag_s1[PT_LO_BEAT],
      seq_pair_tag_s0[PT_VALID] & seq_pair_tag_s0[PT_LO_BEAT]
    }),
    .seq_tag_hi_beats({
      seq_pair_tag_s4[PT_VALID] & seq_pair_tag_s4[PT_HI_BEAT],
      seq_pair_tag_s3[PT_VALID] & seq_pair_tag_s3[PT_HI_BEAT],
      seq_pair_tag_s2[PT_VALID] & seq_pair_tag_s2[PT_HI_BEAT],
      seq_pair_tag_s1[PT_VALID] & seq_pair_tag_s1[PT_HI_BEAT],
      seq_pair_tag_s0[PT_VALID] & seq_pair_tag_s0[PT_HI_BEAT]
    }),
    .seq_beat_lo_valid(seq_beat_lo_valid),
    .seq_beat_hi_valid(seq_beat_hi_valid),
    .seq_beat_last(seq_beat_last),
    .seq_mark(seq_mark),
    .seq_ing_start(seq_ing_start),
    .seq_cfg_req(seq_cfg_req),
    .seq_pending_clr(seq_pending_clr)
);
