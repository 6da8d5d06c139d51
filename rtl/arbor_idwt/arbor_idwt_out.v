// arbor_idwt output unit: the two pixels of each level-1 row-pass pair go
// through the inverse RCT (or bypass, or grayscale), the clamp to the PIX_W
// range and the inverse DC level shift into a flop FIFO of OUT_FIFO_DEPTH
// pixels; its head drives the pixel stream from an output register. Every
// pixel that leaves the FIFO returns one credit (iout_pop).

module arbor_idwt_out (
    clk,
    rst_n,
    iseq_pix_valid,
    iseq_pix_last,
    iseq_mark,
    iseq_desc_signed,
    iseq_desc_rct,
    iseq_desc_gray,
    ilift_even,
    ilift_odd,
    pix_valid,
    pix_ready,
    pix_data,
    pix_last,
    pix_abort,
    iout_pop,
    iout_clip,
    iout_tile_done,
    iout_abort_done
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  `include "arbor_idwt_defs.vh"

  // FIFO entry, most significant field first: {abort, last, pixel}.
  localparam integer ENTRY_W = PIX_BUS_W + 2;
  localparam integer ENTRY_LAST_BIT = PIX_BUS_W;
  localparam integer ENTRY_ABORT_BIT = PIX_BUS_W + 1;
  localparam integer FIFO_PTR_W = $clog2(OUT_FIFO_DEPTH);
  localparam integer PAIR_PIXELS = 2;
  // Lanes of a pixel: R (or Y in), G (or Cb in), B (or Cr in).
  localparam integer LANE_R = 0;
  localparam integer LANE_G = 1;
  localparam integer LANE_B = 2;
  // Bits above the PIX_W range in an RCT_W value, all copies of its sign
  // when the value fits.
  localparam integer HEAD_W = RCT_W - PIX_W + 1;
  localparam [PIX_W-1:0] PIX_POS = {1'b0, {(PIX_W - 1) {1'b1}}};
  localparam [PIX_W-1:0] PIX_NEG = {1'b1, {(PIX_W - 1) {1'b0}}};
  // Unsigned output adds 2^(PIX_W-1): the MSB inverted.
  localparam [PIX_W-1:0] LEVEL_SHIFT = {1'b1, {(PIX_W - 1) {1'b0}}};
  // Occupancy changes, two's complement of the count width.
  localparam [OUT_CREDIT_W-1:0] FILL_HOLD = 0;
  localparam [OUT_CREDIT_W-1:0] FILL_UP_ONE = 1;
  localparam [OUT_CREDIT_W-1:0] FILL_UP_TWO = 2;
  localparam [OUT_CREDIT_W-1:0] FILL_DOWN_ONE = {OUT_CREDIT_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire iseq_pix_valid;
  input wire iseq_pix_last;
  input wire iseq_mark;
  input wire iseq_desc_signed;
  input wire iseq_desc_rct;
  input wire iseq_desc_gray;
  input wire [COEF_BUS_W-1:0] ilift_even;
  input wire [COEF_BUS_W-1:0] ilift_odd;
  output reg pix_valid;
  input wire pix_ready;
  output reg [PIX_BUS_W-1:0] pix_data;
  output reg pix_last;
  output reg pix_abort;
  output reg iout_pop;
  output reg iout_clip;
  output reg iout_tile_done;
  output reg iout_abort_done;

  // ---------------------------------------------------------------------------
  // Pair control through s0 .. s2; the FIFO is written in s3. A marker takes
  // the same stages, so it stays behind every pair handed over before it.
  // ---------------------------------------------------------------------------
  reg iout_pair_s0;
  reg iout_pair_s1;
  reg iout_pair_s2;
  reg iout_final_s0;
  reg iout_final_s1;
  reg iout_final_s2;
  reg iout_mark_s0;
  reg iout_mark_s1;
  reg iout_mark_s2;
  // The mode travels with its pair: the next tile's descriptor may be
  // frozen while the last pair of a tile is still in s1 .. s3.
  reg iout_signed_s0;
  reg iout_signed_s1;
  reg iout_signed_s2;
  reg iout_rct_s0;
  reg iout_rct_s1;
  reg iout_gray_s0;
  reg iout_gray_s1;
  reg iout_gray_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iout_pair_s0 <= 1'b0;
      iout_pair_s1 <= 1'b0;
      iout_pair_s2 <= 1'b0;
      iout_final_s0 <= 1'b0;
      iout_final_s1 <= 1'b0;
      iout_final_s2 <= 1'b0;
      iout_mark_s0 <= 1'b0;
      iout_mark_s1 <= 1'b0;
      iout_mark_s2 <= 1'b0;
      iout_signed_s0 <= RST_SIGNED;
      iout_signed_s1 <= RST_SIGNED;
      iout_signed_s2 <= RST_SIGNED;
      iout_rct_s0 <= RST_RCT;
      iout_rct_s1 <= RST_RCT;
      iout_gray_s0 <= RST_GRAY;
      iout_gray_s1 <= RST_GRAY;
      iout_gray_s2 <= RST_GRAY;
    end else begin
      iout_pair_s0 <= iseq_pix_valid;
      iout_pair_s1 <= iout_pair_s0;
      iout_pair_s2 <= iout_pair_s1;
      iout_final_s0 <= iseq_pix_valid & iseq_pix_last;
      iout_final_s1 <= iout_final_s0;
      iout_final_s2 <= iout_final_s1;
      iout_mark_s0 <= iseq_mark;
      iout_mark_s1 <= iout_mark_s0;
      iout_mark_s2 <= iout_mark_s1;
      iout_signed_s0 <= iseq_desc_signed;
      iout_signed_s1 <= iout_signed_s0;
      iout_signed_s2 <= iout_signed_s1;
      iout_rct_s0 <= iseq_desc_rct;
      iout_rct_s1 <= iout_rct_s0;
      iout_gray_s0 <= iseq_desc_gray;
      iout_gray_s1 <= iout_gray_s0;
      iout_gray_s2 <= iout_gray_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Two pixel datapaths, the even pixel (x[2q]) and the odd one (x[2q+1]).
  // Unreset: the FIFO takes them only under the pair flags above.
  // ---------------------------------------------------------------------------
  wire [  PIX_BUS_W-1:0] iout_pix_d  [0:PAIR_PIXELS-1];
  wire [PAIR_PIXELS-1:0] iout_clip_d;

  genvar pixel;
  generate
    for (pixel = 0; pixel < PAIR_PIXELS; pixel = pixel + 1) begin : g_pixel
      wire [COEF_BUS_W-1:0] iout_in = (pixel == 0) ? ilift_even : ilift_odd;
      wire [COEF_W-1:0] iout_y_in = iout_in[LANE_R*COEF_W+:COEF_W];
      wire [COEF_W-1:0] iout_cb_in = iout_in[LANE_G*COEF_W+:COEF_W];
      wire [COEF_W-1:0] iout_cr_in = iout_in[LANE_B*COEF_W+:COEF_W];

      // s0: cbcr = Cb + Cr.
      reg [COEF_W-1:0] iout_y_s0;
      reg [COEF_W-1:0] iout_cb_s0;
      reg [COEF_W-1:0] iout_cr_s0;
      reg [COEF_W-2:0] iout_cbcr_q4_s0;  // floor((Cb + Cr) / 4)

      // s1: G = Y - floor((Cb + Cr) / 4), the shift a slice of the sum.
      /* verilator lint_off UNUSEDSIGNAL */
      // The two fraction bits of the sum drop out in the floor division.
      wire [COEF_W:0] iout_cbcr_d = {iout_cb_in[COEF_W-1], iout_cb_in}
          + {iout_cr_in[COEF_W-1], iout_cr_in};
      /* verilator lint_on UNUSEDSIGNAL */
      wire [COEF_W:0] iout_g_d = {iout_y_s0[COEF_W-1], iout_y_s0}
          - {{2{iout_cbcr_q4_s0[COEF_W-2]}}, iout_cbcr_q4_s0};
      reg [COEF_W:0] iout_g_s1;
      reg [COEF_W-1:0] iout_y_s1;
      reg [COEF_W-1:0] iout_cb_s1;
      reg [COEF_W-1:0] iout_cr_s1;

      // s2: R = Cr + G and B = Cb + G, or the lanes as they are (bypass),
      // or lane 0 alone (grayscale), all at RCT_W bits.
      wire [RCT_W-1:0] iout_g_wide = {iout_g_s1[COEF_W], iout_g_s1};
      wire [RCT_W-1:0] iout_r_rct = {{2{iout_cr_s1[COEF_W-1]}}, iout_cr_s1} + iout_g_wide;
      wire [RCT_W-1:0] iout_b_rct = {{2{iout_cb_s1[COEF_W-1]}}, iout_cb_s1} + iout_g_wide;
      wire [RCT_W-1:0] iout_lane0_wide = {{2{iout_y_s1[COEF_W-1]}}, iout_y_s1};
      wire [RCT_W-1:0] iout_lane1_wide = {{2{iout_cb_s1[COEF_W-1]}}, iout_cb_s1};
      wire [RCT_W-1:0] iout_lane2_wide = {{2{iout_cr_s1[COEF_W-1]}}, iout_cr_s1};
      reg [RCT_W-1:0] iout_r_s2;
      reg [RCT_W-1:0] iout_g_s2;
      reg [RCT_W-1:0] iout_b_s2;

      always @(posedge clk) begin
        iout_y_s0 <= iout_y_in;
        iout_cb_s0 <= iout_cb_in;
        iout_cr_s0 <= iout_cr_in;
        iout_cbcr_q4_s0 <= iout_cbcr_d[COEF_W:2];
        iout_g_s1 <= iout_g_d;
        iout_y_s1 <= iout_y_s0;
        iout_cb_s1 <= iout_cb_s0;
        iout_cr_s1 <= iout_cr_s0;
        if (iout_rct_s1) begin
          iout_r_s2 <= iout_r_rct;
          iout_g_s2 <= iout_g_wide;
          iout_b_s2 <= iout_b_rct;
        end else if (iout_gray_s1) begin
          iout_r_s2 <= iout_lane0_wide;
          iout_g_s2 <= {RCT_W{1'b0}};
          iout_b_s2 <= {RCT_W{1'b0}};
        end else begin
          iout_r_s2 <= iout_lane0_wide;
          iout_g_s2 <= iout_lane1_wide;
          iout_b_s2 <= iout_lane2_wide;
        end
      end

      // s3: clamp each lane (a test of the bits above the range, then a
      // mux), level shift for unsigned output, into the FIFO. Lanes 1 and 2
      // of a grayscale pixel are zero and never clamped.
      wire [RCT_W-1:0] iout_rgb_s2[0:LANES-1];
      assign iout_rgb_s2[LANE_R] = iout_r_s2;
      assign iout_rgb_s2[LANE_G] = iout_g_s2;
      assign iout_rgb_s2[LANE_B] = iout_b_s2;
      wire [LANES-1:0] iout_lane_clip;

      genvar lane;
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        wire [RCT_W-1:0] iout_value = iout_rgb_s2[lane];
        wire [HEAD_W-1:0] iout_head = iout_value[RCT_W-1:PIX_W-1];
        wire iout_fits = (iout_head == {HEAD_W{1'b0}}) | (iout_head == {HEAD_W{1'b1}});
        wire [PIX_W-1:0] iout_clamped = iout_fits ? iout_value[PIX_W-1:0]
            : iout_value[RCT_W-1] ? PIX_NEG : PIX_POS;
        wire iout_zero_lane = iout_gray_s2 & (lane != LANE_R);
        assign iout_pix_d[pixel][lane*PIX_W+:PIX_W] = iout_zero_lane ? {PIX_W{1'b0}}
            : iout_signed_s2 ? iout_clamped : (iout_clamped ^ LEVEL_SHIFT);
        assign iout_lane_clip[lane] = ~iout_fits & ~iout_zero_lane;
      end

      assign iout_clip_d[pixel] = |iout_lane_clip;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // FIFO: up to two writes per clock (the even pixel or the marker first, at
  // the write pointer; the odd pixel after it) and one read into the output
  // register. Credits keep the occupancy at or below OUT_FIFO_DEPTH.
  // ---------------------------------------------------------------------------
  wire [ENTRY_W-1:0] iout_first_entry = iout_mark_s2 ? {1'b1, 1'b1, {PIX_BUS_W{1'b0}}}
      : {1'b0, 1'b0, iout_pix_d[0]};
  wire [ENTRY_W-1:0] iout_second_entry = {1'b0, iout_final_s2, iout_pix_d[1]};
  wire iout_first_wr = iout_pair_s2 | iout_mark_s2;
  wire iout_second_wr = iout_pair_s2;

  reg [ENTRY_W-1:0] iout_fifo_q[0:OUT_FIFO_DEPTH-1];
  reg [FIFO_PTR_W-1:0] iout_wr_ptr_q;
  reg [FIFO_PTR_W-1:0] iout_rd_ptr_q;
  reg [OUT_CREDIT_W-1:0] iout_fill_q;

  wire [FIFO_PTR_W-1:0] iout_wr_next_ptr = iout_wr_ptr_q + 1'b1;
  wire iout_fifo_nonempty = (iout_fill_q != {OUT_CREDIT_W{1'b0}});
  // The output register takes the head when it is empty or its pixel
  // transfers now, so the stream runs without bubbles.
  wire iout_fifo_rd = iout_fifo_nonempty & (~pix_valid | pix_ready);
  wire iout_transfer = pix_valid & pix_ready;
  wire [FIFO_PTR_W-1:0] iout_wr_step = {{(FIFO_PTR_W - 1) {1'b0}}, iout_first_wr}
      + {{(FIFO_PTR_W - 1) {1'b0}}, iout_second_wr};
  // Fill change: the entries written less the one read, from -1 to +2.
  wire [OUT_CREDIT_W-1:0] iout_fill_step = (iout_second_wr && !iout_fifo_rd) ? FILL_UP_TWO
      : (iout_first_wr != iout_fifo_rd) ? (iout_first_wr ? FILL_UP_ONE : FILL_DOWN_ONE)
      : iout_second_wr ? FILL_UP_ONE : FILL_HOLD;

  always @(posedge clk) begin
    if (iout_first_wr) begin
      iout_fifo_q[iout_wr_ptr_q] <= iout_first_entry;
    end
    if (iout_second_wr) begin
      iout_fifo_q[iout_wr_next_ptr] <= iout_second_entry;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iout_wr_ptr_q <= {FIFO_PTR_W{1'b0}};
      iout_rd_ptr_q <= {FIFO_PTR_W{1'b0}};
      iout_fill_q   <= {OUT_CREDIT_W{1'b0}};
    end else begin
      iout_wr_ptr_q <= iout_wr_ptr_q + iout_wr_step;
      iout_rd_ptr_q <= iout_rd_ptr_q + {{(FIFO_PTR_W - 1) {1'b0}}, iout_fifo_rd};
      iout_fill_q   <= iout_fill_q + iout_fill_step;
    end
  end

  // ---------------------------------------------------------------------------
  // Output register and registered events
  // ---------------------------------------------------------------------------
  wire [ENTRY_W-1:0] iout_head_entry = iout_fifo_q[iout_rd_ptr_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pix_valid <= 1'b0;
      pix_last <= 1'b0;
      pix_abort <= 1'b0;
      iout_pop <= 1'b0;
      iout_clip <= 1'b0;
      iout_tile_done <= 1'b0;
      iout_abort_done <= 1'b0;
    end else begin
      pix_valid <= iout_fifo_nonempty | (pix_valid & ~pix_ready);
      if (iout_fifo_rd) begin
        pix_last  <= iout_head_entry[ENTRY_LAST_BIT];
        pix_abort <= iout_head_entry[ENTRY_ABORT_BIT];
      end
      iout_pop <= iout_fifo_rd;
      iout_clip <= iout_pair_s2 & (|iout_clip_d);
      iout_tile_done <= iout_transfer & pix_last & ~pix_abort;
      iout_abort_done <= iout_transfer & pix_abort;
    end
  end

  // Pixel data is payload, seen only with pix_valid: no reset.
  always @(posedge clk) begin
    if (iout_fifo_rd) begin
      pix_data <= iout_head_entry[PIX_BUS_W-1:0];
    end
  end

endmodule
