// arbor-dwt lifting engine checker: no truncated adder result wraps in
// COEF_W bits, and every output pair follows an input sample of the same
// context exactly LIFT_LAT cycles earlier.
module arbor_dwt_lift_chk (
    clk,
    rst_n,
    seq_lift_valid,
    seq_lift_ctx,
    seq_lift_first,
    lift_valid_s0,
    lift_hfull_d,
    lift_valid_s2,
    lift_lfull_d,
    lift_valid,
    lift_ctx
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  `include "arbor_dwt_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire seq_lift_valid;
  input wire [CTX_W-1:0] seq_lift_ctx;
  input wire seq_lift_first;
  input wire lift_valid_s0;
  input wire [COEF_W:0] lift_hfull_d;
  input wire lift_valid_s2;
  input wire [COEF_W:0] lift_lfull_d;
  input wire lift_valid;
  input wire [CTX_W-1:0] lift_ctx;

  // disable iff reads the asynchronous reset as a sampled condition of the
  // assertions only; no flop is built from it.
  /* verilator lint_off SYNCASYNCNET */

  // The predict and update sums are kept at full width in the engine; only
  // the H and L results are cut to COEF_W bits, which must lose no value.
  lift_h_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      lift_valid_s0 |-> (lift_hfull_d[COEF_W] == lift_hfull_d[COEF_W-1]))
  else $error("lift: H[n] does not fit in COEF_W bits");

  lift_l_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      lift_valid_s2 |-> (lift_lfull_d[COEF_W] == lift_lfull_d[COEF_W-1]))
  else $error("lift: L[n] does not fit in COEF_W bits");

  // A pair needs a triggering sample LIFT_LAT cycles before; a first-of-line
  // sample opens a line and never triggers one.
  lift_valid_follows_sample :
  assert property (@(posedge clk) disable iff (!rst_n) lift_valid |-> $past(
      seq_lift_valid && !seq_lift_first, LIFT_LAT
  ))
  else $error("lift: output pair without a triggering sample LIFT_LAT cycles earlier");

  lift_ctx_follows_sample :
  assert property (@(posedge clk) disable iff (!rst_n) lift_valid |-> (lift_ctx == $past(
      seq_lift_ctx, LIFT_LAT
  )))
  else $error("lift: output context differs from the triggering sample's");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind arbor_dwt_lift arbor_dwt_lift_chk #(
    .PIX_W(PIX_W),
    .MAX_TILE(MAX_TILE),
    .LEVELS_MAX(LEVELS_MAX)
) lift_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_lift_valid(seq_lift_valid),
    .seq_lift_ctx(seq_lift_ctx),
    .seq_lift_first(seq_lift_first),
    .lift_valid_s0(lift_valid_s0),
    .lift_hfull_d(lift_hfull_d),
    .lift_valid_s2(lift_valid_s2),
    .lift_lfull_d(lift_lfull_d),
    .lift_valid(lift_valid),
    .lift_ctx(lift_ctx)
);
