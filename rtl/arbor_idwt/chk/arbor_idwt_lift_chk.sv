// arbor_idwt lifting engine checker: every adder result is the full-width
// value of its operands, or saturated to the bound of its sign with
// ilift_sat due; pairs leave exactly LIFT_LAT after a trigger and tails
// LIFT_TAIL_LAT after a last sample, with their context, and at no other
// time; no trigger comes LIFT_TAIL_GAP cycles after a last sample.
module arbor_idwt_lift_chk (
    clk,
    rst_n,
    iseq_lift_valid,
    iseq_lift_ctx,
    iseq_lift_first,
    iseq_lift_last,
    iseq_lift_data,
    ilift_hleft_d,
    ilift_usum_d,
    ilift_lval_s0,
    ilift_uquarter_s0,
    ilift_xe_d,
    ilift_pleft_d,
    ilift_pright_d,
    ilift_psum_d,
    ilift_hcentre_s2,
    ilift_phalf_s2,
    ilift_xo_d,
    ilift_valid,
    ilift_ctx,
    ilift_tail,
    ilift_sat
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
  input logic iseq_lift_valid;
  input logic [CTX_W-1:0] iseq_lift_ctx;
  input logic iseq_lift_first;
  input logic iseq_lift_last;
  input logic [COEF_W-1:0] iseq_lift_data;
  input logic [COEF_W-1:0] ilift_hleft_d;
  input logic [COEF_W+1:0] ilift_usum_d;
  input logic [COEF_W-1:0] ilift_lval_s0;
  input logic [COEF_W-1:0] ilift_uquarter_s0;
  input logic [COEF_W-1:0] ilift_xe_d;
  input logic [COEF_W-1:0] ilift_pleft_d;
  input logic [COEF_W-1:0] ilift_pright_d;
  input logic [COEF_W:0] ilift_psum_d;
  input logic [COEF_W-1:0] ilift_hcentre_s2;
  input logic [COEF_W-1:0] ilift_phalf_s2;
  input logic [COEF_W-1:0] ilift_xo_d;
  input logic ilift_valid;
  input logic [CTX_W-1:0] ilift_ctx;
  input logic ilift_tail;
  input logic ilift_sat;

  localparam int SAT_HI = COEF_MAX;
  localparam int SAT_LO = COEF_MIN;

  function automatic bit in_range(input int value);
    in_range = (value >= SAT_LO) && (value <= SAT_HI);
  endfunction

  function automatic int bound_of(input int value);
    bound_of = (value < 0) ? SAT_LO : SAT_HI;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference line state, from the engine inputs alone
  // ---------------------------------------------------------------------------
  logic [LIFT_CTX-1:0] ref_open_q;
  logic [LIFT_CTX-1:0] ref_odd_q;
  logic [LIFT_CTX-1:0] ref_lead_q;

  wire ref_open = ref_open_q[iseq_lift_ctx];
  wire ref_odd = ref_odd_q[iseq_lift_ctx];
  wire ref_take = iseq_lift_valid && (iseq_lift_first || ref_open);
  wire ref_step1 = ref_take && !iseq_lift_first && ref_odd;
  wire ref_trig = ref_step1 && !ref_lead_q[iseq_lift_ctx];
  wire ref_tail = ref_trig && iseq_lift_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_open_q <= '0;
      ref_odd_q  <= '0;
      ref_lead_q <= '0;
    end else if (ref_take) begin
      if (iseq_lift_first) begin
        ref_open_q[iseq_lift_ctx] <= 1'b1;
        ref_odd_q[iseq_lift_ctx]  <= 1'b1;
        ref_lead_q[iseq_lift_ctx] <= 1'b1;
      end else begin
        ref_odd_q[iseq_lift_ctx] <= !ref_odd;
        if (ref_odd) ref_lead_q[iseq_lift_ctx] <= 1'b0;
        if (iseq_lift_last) ref_open_q[iseq_lift_ctx] <= 1'b0;
      end
    end
  end

  // History of the triggers, tails and step-1 samples with their contexts,
  // element d holding the sample of d + 1 cycles ago; reset with the engine.
  localparam int HIST = LIFT_TAIL_LAT;
  logic [HIST-1:0] hist_trig_q;
  logic [HIST-1:0] hist_tail_q;
  logic hist_step1_q;
  logic [CTX_W-1:0] hist_ctx_q[HIST];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_trig_q  <= '0;
      hist_tail_q  <= '0;
      hist_step1_q <= 1'b0;
      for (int age = 0; age < HIST; age++) hist_ctx_q[age] <= '0;
    end else begin
      hist_trig_q   <= {hist_trig_q[HIST-2:0], ref_trig};
      hist_tail_q   <= {hist_tail_q[HIST-2:0], ref_tail};
      hist_step1_q  <= ref_step1;
      hist_ctx_q[0] <= iseq_lift_ctx;
      for (int age = 1; age < HIST; age++) hist_ctx_q[age] <= hist_ctx_q[age-1];
    end
  end

  // Stage occupancy as the specification's pipeline has it: s1 the cycle
  // after a step-1 sample; s2 and s3 two and three cycles after a trigger,
  // four and five after a last sample for its tail.
  wire ref_s1 = hist_step1_q;
  wire ref_s2 = hist_trig_q[1] || hist_tail_q[3];
  wire ref_s3 = hist_trig_q[2] || hist_tail_q[4];

  // ---------------------------------------------------------------------------
  // Adder results against their full-width values
  // ---------------------------------------------------------------------------
  int  usum_full;
  int  xe_full;
  int  psum_full;
  int  xo_full;
  assign usum_full = int'($signed(ilift_hleft_d)) + int'($signed(iseq_lift_data)) + 2;
  assign xe_full   = int'($signed(ilift_lval_s0)) - int'($signed(ilift_uquarter_s0));
  assign psum_full = int'($signed(ilift_pleft_d)) + int'($signed(ilift_pright_d));
  assign xo_full   = int'($signed(ilift_hcentre_s2)) + int'($signed(ilift_phalf_s2));

  wire sat_due_s1 = ref_s1 && !in_range(xe_full);
  wire sat_due_s3 = ref_s3 && !in_range(xo_full);

  /* verilator lint_off SYNCASYNCNET */
  lift_usum_exact :
  assert property (@(posedge clk) disable iff (!rst_n) ref_step1 |-> (int'($signed(
      ilift_usum_d
  )) == usum_full))
  else $error("lift: step-1 sum %0d, operands give %0d", $signed(ilift_usum_d), usum_full);

  // The quarter taken in s1 is floor(usum / 4) of the sum registered in s0.
  lift_uquarter_exact :
  assert property (@(posedge clk) disable iff (!rst_n) ref_s1 |-> (int'($signed(
      ilift_uquarter_s0
  )) == ($past(
      usum_full
  ) >>> 2)))
  else $error("lift: step-1 quarter %0d is not floor(sum / 4)", $signed(ilift_uquarter_s0));

  lift_xe_exact_or_saturated :
  assert property (@(posedge clk) disable iff (!rst_n) ref_s1 |-> (int'($signed(
      ilift_xe_d
  )) == (in_range(
      xe_full
  ) ? xe_full : bound_of(
      xe_full
  ))))
  else $error("lift: x[2n] %0d, full-width value %0d", $signed(ilift_xe_d), xe_full);

  lift_psum_exact :
  assert property (@(posedge clk) disable iff (!rst_n) ref_s2 |-> (int'($signed(
      ilift_psum_d
  )) == psum_full))
  else $error("lift: step-2 sum %0d, operands give %0d", $signed(ilift_psum_d), psum_full);

  lift_phalf_exact :
  assert property (@(posedge clk) disable iff (!rst_n) ref_s3 |-> (int'($signed(
      ilift_phalf_s2
  )) == ($past(
      psum_full
  ) >>> 1)))
  else $error("lift: step-2 half %0d is not floor(sum / 2)", $signed(ilift_phalf_s2));

  lift_xo_exact_or_saturated :
  assert property (@(posedge clk) disable iff (!rst_n) ref_s3 |-> (int'($signed(
      ilift_xo_d
  )) == (in_range(
      xo_full
  ) ? xo_full : bound_of(
      xo_full
  ))))
  else $error("lift: x[2n+1] %0d, full-width value %0d", $signed(ilift_xo_d), xo_full);

  // ilift_sat pulses in the cycle after a saturating stage, and only then.
  lift_sat_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) ilift_sat == $past(sat_due_s1 || sat_due_s3))
  else $error("lift: ilift_sat %0b disagrees with the saturations of the cycle before", ilift_sat);

  // ---------------------------------------------------------------------------
  // Output timing and contexts
  // ---------------------------------------------------------------------------
  wire ref_out_pair = hist_trig_q[LIFT_LAT-1];
  wire ref_out_tail = hist_tail_q[LIFT_TAIL_LAT-1];

  lift_valid_on_schedule :
  assert property (@(posedge clk) disable iff (!rst_n) ilift_valid == (ref_out_pair || ref_out_tail))
  else $error("lift: pair valid %0b off the LIFT_LAT / LIFT_TAIL_LAT schedule", ilift_valid);

  lift_tail_on_schedule :
  assert property (@(posedge clk) disable iff (!rst_n) ilift_tail == ref_out_tail)
  else $error("lift: tail flag %0b, LIFT_TAIL_LAT after a last sample expected", ilift_tail);

  lift_ctx_of_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_out_pair |-> (ilift_ctx == hist_ctx_q[LIFT_LAT-1]))
  else $error("lift: pair context %0d, its trigger had another", ilift_ctx);

  lift_ctx_of_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_out_tail |-> (ilift_ctx == hist_ctx_q[LIFT_TAIL_LAT-1]))
  else $error("lift: tail context %0d, its last sample had another", ilift_ctx);

  // Input contract: the tail reuses s2 and s3 LIFT_TAIL_GAP cycles after a
  // last sample, so no trigger may arrive then.
  lift_no_trigger_in_tail_gap :
  assert property (@(posedge clk) disable iff (!rst_n) !(ref_trig && hist_tail_q[LIFT_TAIL_GAP-1]))
  else $error("lift: trigger sample LIFT_TAIL_GAP cycles after a last sample");
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind arbor_idwt_lift arbor_idwt_lift_chk #(
    .PIX_W(PIX_W),
    .MAX_TILE(MAX_TILE),
    .LEVELS_MAX(LEVELS_MAX)
) u_lift_chk (
    .clk(clk),
    .rst_n(rst_n),
    .iseq_lift_valid(iseq_lift_valid),
    .iseq_lift_ctx(iseq_lift_ctx),
    .iseq_lift_first(iseq_lift_first),
    .iseq_lift_last(iseq_lift_last),
    .iseq_lift_data(iseq_lift_data),
    .ilift_hleft_d(ilift_hleft_d),
    .ilift_usum_d(ilift_usum_d),
    .ilift_lval_s0(ilift_lval_s0),
    .ilift_uquarter_s0(ilift_uquarter_s0),
    .ilift_xe_d(ilift_xe_d),
    .ilift_pleft_d(ilift_pleft_d),
    .ilift_pright_d(ilift_pright_d),
    .ilift_psum_d(ilift_psum_d),
    .ilift_hcentre_s2(ilift_hcentre_s2),
    .ilift_phalf_s2(ilift_phalf_s2),
    .ilift_xo_d(ilift_xo_d),
    .ilift_valid(ilift_valid),
    .ilift_ctx(ilift_ctx),
    .ilift_tail(ilift_tail),
    .ilift_sat(ilift_sat)
);
