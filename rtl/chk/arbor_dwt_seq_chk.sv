// arbor-dwt sequencer checker: tile FSM legal, output credits within the
// FIFO depth and covering every read, marker never with a beat, reads and
// writes in their slots, memory port driven only while owned, loads started
// only from a boundary.

module arbor_dwt_seq_chk (
    clk,
    rst_n,
    seq_state_q,
    seq_phase,
    seq_busy,
    seq_credit_q,
    seq_rd_issue,
    seq_rd_beats,
    seq_read_slot_q,
    seq_mem_own,
    seq_mem_ce,
    seq_mem_we,
    seq_wr_now,
    seq_wbuf_valid_q,
    seq_rd_valid_s1,
    seq_rd_valid_s2,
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

  // State encoding of arbor_dwt_seq.
  localparam int STATE_W = 4;
  localparam logic [STATE_W-1:0] ST_IDLE = 4'd0;
  localparam logic [STATE_W-1:0] ST_BOUND_CHECK = 4'd1;
  localparam logic [STATE_W-1:0] ST_BOUND_WAIT = 4'd2;
  localparam logic [STATE_W-1:0] ST_LOAD = 4'd3;
  localparam logic [STATE_W-1:0] ST_DISCARD = 4'd4;
  localparam logic [STATE_W-1:0] ST_ROW = 4'd5;
  localparam logic [STATE_W-1:0] ST_COL = 4'd6;
  localparam logic [STATE_W-1:0] ST_DRAIN = 4'd7;
  localparam logic [STATE_W-1:0] ST_FLUSH = 4'd8;
  localparam logic [STATE_W-1:0] ST_MARK = 4'd9;
  localparam logic [OUT_CREDIT_W-1:0] CREDIT_FULL = OUT_FIFO_DEPTH[OUT_CREDIT_W-1:0];

  input logic clk;
  // disable iff samples the asynchronous reset on the clock, as a checker
  // should; Verilator reports that as mixed synchronous and async use.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic [STATE_W-1:0] seq_state_q;
  input logic [PHASE_W-1:0] seq_phase;
  input logic seq_busy;
  input logic [OUT_CREDIT_W-1:0] seq_credit_q;
  input logic seq_rd_issue;
  input logic [2:0] seq_rd_beats;
  input logic seq_read_slot_q;
  input logic seq_mem_own;
  input logic seq_mem_ce;
  input logic seq_mem_we;
  input logic seq_wr_now;
  input logic seq_wbuf_valid_q;
  input logic seq_rd_valid_s1;
  input logic seq_rd_valid_s2;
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

  // ---------------------------------------------------------------------------
  // Tile FSM and status
  // ---------------------------------------------------------------------------
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_state_q inside {ST_IDLE, ST_BOUND_CHECK, ST_BOUND_WAIT, ST_LOAD, ST_DISCARD, ST_ROW,
                          ST_COL, ST_DRAIN, ST_FLUSH, ST_MARK})
  else $error("sequencer FSM in an illegal state %0d", seq_state_q);

  a_busy_is_not_idle :
  assert property (@(posedge clk) disable iff (!rst_n) seq_busy == (seq_phase != PHASE_IDLE))
  else $error("seq_busy does not match seq_phase");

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
  a_credit_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n) seq_credit_q <= CREDIT_FULL)
  else $error("credit count %0d above the FIFO depth (or below zero)", seq_credit_q);

  a_read_covered_by_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_rd_issue |-> {{(OUT_CREDIT_W - 3) {1'b0}}, seq_rd_beats} <= seq_credit_q)
  else $error("read issued with %0d credits for %0d beats", seq_credit_q, seq_rd_beats);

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

  a_port_only_in_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_mem_own == (seq_state_q inside {ST_ROW, ST_COL, ST_DRAIN, ST_FLUSH}))
  else $error("sequencer holds the port outside the passes, or not during them");

  a_write_buffer_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_wbuf_valid_q && seq_wr_now |-> seq_read_slot_q)
  else $error("write-back while the one-entry write buffer is full");

  a_one_sample_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(seq_rd_valid_s1 && seq_rd_valid_s2))
  else $error("reads closer than two cycles: even and odd samples collide");

  a_no_beat_outside_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_any_beat |-> (seq_phase == PHASE_COL) || (seq_phase == PHASE_DRAIN))
  else $error("beat outside a column pass or its drain");

endmodule

bind arbor_dwt_seq arbor_dwt_seq_chk #(
    .PIX_W(PIX_W),
    .MAX_TILE(MAX_TILE),
    .LEVELS_MAX(LEVELS_MAX)
) u_seq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_state_q(seq_state_q),
    .seq_phase(seq_phase),
    .seq_busy(seq_busy),
    .seq_credit_q(seq_credit_q),
    .seq_rd_issue(seq_rd_issue),
    .seq_rd_beats(seq_rd_beats),
    .seq_read_slot_q(seq_read_slot_q),
    .seq_mem_own(seq_mem_own),
    .seq_mem_ce(seq_mem_ce),
    .seq_mem_we(seq_mem_we),
    .seq_wr_now(seq_wr_now),
    .seq_wbuf_valid_q(seq_wbuf_valid_q),
    .seq_rd_valid_s1(seq_rd_valid_s1),
    .seq_rd_valid_s2(seq_rd_valid_s2),
    .seq_beat_lo_valid(seq_beat_lo_valid),
    .seq_beat_hi_valid(seq_beat_hi_valid),
    .seq_beat_last(seq_beat_last),
    .seq_mark(seq_mark),
    .seq_ing_start(seq_ing_start),
    .seq_cfg_req(seq_cfg_req),
    .seq_pending_clr(seq_pending_clr)
);
