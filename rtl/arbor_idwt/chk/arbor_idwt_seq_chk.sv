// arbor_idwt sequencer checker: legal FSM steps and passes in order (ROW(L),
// COL(L), .., ROW(1), COL(1)); reads and writes in their slots on both banks,
// no bank access for a flush token, no first read of a pass with a write of
// the last pending; write queue within WQ_DEPTH; credits within the FIFO, each
// reservation covered and held for exactly the pixels still in flight.
module arbor_idwt_seq_chk (
    clk,
    rst_n,
    iseq_state_q,
    iseq_phase,
    iseq_level,
    iseq_desc_levels,
    iseq_slot_q,
    iseq_mem_own,
    iseq_mem_ce,
    iseq_mem_we,
    iseq_rd_issue,
    iseq_tok_issue,
    iseq_rd_pass_last,
    iseq_tile_go,
    iseq_rd_reserve,
    iseq_mark_send,
    iseq_credit_q,
    iout_pop,
    chk_rd_valid,
    chk_rd_pix,
    chk_rd_first,
    chk_rd_last,
    chk_tag_pair,
    chk_tag_tail,
    chk_tag_pix,
    chk_tail_valid,
    chk_tail_pix,
    chk_tok_valid,
    iseq_otag_valid,
    iseq_vl_valid,
    iseq_vl_flush,
    iseq_wq_count_q,
    iseq_wq_push,
    iseq_wq_pop,
    iseq_wq_wr_ptr_q,
    iseq_wq_rd_ptr_q,
    iseq_pix_valid,
    iseq_pix_last,
    iseq_mark,
    iseq_ld_start,
    iseq_cfg_req,
    iseq_pending_clr
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  `include "arbor_idwt_defs.vh"

  // The sequencer's state codes, passed by the bind as one vector, IDLE in
  // the low STATE_W bits, then BND_CHECK, BND_WAIT, BND_READY, LOAD,
  // DISCARD, ROW, COL, DRAIN, FLUSH and MARK.
  parameter int STATE_W = 4;
  parameter int STATE_COUNT = 11;
  parameter logic [STATE_COUNT*STATE_W-1:0] STATE_CODES = '0;

  function automatic logic [STATE_W-1:0] code(input int index);
    code = STATE_CODES[index*STATE_W+:STATE_W];
  endfunction

  localparam logic [STATE_W-1:0] ST_IDLE = code(0);
  localparam logic [STATE_W-1:0] ST_BND_CHECK = code(1);
  localparam logic [STATE_W-1:0] ST_BND_WAIT = code(2);
  localparam logic [STATE_W-1:0] ST_BND_READY = code(3);
  localparam logic [STATE_W-1:0] ST_LOAD = code(4);
  localparam logic [STATE_W-1:0] ST_DISCARD = code(5);
  localparam logic [STATE_W-1:0] ST_ROW = code(6);
  localparam logic [STATE_W-1:0] ST_COL = code(7);
  localparam logic [STATE_W-1:0] ST_DRAIN = code(8);
  localparam logic [STATE_W-1:0] ST_FLUSH = code(9);
  localparam logic [STATE_W-1:0] ST_MARK = code(10);

  // A bind without the codes leaves them all zero: refuse to elaborate.
  if (ST_IDLE == ST_MARK) begin : g_codes_missing
    $error("arbor_idwt_seq_chk: bind the sequencer's state codes (STATE_CODES)");
  end

  localparam int WQ_PTR_W = $clog2(WQ_DEPTH);
  localparam int WQ_CNT_W = WQ_PTR_W + 1;
  // Read stages s0 .. s3, tag stages s0 .. s3, tail stages s4 and s5.
  localparam int RD_STAGES = 4;
  localparam int TAG_STAGES = 4;
  localparam int TAIL_STAGES = 2;
  localparam logic [LEVEL_W-1:0] LEVEL_ONE = 1;
  localparam int PAIR_PIXELS = 2;  // pixels of a pair, a tail or a token

  input logic clk;
  // disable iff samples the asynchronous reset on the clock, as a checker
  // should; Verilator reports that as mixed synchronous and async use.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic [STATE_W-1:0] iseq_state_q;
  input logic [PHASE_W-1:0] iseq_phase;
  input logic [LEVEL_W-1:0] iseq_level;
  input logic [LEVEL_W-1:0] iseq_desc_levels;
  input logic iseq_slot_q;
  input logic iseq_mem_own;
  input logic [BANKS-1:0] iseq_mem_ce;
  input logic [BANKS-1:0] iseq_mem_we;
  input logic iseq_rd_issue;
  input logic iseq_tok_issue;  // the issued slot is a flush token
  input logic iseq_rd_pass_last;
  input logic iseq_tile_go;
  input logic [2:0] iseq_rd_reserve;
  input logic iseq_mark_send;
  input logic [OUT_CREDIT_W-1:0] iseq_credit_q;
  input logic iout_pop;
  // Bit s: read stage s holds a read, of ROW(1), starting or ending its row.
  input logic [RD_STAGES-1:0] chk_rd_valid;
  input logic [RD_STAGES-1:0] chk_rd_pix;
  input logic [RD_STAGES-1:0] chk_rd_first;
  input logic [RD_STAGES-1:0] chk_rd_last;
  // Bit s: tag stage s holds a sample that triggers a pair, returns a tail,
  // of ROW(1).
  input logic [TAG_STAGES-1:0] chk_tag_pair;
  input logic [TAG_STAGES-1:0] chk_tag_tail;
  input logic [TAG_STAGES-1:0] chk_tag_pix;
  // Bit 0: tail stage s4, bit 1: s5.
  input logic [TAIL_STAGES-1:0] chk_tail_valid;
  input logic [TAIL_STAGES-1:0] chk_tail_pix;
  // Bit s: token stage s holds a flush token (stage 0: its slot's cycle).
  input logic [TOKEN_LAT-1:0] chk_tok_valid;
  input logic iseq_otag_valid;
  input logic iseq_vl_valid;
  input logic iseq_vl_flush;
  input logic [WQ_CNT_W-1:0] iseq_wq_count_q;
  input logic [WQ_CNT_W-1:0] iseq_wq_push;
  input logic iseq_wq_pop;
  input logic [WQ_PTR_W-1:0] iseq_wq_wr_ptr_q;
  input logic [WQ_PTR_W-1:0] iseq_wq_rd_ptr_q;
  input logic iseq_pix_valid;
  input logic iseq_pix_last;
  input logic iseq_mark;
  input logic iseq_ld_start;
  input logic iseq_cfg_req;
  input logic iseq_pending_clr;

  function automatic bit step_legal(input logic [STATE_W-1:0] from, input logic [STATE_W-1:0] to);
    case (from)
      ST_IDLE: step_legal = (to == ST_BND_WAIT);
      ST_BND_CHECK:
      step_legal = (to == ST_BND_WAIT) || (to == ST_BND_READY) || (to == ST_LOAD) || (to == ST_IDLE);
      ST_BND_WAIT: step_legal = (to == ST_BND_READY) || (to == ST_LOAD) || (to == ST_IDLE);
      ST_BND_READY: step_legal = (to == ST_LOAD) || (to == ST_IDLE);
      ST_LOAD: step_legal = (to == ST_ROW) || (to == ST_MARK);
      ST_DISCARD: step_legal = (to == ST_BND_CHECK);
      // ROW(1) goes on to its flush, COL(1), without a barrier.
      ST_ROW: step_legal = (to == ST_DRAIN) || (to == ST_FLUSH) || (to == ST_COL);
      ST_COL: step_legal = (to == ST_DRAIN) || (to == ST_FLUSH);
      ST_DRAIN:
      step_legal = (to == ST_ROW) || (to == ST_COL) || (to == ST_FLUSH) || (to == ST_BND_CHECK);
      ST_FLUSH: step_legal = (to == ST_MARK);
      ST_MARK: step_legal = (to == ST_DISCARD) || (to == ST_BND_CHECK);
      default: step_legal = 1'b0;
    endcase
  endfunction

  wire chk_reading = (iseq_state_q == ST_ROW) || (iseq_state_q == ST_COL);
  wire chk_read_on_port = |(iseq_mem_ce & ~iseq_mem_we);
  wire chk_write_on_port = |(iseq_mem_ce & iseq_mem_we);

  /* verilator lint_off SYNCASYNCNET */
  // ---------------------------------------------------------------------------
  // Tile FSM
  // ---------------------------------------------------------------------------
  seq_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      iseq_state_q inside {ST_IDLE, ST_BND_CHECK, ST_BND_WAIT, ST_BND_READY, ST_LOAD, ST_DISCARD,
                           ST_ROW, ST_COL, ST_DRAIN, ST_FLUSH, ST_MARK})
  else $error("seq: FSM in an illegal state %0d", iseq_state_q);

  seq_step_legal :
  assert property (@(posedge clk) disable iff (!rst_n) (iseq_state_q != $past(
      iseq_state_q
  )) |-> step_legal(
      $past(iseq_state_q), iseq_state_q
  ))
  else $error("seq: transition %0d -> %0d is not in the table", $past(iseq_state_q), iseq_state_q);

  seq_ld_start_from_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      iseq_ld_start |-> (iseq_state_q == ST_LOAD) && ($past(
      iseq_phase
  ) == PHASE_BOUND))
  else $error("seq: load started outside a boundary");

  seq_cfg_req_into_wait :
  assert property (@(posedge clk) disable iff (!rst_n) iseq_cfg_req |-> iseq_state_q == ST_BND_WAIT)
  else $error("seq: validation requested outside BOUND");

  seq_pending_clr_with_req :
  assert property (@(posedge clk) disable iff (!rst_n) iseq_pending_clr |-> iseq_cfg_req)
  else $error("seq: PENDING consumed without a validation");

  // Passes in order: ROW(L) after the load, COL(k) after ROW(k) (COL(1),
  // the flush, straight after it), ROW(k - 1) after COL(k), and a boundary
  // only after COL(1) (or an abort's marker).
  logic chk_prev_col_q;  // the pass before was a column pass
  logic [LEVEL_W-1:0] chk_prev_level_q;
  logic [STATE_W-1:0] chk_state_before_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_state_before_q <= ST_IDLE;
    else chk_state_before_q <= iseq_state_q;
  end
  wire chk_pass_entry = chk_reading && (iseq_state_q != chk_state_before_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_prev_col_q   <= 1'b0;
      chk_prev_level_q <= '0;
    end else if (chk_pass_entry) begin
      chk_prev_col_q   <= (iseq_state_q == ST_COL);
      chk_prev_level_q <= iseq_level;
    end
  end

  seq_first_pass_row_top :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_pass_entry && (chk_state_before_q == ST_LOAD) |->
          (iseq_state_q == ST_ROW) && (iseq_level == iseq_desc_levels))
  else $error("seq: the first pass of a tile is not ROW(L)");

  seq_col_after_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_pass_entry && (iseq_state_q == ST_COL) |->
          !chk_prev_col_q && (iseq_level == chk_prev_level_q))
  else $error("seq: COL(%0d) does not follow ROW of its level", iseq_level);

  seq_flush_straight_after_row1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_pass_entry && (iseq_state_q == ST_COL) |->
          ((iseq_level == LEVEL_ONE) == (chk_state_before_q == ST_ROW)))
  else $error("seq: COL(%0d) entered from state %0d", iseq_level, chk_state_before_q);

  seq_row_after_col :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_pass_entry && (iseq_state_q == ST_ROW) && (chk_state_before_q == ST_DRAIN) |->
          chk_prev_col_q && (iseq_level == chk_prev_level_q - 1'b1))
  else $error("seq: ROW(%0d) does not follow COL of the level above", iseq_level);

  seq_boundary_after_col1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (iseq_state_q == ST_BND_CHECK) && (chk_state_before_q == ST_DRAIN) |->
          chk_prev_col_q && (chk_prev_level_q == LEVEL_ONE) && $past(
      iseq_pix_last
  ))
  else $error("seq: boundary from DRAIN without the final token of COL(1)");

  // ---------------------------------------------------------------------------
  // Bank ports and the write queue
  // ---------------------------------------------------------------------------
  seq_read_in_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n) chk_read_on_port |-> iseq_slot_q == SLOT_READ)
  else $error("seq: read on the bank ports in a write slot");

  seq_write_in_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_write_on_port |-> iseq_slot_q == SLOT_WRITE)
  else $error("seq: write on the bank ports in a read slot");

  seq_both_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      (iseq_mem_ce == '0 || iseq_mem_ce == '1) && (iseq_mem_we == '0 || iseq_mem_we == '1))
  else $error("seq: the two banks of a pair not accessed together");

  // A flush token's slot carries no bank access.
  seq_token_reads_no_bank :
  assert property (@(posedge clk) disable iff (!rst_n) chk_tok_valid[0] |-> (iseq_mem_ce == '0))
  else $error("seq: bank access in a flush token's slot");

  seq_port_owned :
  assert property (@(posedge clk) disable iff (!rst_n) (iseq_mem_ce != '0) |-> iseq_mem_own)
  else $error("seq: bank access while the load owns the ports");

  // The ports change hands between a cycle that may still carry the old
  // owner's last access and one in which the sequencer drives nothing.
  seq_own_change_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (iseq_mem_own != $past(
      iseq_mem_own
  )) |-> (iseq_mem_ce == '0))
  else $error("seq: bank ownership changed in a cycle with a sequencer access");

  seq_wq_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(iseq_wq_count_q) + int'(iseq_wq_push) <= WQ_DEPTH + int'(iseq_wq_pop))
  else
    $error("seq: write queue over WQ_DEPTH (%0d held, %0d pushed)", iseq_wq_count_q, iseq_wq_push);

  seq_wq_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) iseq_wq_pop |-> iseq_wq_count_q != 0)
  else $error("seq: write queue popped while empty");

  seq_wq_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      WQ_PTR_W'(iseq_wq_wr_ptr_q - iseq_wq_rd_ptr_q) == WQ_PTR_W'(iseq_wq_count_q))
  else $error("seq: write-queue pointers disagree with its count");

  // The first read of every pass after the first: nothing of the pass
  // before is pending but a write now on the port (performed at this edge).
  logic chk_pass_open_q;  // the last read issued was not the last of its pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_pass_open_q <= 1'b0;
    else if (iseq_tile_go) chk_pass_open_q <= 1'b1;
    else if (iseq_rd_issue) chk_pass_open_q <= !iseq_rd_pass_last;
  end

  wire chk_write_pending = (chk_rd_valid != '0) || ((chk_tag_pair | chk_tag_tail) != '0)
      || (chk_tail_valid != '0) || iseq_otag_valid || (iseq_wq_count_q != 0)
      || (chk_tok_valid != '0);

  // The flush after ROW(1) reads no bank and needs no barrier.
  seq_pass_barrier :
  assert property (@(posedge clk) disable iff (!rst_n)
      iseq_rd_issue && !iseq_tok_issue && !chk_pass_open_q |-> !chk_write_pending)
  else $error("seq: first read of a pass while the pass before still has a write pending");

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------
  seq_credit_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(iseq_credit_q) <= OUT_FIFO_DEPTH)
  else $error("seq: credit count %0d above OUT_FIFO_DEPTH (or below zero)", iseq_credit_q);

  seq_read_covered :
  assert property (@(posedge clk) disable iff (!rst_n)
      iseq_rd_issue |-> int'(iseq_rd_reserve) <= int'(iseq_credit_q))
  else $error("seq: read reserving %0d pixels with %0d credits", iseq_rd_reserve, iseq_credit_q);

  seq_marker_covered :
  assert property (@(posedge clk) disable iff (!rst_n) iseq_mark_send |-> iseq_credit_q != 0)
  else $error("seq: marker without a credit");

  seq_reservation_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(iseq_rd_issue && iseq_mark_send))
  else $error("seq: a read and a marker reserve in one cycle");

  // Reserved pixels not yet handed to the vertical unit, against the pixels
  // the pipeline still holds: each ROW(1) read of rows 2 and on its
  // reservation until its second sample enters the tags, then two per pair
  // and tail in the tags, two per flush token in its delay line, two per
  // pair or token handed over and one per marker in the cycle they go.
  int chk_reserved_q;
  int chk_taken;
  int chk_handed;
  int chk_in_pipeline;

  always_comb begin
    chk_taken = iseq_rd_issue ? int'(iseq_rd_reserve) : iseq_mark_send ? RESERVE_MARK : 0;
    chk_handed = (iseq_pix_valid ? PAIR_PIXELS : 0) + (iseq_mark ? RESERVE_MARK : 0);
    chk_in_pipeline = chk_handed;
    for (int stage = 0; stage < RD_STAGES; stage++) begin
      if (chk_rd_valid[stage] && chk_rd_pix[stage] && !chk_rd_first[stage]) begin
        chk_in_pipeline += chk_rd_last[stage] ? RESERVE_LAST : RESERVE_MID;
      end
    end
    for (int stage = 0; stage < TAG_STAGES; stage++) begin
      if (chk_tag_pix[stage]) begin
        chk_in_pipeline += (chk_tag_pair[stage] ? PAIR_PIXELS : 0)
            + (chk_tag_tail[stage] ? PAIR_PIXELS : 0);
      end
    end
    for (int stage = 0; stage < TAIL_STAGES; stage++) begin
      if (chk_tail_valid[stage] && chk_tail_pix[stage]) chk_in_pipeline += PAIR_PIXELS;
    end
    for (int stage = 0; stage < TOKEN_LAT; stage++) begin
      if (chk_tok_valid[stage]) chk_in_pipeline += RESERVE_MID;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_reserved_q <= 0;
    else chk_reserved_q <= chk_reserved_q + chk_taken - chk_handed;
  end

  seq_reserved_in_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n) chk_reserved_q == chk_in_pipeline)
  else $error("seq: %0d pixels reserved, %0d in the pipeline", chk_reserved_q, chk_in_pipeline);

  seq_credit_plus_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(iseq_credit_q) + chk_reserved_q <= OUT_FIFO_DEPTH)
  else $error("seq: credits %0d and reserved %0d exceed the FIFO", iseq_credit_q, chk_reserved_q);

  seq_pop_returns_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      iout_pop |-> int'(iseq_credit_q) < OUT_FIFO_DEPTH)
  else $error("seq: a credit returned with every credit free");

  // ---------------------------------------------------------------------------
  // Pixel tags and the marker
  // ---------------------------------------------------------------------------
  seq_marker_without_pair :
  assert property (@(posedge clk) disable iff (!rst_n) !(iseq_mark && iseq_pix_valid))
  else $error("seq: marker in the cycle of a pixel pair");

  seq_marker_after_mark :
  assert property (@(posedge clk) disable iff (!rst_n) iseq_mark |-> $past(iseq_state_q == ST_MARK))
  else $error("seq: marker not issued from MARK");

  seq_pix_last_with_pair :
  assert property (@(posedge clk) disable iff (!rst_n) iseq_pix_last |-> iseq_pix_valid)
  else $error("seq: final-pair flag without a pair");

  seq_pix_in_level1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      iseq_pix_valid |-> iseq_vl_valid && (iseq_level == LEVEL_ONE)
      && (iseq_phase inside {PHASE_ROW, PHASE_COL, PHASE_DRAIN}))
  else $error("seq: pixel pair outside ROW(1) and its flush");

  // The vertical unit's input: a ROW(1) engine pair or a token, never both.
  seq_token_not_with_pair :
  assert property (@(posedge clk) disable iff (!rst_n) iseq_vl_flush |-> iseq_vl_valid && !iseq_otag_valid)
  else $error("seq: a flush token for the cycle of an engine pair");
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind arbor_idwt_seq arbor_idwt_seq_chk #(
    .PIX_W(PIX_W),
    .MAX_TILE(MAX_TILE),
    .LEVELS_MAX(LEVELS_MAX),
    .STATE_W(STATE_W),
    .STATE_CODES({
      ST_MARK,
      ST_FLUSH,
      ST_DRAIN,
      ST_COL,
      ST_ROW,
      ST_DISCARD,
      ST_LOAD,
      ST_BND_READY,
      ST_BND_WAIT,
      ST_BND_CHECK,
      ST_IDLE
    })
) u_seq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .iseq_state_q(iseq_state_q),
    .iseq_phase(iseq_phase),
    .iseq_level(iseq_level),
    .iseq_desc_levels(iseq_desc_levels),
    .iseq_slot_q(iseq_slot_q),
    .iseq_mem_own(iseq_mem_own),
    .iseq_mem_ce(iseq_mem_ce),
    .iseq_mem_we(iseq_mem_we),
    .iseq_rd_issue(iseq_rd_issue),
    .iseq_tok_issue(iseq_tok_issue),
    .iseq_rd_pass_last(iseq_rd_pass_last),
    .iseq_tile_go(iseq_tile_go),
    .iseq_rd_reserve(iseq_rd_reserve),
    .iseq_mark_send(iseq_mark_send),
    .iseq_credit_q(iseq_credit_q),
    .iout_pop(iout_pop),
    .chk_rd_valid({iseq_rd_s3, iseq_rd_s2, iseq_rd_s1, iseq_rd_s0}),
    .chk_rd_pix({iseq_ri_s3[RI_PIX], iseq_ri_s2[RI_PIX], iseq_ri_s1[RI_PIX], iseq_ri_s0[RI_PIX]}),
    .chk_rd_first({
      iseq_ri_s3[RI_FIRST], iseq_ri_s2[RI_FIRST], iseq_ri_s1[RI_FIRST], iseq_ri_s0[RI_FIRST]
    }),
    .chk_rd_last({
      iseq_ri_s3[RI_LAST], iseq_ri_s2[RI_LAST], iseq_ri_s1[RI_LAST], iseq_ri_s0[RI_LAST]
    }),
    .chk_tag_pair({
      iseq_tag_s3[TG_PAIR], iseq_tag_s2[TG_PAIR], iseq_tag_s1[TG_PAIR], iseq_tag_s0[TG_PAIR]
    }),
    .chk_tag_tail({
      iseq_tag_s3[TG_TAIL], iseq_tag_s2[TG_TAIL], iseq_tag_s1[TG_TAIL], iseq_tag_s0[TG_TAIL]
    }),
    .chk_tag_pix({
      iseq_tag_s3[TG_PIX], iseq_tag_s2[TG_PIX], iseq_tag_s1[TG_PIX], iseq_tag_s0[TG_PIX]
    }),
    .chk_tail_valid({iseq_tail_s5[TG_TAIL], iseq_tail_s4[TG_TAIL]}),
    .chk_tail_pix({iseq_tail_s5[TG_PIX], iseq_tail_s4[TG_PIX]}),
    .chk_tok_valid(iseq_tok_valid_q),
    .iseq_otag_valid(iseq_otag_valid),
    .iseq_vl_valid(iseq_vl_valid),
    .iseq_vl_flush(iseq_vl_flush),
    .iseq_wq_count_q(iseq_wq_count_q),
    .iseq_wq_push(iseq_wq_push),
    .iseq_wq_pop(iseq_wq_pop),
    .iseq_wq_wr_ptr_q(iseq_wq_wr_ptr_q),
    .iseq_wq_rd_ptr_q(iseq_wq_rd_ptr_q),
    .iseq_pix_valid(iseq_pix_valid),
    .iseq_pix_last(iseq_pix_last),
    .iseq_mark(iseq_mark),
    .iseq_ld_start(iseq_ld_start),
    .iseq_cfg_req(iseq_cfg_req),
    .iseq_pending_clr(iseq_pending_clr)
);
