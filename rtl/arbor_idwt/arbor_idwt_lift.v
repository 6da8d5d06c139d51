// arbor_idwt lifting engine: streaming inverse 1-D reversible 5/3 (JPEG 2000
// Part 1, annex F) with two interleaved line contexts and whole-sample
// symmetric extension. One interleaved sample (L, H, L, H, ..) per clock in;
// the pair (x[2q], x[2q+1]) leaves LIFT_LAT cycles after the odd sample that
// completes it, and the line's tail pair LIFT_TAIL_LAT cycles after its last.
module arbor_idwt_lift (
    clk,
    rst_n,
    iseq_lift_valid,
    iseq_lift_ctx,
    iseq_lift_first,
    iseq_lift_last,
    iseq_lift_data,
    ilift_valid,
    ilift_ctx,
    ilift_tail,
    ilift_even,
    ilift_odd,
    ilift_sat
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  `include "arbor_idwt_defs.vh"
  `include "arbor_idwt_lifting.vh"

  input wire clk;
  input wire rst_n;
  input wire iseq_lift_valid;
  input wire [CTX_W-1:0] iseq_lift_ctx;
  input wire iseq_lift_first;
  input wire iseq_lift_last;
  input wire [COEF_W-1:0] iseq_lift_data;
  output reg ilift_valid;
  output reg [CTX_W-1:0] ilift_ctx;
  output reg ilift_tail;
  output reg [COEF_W-1:0] ilift_even;
  output reg [COEF_W-1:0] ilift_odd;
  output reg ilift_sat;

  // -------------------------------------------------------------------------
  // Line contexts
  // -------------------------------------------------------------------------
  // Control, reset, one word per context: the line is open from its first
  // sample through its last; the next sample of the line is an H; that H
  // is H[0], whose left neighbour mirrors to itself.
  localparam integer CTL_OPEN = 0;
  localparam integer CTL_ODD = 1;
  localparam integer CTL_LEAD = 2;
  localparam integer CTL_W = 3;
  localparam [CTL_W-1:0] CTL_LINE_START = (1 << CTL_OPEN) | (1 << CTL_ODD) | (1 << CTL_LEAD);
  reg [CTL_W-1:0] ilift_ctl_q[0:LIFT_CTX-1];
  // Data, unreset: the latest L and H of the line and the latest x[2n]. Each
  // is written by its own line before that line reads it.
  reg [COEF_W-1:0] ilift_lval_q[0:LIFT_CTX-1];
  reg [COEF_W-1:0] ilift_hval_q[0:LIFT_CTX-1];
  reg [COEF_W-1:0] ilift_xeven_q[0:LIFT_CTX-1];

  wire [CTL_W-1:0] ilift_ctl = ilift_ctl_q[iseq_lift_ctx];
  wire ilift_in_open = ilift_ctl[CTL_OPEN];
  wire ilift_in_odd = ilift_ctl[CTL_ODD];
  wire ilift_in_lead = ilift_ctl[CTL_LEAD];
  // A sample counts when it opens a line or continues an open one.
  wire ilift_take = iseq_lift_valid & (iseq_lift_first | ilift_in_open);
  // Odd samples run step 1; those after H[0] also trigger a pair, and the
  // line's last one a tail pair as well.
  wire ilift_step1_d = ilift_take & ~iseq_lift_first & ilift_in_odd;
  wire ilift_trig_d = ilift_step1_d & ~ilift_in_lead;
  wire ilift_tail_d = ilift_trig_d & iseq_lift_last;

  // Next control word of the sample's context: a first sample starts the
  // line; an L makes an H due; an H makes an L due and ends the lead; the
  // last sample closes the line.
  wire [CTL_W-1:0] ilift_ctl_next = iseq_lift_first ? CTL_LINE_START
      : {ilift_in_lead & ~ilift_in_odd, ~ilift_in_odd, ~iseq_lift_last};

  integer ctx_index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (ctx_index = 0; ctx_index < LIFT_CTX; ctx_index = ctx_index + 1) begin
        ilift_ctl_q[ctx_index] <= {CTL_W{1'b0}};
      end
    end else if (ilift_take) begin
      ilift_ctl_q[iseq_lift_ctx] <= ilift_ctl_next;
    end
  end

  always @(posedge clk) begin
    if (ilift_take) begin
      if (iseq_lift_first || !ilift_in_odd) begin
        ilift_lval_q[iseq_lift_ctx] <= iseq_lift_data;
      end else begin
        ilift_hval_q[iseq_lift_ctx] <= iseq_lift_data;
      end
    end
  end

  // -------------------------------------------------------------------------
  // s0: usum = H[n-1] + H[n] + 2, with H[-1] = H[0]. The constant folds into
  // the stage's one carry-propagate adder as a 3:2 compressor.
  // -------------------------------------------------------------------------
  wire [COEF_W-1:0] ilift_hleft_d = ilift_in_lead ? iseq_lift_data : ilift_hval_q[iseq_lift_ctx];
  /* verilator lint_off UNUSEDSIGNAL */
  // The fraction bits drop out in the floor division by 4, taken as the
  // slice above them; the bound checker reads the whole sum.
  wire [COEF_W+1:0] ilift_usum_d = {{2{ilift_hleft_d[COEF_W-1]}}, ilift_hleft_d}
      + {{2{iseq_lift_data[COEF_W-1]}}, iseq_lift_data} + STEP1_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */

  reg ilift_step1_s0;
  reg ilift_trig_s0;
  reg ilift_tail_s0;
  reg [CTX_W-1:0] ilift_ctx_s0;
  reg [COEF_W-1:0] ilift_uquarter_s0;  // floor((H[n-1] + H[n] + 2) / 4)
  reg [COEF_W-1:0] ilift_lval_s0;  // L[n]
  reg [COEF_W-1:0] ilift_hprev_s0;  // H[n-1], the centre of pair n-1
  reg [COEF_W-1:0] ilift_hcur_s0;  // H[n], the centre of a tail pair

  // -------------------------------------------------------------------------
  // s1: x[2n] = sat(L[n] - (usum >>> 2)); x[2n-2] read from the context and
  // x[2n] written back.
  // -------------------------------------------------------------------------
  wire [COEF_W:0] ilift_xe_full_d = {ilift_lval_s0[COEF_W-1], ilift_lval_s0}
      - {ilift_uquarter_s0[COEF_W-1], ilift_uquarter_s0};
  wire [COEF_W-1:0] ilift_xe_d = saturate(ilift_xe_full_d);
  wire ilift_xe_sat_d = ilift_step1_s0 & (ilift_xe_full_d[COEF_W] != ilift_xe_full_d[COEF_W-1]);

  always @(posedge clk) begin
    if (ilift_step1_s0) begin
      ilift_xeven_q[ilift_ctx_s0] <= ilift_xe_d;
    end
  end

  reg ilift_trig_s1;
  reg [CTX_W-1:0] ilift_ctx_s1;
  reg [COEF_W-1:0] ilift_xprev_s1;  // x[2n-2]
  reg [COEF_W-1:0] ilift_xcur_s1;  // x[2n]
  reg [COEF_W-1:0] ilift_hprev_s1;

  // A tail pair keeps x[N-2] and H[N/2-1] of its line in registers of its
  // context: by the time it runs, the context may hold the next line. It
  // waits two cycles and then takes s2 and s3 (no trigger comes
  // LIFT_TAIL_GAP cycles after a last sample, so they are free).
  reg [COEF_W-1:0] ilift_tail_x_q[0:LIFT_CTX-1];
  reg [COEF_W-1:0] ilift_tail_h_q[0:LIFT_CTX-1];
  reg ilift_tail_s1;
  reg ilift_tail_s2;
  reg ilift_tail_s3;
  reg [CTX_W-1:0] ilift_tail_ctx_s1;
  reg [CTX_W-1:0] ilift_tail_ctx_s2;
  reg [CTX_W-1:0] ilift_tail_ctx_s3;

  always @(posedge clk) begin
    if (ilift_tail_s0) begin
      ilift_tail_x_q[ilift_ctx_s0] <= ilift_xe_d;
      ilift_tail_h_q[ilift_ctx_s0] <= ilift_hcur_s0;
    end
  end

  // -------------------------------------------------------------------------
  // s2: psum = x[2n-2] + x[2n]; a tail pair runs x[N-2] + x[N-2] (x[N]
  // mirrors to x[N-2]).
  // -------------------------------------------------------------------------
  wire [COEF_W-1:0] ilift_tail_x_d = ilift_tail_x_q[ilift_tail_ctx_s3];
  wire [COEF_W-1:0] ilift_tail_h_d = ilift_tail_h_q[ilift_tail_ctx_s3];
  wire [COEF_W-1:0] ilift_pleft_d = ilift_tail_s3 ? ilift_tail_x_d : ilift_xprev_s1;
  wire [COEF_W-1:0] ilift_pright_d = ilift_tail_s3 ? ilift_tail_x_d : ilift_xcur_s1;
  /* verilator lint_off UNUSEDSIGNAL */
  // The fraction bit drops out in the floor division by 2.
  wire [COEF_W:0] ilift_psum_d = {ilift_pleft_d[COEF_W-1], ilift_pleft_d}
      + {ilift_pright_d[COEF_W-1], ilift_pright_d};
  /* verilator lint_on UNUSEDSIGNAL */
  wire ilift_pair_d = ilift_trig_s1 | ilift_tail_s3;

  reg ilift_pair_s2;
  reg ilift_is_tail_s2;
  reg [CTX_W-1:0] ilift_ctx_s2;
  reg [COEF_W-1:0] ilift_phalf_s2;  // floor((x[2n-2] + x[2n]) / 2)
  reg [COEF_W-1:0] ilift_xleft_s2;  // x[2n-2], the even result of the pair
  reg [COEF_W-1:0] ilift_hcentre_s2;

  // -------------------------------------------------------------------------
  // s3: x[2n-1] = sat(H[n-1] + (psum >>> 1)), registered into the outputs.
  // -------------------------------------------------------------------------
  wire [COEF_W:0] ilift_xo_full_d = {ilift_hcentre_s2[COEF_W-1], ilift_hcentre_s2}
      + {ilift_phalf_s2[COEF_W-1], ilift_phalf_s2};
  wire [COEF_W-1:0] ilift_xo_d = saturate(ilift_xo_full_d);
  wire ilift_xo_sat_d = ilift_pair_s2 & (ilift_xo_full_d[COEF_W] != ilift_xo_full_d[COEF_W-1]);

  // -------------------------------------------------------------------------
  // Pipeline control (reset) and data (unreset: only seen under its valid)
  // -------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ilift_step1_s0 <= 1'b0;
      ilift_trig_s0 <= 1'b0;
      ilift_tail_s0 <= 1'b0;
      ilift_ctx_s0 <= {CTX_W{1'b0}};
      ilift_trig_s1 <= 1'b0;
      ilift_ctx_s1 <= {CTX_W{1'b0}};
      ilift_tail_s1 <= 1'b0;
      ilift_tail_s2 <= 1'b0;
      ilift_tail_s3 <= 1'b0;
      ilift_tail_ctx_s1 <= {CTX_W{1'b0}};
      ilift_tail_ctx_s2 <= {CTX_W{1'b0}};
      ilift_tail_ctx_s3 <= {CTX_W{1'b0}};
      ilift_pair_s2 <= 1'b0;
      ilift_is_tail_s2 <= 1'b0;
      ilift_ctx_s2 <= {CTX_W{1'b0}};
      ilift_valid <= 1'b0;
      ilift_ctx <= {CTX_W{1'b0}};
      ilift_tail <= 1'b0;
      ilift_sat <= 1'b0;
    end else begin
      ilift_step1_s0 <= ilift_step1_d;
      ilift_trig_s0 <= ilift_trig_d;
      ilift_tail_s0 <= ilift_tail_d;
      ilift_ctx_s0 <= iseq_lift_ctx;
      ilift_trig_s1 <= ilift_trig_s0;
      ilift_ctx_s1 <= ilift_ctx_s0;
      ilift_tail_s1 <= ilift_tail_s0;
      ilift_tail_s2 <= ilift_tail_s1;
      ilift_tail_s3 <= ilift_tail_s2;
      ilift_tail_ctx_s1 <= ilift_ctx_s0;
      ilift_tail_ctx_s2 <= ilift_tail_ctx_s1;
      ilift_tail_ctx_s3 <= ilift_tail_ctx_s2;
      ilift_pair_s2 <= ilift_pair_d;
      ilift_is_tail_s2 <= ilift_tail_s3;
      ilift_ctx_s2 <= ilift_tail_s3 ? ilift_tail_ctx_s3 : ilift_ctx_s1;
      ilift_valid <= ilift_pair_s2;
      ilift_ctx <= ilift_ctx_s2;
      ilift_tail <= ilift_pair_s2 & ilift_is_tail_s2;
      // One pulse per cycle in which either step saturated a result.
      ilift_sat <= ilift_xe_sat_d | ilift_xo_sat_d;
    end
  end

  always @(posedge clk) begin
    ilift_uquarter_s0 <= ilift_usum_d[COEF_W+1:2];
    ilift_lval_s0 <= ilift_lval_q[iseq_lift_ctx];
    ilift_hprev_s0 <= ilift_hval_q[iseq_lift_ctx];
    ilift_hcur_s0 <= iseq_lift_data;
    ilift_xprev_s1 <= ilift_xeven_q[ilift_ctx_s0];
    ilift_xcur_s1 <= ilift_xe_d;
    ilift_hprev_s1 <= ilift_hprev_s0;
    ilift_phalf_s2 <= ilift_psum_d[COEF_W:1];
    ilift_xleft_s2 <= ilift_tail_s3 ? ilift_tail_x_d : ilift_xprev_s1;
    ilift_hcentre_s2 <= ilift_tail_s3 ? ilift_tail_h_d : ilift_hprev_s1;
    ilift_even <= ilift_xleft_s2;
    ilift_odd <= ilift_xo_d;
  end

endmodule
