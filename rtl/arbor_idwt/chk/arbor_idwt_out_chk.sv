// arbor_idwt output unit checker: FIFO never overfilled or read empty; the
// inverse RCT keeps every bit of its sums; every pixel and marker leaves in
// order with the value computed here from the pair handed over (reference
// queue); markers well formed; the valid/ready rule on the pixel stream;
// pop, clip and done pulses one for one with their events.
module arbor_idwt_out_chk (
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
    iout_abort_done,
    iout_fill_q,
    iout_first_wr,
    iout_second_wr,
    iout_fifo_rd,
    iout_wr_ptr_q,
    iout_rd_ptr_q,
    iout_pair_s1,
    iout_pair_s2,
    iout_rct_s1,
    chk_y_s0,
    chk_cb_s0,
    chk_cr_s0,
    chk_g_s1,
    chk_cb_s1,
    chk_cr_s1,
    chk_r_s2,
    chk_g_s2,
    chk_b_s2
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  `include "arbor_idwt_defs.vh"

  localparam int FIFO_PTR_W = $clog2(OUT_FIFO_DEPTH);
  localparam int ENTRY_W = PIX_BUS_W + 2;
  localparam int PAIR_PIXELS = 2;

  input logic clk;
  // disable iff samples the asynchronous reset on the clock, as a checker
  // should; Verilator reports that as mixed synchronous and async use.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic iseq_pix_valid;
  input logic iseq_pix_last;
  input logic iseq_mark;
  input logic iseq_desc_signed;
  input logic iseq_desc_rct;
  input logic iseq_desc_gray;
  input logic [COEF_BUS_W-1:0] ilift_even;
  input logic [COEF_BUS_W-1:0] ilift_odd;
  input logic pix_valid;
  input logic pix_ready;
  input logic [PIX_BUS_W-1:0] pix_data;
  input logic pix_last;
  input logic pix_abort;
  input logic iout_pop;
  input logic iout_clip;
  input logic iout_tile_done;
  input logic iout_abort_done;
  input logic [OUT_CREDIT_W-1:0] iout_fill_q;
  input logic iout_first_wr;
  input logic iout_second_wr;
  input logic iout_fifo_rd;
  input logic [FIFO_PTR_W-1:0] iout_wr_ptr_q;
  input logic [FIFO_PTR_W-1:0] iout_rd_ptr_q;
  input logic iout_pair_s1;
  input logic iout_pair_s2;
  input logic iout_rct_s1;
  // Per pixel p of the pair, at [p*W +: W]: the RCT stage registers.
  input logic [PAIR_PIXELS*COEF_W-1:0] chk_y_s0;
  input logic [PAIR_PIXELS*COEF_W-1:0] chk_cb_s0;
  input logic [PAIR_PIXELS*COEF_W-1:0] chk_cr_s0;
  input logic [PAIR_PIXELS*(COEF_W+1)-1:0] chk_g_s1;
  input logic [PAIR_PIXELS*COEF_W-1:0] chk_cb_s1;
  input logic [PAIR_PIXELS*COEF_W-1:0] chk_cr_s1;
  input logic [PAIR_PIXELS*RCT_W-1:0] chk_r_s2;
  input logic [PAIR_PIXELS*RCT_W-1:0] chk_g_s2;
  input logic [PAIR_PIXELS*RCT_W-1:0] chk_b_s2;

  localparam int PIX_HI = (1 << (PIX_W - 1)) - 1;
  localparam int PIX_LO = -(1 << (PIX_W - 1));

  function automatic int lane_of(input logic [COEF_BUS_W-1:0] bus, input int lane);
    lane_of = int'($signed(bus[lane*COEF_W+:COEF_W]));
  endfunction

  // The specification's output path for one pixel, in integers: the
  // pixel word and whether a lane was clamped.
  function automatic logic [PIX_BUS_W:0] expect_pixel(
      input logic [COEF_BUS_W-1:0] bus, input logic signed_out, input logic rct, input logic gray);
    int value[LANES];
    int clamped;
    logic clip;
    logic [PIX_BUS_W-1:0] word;
    value[0] = lane_of(bus, 0);
    value[1] = lane_of(bus, 1);
    value[2] = lane_of(bus, 2);
    if (rct) begin
      value[1] = lane_of(bus, 0) - ((lane_of(bus, 1) + lane_of(bus, 2)) >>> 2);
      value[0] = lane_of(bus, 2) + value[1];
      value[2] = lane_of(bus, 1) + value[1];
    end
    clip = 1'b0;
    word = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (!(gray && lane != 0)) begin
        clamped = (value[lane] > PIX_HI) ? PIX_HI : (value[lane] < PIX_LO) ? PIX_LO : value[lane];
        clip |= (clamped != value[lane]);
        if (!signed_out) clamped += (1 << (PIX_W - 1));
        word[lane*PIX_W+:PIX_W] = PIX_W'(clamped);
      end
    end
    expect_pixel = {clip, word};
  endfunction

  /* verilator lint_off SYNCASYNCNET */
  // ---------------------------------------------------------------------------
  // FIFO
  // ---------------------------------------------------------------------------
  wire [1:0] chk_writes = 2'(iout_first_wr) + 2'(iout_second_wr);

  out_fifo_not_overfilled :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(iout_fill_q) + int'(chk_writes) <= OUT_FIFO_DEPTH)
  else $error("out: FIFO written beyond OUT_FIFO_DEPTH (%0d held)", iout_fill_q);

  out_fifo_read_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) iout_fifo_rd |-> iout_fill_q != 0)
  else $error("out: FIFO read while empty");

  out_fifo_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      FIFO_PTR_W'(iout_wr_ptr_q - iout_rd_ptr_q) == FIFO_PTR_W'(iout_fill_q))
  else $error("out: FIFO pointers disagree with the fill count");

  out_marker_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(iseq_mark && iseq_pix_valid))
  else $error("out: marker in the cycle of a pair");

  // ---------------------------------------------------------------------------
  // Inverse RCT sums at full width
  // ---------------------------------------------------------------------------
  genvar pixel;
  generate
    for (pixel = 0; pixel < PAIR_PIXELS; pixel = pixel + 1) begin : g_pixel
      // Full-width values of each stage's operands, registered so that they
      // meet the stage's result in the next cycle.
      int   g_full_q;
      int   r_full_q;
      int   b_full_q;
      int   g_kept_q;
      logic rct_q;
      always_ff @(posedge clk) begin
        g_full_q <= int'($signed(
            chk_y_s0[pixel*COEF_W+:COEF_W]
        )) - ((int'($signed(
            chk_cb_s0[pixel*COEF_W+:COEF_W]
        )) + int'($signed(
            chk_cr_s0[pixel*COEF_W+:COEF_W]
        ))) >>> 2);
        g_kept_q <= int'($signed(chk_g_s1[pixel*(COEF_W+1)+:COEF_W+1]));
        r_full_q <= int'($signed(
            chk_cr_s1[pixel*COEF_W+:COEF_W]
        )) + int'($signed(
            chk_g_s1[pixel*(COEF_W+1)+:COEF_W+1]
        ));
        b_full_q <= int'($signed(
            chk_cb_s1[pixel*COEF_W+:COEF_W]
        )) + int'($signed(
            chk_g_s1[pixel*(COEF_W+1)+:COEF_W+1]
        ));
        rct_q <= iout_rct_s1;
      end

      out_rct_g_exact :
      assert property (@(posedge clk) disable iff (!rst_n) iout_pair_s1 |-> int'($signed(
          chk_g_s1[pixel*(COEF_W+1)+:COEF_W+1]
      )) == g_full_q)
      else
        $error(
            "out: G of pixel %0d truncated: %0d, %0d expected",
            pixel,
            $signed(
                chk_g_s1[pixel*(COEF_W+1)+:COEF_W+1]
            ),
            g_full_q
        );

      out_rct_rb_exact :
      assert property (@(posedge clk) disable iff (!rst_n) iout_pair_s2 && rct_q |-> (int'($signed(
          chk_r_s2[pixel*RCT_W+:RCT_W]
      )) == r_full_q) && (int'($signed(
          chk_b_s2[pixel*RCT_W+:RCT_W]
      )) == b_full_q) && (int'($signed(
          chk_g_s2[pixel*RCT_W+:RCT_W]
      )) == g_kept_q))
      else $error("out: R, G or B of pixel %0d truncated", pixel);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Reference queue of {abort, last, pixel}, filled from the unit's inputs
  // ---------------------------------------------------------------------------
  localparam int REF_DEPTH = 2 * OUT_FIFO_DEPTH;
  localparam int REF_PTR_W = $clog2(REF_DEPTH);

  wire [PIX_BUS_W:0] ref_even = expect_pixel(
      ilift_even, iseq_desc_signed, iseq_desc_rct, iseq_desc_gray
  );
  wire [PIX_BUS_W:0] ref_odd = expect_pixel(
      ilift_odd, iseq_desc_signed, iseq_desc_rct, iseq_desc_gray
  );
  wire ref_clip = iseq_pix_valid && (ref_even[PIX_BUS_W] || ref_odd[PIX_BUS_W]);

  logic [ENTRY_W-1:0] ref_queue[REF_DEPTH];
  logic [REF_PTR_W-1:0] ref_wr_q;
  logic [REF_PTR_W-1:0] ref_rd_q;
  int ref_count_q;
  wire pix_transfer = pix_valid && pix_ready;
  wire [1:0] ref_pushes = iseq_pix_valid ? 2'd2 : iseq_mark ? 2'd1 : 2'd0;

  always_ff @(posedge clk) begin
    if (iseq_pix_valid) begin
      ref_queue[ref_wr_q] <= {2'b00, ref_even[PIX_BUS_W-1:0]};
      ref_queue[REF_PTR_W'(ref_wr_q+1'b1)] <= {1'b0, iseq_pix_last, ref_odd[PIX_BUS_W-1:0]};
    end else if (iseq_mark) begin
      ref_queue[ref_wr_q] <= {2'b11, {PIX_BUS_W{1'b0}}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_wr_q <= '0;
      ref_rd_q <= '0;
      ref_count_q <= 0;
    end else begin
      ref_wr_q <= ref_wr_q + REF_PTR_W'(ref_pushes);
      ref_rd_q <= ref_rd_q + REF_PTR_W'(pix_transfer);
      ref_count_q <= ref_count_q + int'(ref_pushes) - int'(pix_transfer);
    end
  end

  out_reference_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) ref_count_q <= REF_DEPTH)
  else $error("out: more than %0d pixels inside the unit", REF_DEPTH);

  out_pixel_matches_reference :
  assert property (@(posedge clk) disable iff (!rst_n)
      pix_valid |-> (ref_count_q != 0) && ({pix_abort, pix_last, pix_data} == ref_queue[ref_rd_q]))
  else
    $error(
        "out: pixel %h (last %0b abort %0b) offered, %h expected",
        pix_data,
        pix_last,
        pix_abort,
        ref_queue[ref_rd_q]
    );

  // A pixel handed over more than OUT_LAT cycles ago is in the FIFO or the
  // output register, so one must be on offer (none held back). Element a
  // of the history holds the pushes of a + 1 cycles ago.
  logic [1:0] ref_pushes_q[OUT_LAT];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int age = 0; age < OUT_LAT; age++) ref_pushes_q[age] <= '0;
    end else begin
      ref_pushes_q[0] <= ref_pushes;
      for (int age = 1; age < OUT_LAT; age++) ref_pushes_q[age] <= ref_pushes_q[age-1];
    end
  end
  int ref_young;
  always_comb begin
    ref_young = 0;
    for (int age = 0; age < OUT_LAT; age++) ref_young += int'(ref_pushes_q[age]);
  end

  out_no_pixel_held_back :
  assert property (@(posedge clk) disable iff (!rst_n) (ref_count_q > ref_young) |-> pix_valid)
  else $error("out: %0d pixels inside the unit, none offered", ref_count_q);

  out_abort_format :
  assert property (@(posedge clk) disable iff (!rst_n)
      pix_valid && pix_abort |-> pix_last && (pix_data == '0))
  else $error("out: pixel abort marker without pix_last or with data");

  arbor_hs_chk #(
      .PAYLOAD_W(PIX_BUS_W + 2)
  ) u_pix_hs_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(pix_valid),
      .ready(pix_ready),
      .payload({pix_abort, pix_last, pix_data})
  );

  // ---------------------------------------------------------------------------
  // Event pulses
  // ---------------------------------------------------------------------------
  out_pop_per_fifo_read :
  assert property (@(posedge clk) disable iff (!rst_n) iout_pop == $past(iout_fifo_rd))
  else $error("out: iout_pop is not one pulse per pixel leaving the FIFO");

  // The clamp history is cleared by reset, as the unit's pipeline is: a pair
  // handed over before a reset never reports CLIP after it.
  logic [OUT_LAT-1:0] ref_clip_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_clip_q <= '0;
    end else begin
      ref_clip_q <= {ref_clip_q[OUT_LAT-2:0], ref_clip};
    end
  end

  out_clip_on_clamp :
  assert property (@(posedge clk) disable iff (!rst_n) iout_clip == ref_clip_q[OUT_LAT-1])
  else $error("out: iout_clip %0b disagrees with the clamp of the pair OUT_LAT before", iout_clip);

  out_tile_done_on_final :
  assert property (@(posedge clk) disable iff (!rst_n) iout_tile_done == $past(
      pix_transfer && pix_last && !pix_abort
  ))
  else $error("out: iout_tile_done does not match a final pixel's transfer");

  out_abort_done_on_marker :
  assert property (@(posedge clk) disable iff (!rst_n) iout_abort_done == $past(
      pix_transfer && pix_abort
  ))
  else $error("out: iout_abort_done does not match a marker's transfer");
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind arbor_idwt_out arbor_idwt_out_chk #(
    .PIX_W(PIX_W),
    .MAX_TILE(MAX_TILE),
    .LEVELS_MAX(LEVELS_MAX)
) u_out_chk (
    .clk(clk),
    .rst_n(rst_n),
    .iseq_pix_valid(iseq_pix_valid),
    .iseq_pix_last(iseq_pix_last),
    .iseq_mark(iseq_mark),
    .iseq_desc_signed(iseq_desc_signed),
    .iseq_desc_rct(iseq_desc_rct),
    .iseq_desc_gray(iseq_desc_gray),
    .ilift_even(ilift_even),
    .ilift_odd(ilift_odd),
    .pix_valid(pix_valid),
    .pix_ready(pix_ready),
    .pix_data(pix_data),
    .pix_last(pix_last),
    .pix_abort(pix_abort),
    .iout_pop(iout_pop),
    .iout_clip(iout_clip),
    .iout_tile_done(iout_tile_done),
    .iout_abort_done(iout_abort_done),
    .iout_fill_q(iout_fill_q),
    .iout_first_wr(iout_first_wr),
    .iout_second_wr(iout_second_wr),
    .iout_fifo_rd(iout_fifo_rd),
    .iout_wr_ptr_q(iout_wr_ptr_q),
    .iout_rd_ptr_q(iout_rd_ptr_q),
    .iout_pair_s1(iout_pair_s1),
    .iout_pair_s2(iout_pair_s2),
    .iout_rct_s1(iout_rct_s1),
    .chk_y_s0({g_pixel[1].iout_y_s0, g_pixel[0].iout_y_s0}),
    .chk_cb_s0({g_pixel[1].iout_cb_s0, g_pixel[0].iout_cb_s0}),
    .chk_cr_s0({g_pixel[1].iout_cr_s0, g_pixel[0].iout_cr_s0}),
    .chk_g_s1({g_pixel[1].iout_g_s1, g_pixel[0].iout_g_s1}),
    .chk_cb_s1({g_pixel[1].iout_cb_s1, g_pixel[0].iout_cb_s1}),
    .chk_cr_s1({g_pixel[1].iout_cr_s1, g_pixel[0].iout_cr_s1}),
    .chk_r_s2({g_pixel[1].iout_r_s2, g_pixel[0].iout_r_s2}),
    .chk_g_s2({g_pixel[1].iout_g_s2, g_pixel[0].iout_g_s2}),
    .chk_b_s2({g_pixel[1].iout_b_s2, g_pixel[0].iout_b_s2})
);
