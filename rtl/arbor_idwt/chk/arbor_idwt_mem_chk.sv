// arbor_idwt top-level checker, bound to the top, the only place that sees
// all of these: one owner drives each bank port, changing only between
// accesses; the three engines match the sequencer's output tag, and the
// vertical unit's ROW(1) pairs are engine pairs; the output credits are
// conserved between the sequencer's count and the output unit's FIFO.

module arbor_idwt_mem_chk (
    clk,
    rst_n,
    iseq_phase,
    iseq_mem_own,
    iseq_mem_ce,
    iseq_mem_we,
    ild_mem_ce,
    ilift_valid,
    ilift_ctx,
    ilift_tail,
    iseq_vl_valid,
    iseq_vl_flush,
    iseq_pix_valid,
    iseq_pix_last,
    iseq_mark,
    iseq_otag_valid,
    iseq_otag_ctx,
    iseq_otag_tail,
    iseq_credit_q,
    iseq_credit_take,
    iout_first_wr,
    iout_second_wr,
    iout_fill_q,
    iout_pop
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  `include "arbor_idwt_defs.vh"

  input logic clk;
  // disable iff samples the asynchronous reset on the clock, as a checker
  // should; Verilator reports that as mixed synchronous and async use.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic [PHASE_W-1:0] iseq_phase;
  input logic iseq_mem_own;
  input logic [BANKS-1:0] iseq_mem_ce;
  input logic [BANKS-1:0] iseq_mem_we;
  input logic [BANKS-1:0] ild_mem_ce;
  input logic [LANES-1:0] ilift_valid;
  input logic [LANES*CTX_W-1:0] ilift_ctx;
  input logic [LANES-1:0] ilift_tail;
  input logic iseq_vl_valid;
  input logic iseq_vl_flush;
  input logic iseq_pix_valid;
  input logic iseq_pix_last;
  input logic iseq_mark;
  // The sequencer's tag of the pair the engines present in this cycle.
  input logic iseq_otag_valid;
  input logic [CTX_W-1:0] iseq_otag_ctx;
  input logic iseq_otag_tail;
  // Free FIFO entries, and the pixels a read or a marker reserves this cycle.
  input logic [OUT_CREDIT_W-1:0] iseq_credit_q;
  input logic [2:0] iseq_credit_take;
  // FIFO entries written this cycle, and the occupancy.
  input logic iout_first_wr;
  input logic iout_second_wr;
  input logic [OUT_CREDIT_W-1:0] iout_fill_q;
  input logic iout_pop;

  /* verilator lint_off SYNCASYNCNET */

  // ---------------------------------------------------------------------------
  // Bank-port ownership
  // ---------------------------------------------------------------------------
  wire chk_any_ce = (iseq_mem_ce != '0) || (ild_mem_ce != '0);

  a_owner_only_seq :
  assert property (@(posedge clk) disable iff (!rst_n) !iseq_mem_own |-> iseq_mem_ce == '0)
  else $error("mem: sequencer drives bank ce %b while the load owns the ports", iseq_mem_ce);

  a_owner_only_load :
  assert property (@(posedge clk) disable iff (!rst_n) iseq_mem_own |-> ild_mem_ce == '0)
  else $error("mem: load drives bank ce %b while the sequencer owns the ports", ild_mem_ce);

  a_seq_we_with_ce :
  assert property (@(posedge clk) disable iff (!rst_n) (iseq_mem_we & ~iseq_mem_ce) == '0)
  else $error("mem: sequencer write enable %b without chip enable %b", iseq_mem_we, iseq_mem_ce);

  // The select is a flop. In the first cycle with its new value neither unit
  // drives a bank; the old owner's last access, in the cycle before, was
  // still taken under the old select.
  a_owner_change_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(iseq_mem_own) |-> !chk_any_ce)
  else
    $error(
        "mem: bank ownership changed to %b with an access on the ports (ce seq %b load %b)",
        iseq_mem_own,
        iseq_mem_ce,
        ild_mem_ce
    );

  // ---------------------------------------------------------------------------
  // Engines against the sequencer's output tag. The three engines share their
  // controls, so every lane must agree with the one tag.
  // ---------------------------------------------------------------------------
  a_engines_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ilift_valid == {LANES{iseq_otag_valid}})
  else
    $error("mem: engine valid %b where the sequencer's tag has %b", ilift_valid, iseq_otag_valid);

  a_engines_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      iseq_otag_valid |-> ilift_ctx == {LANES{iseq_otag_ctx}})
  else $error("mem: engine context %h where the tag has %0d", ilift_ctx, iseq_otag_ctx);

  a_engines_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      iseq_otag_valid |-> ilift_tail == {LANES{iseq_otag_tail}})
  else $error("mem: engine tail %b where the tag has %b", ilift_tail, iseq_otag_tail);

  // The vertical unit's rows are engine pairs of context 0, and the tile's
  // final pair is a token (that a token never meets an engine pair, and the
  // final flag comes only with a pair, the sequencer's checker asserts).
  a_vertical_pairs_are_pairs :
  assert property (@(posedge clk) disable iff (!rst_n) iseq_vl_valid && !iseq_vl_flush |->
      iseq_otag_valid && iseq_otag_ctx == '0 && !iseq_pix_last)
  else $error("mem: ROW(1) pair handed to the vertical unit without a matching engine pair");

  a_pixels_to_vertical_unit :
  assert property (@(posedge clk) disable iff (!rst_n) iseq_pix_valid |-> iseq_vl_valid)
  else $error("mem: pixel pair handed over outside the vertical unit's input");

  // ---------------------------------------------------------------------------
  // Credits: free + reserved and not yet in the FIFO + in the FIFO + popped
  // and not yet returned (iout_pop is a flop the count takes at the next
  // edge) = OUT_FIFO_DEPTH, in every cycle
  // ---------------------------------------------------------------------------
  int chk_reserved_q;
  int chk_entered;
  assign chk_entered = int'(iout_first_wr) + int'(iout_second_wr);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_reserved_q <= 0;
    end else begin
      chk_reserved_q <= chk_reserved_q + int'(iseq_credit_take) - chk_entered;
    end
  end

  a_credits_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(iseq_credit_q) + chk_reserved_q + int'(iout_fill_q) + int'(iout_pop) == OUT_FIFO_DEPTH)
  else
    $error(
        "mem: credits %0d + reserved %0d + FIFO %0d + popped %0d != %0d",
        iseq_credit_q,
        chk_reserved_q,
        iout_fill_q,
        iout_pop,
        OUT_FIFO_DEPTH
    );

  a_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_reserved_q >= 0 && int'(iseq_credit_q) <= OUT_FIFO_DEPTH)
  else $error("mem: %0d reserved, %0d credits", chk_reserved_q, iseq_credit_q);

  // Once the passes and the marker are over (phase outside the passes for
  // longer than the vertical unit and the output pipeline), every
  // reservation has become pixels.
  int  chk_quiet_q;
  wire chk_between_tiles = iseq_phase inside {PHASE_IDLE, PHASE_BOUND, PHASE_LOAD, PHASE_DISCARD};
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_quiet_q <= 0;
    end else if (!chk_between_tiles || iseq_mark) begin
      chk_quiet_q <= 0;
    end else if (chk_quiet_q <= VL_LAT + OUT_LAT) begin
      chk_quiet_q <= chk_quiet_q + 1;
    end
  end

  a_no_reservation_left :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_quiet_q > VL_LAT + OUT_LAT |-> chk_reserved_q == 0)
  else $error("mem: %0d pixels still reserved between tiles", chk_reserved_q);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind arbor_idwt arbor_idwt_mem_chk #(
    .PIX_W(PIX_W),
    .MAX_TILE(MAX_TILE),
    .LEVELS_MAX(LEVELS_MAX)
) u_mem_chk (
    .clk(clk),
    .rst_n(rst_n),
    .iseq_phase(iseq_phase),
    .iseq_mem_own(iseq_mem_own),
    .iseq_mem_ce(iseq_mem_ce),
    .iseq_mem_we(iseq_mem_we),
    .ild_mem_ce(ild_mem_ce),
    .ilift_valid(ilift_valid),
    .ilift_ctx(ilift_ctx),
    .ilift_tail(ilift_tail),
    .iseq_vl_valid(iseq_vl_valid),
    .iseq_vl_flush(iseq_vl_flush),
    .iseq_pix_valid(iseq_pix_valid),
    .iseq_pix_last(iseq_pix_last),
    .iseq_mark(iseq_mark),
    .iseq_otag_valid(u_seq.iseq_otag_valid),
    .iseq_otag_ctx(u_seq.iseq_otag_ctx),
    .iseq_otag_tail(u_seq.iseq_otag_tail),
    .iseq_credit_q(u_seq.iseq_credit_q),
    .iseq_credit_take(u_seq.iseq_credit_take),
    .iout_first_wr(u_out.iout_first_wr),
    .iout_second_wr(u_out.iout_second_wr),
    .iout_fill_q(u_out.iout_fill_q),
    .iout_pop(iout_pop)
);
