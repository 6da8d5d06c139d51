// arbor-dwt top level: JPEG 2000 wavelet front end (level shift, RCT and the
// reversible 5/3 2-D transform in tile memory) behind an APB register file,
// with a pixel input stream and a coefficient output stream. Wiring only,
// plus the ownership mux of the tile-memory port.

module arbor_dwt (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq,
    pix_valid,
    pix_ready,
    pix_data,
    pix_last,
    coef_valid,
    coef_ready,
    coef_data,
    coef_lanes,
    coef_level,
    coef_band,
    coef_row,
    coef_col,
    coef_last,
    coef_abort
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  `include "arbor_dwt_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [APB_ADDR_W-1:0] apb_paddr;
  input wire [APB_DATA_W-1:0] apb_pwdata;
  input wire [APB_DATA_W/8-1:0] apb_pstrb;
  output wire [APB_DATA_W-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;
  output wire irq;
  input wire pix_valid;
  output wire pix_ready;
  input wire [LANES*PIX_W-1:0] pix_data;
  input wire pix_last;
  output wire coef_valid;
  input wire coef_ready;
  output wire [LANES*COEF_W-1:0] coef_data;
  output wire [LANES-1:0] coef_lanes;
  output wire [LEVEL_W-1:0] coef_level;
  output wire [1:0] coef_band;
  output wire [POS_W-1:0] coef_row;
  output wire [POS_W-1:0] coef_col;
  output wire coef_last;
  output wire coef_abort;

  // ---------------------------------------------------------------------------
  // Unit outputs, named after the driving unit's ports
  // ---------------------------------------------------------------------------
  // Registers
  wire regs_shd_enable;
  wire regs_shd_signed;
  wire regs_shd_rct;
  wire regs_shd_gray;
  wire [CFG_LEVELS_W-1:0] regs_shd_levels;
  wire [SIZE_W-1:0] regs_shd_width;
  wire [SIZE_W-1:0] regs_shd_height;
  wire regs_start;
  wire regs_abort;
  wire regs_pending;
  // Configuration
  wire cfg_done;
  wire cfg_reject;
  wire cfg_act_enable;
  wire cfg_act_signed;
  wire cfg_act_rct;
  wire cfg_act_gray;
  wire [LEVEL_W-1:0] cfg_act_levels;
  wire [LOG2W_W-1:0] cfg_act_log2w;
  wire [LOG2W_W-1:0] cfg_act_log2h;
  // Ingest
  wire ing_load_done;
  wire ing_short_err;
  wire ing_long_err;
  wire ing_abort_taken;
  wire ing_discard_done;
  wire ing_mem_ce;
  wire ing_mem_we;
  wire [MEM_ADDR_W-1:0] ing_mem_addr;
  wire [LANES*WORD_W-1:0] ing_mem_wdata;
  // Sequencer
  wire seq_pending_clr;
  wire seq_busy;
  wire [PHASE_W-1:0] seq_phase;
  wire [LEVEL_W-1:0] seq_level;
  wire seq_cfg_req;
  wire seq_ing_start;
  wire seq_ing_abort;
  wire [LOG2W_W-1:0] seq_desc_log2w;
  wire [LOG2W_W-1:0] seq_desc_log2h;
  wire seq_desc_signed;
  wire seq_desc_rct;
  wire seq_desc_gray;
  wire seq_mem_own;
  wire seq_mem_ce;
  wire seq_mem_we;
  wire [MEM_ADDR_W-1:0] seq_mem_addr;
  wire [LANES*WORD_W-1:0] seq_mem_wdata;
  wire seq_lift_valid;
  wire [CTX_W-1:0] seq_lift_ctx;
  wire seq_lift_first;
  wire seq_lift_last;
  wire [LANES*COEF_W-1:0] seq_lift_data;
  wire seq_beat_lo_valid;
  wire seq_beat_hi_valid;
  wire [1:0] seq_beat_band_lo;
  wire [1:0] seq_beat_band_hi;
  wire [LEVEL_W-1:0] seq_beat_level;
  wire [POS_W-1:0] seq_beat_row;
  wire [POS_W-1:0] seq_beat_col;
  wire seq_beat_last;
  wire [LANES-1:0] seq_beat_lanes;
  wire seq_mark;
  // Lifting engines, lane i at [i*COEF_W +: COEF_W]. The engines' valid and
  // context outputs only repeat the sequencer's own tags; the bound memory
  // checker compares them, the design does not use them.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANES-1:0] lift_valid;
  wire [LANES*CTX_W-1:0] lift_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LANES*COEF_W-1:0] lift_lo;
  wire [LANES*COEF_W-1:0] lift_hi;
  // Output
  wire out_pop;
  wire out_tile_done;
  wire out_abort_done;

  // ---------------------------------------------------------------------------
  // Tile-memory port: the ingest owns it during LOAD, the sequencer during the
  // passes. seq_mem_own is a flop, so every SRAM input comes from a flop
  // through this mux.
  // ---------------------------------------------------------------------------
  wire mem_ce;
  wire mem_we;
  wire [MEM_ADDR_W-1:0] mem_addr;
  wire [LANES*WORD_W-1:0] mem_wdata;
  wire [LANES*WORD_W-1:0] mem_rdata;

  assign mem_ce = seq_mem_own ? seq_mem_ce : ing_mem_ce;
  assign mem_we = seq_mem_own ? seq_mem_we : ing_mem_we;
  assign mem_addr = seq_mem_own ? seq_mem_addr : ing_mem_addr;
  assign mem_wdata = seq_mem_own ? seq_mem_wdata : ing_mem_wdata;

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------
  arbor_dwt_regs #(
      .PIX_W(PIX_W),
      .MAX_TILE(MAX_TILE),
      .LEVELS_MAX(LEVELS_MAX)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .regs_shd_enable(regs_shd_enable),
      .regs_shd_signed(regs_shd_signed),
      .regs_shd_rct(regs_shd_rct),
      .regs_shd_gray(regs_shd_gray),
      .regs_shd_levels(regs_shd_levels),
      .regs_shd_width(regs_shd_width),
      .regs_shd_height(regs_shd_height),
      .regs_start(regs_start),
      .regs_abort(regs_abort),
      .regs_pending(regs_pending),
      .seq_pending_clr(seq_pending_clr),
      .seq_busy(seq_busy),
      .seq_phase(seq_phase),
      .seq_level(seq_level),
      .cfg_act_enable(cfg_act_enable),
      .cfg_act_signed(cfg_act_signed),
      .cfg_act_rct(cfg_act_rct),
      .cfg_act_gray(cfg_act_gray),
      .cfg_act_levels(cfg_act_levels),
      .cfg_act_log2w(cfg_act_log2w),
      .cfg_act_log2h(cfg_act_log2h),
      .cfg_reject(cfg_reject),
      .ing_short_err(ing_short_err),
      .ing_long_err(ing_long_err),
      .out_tile_done(out_tile_done),
      .out_abort_done(out_abort_done),
      .irq(irq)
  );

  arbor_dwt_cfg #(
      .PIX_W(PIX_W),
      .MAX_TILE(MAX_TILE),
      .LEVELS_MAX(LEVELS_MAX)
  ) u_cfg (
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

  arbor_dwt_ingest #(
      .PIX_W(PIX_W),
      .MAX_TILE(MAX_TILE),
      .LEVELS_MAX(LEVELS_MAX)
  ) u_ingest (
      .clk(clk),
      .rst_n(rst_n),
      .pix_valid(pix_valid),
      .pix_data(pix_data),
      .pix_last(pix_last),
      .pix_ready(pix_ready),
      .seq_ing_start(seq_ing_start),
      .seq_ing_abort(seq_ing_abort),
      .seq_desc_log2w(seq_desc_log2w),
      .seq_desc_log2h(seq_desc_log2h),
      .seq_desc_signed(seq_desc_signed),
      .seq_desc_rct(seq_desc_rct),
      .seq_desc_gray(seq_desc_gray),
      .ing_load_done(ing_load_done),
      .ing_short_err(ing_short_err),
      .ing_long_err(ing_long_err),
      .ing_abort_taken(ing_abort_taken),
      .ing_discard_done(ing_discard_done),
      .ing_mem_ce(ing_mem_ce),
      .ing_mem_we(ing_mem_we),
      .ing_mem_addr(ing_mem_addr),
      .ing_mem_wdata(ing_mem_wdata)
  );

  arbor_dwt_seq #(
      .PIX_W(PIX_W),
      .MAX_TILE(MAX_TILE),
      .LEVELS_MAX(LEVELS_MAX)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .regs_start(regs_start),
      .regs_abort(regs_abort),
      .regs_pending(regs_pending),
      .seq_pending_clr(seq_pending_clr),
      .seq_busy(seq_busy),
      .seq_phase(seq_phase),
      .seq_level(seq_level),
      .seq_cfg_req(seq_cfg_req),
      .cfg_done(cfg_done),
      .cfg_reject(cfg_reject),
      .cfg_act_enable(cfg_act_enable),
      .cfg_act_signed(cfg_act_signed),
      .cfg_act_rct(cfg_act_rct),
      .cfg_act_gray(cfg_act_gray),
      .cfg_act_levels(cfg_act_levels),
      .cfg_act_log2w(cfg_act_log2w),
      .cfg_act_log2h(cfg_act_log2h),
      .seq_ing_start(seq_ing_start),
      .seq_ing_abort(seq_ing_abort),
      .seq_desc_log2w(seq_desc_log2w),
      .seq_desc_log2h(seq_desc_log2h),
      .seq_desc_signed(seq_desc_signed),
      .seq_desc_rct(seq_desc_rct),
      .seq_desc_gray(seq_desc_gray),
      .ing_load_done(ing_load_done),
      .ing_short_err(ing_short_err),
      .ing_long_err(ing_long_err),
      .ing_abort_taken(ing_abort_taken),
      .ing_discard_done(ing_discard_done),
      .seq_mem_own(seq_mem_own),
      .seq_mem_ce(seq_mem_ce),
      .seq_mem_we(seq_mem_we),
      .seq_mem_addr(seq_mem_addr),
      .seq_mem_wdata(seq_mem_wdata),
      .mem_rdata(mem_rdata),
      .seq_lift_valid(seq_lift_valid),
      .seq_lift_ctx(seq_lift_ctx),
      .seq_lift_first(seq_lift_first),
      .seq_lift_last(seq_lift_last),
      .seq_lift_data(seq_lift_data),
      .lift_lo(lift_lo),
      .lift_hi(lift_hi),
      .seq_beat_lo_valid(seq_beat_lo_valid),
      .seq_beat_hi_valid(seq_beat_hi_valid),
      .seq_beat_band_lo(seq_beat_band_lo),
      .seq_beat_band_hi(seq_beat_band_hi),
      .seq_beat_level(seq_beat_level),
      .seq_beat_row(seq_beat_row),
      .seq_beat_col(seq_beat_col),
      .seq_beat_last(seq_beat_last),
      .seq_beat_lanes(seq_beat_lanes),
      .seq_mark(seq_mark),
      .out_pop(out_pop)
  );

  // One lifting engine and one tile-memory bank per lane (component).
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      arbor_dwt_lift #(
          .PIX_W(PIX_W),
          .MAX_TILE(MAX_TILE),
          .LEVELS_MAX(LEVELS_MAX)
      ) u_lift (
          .clk(clk),
          .rst_n(rst_n),
          .seq_lift_valid(seq_lift_valid),
          .seq_lift_ctx(seq_lift_ctx),
          .seq_lift_first(seq_lift_first),
          .seq_lift_last(seq_lift_last),
          .seq_lift_data(seq_lift_data[lane*COEF_W+:COEF_W]),
          .lift_valid(lift_valid[lane]),
          .lift_ctx(lift_ctx[lane*CTX_W+:CTX_W]),
          .lift_lo(lift_lo[lane*COEF_W+:COEF_W]),
          .lift_hi(lift_hi[lane*COEF_W+:COEF_W])
      );

      arbor_sram_sp #(
          .ADDR_W(MEM_ADDR_W),
          .DATA_W(WORD_W)
      ) u_mem (
          .clk(clk),
          .mem_ce(mem_ce),
          .mem_we(mem_we),
          .mem_addr(mem_addr),
          .mem_wdata(mem_wdata[lane*WORD_W+:WORD_W]),
          .mem_rdata(mem_rdata[lane*WORD_W+:WORD_W])
      );
    end
  endgenerate

  arbor_dwt_out #(
      .PIX_W(PIX_W),
      .MAX_TILE(MAX_TILE),
      .LEVELS_MAX(LEVELS_MAX)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .seq_beat_lo_valid(seq_beat_lo_valid),
      .seq_beat_hi_valid(seq_beat_hi_valid),
      .seq_beat_band_lo(seq_beat_band_lo),
      .seq_beat_band_hi(seq_beat_band_hi),
      .seq_beat_level(seq_beat_level),
      .seq_beat_row(seq_beat_row),
      .seq_beat_col(seq_beat_col),
      .seq_beat_last(seq_beat_last),
      .seq_beat_lanes(seq_beat_lanes),
      .seq_mark(seq_mark),
      .lift_lo(lift_lo),
      .lift_hi(lift_hi),
      .coef_valid(coef_valid),
      .coef_ready(coef_ready),
      .coef_data(coef_data),
      .coef_lanes(coef_lanes),
      .coef_level(coef_level),
      .coef_band(coef_band),
      .coef_row(coef_row),
      .coef_col(coef_col),
      .coef_last(coef_last),
      .coef_abort(coef_abort),
      .out_pop(out_pop),
      .out_tile_done(out_tile_done),
      .out_abort_done(out_abort_done)
  );

endmodule
