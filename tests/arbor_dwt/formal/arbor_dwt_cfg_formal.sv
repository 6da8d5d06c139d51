// Formal harness of the configuration unit: cfg_done exactly CFG_LAT cycles
// after each seq_cfg_req, a set rejected exactly when the validation rules of
// the specification fail, and an active set that is always legal, changes
// only when a set is accepted and then equals the shadow set requested.

module arbor_dwt_cfg_formal (
    clk,
    rst_n,
    regs_shd_enable,
    regs_shd_signed,
    regs_shd_rct,
    regs_shd_gray,
    regs_shd_levels,
    regs_shd_width,
    regs_shd_height,
    seq_cfg_req
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  `include "arbor_dwt_defs.vh"

  // A set as one word: {enable, signed, rct, gray, levels, width, height}.
  localparam integer SET_W = 4 + CFG_LEVELS_W + 2 * SIZE_W;
  localparam integer ACT_W = 4 + LEVEL_W + 2 * LOG2W_W;
  localparam [SIZE_W-1:0] SIDE_MIN = 8;
  localparam [SIZE_W-1:0] SIDE_MAX = MAX_TILE;
  localparam [CFG_LEVELS_W-1:0] LEVELS_LIMIT = LEVELS_MAX;
  localparam [SIZE_W-1:0] ONE_SAMPLE = 1;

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

  wire cfg_done;
  wire cfg_reject;
  wire cfg_act_enable;
  wire cfg_act_signed;
  wire cfg_act_rct;
  wire cfg_act_gray;
  wire [LEVEL_W-1:0] cfg_act_levels;
  wire [LOG2W_W-1:0] cfg_act_log2w;
  wire [LOG2W_W-1:0] cfg_act_log2h;

  arbor_dwt_cfg #(
      .PIX_W(PIX_W),
      .MAX_TILE(MAX_TILE),
      .LEVELS_MAX(LEVELS_MAX)
  ) dut (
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

  // ---------------------------------------------------------------------------
  // Reset in the first cycle only; every harness register starts from it.
  // ---------------------------------------------------------------------------
  reg formal_started_q = 1'b0;
  always @(posedge clk) formal_started_q <= 1'b1;

  assume property (@(posedge clk) rst_n == formal_started_q);

  // ---------------------------------------------------------------------------
  // The validation rules of the specification, written from the table rather
  // than from the unit: power-of-two sides from 8 to MAX_TILE, 1 to
  // LEVELS_MAX levels, an LL band of at least 2 samples a side, and no RCT in
  // grayscale. The request interface is unconstrained.
  // ---------------------------------------------------------------------------
  function side_ok;
    input [SIZE_W-1:0] side;
    begin
      side_ok = ((side & (side - ONE_SAMPLE)) == 0) && (side >= SIDE_MIN) && (side <= SIDE_MAX);
    end
  endfunction

  function set_legal;
    input [SET_W-1:0] set;
    reg gray;
    reg rct;
    reg [CFG_LEVELS_W-1:0] levels;
    reg [SIZE_W-1:0] width;
    reg [SIZE_W-1:0] height;
    reg [SIZE_W-1:0] short_side;
    begin
      {rct, gray, levels, width, height} = set[SET_W-3:0];
      short_side = (width < height) ? width : height;
      set_legal = side_ok(width) && side_ok(height) && (levels >= 1) && (levels <= LEVELS_LIMIT) &&
          ((short_side >> levels) >= 2) && !(gray && rct);
    end
  endfunction

  wire [SET_W-1:0] shadow_set = {
    regs_shd_enable,
    regs_shd_signed,
    regs_shd_rct,
    regs_shd_gray,
    regs_shd_levels,
    regs_shd_width,
    regs_shd_height
  };
  // The active set in the same form: levels widened, sides in samples.
  wire [CFG_LEVELS_W-1:0] act_levels_wide = {{(CFG_LEVELS_W - LEVEL_W) {1'b0}}, cfg_act_levels};
  wire [SET_W-1:0] active_set = {
    cfg_act_enable,
    cfg_act_signed,
    cfg_act_rct,
    cfg_act_gray,
    act_levels_wide,
    ONE_SAMPLE << cfg_act_log2w,
    ONE_SAMPLE << cfg_act_log2h
  };
  wire [ACT_W-1:0] active_raw = {
    cfg_act_enable,
    cfg_act_signed,
    cfg_act_rct,
    cfg_act_gray,
    cfg_act_levels,
    cfg_act_log2w,
    cfg_act_log2h
  };

  // Each request with the shadow set it sampled, CFG_LAT cycles deep.
  reg cfg_req_s1;
  reg cfg_req_s2;
  reg [SET_W-1:0] req_set_s1;
  reg [SET_W-1:0] req_set_s2;
  reg [ACT_W-1:0] active_raw_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_req_s1 <= 1'b0;
      cfg_req_s2 <= 1'b0;
    end else begin
      cfg_req_s1 <= seq_cfg_req;
      cfg_req_s2 <= cfg_req_s1;
    end
  end
  always @(posedge clk) begin
    req_set_s1   <= shadow_set;
    req_set_s2   <= req_set_s1;
    active_raw_q <= active_raw;
  end

  wire cfg_accept = cfg_done && !cfg_reject;
  // Function results go through wires: Yosys evaluates a function called
  // inside a property expression wrongly.
  wire active_legal = set_legal(active_set);
  wire request_legal_s2 = set_legal(req_set_s2);

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // cfg_done exactly CFG_LAT = 2 cycles after every seq_cfg_req, and at no
  // other time.
  cfg_done_after_request :
  assert property (@(posedge clk) cfg_done == cfg_req_s2);

  // Rejected exactly when the requested set breaks a rule.
  cfg_reject_iff_illegal :
  assert property (@(posedge clk) cfg_reject == (cfg_req_s2 && !request_legal_s2));

  // The active set, its reset value included, is always legal.
  cfg_active_legal :
  assert property (@(posedge clk) active_legal);

  // It changes only with an accepted set, and then holds the set requested.
  cfg_active_changes_on_accept :
  assert property (@(posedge clk) !formal_started_q || (active_raw == active_raw_q) || cfg_accept);

  cfg_active_is_requested :
  assert property (@(posedge clk) !cfg_accept || (active_set == req_set_s2));

  // ---------------------------------------------------------------------------
  // Reachability, so that the proof cannot pass vacuously: a rejected set,
  // and an accepted set that changes the active set.
  // ---------------------------------------------------------------------------
  cover property (@(posedge clk) cfg_reject);
  cover property (@(posedge clk) cfg_accept && (active_raw != active_raw_q));

endmodule
