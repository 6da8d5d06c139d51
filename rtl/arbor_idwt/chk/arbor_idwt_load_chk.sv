// arbor_idwt load checker: the coefficient handshake (the source's duty),
// coef_ready against the tile's end beat, one end event per started tile with
// one cause per error, bank writes only for accepted beats at the place the
// specification's layout formula gives (recomputed here), bitmap read data
// used only after a read, and a clear of rows 0 .. H-1 before ild_clr_busy falls.

module arbor_idwt_load_chk (
    clk,
    rst_n,
    coef_valid,
    coef_data,
    coef_lanes,
    coef_level,
    coef_band,
    coef_row,
    coef_col,
    coef_last,
    coef_abort,
    coef_ready,
    iseq_ld_start,
    iseq_desc_log2w,
    iseq_desc_log2h,
    iseq_desc_gray,
    ild_done,
    ild_err,
    ild_dup_err,
    ild_tag_err,
    ild_lane_err,
    ild_short_err,
    ild_long_err,
    ild_mark_err,
    ild_abort_taken,
    ild_discard_done,
    ild_clr_busy,
    ild_mem_ce,
    ild_mem_we,
    ild_mem_addr,
    ild_mem_wdata,
    ild_rf_ren,
    ild_rf_wen,
    ild_rf_waddr,
    ild_rf_wdata,
    ild_rf_wmask,
    ild_rf_capture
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
  input logic coef_valid;
  input logic [COEF_BUS_W-1:0] coef_data;
  input logic [LANES-1:0] coef_lanes;
  input logic [LEVEL_W-1:0] coef_level;
  input logic [1:0] coef_band;
  input logic [POS_W-1:0] coef_row;
  input logic [POS_W-1:0] coef_col;
  input logic coef_last;
  input logic coef_abort;
  input logic coef_ready;
  input logic iseq_ld_start;
  input logic [LOG2W_W-1:0] iseq_desc_log2w;
  input logic [LOG2W_W-1:0] iseq_desc_log2h;
  input logic iseq_desc_gray;
  input logic ild_done;
  input logic ild_err;
  input logic ild_dup_err;
  input logic ild_tag_err;
  input logic ild_lane_err;
  input logic ild_short_err;
  input logic ild_long_err;
  input logic ild_mark_err;
  input logic ild_abort_taken;
  input logic ild_discard_done;
  input logic ild_clr_busy;
  input logic [BANKS-1:0] ild_mem_ce;
  input logic [BANKS-1:0] ild_mem_we;
  input logic [BANKS*BANK_ADDR_W-1:0] ild_mem_addr;
  input logic [BANKS*COEF_BUS_W-1:0] ild_mem_wdata;
  input logic ild_rf_ren;
  input logic ild_rf_wen;
  input logic [RF_ADDR_W-1:0] ild_rf_waddr;
  input logic [RF_DATA_W-1:0] ild_rf_wdata;
  input logic [RF_DATA_W-1:0] ild_rf_wmask;
  // The unit registers bitmap read data in this cycle (its s2 valid).
  input logic ild_rf_capture;

  localparam int BEAT_TAG_W = LANES + LEVEL_W + 2 + 2 * POS_W + 2;

  // The source's side of the coefficient stream.
  arbor_hs_chk #(
      .PAYLOAD_W(COEF_BUS_W + BEAT_TAG_W)
  ) u_coef_hs_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(coef_valid),
      .ready(coef_ready),
      .payload({
        coef_data, coef_lanes, coef_level, coef_band, coef_row, coef_col, coef_last, coef_abort
      })
  );

  wire chk_accept = coef_valid && coef_ready;
  wire chk_end_beat = chk_accept && (coef_last || coef_abort);
  wire [2:0] chk_ends = {ild_done, ild_err, ild_abort_taken};
  wire [5:0] chk_causes = {
    ild_dup_err, ild_tag_err, ild_lane_err, ild_short_err, ild_long_err, ild_mark_err
  };

  // ---------------------------------------------------------------------------
  // Tile bookkeeping from the ports alone
  // ---------------------------------------------------------------------------
  logic chk_open_q;  // from iseq_ld_start to the tile's end event
  logic chk_ended_q;  // the end event has pulsed, the end beat not yet seen
  logic chk_end_in_q;  // the tile's end beat has been accepted
  logic chk_ready_q;
  logic [LOG2W_W-1:0] chk_log2w_q;
  logic [LOG2W_W-1:0] chk_log2h_q;
  logic chk_gray_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_open_q   <= 1'b0;
      chk_ended_q  <= 1'b0;
      chk_end_in_q <= 1'b0;
      chk_ready_q  <= 1'b0;
      chk_log2w_q  <= LOG2_TILE[LOG2W_W-1:0];
      chk_log2h_q  <= LOG2_TILE[LOG2W_W-1:0];
      chk_gray_q   <= 1'b0;
    end else begin
      chk_ready_q <= coef_ready;
      if (iseq_ld_start) begin
        chk_open_q   <= 1'b1;
        chk_end_in_q <= 1'b0;
        chk_log2w_q  <= iseq_desc_log2w;
        chk_log2h_q  <= iseq_desc_log2h;
        chk_gray_q   <= iseq_desc_gray;
      end else begin
        if (|chk_ends) chk_open_q <= 1'b0;
        if (chk_end_beat) chk_end_in_q <= 1'b1;
      end
      if ((ild_err || ild_abort_taken) && !ild_discard_done) begin
        chk_ended_q <= 1'b1;
      end else if (ild_discard_done) begin
        chk_ended_q <= 1'b0;
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */

  a_ready_low_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) chk_end_beat |=> !coef_ready)
  else $error("load: coef_ready still high after an end beat was accepted");

  a_ready_rises_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) coef_ready && !chk_ready_q |-> $past(
      iseq_ld_start
  ))
  else $error("load: coef_ready rose without iseq_ld_start");

  a_ready_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) iseq_ld_start |=> coef_ready)
  else $error("load: coef_ready low in the cycle after iseq_ld_start");

  a_start_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      iseq_ld_start |-> !chk_open_q && !chk_ended_q && !ild_clr_busy && !coef_ready)
  else $error("load: iseq_ld_start with a tile, a discard or the bitmap clear in progress");

  a_one_end_event :
  assert property (@(posedge clk) disable iff (!rst_n) |chk_ends |-> $onehot(
      chk_ends
  ) && chk_open_q)
  else $error("load: end event %b without an open tile, or several at once", chk_ends);

  a_one_cause :
  assert property (@(posedge clk) disable iff (!rst_n) ild_err ? $onehot(
      chk_causes
  ) : (chk_causes == '0))
  else $error("load: causes %b with ild_err %b", chk_causes, ild_err);

  // ild_discard_done closes a discard, at the earliest with the failure.
  a_discard_done_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      ild_discard_done |-> (chk_ended_q || ild_err || ild_abort_taken) && chk_end_in_q)
  else $error("load: ild_discard_done outside a discard or before the end beat");

  a_discard_done_due :
  assert property (@(posedge clk) disable iff (!rst_n) chk_ended_q && $past(
      chk_end_beat
  ) |-> ild_discard_done)
  else $error("load: the discarded tile's end beat was not followed by ild_discard_done");

  // ---------------------------------------------------------------------------
  // Bank writes: each one is the beat accepted LOAD_LAT edges before, at the
  // bank and word of the specification's layout, with its lanes
  // ---------------------------------------------------------------------------
  function automatic logic [ROW_W-1:0] phys_index(input logic [POS_W-1:0] pos, input logic high,
                                                  input logic [LEVEL_W-1:0] level);
    // Only the low bits matter: a legal tag lies inside the tile.
    return ROW_W'(((2 * int'(pos)) + int'(high)) * (1 << (int'(level) - 1)));
  endfunction

  logic [LOAD_LAT-1:0] chk_beat_valid_q;
  logic [ROW_W-1:0] chk_beat_row_q[LOAD_LAT];
  logic [COL_W-1:0] chk_beat_col_q[LOAD_LAT];
  logic [COEF_BUS_W-1:0] chk_beat_data_q[LOAD_LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_beat_valid_q <= '0;
    end else begin
      chk_beat_valid_q <= {chk_beat_valid_q[LOAD_LAT-2:0], chk_accept && !coef_abort};
    end
  end

  always_ff @(posedge clk) begin
    chk_beat_row_q[0]  <= phys_index(coef_row, coef_band[1], coef_level);
    chk_beat_col_q[0]  <= phys_index(coef_col, coef_band[0], coef_level);
    chk_beat_data_q[0] <= coef_data;
    for (int stage = 1; stage < LOAD_LAT; stage++) begin
      chk_beat_row_q[stage]  <= chk_beat_row_q[stage-1];
      chk_beat_col_q[stage]  <= chk_beat_col_q[stage-1];
      chk_beat_data_q[stage] <= chk_beat_data_q[stage-1];
    end
  end

  wire [ROW_W-1:0] chk_wr_row = chk_beat_row_q[LOAD_LAT-1];
  wire [COL_W-1:0] chk_wr_col = chk_beat_col_q[LOAD_LAT-1];
  wire chk_wr_bank = ^chk_wr_col;
  wire [BANK_ADDR_W-1:0] chk_wr_word = BANK_ADDR_W'(int'(chk_wr_row) * (MAX_TILE / 2) + int'(chk_wr_col) / 2);
  wire [COEF_BUS_W-1:0] chk_wr_lanes = chk_gray_q ?
      {{(2 * COEF_W) {1'b0}}, chk_beat_data_q[LOAD_LAT-1][COEF_W-1:0]} :
      chk_beat_data_q[LOAD_LAT-1];

  a_writes_only :
  assert property (@(posedge clk) disable iff (!rst_n) ild_mem_ce == ild_mem_we)
  else
    $error(
        "load: bank read, or write enable without chip enable (ce %b we %b)", ild_mem_ce, ild_mem_we
    );

  a_write_is_a_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      |ild_mem_ce |-> chk_beat_valid_q[LOAD_LAT-1] && chk_open_q && !(|chk_ends))
  else
    $error(
        "load: bank write without a beat accepted %0d edges before, or outside the tile", LOAD_LAT
    );

  a_write_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      |ild_mem_ce |-> ild_mem_ce == (chk_wr_bank ? 2'b10 : 2'b01))
  else
    $error(
        "load: write to banks %b, the beat's column %0d is in bank %0d",
        ild_mem_ce,
        chk_wr_col,
        chk_wr_bank
    );

  a_write_place :
  assert property (@(posedge clk) disable iff (!rst_n) |ild_mem_ce |->
      ild_mem_addr[chk_wr_bank*BANK_ADDR_W+:BANK_ADDR_W] == chk_wr_word
      && ild_mem_wdata[chk_wr_bank*COEF_BUS_W+:COEF_BUS_W] == chk_wr_lanes)
  else
    $error(
        "load: write of position (%0d, %0d) at the wrong word or with the wrong data",
        chk_wr_row,
        chk_wr_col
    );

  a_write_inside_tile :
  assert property (@(posedge clk) disable iff (!rst_n)
      |ild_mem_ce |-> (chk_wr_row >> chk_log2h_q) == 0 && (chk_wr_col >> chk_log2w_q) == 0)
  else $error("load: write of position (%0d, %0d) outside the tile", chk_wr_row, chk_wr_col);

  // ---------------------------------------------------------------------------
  // Bitmap: reads only in a tile, data taken only after a read; sets mirror
  // bank writes; the clear covers rows 0 .. H-1 before ild_clr_busy falls
  // ---------------------------------------------------------------------------
  wire chk_rf_set = ild_rf_wen && (ild_rf_wdata == '1);
  wire chk_rf_clear = ild_rf_wen && (ild_rf_wdata == '0) && (ild_rf_wmask == '1);

  a_rf_capture_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) ild_rf_capture |-> $past(ild_rf_ren))
  else $error("load: bitmap read data taken without a read in the previous cycle");

  a_rf_read_in_tile :
  assert property (@(posedge clk) disable iff (!rst_n) ild_rf_ren |-> chk_open_q)
  else $error("load: bitmap read outside a tile");

  a_rf_write_kind :
  assert property (@(posedge clk) disable iff (!rst_n) ild_rf_wen |-> chk_rf_set || chk_rf_clear)
  else $error("load: bitmap write neither a set nor a full clear");

  a_rf_set_is_write :
  assert property (@(posedge clk) disable iff (!rst_n) chk_rf_set == (|ild_mem_ce))
  else $error("load: bitmap set and bank write out of step");

  a_rf_set_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_rf_set |-> ild_rf_waddr == chk_wr_row && ild_rf_wmask == (RF_DATA_W'(1) << chk_wr_col))
  else
    $error(
        "load: bitmap set of row %0d mask %h for position (%0d, %0d)",
        ild_rf_waddr,
        ild_rf_wmask,
        chk_wr_row,
        chk_wr_col
    );

  a_rf_clear_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) chk_rf_clear |-> ild_clr_busy)
  else $error("load: bitmap clear write while ild_clr_busy is low");

  logic [RF_DEPTH-1:0] chk_cleared_q;
  logic chk_clr_busy_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_cleared_q  <= '0;
      chk_clr_busy_q <= 1'b1;
    end else begin
      chk_clr_busy_q <= ild_clr_busy;
      chk_cleared_q  <= ((|chk_ends) ? '0 : chk_cleared_q)
          | (chk_rf_clear ? (RF_DEPTH'(1) << ild_rf_waddr) : '0);
    end
  end

  // The tile's rows as a mask: 1 << log2 H bits set (MAX_TILE after reset).
  localparam logic [RF_DEPTH-1:0] ALL_ROWS = '1;
  wire [RF_DEPTH-1:0] chk_tile_rows = ~(ALL_ROWS << (1 << chk_log2h_q));

  a_clear_covers_tile :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_clr_busy_q && !ild_clr_busy |-> (chk_cleared_q & chk_tile_rows) == chk_tile_rows)
  else $error("load: bitmap clear ended with rows %h of %h cleared", chk_cleared_q, chk_tile_rows);

  a_clear_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) |chk_ends |-> ild_clr_busy)
  else $error("load: end event without the bitmap clear");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind arbor_idwt_load arbor_idwt_load_chk #(
    .PIX_W(PIX_W),
    .MAX_TILE(MAX_TILE),
    .LEVELS_MAX(LEVELS_MAX)
) u_load_chk (
    .clk(clk),
    .rst_n(rst_n),
    .coef_valid(coef_valid),
    .coef_data(coef_data),
    .coef_lanes(coef_lanes),
    .coef_level(coef_level),
    .coef_band(coef_band),
    .coef_row(coef_row),
    .coef_col(coef_col),
    .coef_last(coef_last),
    .coef_abort(coef_abort),
    .coef_ready(coef_ready),
    .iseq_ld_start(iseq_ld_start),
    .iseq_desc_log2w(iseq_desc_log2w),
    .iseq_desc_log2h(iseq_desc_log2h),
    .iseq_desc_gray(iseq_desc_gray),
    .ild_done(ild_done),
    .ild_err(ild_err),
    .ild_dup_err(ild_dup_err),
    .ild_tag_err(ild_tag_err),
    .ild_lane_err(ild_lane_err),
    .ild_short_err(ild_short_err),
    .ild_long_err(ild_long_err),
    .ild_mark_err(ild_mark_err),
    .ild_abort_taken(ild_abort_taken),
    .ild_discard_done(ild_discard_done),
    .ild_clr_busy(ild_clr_busy),
    .ild_mem_ce(ild_mem_ce),
    .ild_mem_we(ild_mem_we),
    .ild_mem_addr(ild_mem_addr),
    .ild_mem_wdata(ild_mem_wdata),
    .ild_rf_ren(ild_rf_ren),
    .ild_rf_wen(ild_rf_wen),
    .ild_rf_waddr(ild_rf_waddr),
    .ild_rf_wdata(ild_rf_wdata),
    .ild_rf_wmask(ild_rf_wmask),
    .ild_rf_capture(ild_valid_s2)
);
