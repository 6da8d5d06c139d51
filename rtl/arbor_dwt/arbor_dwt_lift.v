// arbor-dwt lifting engine: streaming 1-D reversible 5/3 lifting (JPEG 2000
// Part 1, annex F) with four interleaved line contexts and whole-sample
// symmetric extension at both line ends. One sample per clock in; the pair
// (L[n], H[n]) leaves LIFT_LAT cycles after sample 2n+2, or after the last
// sample of the line for the final pair.
module arbor_dwt_lift (
    clk,
    rst_n,
    seq_lift_valid,
    seq_lift_ctx,
    seq_lift_first,
    seq_lift_last,
    seq_lift_data,
    lift_valid,
    lift_ctx,
    lift_lo,
    lift_hi
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  `include "arbor_dwt_defs.vh"

  localparam integer CTX_COUNT = 1 << CTX_W;
  // Rounding offset of the update step, at the width of the update sum.
  localparam [COEF_W+1:0] UPDATE_ROUND = {{COEF_W{1'b0}}, 2'd2};

  input wire clk;
  input wire rst_n;
  input wire seq_lift_valid;
  input wire [CTX_W-1:0] seq_lift_ctx;
  input wire seq_lift_first;
  input wire seq_lift_last;
  input wire [COEF_W-1:0] seq_lift_data;
  output reg lift_valid;
  output reg [CTX_W-1:0] lift_ctx;
  output reg [COEF_W-1:0] lift_lo;
  output reg [COEF_W-1:0] lift_hi;

  // -------------------------------------------------------------------------
  // Per-context line state
  // -------------------------------------------------------------------------
  // Control: a line is open from its first-of-line sample to its last; the
  // parity bit says whether the next sample of the line has an odd index;
  // the first-pair bit marks that L[0] is still to come (H[-1] = H[0]).
  reg [CTX_COUNT-1:0] lift_open_q;
  reg [CTX_COUNT-1:0] lift_odd_next_q;
  reg [CTX_COUNT-1:0] lift_first_pair_q;
  // Data: the latest even and odd samples and the latest H of each line.
  reg [COEF_W-1:0] lift_even_q[0:CTX_COUNT-1];
  reg [COEF_W-1:0] lift_odd_q[0:CTX_COUNT-1];
  reg [COEF_W-1:0] lift_hprev_q[0:CTX_COUNT-1];

  // -------------------------------------------------------------------------
  // Cycle t (sample in): classify the sample, read its context, predict sum
  // -------------------------------------------------------------------------
  wire lift_in_open = lift_open_q[seq_lift_ctx];
  wire lift_in_odd = lift_odd_next_q[seq_lift_ctx];
  wire [COEF_W-1:0] lift_in_even_prev = lift_even_q[seq_lift_ctx];
  wire [COEF_W-1:0] lift_in_odd_prev = lift_odd_q[seq_lift_ctx];

  // An even sample 2n+2 closes the window of pair n; the last (odd) sample
  // closes the final pair, whose right neighbour x[N] mirrors to x[N-2]. The
  // centre is the odd sample x[2n+1] of the pair.
  wire lift_take = seq_lift_valid && !seq_lift_first && lift_in_open;
  wire lift_trig_d = lift_take && (!lift_in_odd || seq_lift_last);
  wire [COEF_W-1:0] lift_right_d = lift_in_odd ? lift_in_even_prev : seq_lift_data;
  wire [COEF_W-1:0] lift_centre_d = lift_in_odd ? seq_lift_data : lift_in_odd_prev;

  // Each sum is one bit wider than its operands, so no adder wraps. A floor
  // division by 2 or 4 is an arithmetic right shift of such a sum, taken as
  // the bit slice above the dropped fraction bits.
  /* verilator lint_off UNUSEDSIGNAL */
  // The fraction bits fall off in the floor divisions, and the top bits of the
  // H and L results only feed the bound checker: they are copies of the sign.
  wire [COEF_W:0] lift_psum_d = {lift_in_even_prev[COEF_W-1], lift_in_even_prev}
      + {lift_right_d[COEF_W-1], lift_right_d};
  wire [COEF_W:0] lift_hfull_d;
  wire [COEF_W+1:0] lift_usum_d;
  wire [COEF_W:0] lift_lfull_d;
  /* verilator lint_on UNUSEDSIGNAL */

  // -------------------------------------------------------------------------
  // Pipeline registers
  // -------------------------------------------------------------------------
  reg lift_valid_s0;
  reg [CTX_W-1:0] lift_ctx_s0;
  reg lift_first_pair_s0;
  reg [COEF_W-1:0] lift_phalf_s0;  // floor((x[2n] + x[2n+2]) / 2)
  reg [COEF_W-1:0] lift_odd_s0;  // x[2n+1]
  reg [COEF_W-1:0] lift_even_s0;  // x[2n]

  reg lift_valid_s1;
  reg [CTX_W-1:0] lift_ctx_s1;
  reg lift_first_pair_s1;
  reg [COEF_W-1:0] lift_h_s1;
  reg [COEF_W-1:0] lift_even_s1;

  reg lift_valid_s2;
  reg [CTX_W-1:0] lift_ctx_s2;
  reg [COEF_W-1:0] lift_uquarter_s2;  // floor((H[n-1] + H[n] + 2) / 4)
  reg [COEF_W-1:0] lift_h_s2;
  reg [COEF_W-1:0] lift_even_s2;

  // Cycle t+1: predict, H[n] = x[2n+1] - floor((x[2n] + x[2n+2]) / 2).
  assign lift_hfull_d = {lift_odd_s0[COEF_W-1], lift_odd_s0}
      - {lift_phalf_s0[COEF_W-1], lift_phalf_s0};

  // Cycle t+2: update sum. The first pair of a line mirrors H[-1] to H[0].
  // The previous H of a context is written by this same stage, so a pair
  // always sees the H of the pair before it, even on back-to-back cycles. The
  // constant folds into the one carry-propagate adder of the stage.
  wire [COEF_W-1:0] lift_hleft_d = lift_first_pair_s1 ? lift_h_s1 : lift_hprev_q[lift_ctx_s1];
  assign lift_usum_d = {{2{lift_hleft_d[COEF_W-1]}}, lift_hleft_d}
      + {{2{lift_h_s1[COEF_W-1]}}, lift_h_s1} + UPDATE_ROUND;

  // Cycle t+3: L[n] = x[2n] + floor((H[n-1] + H[n] + 2) / 4); the pair is
  // registered into the outputs and valid in cycle t+4.
  assign lift_lfull_d = {lift_even_s2[COEF_W-1], lift_even_s2}
      + {lift_uquarter_s2[COEF_W-1], lift_uquarter_s2};

  // -------------------------------------------------------------------------
  // Control state
  // -------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lift_open_q <= {CTX_COUNT{1'b0}};
      lift_odd_next_q <= {CTX_COUNT{1'b0}};
      lift_first_pair_q <= {CTX_COUNT{1'b0}};
    end else if (seq_lift_valid) begin
      if (seq_lift_first) begin
        lift_open_q[seq_lift_ctx] <= 1'b1;
        lift_odd_next_q[seq_lift_ctx] <= 1'b1;
        lift_first_pair_q[seq_lift_ctx] <= 1'b1;
      end else if (lift_in_open) begin
        lift_odd_next_q[seq_lift_ctx] <= !lift_in_odd;
        if (!lift_in_odd) begin
          lift_first_pair_q[seq_lift_ctx] <= 1'b0;
        end
        if (seq_lift_last) begin
          lift_open_q[seq_lift_ctx] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lift_valid_s0 <= 1'b0;
      lift_ctx_s0 <= {CTX_W{1'b0}};
      lift_first_pair_s0 <= 1'b0;
      lift_valid_s1 <= 1'b0;
      lift_ctx_s1 <= {CTX_W{1'b0}};
      lift_first_pair_s1 <= 1'b0;
      lift_valid_s2 <= 1'b0;
      lift_ctx_s2 <= {CTX_W{1'b0}};
      lift_valid <= 1'b0;
      lift_ctx <= {CTX_W{1'b0}};
    end else begin
      lift_valid_s0 <= lift_trig_d;
      lift_ctx_s0 <= seq_lift_ctx;
      lift_first_pair_s0 <= lift_first_pair_q[seq_lift_ctx];
      lift_valid_s1 <= lift_valid_s0;
      lift_ctx_s1 <= lift_ctx_s0;
      lift_first_pair_s1 <= lift_first_pair_s0;
      lift_valid_s2 <= lift_valid_s1;
      lift_ctx_s2 <= lift_ctx_s1;
      lift_valid <= lift_valid_s2;
      lift_ctx <= lift_ctx_s2;
    end
  end

  // -------------------------------------------------------------------------
  // Datapath (unreset: a context's state is written by its own line before
  // any pair of that line reads it, and outputs count only with lift_valid)
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (seq_lift_valid && (seq_lift_first || lift_in_open)) begin
      if (seq_lift_first || !lift_in_odd) begin
        lift_even_q[seq_lift_ctx] <= seq_lift_data;
      end else begin
        lift_odd_q[seq_lift_ctx] <= seq_lift_data;
      end
    end
    if (lift_valid_s1) begin
      lift_hprev_q[lift_ctx_s1] <= lift_h_s1;
    end
  end

  always @(posedge clk) begin
    lift_phalf_s0 <= lift_psum_d[COEF_W:1];
    lift_odd_s0 <= lift_centre_d;
    lift_even_s0 <= lift_in_even_prev;
    lift_h_s1 <= lift_hfull_d[COEF_W-1:0];
    lift_even_s1 <= lift_even_s0;
    lift_uquarter_s2 <= lift_usum_d[COEF_W+1:2];
    lift_h_s2 <= lift_h_s1;
    lift_even_s2 <= lift_even_s1;
    lift_lo <= lift_lfull_d[COEF_W-1:0];
    lift_hi <= lift_h_s2;
  end

endmodule
