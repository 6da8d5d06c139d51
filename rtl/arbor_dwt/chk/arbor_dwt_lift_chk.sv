// arbor-dwt lifting engine checker: no truncated adder result wraps in
// COEF_W bits, and an output pair appears exactly LIFT_LAT cycles after each
// triggering sample, with its context, and at no other time. Line state is
// tracked here from the engine inputs, independently of the engine's own.
module arbor_dwt_lift_chk (
    clk,
    rst_n,
    seq_lift_valid,
    seq_lift_ctx,
    seq_lift_first,
    seq_lift_last,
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

  localparam integer CTX_COUNT = 1 << CTX_W;

  input wire clk;
  input wire rst_n;
  input wire seq_lift_valid;
  input wire [CTX_W-1:0] seq_lift_ctx;
  input wire seq_lift_first;
  input wire seq_lift_last;
  input wire lift_valid_s0;
  input wire [COEF_W:0] lift_hfull_d;
  input wire lift_valid_s2;
  input wire [COEF_W:0] lift_lfull_d;
  input wire lift_valid;
  input wire [CTX_W-1:0] lift_ctx;

  // Reference line state per context: a line is open from its first-of-line
  // sample through its last; the parity bit says the next sample of the line
  // has an odd index. Samples of a closed context are ignored.
  reg [CTX_COUNT-1:0] lift_chk_open_q;
  reg [CTX_COUNT-1:0] lift_chk_odd_q;

  wire lift_chk_in_open = lift_chk_open_q[seq_lift_ctx];
  wire lift_chk_in_odd = lift_chk_odd_q[seq_lift_ctx];
  // An even sample 2n+2 completes pair n; the last sample of the line
  // completes the final pair whatever its parity.
  wire lift_chk_trig_d = seq_lift_valid && !seq_lift_first && lift_chk_in_open
      && (!lift_chk_in_odd || seq_lift_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lift_chk_open_q <= {CTX_COUNT{1'b0}};
      lift_chk_odd_q  <= {CTX_COUNT{1'b0}};
    end else if (seq_lift_valid) begin
      if (seq_lift_first) begin
        lift_chk_open_q[seq_lift_ctx] <= 1'b1;
        lift_chk_odd_q[seq_lift_ctx]  <= 1'b1;
      end else if (lift_chk_in_open) begin
        lift_chk_odd_q[seq_lift_ctx] <= !lift_chk_in_odd;
        if (seq_lift_last) begin
          lift_chk_open_q[seq_lift_ctx] <= 1'b0;
        end
      end
    end
  end

  // Delay line of the triggers and their contexts, element k holding the
  // sample of k + 1 cycles ago. It is reset with the engine, so a reset in
  // the middle of a line leaves no trigger from before it.
  reg [LIFT_LAT-1:0] lift_chk_trig_q;
  reg [CTX_W-1:0] lift_chk_ctx_q[LIFT_LAT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lift_chk_trig_q <= {LIFT_LAT{1'b0}};
      for (int stage = 0; stage < LIFT_LAT; stage++) begin
        lift_chk_ctx_q[stage] <= {CTX_W{1'b0}};
      end
    end else begin
      lift_chk_trig_q   <= {lift_chk_trig_q[LIFT_LAT-2:0], lift_chk_trig_d};
      lift_chk_ctx_q[0] <= seq_lift_ctx;
      for (int stage = 1; stage < LIFT_LAT; stage++) begin
        lift_chk_ctx_q[stage] <= lift_chk_ctx_q[stage-1];
      end
    end
  end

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

  // Both ways: a pair for every trigger, and none without one.
  lift_valid_matches_trigger :
  assert property (@(posedge clk) disable iff (!rst_n) lift_valid == lift_chk_trig_q[LIFT_LAT-1])
  else $error("lift: output pair valid differs from a trigger LIFT_LAT cycles earlier");

  lift_ctx_matches_trigger :
  assert property (@(posedge clk) disable iff (!rst_n)
      lift_valid |-> (lift_ctx == lift_chk_ctx_q[LIFT_LAT-1]))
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
    .seq_lift_last(seq_lift_last),
    .lift_valid_s0(lift_valid_s0),
    .lift_hfull_d(lift_hfull_d),
    .lift_valid_s2(lift_valid_s2),
    .lift_lfull_d(lift_lfull_d),
    .lift_valid(lift_valid),
    .lift_ctx(lift_ctx)
);
