// arbor_idwt load: coefficient handshake, tag decode into the interleaved
// tile layout, tag, lane-mask, count and duplicate checks against the
// occupancy bitmap, one beat write per clock to the banks, the discard of a
// failed or aborted tile through its end beat, and the bitmap clear.
// Pipeline: s0 checks and position, s1 bitmap read, s2 bitmap data, s3 verdict.

module arbor_idwt_load (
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
    iseq_ld_abort,
    iseq_desc_log2w,
    iseq_desc_log2h,
    iseq_desc_levels,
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
    ild_rf_raddr,
    rf_rdata,
    ild_rf_wen,
    ild_rf_waddr,
    ild_rf_wdata,
    ild_rf_wmask
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  `include "arbor_idwt_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire coef_valid;
  input wire [COEF_BUS_W-1:0] coef_data;
  input wire [LANES-1:0] coef_lanes;
  input wire [LEVEL_W-1:0] coef_level;
  input wire [1:0] coef_band;
  input wire [POS_W-1:0] coef_row;
  input wire [POS_W-1:0] coef_col;
  input wire coef_last;
  input wire coef_abort;
  output reg coef_ready;
  input wire iseq_ld_start;
  input wire iseq_ld_abort;
  input wire [LOG2W_W-1:0] iseq_desc_log2w;
  input wire [LOG2W_W-1:0] iseq_desc_log2h;
  input wire [LEVEL_W-1:0] iseq_desc_levels;
  input wire iseq_desc_gray;
  output reg ild_done;
  output reg ild_err;
  output reg ild_dup_err;
  output reg ild_tag_err;
  output reg ild_lane_err;
  output reg ild_short_err;
  output reg ild_long_err;
  output reg ild_mark_err;
  output reg ild_abort_taken;
  output reg ild_discard_done;
  output reg ild_clr_busy;
  output reg [BANKS-1:0] ild_mem_ce;
  output reg [BANKS-1:0] ild_mem_we;
  output wire [BANKS*BANK_ADDR_W-1:0] ild_mem_addr;
  output wire [BANKS*COEF_BUS_W-1:0] ild_mem_wdata;
  output reg ild_rf_ren;
  output reg [RF_ADDR_W-1:0] ild_rf_raddr;
  input wire [RF_DATA_W-1:0] rf_rdata;
  output reg ild_rf_wen;
  output reg [RF_ADDR_W-1:0] ild_rf_waddr;
  output wire [RF_DATA_W-1:0] ild_rf_wdata;
  output reg [RF_DATA_W-1:0] ild_rf_wmask;

  // n << k and m << k of a legal tag fit in this width; a wider product
  // only arises with k > LEVELS_MAX, which fails the level check anyway.
  localparam integer SCALED_W = POS_W + LEVELS_MAX;
  localparam integer LEVEL_CODES = 1 << LEVEL_W;
  localparam integer AREA_LOG2_W = LOG2W_W + 1;
  // Reset values of the descriptor-derived limits: those of a MAX_TILE
  // square tile, so that the bitmap clear after reset covers every row.
  localparam [SCALED_W-1:0] LIMIT_RST = ~((1 << LOG2_TILE) - 1);
  localparam [BEAT_CNT_W-1:0] AREA_RST = 1 << (2 * LOG2_TILE);
  localparam [LEVEL_CODES-1:0] LEVEL_OK_RST = ((1 << (LEVELS_MAX + 1)) - 1) & ~1;
  localparam [LEVEL_W-1:0] LEVELS_RST = LEVELS_MAX[LEVEL_W-1:0];
  localparam [RF_DATA_W-1:0] ONE_BIT = 1;

  // ---------------------------------------------------------------------------
  // Tile descriptor, reduced at iseq_ld_start to what the checks need:
  // the beat count W x H as a one-hot word, and per side a mask of the bits
  // at or above log2 of the side (a position scaled by 2^k is inside the
  // side when none of them is set).
  // ---------------------------------------------------------------------------
  reg [BEAT_CNT_W-1:0] ild_area_q;
  reg [SCALED_W-1:0] ild_wlimit_q;
  reg [SCALED_W-1:0] ild_hlimit_q;
  reg [LEVEL_CODES-1:0] ild_level_ok_q;  // bit k: level k is 1 .. L
  reg [LEVEL_W-1:0] ild_levels_q;
  reg ild_gray_q;

  wire [AREA_LOG2_W-1:0] ild_area_log2 = {1'b0, iseq_desc_log2w} + {1'b0, iseq_desc_log2h};
  reg [SCALED_W-1:0] ild_wlimit_d;
  reg [SCALED_W-1:0] ild_hlimit_d;
  reg [LEVEL_CODES-1:0] ild_level_ok_d;
  integer pos_idx;
  always @(*) begin
    for (pos_idx = 0; pos_idx < SCALED_W; pos_idx = pos_idx + 1) begin
      ild_wlimit_d[pos_idx] = (pos_idx >= iseq_desc_log2w);
      ild_hlimit_d[pos_idx] = (pos_idx >= iseq_desc_log2h);
    end
    for (pos_idx = 0; pos_idx < LEVEL_CODES; pos_idx = pos_idx + 1) begin
      ild_level_ok_d[pos_idx] = (pos_idx != 0) && (pos_idx <= iseq_desc_levels);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ild_area_q <= AREA_RST;
      ild_wlimit_q <= LIMIT_RST;
      ild_hlimit_q <= LIMIT_RST;
      ild_level_ok_q <= LEVEL_OK_RST;
      ild_levels_q <= LEVELS_RST;
      ild_gray_q <= RST_GRAY;
    end else if (iseq_ld_start) begin
      ild_area_q <= {{(BEAT_CNT_W - 1) {1'b0}}, 1'b1} << ild_area_log2;
      ild_wlimit_q <= ild_wlimit_d;
      ild_hlimit_q <= ild_hlimit_d;
      ild_level_ok_q <= ild_level_ok_d;
      ild_levels_q <= iseq_desc_levels;
      ild_gray_q <= iseq_desc_gray;
    end
  end

  // ---------------------------------------------------------------------------
  // Tile control
  // ---------------------------------------------------------------------------
  reg ild_open_q;  // started, no end event (done, err, abort taken) yet
  reg ild_any_q;  // a beat of the open tile has been accepted
  reg ild_end_seen_q;  // the tile's end beat (last or abort) was accepted
  reg ild_discard_q;  // dropping beats through the end beat
  reg [BEAT_CNT_W-1:0] ild_count_q;  // beats taken into the pipeline

  wire ild_accept = coef_valid & coef_ready;
  wire ild_end_accept = ild_accept & (coef_last | coef_abort);

  // Verdict of the beat in s3 and the ABORT command (defined below).
  wire ild_err_now;
  wire ild_good_s3;
  reg ild_final_port_q;  // the port holds the write of beat W x H
  // ABORT counts once a beat of the tile is in and until its end event; it
  // then overrides whatever the beat in s3 would have ended with.
  wire ild_abort_take = iseq_ld_abort & ild_open_q & ild_any_q;
  wire ild_kill = ild_err_now | ild_abort_take;
  wire ild_take = ild_accept & ild_open_q & ~ild_kill;
  wire ild_done_now = ild_final_port_q & ~ild_abort_take;
  wire ild_end_event = ild_done_now | ild_err_now | ild_abort_take;
  // On a failure the discard is complete if the end beat is already in,
  // or arrives on this very edge.
  wire ild_end_in = ild_end_seen_q | ild_end_accept;
  wire ild_fail = ild_err_now | ild_abort_take;
  wire ild_discard_done_d = (ild_fail & ild_end_in) | (ild_discard_q & ild_end_accept);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_ready <= 1'b0;
      ild_open_q <= 1'b0;
      ild_any_q <= 1'b0;
      ild_end_seen_q <= 1'b0;
      ild_discard_q <= 1'b0;
      ild_count_q <= {BEAT_CNT_W{1'b0}};
    end else begin
      if (iseq_ld_start) begin
        coef_ready <= 1'b1;
      end else if (ild_end_accept) begin
        coef_ready <= 1'b0;
      end

      if (iseq_ld_start) begin
        ild_open_q <= 1'b1;
      end else if (ild_end_event) begin
        ild_open_q <= 1'b0;
      end

      if (iseq_ld_start) begin
        ild_any_q   <= 1'b0;
        ild_count_q <= {BEAT_CNT_W{1'b0}};
      end else if (ild_take) begin
        ild_any_q   <= 1'b1;
        ild_count_q <= ild_count_q + 1'b1;
      end

      if (iseq_ld_start) begin
        ild_end_seen_q <= 1'b0;
      end else if (ild_end_accept) begin
        ild_end_seen_q <= 1'b1;
      end

      if (ild_fail && !ild_end_in) begin
        ild_discard_q <= 1'b1;
      end else if (ild_end_accept) begin
        ild_discard_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // s0: the accepted beat's fields
  // ---------------------------------------------------------------------------
  reg ild_valid_s0;
  reg [LEVEL_W-1:0] ild_level_s0;
  reg [1:0] ild_band_s0;
  reg [POS_W-1:0] ild_row_s0;
  reg [POS_W-1:0] ild_col_s0;
  reg [LANES-1:0] ild_lanes_s0;
  reg ild_last_s0;
  reg ild_abort_s0;
  reg [COEF_BUS_W-1:0] ild_data_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ild_valid_s0 <= 1'b0;
    end else begin
      ild_valid_s0 <= ild_take;
    end
  end

  always @(posedge clk) begin
    if (ild_take) begin
      ild_level_s0 <= coef_level;
      ild_band_s0  <= coef_band;
      ild_row_s0   <= coef_row;
      ild_col_s0   <= coef_col;
      ild_lanes_s0 <= coef_lanes;
      ild_last_s0  <= coef_last;
      ild_abort_s0 <= coef_abort;
      ild_data_s0  <= coef_data;
    end
  end

  // The lane mask each mode must carry.
  function [LANES-1:0] lanes_of_mode;
    input gray;
    begin
      lanes_of_mode = gray ? LANES_GRAY : LANES_ALL;
    end
  endfunction

  // Checks of s0, all from flops: shifts, equalities and zero tests only.
  wire ild_vert_hi = ild_band_s0[1];  // LH, HH: odd row of the level array
  wire ild_horz_hi = ild_band_s0[0];  // HL, HH: odd column
  wire [SCALED_W-1:0] ild_row_scaled = {{LEVELS_MAX{1'b0}}, ild_row_s0} << ild_level_s0;
  wire [SCALED_W-1:0] ild_col_scaled = {{LEVELS_MAX{1'b0}}, ild_col_s0} << ild_level_s0;
  wire ild_tag_bad = ~ild_level_ok_q[ild_level_s0]
      | ((ild_band_s0 == BAND_LL) & (ild_level_s0 != ild_levels_q))
      | (|(ild_row_scaled & ild_hlimit_q)) | (|(ild_col_scaled & ild_wlimit_q));
  wire ild_lane_bad = (lanes_of_mode(ild_gray_q) != ild_lanes_s0);
  wire ild_at_area = (ild_count_q == ild_area_q);

  // Physical position (2n + v, 2m + h) << (k - 1), formed as the level-array
  // index shifted by k and halved, so no decrement of k is needed.
  // Bit 0 of the doubled index is the halving's remainder, always zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ROW_W:0] ild_row_phys2 = {1'b0, ild_row_s0, ild_vert_hi} << ild_level_s0;
  wire [COL_W:0] ild_col_phys2 = {1'b0, ild_col_s0, ild_horz_hi} << ild_level_s0;
  /* verilator lint_on UNUSEDSIGNAL */


  // Causes in priority order. The three of s0 are one-hot already; the
  // duplicate test of s3 slots in between them and the count causes.
  wire ild_mark_c_s0 = ild_abort_s0;
  wire ild_tag_c_s0 = ~ild_abort_s0 & ild_tag_bad;
  wire ild_lane_c_s0 = ~ild_abort_s0 & ~ild_tag_bad & ild_lane_bad;
  wire ild_early_s0 = ild_abort_s0 | ild_tag_bad | ild_lane_bad;
  wire ild_short_c_s0 = ~ild_early_s0 & ild_last_s0 & ~ild_at_area;
  wire ild_long_c_s0 = ~ild_early_s0 & ~ild_last_s0 & ild_at_area;
  wire ild_final_s0 = ild_last_s0 & ild_at_area;

  // ---------------------------------------------------------------------------
  // s1: bitmap read of row r (ild_rf_ren and ild_rf_raddr are the s1 valid
  // and row); s2: the file returns the row; s3: the row in a flop
  // ---------------------------------------------------------------------------
  reg [COL_W-1:0] ild_col_s1;
  reg [COL_W-1:0] ild_col_s2;
  reg [COL_W-1:0] ild_col_s3;
  reg [ROW_W-1:0] ild_row_s2;
  reg [ROW_W-1:0] ild_row_s3;
  reg ild_valid_s2;
  reg ild_valid_s3;
  // Causes and the final-beat flag, s1 .. s3: {mark, tag, lane, short, long, final}
  localparam integer FLAG_W = 6;
  localparam integer F_MARK = 5;
  localparam integer F_TAG = 4;
  localparam integer F_LANE = 3;
  localparam integer F_SHORT = 2;
  localparam integer F_LONG = 1;
  localparam integer F_FINAL = 0;
  reg [FLAG_W-1:0] ild_flags_s1;
  reg [FLAG_W-1:0] ild_flags_s2;
  reg [FLAG_W-1:0] ild_flags_s3;
  reg [COEF_BUS_W-1:0] ild_data_s1;
  reg [COEF_BUS_W-1:0] ild_data_s2;
  reg [COEF_BUS_W-1:0] ild_data_s3;
  reg [RF_DATA_W-1:0] ild_bitmap_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ild_rf_ren   <= 1'b0;
      ild_rf_raddr <= {RF_ADDR_W{1'b0}};
      ild_valid_s2 <= 1'b0;
      ild_valid_s3 <= 1'b0;
    end else begin
      ild_rf_ren   <= ild_valid_s0 & ~ild_kill;
      ild_valid_s2 <= ild_rf_ren & ~ild_kill;
      ild_valid_s3 <= ild_valid_s2 & ~ild_kill;
      if (ild_valid_s0) begin
        ild_rf_raddr <= ild_row_phys2[ROW_W:1];
      end
    end
  end

  always @(posedge clk) begin
    ild_col_s1 <= ild_col_phys2[COL_W:1];
    ild_col_s2 <= ild_col_s1;
    ild_col_s3 <= ild_col_s2;
    ild_row_s2 <= ild_rf_raddr;
    ild_row_s3 <= ild_row_s2;
    ild_flags_s1 <= {
      ild_mark_c_s0, ild_tag_c_s0, ild_lane_c_s0, ild_short_c_s0, ild_long_c_s0, ild_final_s0
    };
    ild_flags_s2 <= ild_flags_s1;
    ild_flags_s3 <= ild_flags_s2;
    ild_data_s1 <= ild_data_s0;
    ild_data_s2 <= ild_data_s1;
    ild_data_s3 <= ild_data_s2;
    // Read data is taken only in the cycle after a read.
    if (ild_valid_s2) begin
      ild_bitmap_s3 <= rf_rdata;
    end
  end

  // ---------------------------------------------------------------------------
  // s3: duplicate test and verdict. The good beats of the last DUP_FWD
  // cycles (now in s4, s5, s6) have bitmap writes that land after or on the
  // edge of this beat's read, so their positions are compared directly.
  // ---------------------------------------------------------------------------
  localparam integer POSN_W = ROW_W + COL_W;
  reg [DUP_FWD-1:0] ild_recent_valid_q;
  reg [DUP_FWD*POSN_W-1:0] ild_recent_posn_q;
  wire [POSN_W-1:0] ild_posn_s3 = {ild_row_s3, ild_col_s3};

  reg ild_recent_hit;
  integer fwd_idx;
  always @(*) begin
    ild_recent_hit = 1'b0;
    for (fwd_idx = 0; fwd_idx < DUP_FWD; fwd_idx = fwd_idx + 1) begin
      ild_recent_hit = ild_recent_hit | (ild_recent_valid_q[fwd_idx]
          & (ild_recent_posn_q[fwd_idx*POSN_W+:POSN_W] == ild_posn_s3));
    end
  end

  wire ild_early_s3 = ild_flags_s3[F_MARK] | ild_flags_s3[F_TAG] | ild_flags_s3[F_LANE];
  wire ild_dup_c_s3 = ~ild_early_s3 & (ild_bitmap_s3[ild_col_s3] | ild_recent_hit);
  wire ild_short_c_s3 = ~ild_dup_c_s3 & ild_flags_s3[F_SHORT];
  wire ild_long_c_s3 = ~ild_dup_c_s3 & ild_flags_s3[F_LONG];
  wire ild_bad_s3 = ild_early_s3 | ild_dup_c_s3 | ild_flags_s3[F_SHORT] | ild_flags_s3[F_LONG];
  // A beat in s3 when ABORT is taken counts neither as done nor as an error.
  assign ild_err_now = ild_valid_s3 & ild_bad_s3 & ~ild_abort_take;
  assign ild_good_s3 = ild_valid_s3 & ~ild_bad_s3 & ~ild_abort_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ild_recent_valid_q <= {DUP_FWD{1'b0}};
      ild_recent_posn_q  <= {(DUP_FWD * POSN_W) {1'b0}};
    end else begin
      ild_recent_valid_q <= {ild_recent_valid_q[DUP_FWD-2:0], ild_good_s3};
      ild_recent_posn_q  <= {ild_recent_posn_q[(DUP_FWD-1)*POSN_W-1:0], ild_posn_s3};
    end
  end

  // ---------------------------------------------------------------------------
  // s4: events to the registers and the sequencer
  // ---------------------------------------------------------------------------
  localparam integer EVENT_W = 11;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      {ild_done, ild_err, ild_mark_err, ild_tag_err, ild_lane_err, ild_dup_err, ild_short_err,
       ild_long_err, ild_abort_taken, ild_discard_done, ild_final_port_q} <= {EVENT_W{1'b0}};
    end else begin
      {ild_done, ild_err, ild_mark_err, ild_tag_err, ild_lane_err, ild_dup_err, ild_short_err,
       ild_long_err, ild_abort_taken, ild_discard_done, ild_final_port_q} <= {
        ild_done_now,
        ild_err_now,
        ild_err_now & ild_flags_s3[F_MARK],
        ild_err_now & ild_flags_s3[F_TAG],
        ild_err_now & ild_flags_s3[F_LANE],
        ild_err_now & ild_dup_c_s3,
        ild_err_now & ild_short_c_s3,
        ild_err_now & ild_long_c_s3,
        ild_abort_take,
        ild_discard_done_d,
        ild_good_s3 & ild_flags_s3[F_FINAL]
      };
    end
  end

  // ---------------------------------------------------------------------------
  // s4: bank write of a good beat. Bank par(c) is the XOR of the column bits,
  // the word {r, c >> 1}; address and data flops serve both banks, chip
  // enable selects one.
  // ---------------------------------------------------------------------------
  wire ild_bank_s3 = ^ild_col_s3;
  reg [BANK_ADDR_W-1:0] ild_word_q;
  reg [COEF_BUS_W-1:0] ild_wdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ild_mem_ce <= {BANKS{1'b0}};
      ild_mem_we <= {BANKS{1'b0}};
      ild_word_q <= {BANK_ADDR_W{1'b0}};
    end else begin
      ild_mem_ce <= {ild_good_s3 & ild_bank_s3, ild_good_s3 & ~ild_bank_s3};
      ild_mem_we <= {ild_good_s3 & ild_bank_s3, ild_good_s3 & ~ild_bank_s3};
      if (ild_good_s3) begin
        ild_word_q <= {ild_row_s3, ild_col_s3[COL_W-1:1]};
      end
    end
  end

  // In GRAY only lane 0 carries data; lanes 1 and 2 are written as zero so
  // that their engines run on defined values.
  always @(posedge clk) begin
    if (ild_good_s3) begin
      ild_wdata_q[0+:COEF_W] <= ild_data_s3[0+:COEF_W];
      ild_wdata_q[COEF_W+:2*COEF_W] <= ild_gray_q ? {(2 * COEF_W) {1'b0}}
          : ild_data_s3[COEF_W+:2*COEF_W];
    end
  end

  assign ild_mem_addr  = {BANKS{ild_word_q}};
  assign ild_mem_wdata = {BANKS{ild_wdata_q}};

  // ---------------------------------------------------------------------------
  // Bitmap write port: the set of a good beat (s4), or the clear, one row per
  // cycle from row 0 to H - 1, that starts with each end event and after
  // reset. The reset clear is already on the port while reset is held.
  // ---------------------------------------------------------------------------
  reg  ild_rf_set_q;  // write data all ones (set) or all zeros (clear)
  // The row on the port is H - 1 when every bit below log2 H is one.
  wire ild_clr_final = &(ild_rf_waddr | ild_hlimit_q[RF_ADDR_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ild_clr_busy <= 1'b1;
      ild_rf_wen   <= 1'b1;
      ild_rf_waddr <= {RF_ADDR_W{1'b0}};
      ild_rf_set_q <= 1'b0;
      ild_rf_wmask <= {RF_DATA_W{1'b1}};
    end else if (ild_end_event) begin
      ild_clr_busy <= 1'b1;
      ild_rf_wen   <= 1'b1;
      ild_rf_waddr <= {RF_ADDR_W{1'b0}};
      ild_rf_set_q <= 1'b0;
      ild_rf_wmask <= {RF_DATA_W{1'b1}};
    end else if (ild_clr_busy && !ild_clr_final) begin
      ild_rf_waddr <= ild_rf_waddr + 1'b1;
    end else begin
      ild_clr_busy <= 1'b0;
      ild_rf_wen   <= ild_good_s3;
      ild_rf_set_q <= 1'b1;
      if (ild_good_s3) begin
        ild_rf_waddr <= ild_row_s3;
        ild_rf_wmask <= ONE_BIT << ild_col_s3;
      end
    end
  end

  assign ild_rf_wdata = {RF_DATA_W{ild_rf_set_q}};

endmodule
