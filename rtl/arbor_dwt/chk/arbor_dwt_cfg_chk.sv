// arbor-dwt configuration checker: every request is answered CFG_LAT cycles
// later, rejected exactly when the shadow set it sampled breaks a validation
// rule (written here from the specification's table, not from the unit), and
// an accepted set becomes the active set unchanged, which stays legal.
module arbor_dwt_cfg_chk (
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

  // ---------------------------------------------------------------------------
  // Reference validation of the shadow set (the specification, section
  // Validation)
  // ---------------------------------------------------------------------------
  localparam [SIZE_W-1:0] SIDE_MIN = 8;
  localparam [SIZE_W-1:0] SIDE_MAX = MAX_TILE[SIZE_W-1:0];
  localparam [SIZE_W-1:0] ONE_SAMPLE = 1;
  localparam [SIZE_W-1:0] LL_SIDE_MIN = 2;
  localparam [CFG_LEVELS_W-1:0] LEVELS_LIMIT = LEVELS_MAX[CFG_LEVELS_W-1:0];
  localparam integer SHD_SET_W = 4 + CFG_LEVELS_W + 2 * SIZE_W;

  function automatic logic side_ok(input logic [SIZE_W-1:0] side);
    return $onehot(side) && (side >= SIDE_MIN) && (side <= SIDE_MAX);
  endfunction

  wire [SIZE_W-1:0] cfg_chk_short_side =
      (regs_shd_width < regs_shd_height) ? regs_shd_width : regs_shd_height;
  wire cfg_chk_width_ok = side_ok(regs_shd_width);
  wire cfg_chk_height_ok = side_ok(regs_shd_height);
  wire cfg_chk_levels_ok = (regs_shd_levels != 0) && (regs_shd_levels <= LEVELS_LIMIT);
  wire cfg_chk_ll_ok = (cfg_chk_short_side >> regs_shd_levels) >= LL_SIDE_MIN;
  // RCT needs three components.
  wire cfg_chk_components_ok = !(regs_shd_gray && regs_shd_rct);
  wire cfg_chk_illegal_d = !(cfg_chk_width_ok && cfg_chk_height_ok && cfg_chk_levels_ok
      && cfg_chk_ll_ok && cfg_chk_components_ok);
  wire [SHD_SET_W-1:0] cfg_chk_shd_set_d = {
    regs_shd_enable,
    regs_shd_signed,
    regs_shd_rct,
    regs_shd_gray,
    regs_shd_levels,
    regs_shd_width,
    regs_shd_height
  };

  // The active set in the shadow layout: levels widened, sides in samples.
  wire [CFG_LEVELS_W-1:0] cfg_act_levels_wide = {{(CFG_LEVELS_W - LEVEL_W) {1'b0}}, cfg_act_levels};
  wire [SHD_SET_W-1:0] cfg_act_shd_set = {
    cfg_act_enable,
    cfg_act_signed,
    cfg_act_rct,
    cfg_act_gray,
    cfg_act_levels_wide,
    ONE_SAMPLE << cfg_act_log2w,
    ONE_SAMPLE << cfg_act_log2h
  };

  // Each cycle's request, verdict and shadow set, CFG_LAT cycles deep:
  // element k is from k + 1 cycles ago. Reset with the unit, so a reset
  // cancels the requests in flight as it does in the unit.
  reg [CFG_LAT-1:0] cfg_chk_req_q;
  reg [CFG_LAT-1:0] cfg_chk_illegal_q;
  reg [SHD_SET_W-1:0] cfg_chk_shd_set_q[CFG_LAT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_chk_req_q <= {CFG_LAT{1'b0}};
      cfg_chk_illegal_q <= {CFG_LAT{1'b0}};
      for (int stage = 0; stage < CFG_LAT; stage++) begin
        cfg_chk_shd_set_q[stage] <= {SHD_SET_W{1'b0}};
      end
    end else begin
      cfg_chk_req_q <= {cfg_chk_req_q[CFG_LAT-2:0], seq_cfg_req};
      cfg_chk_illegal_q <= {cfg_chk_illegal_q[CFG_LAT-2:0], cfg_chk_illegal_d};
      cfg_chk_shd_set_q[0] <= cfg_chk_shd_set_d;
      for (int stage = 1; stage < CFG_LAT; stage++) begin
        cfg_chk_shd_set_q[stage] <= cfg_chk_shd_set_q[stage-1];
      end
    end
  end

  wire cfg_chk_req_due = cfg_chk_req_q[CFG_LAT-1];

  // disable iff samples rst_n on the clock while the unit's flops use it as
  // an asynchronous reset; that mix is intended in a checker.
  /* verilator lint_off SYNCASYNCNET */

  a_reject_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_reject |-> cfg_done)
  else $error("cfg: reject without done");

  // Both ways: a done for every request, and none without one.
  a_done_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_done == cfg_chk_req_due)
  else $error("cfg: done not exactly CFG_LAT cycles after a request");

  a_reject_iff_illegal :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_reject == (cfg_chk_req_due && cfg_chk_illegal_q[CFG_LAT-1]))
  else $error("cfg: reject differs from the validation rules for the sampled shadow set");

  a_active_is_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_accept |-> (cfg_act_shd_set == cfg_chk_shd_set_q[CFG_LAT-1]))
  else $error("cfg: accepted active set differs from the sampled shadow set");

  a_active_changes_on_accept :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_accept |-> $stable(cfg_act_set))
  else $error("cfg: active set changed without an accepted validation");

  // The active set, reset value included, always obeys the validation rules.
  a_active_legal :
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
    .regs_shd_enable(regs_shd_enable),
    .regs_shd_signed(regs_shd_signed),
    .regs_shd_rct(regs_shd_rct),
    .regs_shd_gray(regs_shd_gray),
    .regs_shd_levels(regs_shd_levels),
    .regs_shd_width(regs_shd_width),
    .regs_shd_height(regs_shd_height),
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
