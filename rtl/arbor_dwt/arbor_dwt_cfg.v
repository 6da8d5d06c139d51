// arbor-dwt configuration: validates the shadow set on request and holds the
// active set. Stage s0 samples the shadow set with its per-field checks
// (one-hot sides, level range); the next stage compares each side against
// the level count, answers with cfg_done CFG_LAT cycles after the request and
// applies a legal set in that same cycle.
module arbor_dwt_cfg (
    clk,
    rst_n,
    regs_shd_enable,
    regs_shd_signed,
    regs_shd_rct,
    regs_shd_gray,
    regs_shd_levels,
    regs_shd_width,
    regs_shd_height,
    seq_cfg_req,
    cfg_done,
    cfg_reject,
    cfg_act_enable,
    cfg_act_signed,
    cfg_act_rct,
    cfg_act_gray,
    cfg_act_levels,
    cfg_act_log2w,
    cfg_act_log2h
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  `include "arbor_dwt_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire regs_shd_enable;
  input wire regs_shd_signed;
  input wire regs_shd_rct;
  input wire regs_shd_gray;
  input wire [CFG_LEVELS_W-1:0] regs_shd_levels;
  input wire [SIZE_W-1:0] regs_shd_width;
  input wire [SIZE_W-1:0] regs_shd_height;
  input wire seq_cfg_req;
  output reg cfg_done;
  output reg cfg_reject;
  output reg cfg_act_enable;
  output reg cfg_act_signed;
  output reg cfg_act_rct;
  output reg cfg_act_gray;
  output reg [LEVEL_W-1:0] cfg_act_levels;
  output reg [LOG2W_W-1:0] cfg_act_log2w;
  output reg [LOG2W_W-1:0] cfg_act_log2h;

  // Smallest legal tile side is 8 samples.
  localparam integer MIN_LOG2 = 3;
  // Bit positions a legal side may occupy: 2^MIN_LOG2 .. MAX_TILE.
  localparam [SIZE_W-1:0] SIDE_RANGE = ((1 << (LOG2_TILE + 1)) - 1) & ~((1 << MIN_LOG2) - 1);
  localparam [CFG_LEVELS_W-1:0] LEVELS_LIMIT = LEVELS_MAX[CFG_LEVELS_W-1:0];
  localparam [LEVEL_W-1:0] RST_LEVELS = LEVELS_MAX[LEVEL_W-1:0];
  localparam [LOG2W_W-1:0] RST_LOG2 = LOG2_TILE[LOG2W_W-1:0];

  // A side is legal when exactly one of its 16 bits is set and that bit lies
  // in SIDE_RANGE: a power of two from 8 to MAX_TILE, and nothing else.
  function side_legal;
    input [SIZE_W-1:0] side;
    integer bit_idx;
    reg seen;
    reg several;
    begin
      seen = 1'b0;
      several = 1'b0;
      for (bit_idx = 0; bit_idx < SIZE_W; bit_idx = bit_idx + 1) begin
        several = several | (seen & side[bit_idx]);
        seen = seen | side[bit_idx];
      end
      side_legal = seen & ~several & ~|(side & ~SIDE_RANGE);
    end
  endfunction

  // Position of the set bit of a one-hot side (an OR of the positions, so
  // it is only meaningful when side_legal holds).
  function [LOG2W_W-1:0] side_log2;
    input [SIZE_W-1:0] side;
    integer bit_idx;
    reg [LOG2W_W-1:0] position;
    begin
      side_log2 = {LOG2W_W{1'b0}};
      position  = MIN_LOG2[LOG2W_W-1:0];
      for (bit_idx = MIN_LOG2; bit_idx <= LOG2_TILE; bit_idx = bit_idx + 1) begin
        if (side[bit_idx]) begin
          side_log2 = side_log2 | position;
        end
        position = position + 1'b1;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Field checks on the shadow set, registered in s0 on the request
  // ---------------------------------------------------------------------------
  wire cfg_width_ok_d = side_legal(regs_shd_width);
  wire cfg_height_ok_d = side_legal(regs_shd_height);
  wire cfg_levels_ok_d = (|regs_shd_levels) & (regs_shd_levels <= LEVELS_LIMIT);
  // RCT needs three components, so it cannot run in grayscale.
  wire cfg_components_ok_d = ~(regs_shd_gray & regs_shd_rct);
  wire cfg_fields_ok_d = cfg_width_ok_d & cfg_height_ok_d & cfg_levels_ok_d & cfg_components_ok_d;

  reg cfg_req_s0;
  reg cfg_fields_ok_s0;
  reg cfg_enable_s0;
  reg cfg_signed_s0;
  reg cfg_rct_s0;
  reg cfg_gray_s0;
  reg [LEVEL_W-1:0] cfg_levels_s0;
  reg [LOG2W_W-1:0] cfg_log2w_s0;
  reg [LOG2W_W-1:0] cfg_log2h_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_req_s0 <= 1'b0;
      cfg_fields_ok_s0 <= 1'b0;
      cfg_enable_s0 <= RST_ENABLE;
      cfg_signed_s0 <= RST_SIGNED;
      cfg_rct_s0 <= RST_RCT;
      cfg_gray_s0 <= RST_GRAY;
      cfg_levels_s0 <= RST_LEVELS;
      cfg_log2w_s0 <= RST_LOG2;
      cfg_log2h_s0 <= RST_LOG2;
    end else begin
      cfg_req_s0 <= seq_cfg_req;
      if (seq_cfg_req) begin
        cfg_fields_ok_s0 <= cfg_fields_ok_d;
        cfg_enable_s0 <= regs_shd_enable;
        cfg_signed_s0 <= regs_shd_signed;
        cfg_rct_s0 <= regs_shd_rct;
        cfg_gray_s0 <= regs_shd_gray;
        // Only the low LEVEL_W bits are kept: a count that does not fit
        // has already failed the level range check.
        cfg_levels_s0 <= regs_shd_levels[LEVEL_W-1:0];
        cfg_log2w_s0 <= side_log2(regs_shd_width);
        cfg_log2h_s0 <= side_log2(regs_shd_height);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Smallest LL band at least 2 x 2: with power-of-two sides,
  // (min(W, H) >> L) >= 2 is log2 W > L and log2 H > L.
  // ---------------------------------------------------------------------------
  // LEVEL_W never exceeds LOG2W_W, because LEVELS_MAX < log2 MAX_TILE.
  wire [LOG2W_W:0] cfg_levels_ext = {{(LOG2W_W - LEVEL_W + 1) {1'b0}}, cfg_levels_s0};
  // The width and the height compares are two small magnitude compares side
  // by side, both fed from s0 flops and ANDed at the end: parallel, not
  // chained, so the stage still holds one compare deep.
  wire cfg_legal = cfg_fields_ok_s0 & ({1'b0, cfg_log2w_s0} > cfg_levels_ext)
      & ({1'b0, cfg_log2h_s0} > cfg_levels_ext);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_done <= 1'b0;
      cfg_reject <= 1'b0;
      cfg_act_enable <= RST_ENABLE;
      cfg_act_signed <= RST_SIGNED;
      cfg_act_rct <= RST_RCT;
      cfg_act_gray <= RST_GRAY;
      cfg_act_levels <= RST_LEVELS;
      cfg_act_log2w <= RST_LOG2;
      cfg_act_log2h <= RST_LOG2;
    end else begin
      cfg_done   <= cfg_req_s0;
      cfg_reject <= cfg_req_s0 & ~cfg_legal;
      if (cfg_req_s0 && cfg_legal) begin
        cfg_act_enable <= cfg_enable_s0;
        cfg_act_signed <= cfg_signed_s0;
        cfg_act_rct <= cfg_rct_s0;
        cfg_act_gray <= cfg_gray_s0;
        cfg_act_levels <= cfg_levels_s0;
        cfg_act_log2w <= cfg_log2w_s0;
        cfg_act_log2h <= cfg_log2h_s0;
      end
    end
  end

endmodule
