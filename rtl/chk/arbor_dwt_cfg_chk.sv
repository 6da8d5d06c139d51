// arbor-dwt configuration checker: the active set stays legal and changes
// only when a validation accepts a set; done and reject keep their timing.
module arbor_dwt_cfg_chk (
    clk,
    rst_n,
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
  input wire seq_cfg_req;
  input wire cfg_done;
  input wire cfg_reject;
  input wire cfg_act_enable;
  input wire cfg_act_signed;
  input wire cfg_act_rct;
  input wire cfg_act_gray;
  input wire [LEVEL_W-1:0] cfg_act_levels;
  input wire [LOG2W_W-1:0] cfg_act_log2w;
  input wire [LOG2W_W-1:0] cfg_act_log2h;

  // Smallest legal tile side is 8 samples.
  localparam integer MIN_LOG2 = 3;
  // Legal values as masks indexed by the value, which avoids comparisons
  // that are constant at some parameter sets.
  localparam integer LEVEL_VALUES = 1 << LEVEL_W;
  localparam integer LOG2_VALUES = 1 << LOG2W_W;
  localparam [LEVEL_VALUES-1:0] LEVELS_LEGAL = ((1 << (LEVELS_MAX + 1)) - 1) & ~1;
  localparam [LOG2_VALUES-1:0] LOG2_LEGAL = ((1 << (LOG2_TILE + 1)) - 1) & ~((1 << MIN_LOG2) - 1);

  wire cfg_accept = cfg_done && !cfg_reject;
  wire [LEVEL_W+2*LOG2W_W+3:0] cfg_act_set = {
    cfg_act_enable,
    cfg_act_signed,
    cfg_act_rct,
    cfg_act_gray,
    cfg_act_levels,
    cfg_act_log2w,
    cfg_act_log2h
  };

  // LEVEL_W never exceeds LOG2W_W, because LEVELS_MAX < log2 MAX_TILE.
  wire [LOG2W_W:0] cfg_act_levels_ext = {{(LOG2W_W - LEVEL_W + 1) {1'b0}}, cfg_act_levels};

  // disable iff samples rst_n on the clock while the unit's flops use it as
  // an asynchronous reset; that mix is intended in a checker.
  /* verilator lint_off SYNCASYNCNET */

  assert property (@(posedge clk) disable iff (!rst_n) cfg_reject |-> cfg_done)
  else $error("cfg: reject without done");

  assert property (@(posedge clk) disable iff (!rst_n) cfg_done |-> $past(seq_cfg_req, CFG_LAT))
  else $error("cfg: done not CFG_LAT cycles after a request");

  assert property (@(posedge clk) disable iff (!rst_n) !cfg_accept |-> $stable(cfg_act_set))
  else $error("cfg: active set changed without an accepted validation");

  // The active set, reset value included, always obeys the validation rules.
  assert property (@(posedge clk) disable iff (!rst_n)
      LEVELS_LEGAL[cfg_act_levels] && LOG2_LEGAL[cfg_act_log2w] && LOG2_LEGAL[cfg_act_log2h]
      && {1'b0, cfg_act_log2w} > cfg_act_levels_ext && {1'b0, cfg_act_log2h} > cfg_act_levels_ext
      && !(cfg_act_gray && cfg_act_rct))
  else $error("cfg: active set violates the validation rules");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind arbor_dwt_cfg arbor_dwt_cfg_chk #(
    .PIX_W(PIX_W),
    .MAX_TILE(MAX_TILE),
    .LEVELS_MAX(LEVELS_MAX)
) cfg_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_cfg_req(seq_cfg_req),
    .cfg_done(cfg_done),
    .cfg_reject(cfg_reject),
    .cfg_act_enable(cfg_act_enable),
    .cfg_act_signed(cfg_act_signed),
    .cfg_act_rct(cfg_act_rct),
    .cfg_act_gray(cfg_act_gray),
    .cfg_act_levels(cfg_act_levels),
    .cfg_act_log2w(cfg_act_log2w),
    .cfg_act_log2h(cfg_act_log2h)
);
