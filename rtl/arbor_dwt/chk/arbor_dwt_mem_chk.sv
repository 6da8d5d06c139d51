// arbor-dwt top-level checkers: one owner drives the tile-memory port; the
// lifting engines present a pair exactly when the sequencer's stage-s4 pair
// tag expects one, in the tag's context; and the output credits are
// conserved across the sequencer and the output unit.

module arbor_dwt_mem_chk (
    clk,
    rst_n,
    seq_mem_own,
    seq_mem_ce,
    ing_mem_ce,
    ing_mem_we,
    seq_beat_lo_valid,
    seq_beat_hi_valid,
    seq_pair_out_valid,
    seq_pair_out_ctx,
    lift_valid,
    lift_ctx
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  `include "arbor_dwt_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire seq_mem_own;
  input wire seq_mem_ce;
  input wire ing_mem_ce;
  input wire ing_mem_we;
  input wire seq_beat_lo_valid;
  input wire seq_beat_hi_valid;
  input wire seq_pair_out_valid;
  input wire [CTX_W-1:0] seq_pair_out_ctx;
  input wire [LANES-1:0] lift_valid;
  input wire [LANES*CTX_W-1:0] lift_ctx;

  // ---------------------------------------------------------------------------
  // Ownership
  // ---------------------------------------------------------------------------
  a_ingest_idle_when_seq_owns :
  assert property (@(posedge clk) disable iff (!rst_n) seq_mem_own |-> !ing_mem_ce)
  else $error("ingest drives the memory chip enable while the sequencer owns the port");

  a_seq_idle_when_ingest_owns :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_mem_own |-> !seq_mem_ce)
  else $error("sequencer drives the memory chip enable while the ingest owns the port");

  // The ingest only stores pixels: every access it makes is a write.
  a_ingest_writes_only :
  assert property (@(posedge clk) disable iff (!rst_n) ing_mem_ce |-> ing_mem_we)
  else $error("ingest issued a memory read");

  // ---------------------------------------------------------------------------
  // Lifting engines against the sequencer's own tags: the pair tag of stage
  // s4 is decoded in the cycle the engines present the pair its sample
  // triggered, and the beat tags come from it. The engines compute their
  // valid and context independently (LIFT_LAT after the triggering sample),
  // so a tag pipeline out of step with them, or a wrong context, shows here.
  // The three engines share their control inputs, so all lanes are compared
  // with the one tag.
  // ---------------------------------------------------------------------------
  a_beat_with_engine_output :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_beat_lo_valid || seq_beat_hi_valid) |-> lift_valid[0])
  else $error("beat tagged in a cycle without a lifting engine output");

  a_engine_output_when_tagged :
  assert property (@(posedge clk) disable iff (!rst_n) lift_valid == {LANES{seq_pair_out_valid}})
  else
    $error(
        "lifting engine output %b where the pair tag expects %b", lift_valid, seq_pair_out_valid
    );

  a_engine_context_of_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      lift_valid[0] |-> lift_ctx == {LANES{seq_pair_out_ctx}})
  else
    $error(
        "lifting engine context %h where the pair tag has context %0d", lift_ctx, seq_pair_out_ctx
    );

endmodule

// Credit conservation across the sequencer and the output unit, bound to the
// top level to see both. Every credit of the pool is, in each cycle, exactly
// one of: free; reserved by a read or marker whose beat has not yet been
// handed to the output unit; a beat in the output unit's input register; a
// beat in the FIFO; the beat in the output register; or a beat that
// transferred whose credit (out_pop, a flop) reaches the count at the next
// edge. Like the engine checks above it
// spans two units, so it is bound to the top level from this file, under
// its own module name.
/* verilator lint_off DECLFILENAME */
module arbor_dwt_credit_chk (
    clk,
    rst_n,
    seq_phase,
    seq_credit_q,
    seq_rd_issue,
    seq_rd_beats,
    seq_mark_send,
    seq_beat_lo_valid,
    seq_beat_hi_valid,
    seq_mark,
    out_first_valid_s0,
    out_second_valid_s0,
    out_count_q,
    out_head_valid_q,
    out_pop
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  `include "arbor_dwt_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [PHASE_W-1:0] seq_phase;
  input logic [OUT_CREDIT_W-1:0] seq_credit_q;
  input logic seq_rd_issue;
  input logic [2:0] seq_rd_beats;
  input logic seq_mark_send;
  input logic seq_beat_lo_valid;
  input logic seq_beat_hi_valid;
  input logic seq_mark;
  input logic out_first_valid_s0;
  input logic out_second_valid_s0;
  input logic [OUT_CREDIT_W-1:0] out_count_q;
  input logic out_head_valid_q;
  input logic out_pop;

  // Beats reserved in this cycle (a read's beats, or one for a marker) and
  // beats handed to the output unit in this cycle.
  int chk_reserved_now;
  int chk_handed_now;
  assign chk_reserved_now = (seq_rd_issue ? int'(seq_rd_beats) : 0) + int'(seq_mark_send);
  assign chk_handed_now   = int'(seq_beat_lo_valid) + int'(seq_beat_hi_valid) + int'(seq_mark);

  // Credits reserved and not yet handed to the output unit.
  int chk_reserved_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_reserved_q <= 0;
    end else begin
      chk_reserved_q <= chk_reserved_q + chk_reserved_now - chk_handed_now;
    end
  end

  int chk_staged_beats;
  int chk_credits_accounted;
  assign chk_staged_beats = int'(out_first_valid_s0) + int'(out_second_valid_s0);
  assign chk_credits_accounted = int'(seq_credit_q) + chk_reserved_q + chk_staged_beats
      + int'(out_count_q) + int'(out_head_valid_q) + int'(out_pop);

  a_credits_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) chk_credits_accounted == OUT_CREDITS)
  else
    $error(
        "credits not conserved: %0d free + %0d reserved + %0d staged + %0d in FIFO + %0d in register + %0d popped != %0d",
        seq_credit_q,
        chk_reserved_q,
        chk_staged_beats,
        out_count_q,
        out_head_valid_q,
        out_pop,
        OUT_CREDITS
    );

  // A beat handed over without a reservation would show as a negative count.
  a_beats_reserved_first :
  assert property (@(posedge clk) disable iff (!rst_n) chk_reserved_q >= 0)
  else $error("%0d more beats handed to the output unit than reserved", -chk_reserved_q);

  // Between tiles nothing is in flight: a read that reserved more beats than
  // its pairs produced would leave credits reserved for ever.
  a_no_reservation_between_tiles :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_phase inside {PHASE_IDLE, PHASE_BOUND, PHASE_LOAD, PHASE_DISCARD} |-> chk_reserved_q == 0)
  else $error("%0d credits still reserved between tiles", chk_reserved_q);

endmodule
/* verilator lint_on DECLFILENAME */

bind arbor_dwt arbor_dwt_mem_chk #(
    .PIX_W(PIX_W),
    .MAX_TILE(MAX_TILE),
    .LEVELS_MAX(LEVELS_MAX)
) u_mem_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_mem_own(seq_mem_own),
    .seq_mem_ce(seq_mem_ce),
    .ing_mem_ce(ing_mem_ce),
    .ing_mem_we(ing_mem_we),
    .seq_beat_lo_valid(seq_beat_lo_valid),
    .seq_beat_hi_valid(seq_beat_hi_valid),
    .seq_pair_out_valid(u_seq.seq_pair_out_valid),
    .seq_pair_out_ctx(u_seq.seq_pair_out_ctx),
    .lift_valid(lift_valid),
    .lift_ctx(lift_ctx)
);

bind arbor_dwt arbor_dwt_credit_chk #(
    .PIX_W(PIX_W),
    .MAX_TILE(MAX_TILE),
    .LEVELS_MAX(LEVELS_MAX)
) u_credit_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_phase(seq_phase),
    .seq_credit_q(u_seq.seq_credit_q),
    .seq_rd_issue(u_seq.seq_rd_issue),
    .seq_rd_beats(u_seq.seq_rd_beats),
    .seq_mark_send(u_seq.seq_mark_send),
    .seq_beat_lo_valid(seq_beat_lo_valid),
    .seq_beat_hi_valid(seq_beat_hi_valid),
    .seq_mark(seq_mark),
    .out_first_valid_s0(u_out.out_first_valid_s0),
    .out_second_valid_s0(u_out.out_second_valid_s0),
    .out_count_q(u_out.out_count_q),
    .out_head_valid_q(u_out.out_head_valid_q),
    .out_pop(out_pop)
);
