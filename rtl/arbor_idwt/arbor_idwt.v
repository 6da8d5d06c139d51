// arbor_idwt top level: inverse reversible 5/3 engine for JPEG 2000 decode
// (tagged coefficients in, inverse 2-D lifting in tile memory and, at level
// 1, line by line in the vertical unit; inverse RCT, level shift and clamp,
// raster pixels out) behind an APB register file. Wiring only, plus the
// ownership mux of the six tile-memory bank ports.

module arbor_idwt (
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
    coef_valid,
    coef_ready,
    coef_data,
    coef_lanes,
    coef_level,
    coef_band,
    coef_row,
    coef_col,
    coef_last,
    coef_abort,
    pix_valid,
    pix_ready,
    pix_data,
    pix_last,
    pix_abort
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  `include "arbor_idwt_defs.vh"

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
  input wire coef_valid;
  output wire coef_ready;
  input wire [COEF_BUS_W-1:0] coef_data;
  input wire [LANES-1:0] coef_lanes;
  input wire [LEVEL_W-1:0] coef_level;
  input wire [1:0] coef_band;
  input wire [POS_W-1:0] coef_row;
  input wire [POS_W-1:0] coef_col;
  input wire coef_last;
  input wire coef_abort;
  output wire pix_valid;
  input wire pix_ready;
  output wire [PIX_BUS_W-1:0] pix_data;
  output wire pix_last;
  output wire pix_abort;

  // ---------------------------------------------------------------------------
  // Nets, each named after the unit output that drives it
  // ---------------------------------------------------------------------------
  // arbor_idwt_regs
  wire ireg_shd_enable;
  wire ireg_shd_signed;
  wire ireg_shd_rct;
  wire ireg_shd_gray;
  wire [CFG_LEVELS_W-1:0] ireg_shd_levels;
  wire [SIZE_W-1:0] ireg_shd_width;
  wire [SIZE_W-1:0] ireg_shd_height;
  wire ireg_start;
  wire ireg_abort;
  wire ireg_pending;
  // arbor_dwt_cfg, reused with its own port names
  wire cfg_done;
  wire cfg_reject;
  wire cfg_act_enable;
  wire cfg_act_signed;
  wire cfg_act_rct;
  wire cfg_act_gray;
  wire [LEVEL_W-1:0] cfg_act_levels;
  wire [LOG2W_W-1:0] cfg_act_log2w;
  wire [LOG2W_W-1:0] cfg_act_log2h;
  // arbor_idwt_load
  wire ild_done;
  wire ild_err;
  wire ild_dup_err;
  wire ild_tag_err;
  wire ild_lane_err;
  wire ild_short_err;
  wire ild_long_err;
  wire ild_mark_err;
  wire ild_abort_taken;
  wire ild_discard_done;
  wire ild_clr_busy;
  wire [BANKS-1:0] ild_mem_ce;
  wire [BANKS-1:0] ild_mem_we;
  wire [BANKS*BANK_ADDR_W-1:0] ild_mem_addr;
  wire [BANKS*COEF_BUS_W-1:0] ild_mem_wdata;
  wire ild_rf_ren;
  wire [RF_ADDR_W-1:0] ild_rf_raddr;
  wire ild_rf_wen;
  wire [RF_ADDR_W-1:0] ild_rf_waddr;
  wire [RF_DATA_W-1:0] ild_rf_wdata;
  wire [RF_DATA_W-1:0] ild_rf_wmask;
  // arbor_idwt_seq
  wire iseq_pending_clr;
  wire iseq_busy;
  wire [PHASE_W-1:0] iseq_phase;
  wire [LEVEL_W-1:0] iseq_level;
  wire iseq_cfg_req;
  wire iseq_ld_start;
  wire iseq_ld_abort;
  wire [LOG2W_W-1:0] iseq_desc_log2w;
  wire [LOG2W_W-1:0] iseq_desc_log2h;
  wire [LEVEL_W-1:0] iseq_desc_levels;
  wire iseq_desc_signed;
  wire iseq_desc_rct;
  wire iseq_desc_gray;
  wire iseq_mem_own;
  wire [BANKS-1:0] iseq_mem_ce;
  wire [BANKS-1:0] iseq_mem_we;
  wire [BANKS*BANK_ADDR_W-1:0] iseq_mem_addr;
  wire [BANKS*COEF_BUS_W-1:0] iseq_mem_wdata;
  wire iseq_lift_valid;
  wire [CTX_W-1:0] iseq_lift_ctx;
  wire iseq_lift_first;
  wire iseq_lift_last;
  wire [COEF_BUS_W-1:0] iseq_lift_data;
  wire iseq_vl_valid;
  wire iseq_vl_flush;
  wire iseq_vl_odd;
  wire [POS_W-1:0] iseq_vl_pair;
  wire iseq_pix_valid;
  wire iseq_pix_last;
  wire iseq_mark;
  // arbor_idwt_lift x3, lane l at bit l or slice l. The engines' valid,
  // context and tail repeat the sequencer's own tags; only the bound
  // checkers read them.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANES-1:0] ilift_valid;
  wire [LANES*CTX_W-1:0] ilift_ctx;
  wire [LANES-1:0] ilift_tail;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [COEF_BUS_W-1:0] ilift_even;
  wire [COEF_BUS_W-1:0] ilift_odd;
  wire [LANES-1:0] ilift_sat;
  // arbor_idwt_vlift
  wire ivl_rf_ren;
  wire [VL_RF_ADDR_W-1:0] ivl_rf_raddr;
  wire ivl_rf_wen;
  wire [VL_RF_ADDR_W-1:0] ivl_rf_waddr;
  wire [LANES*VL_RF_DATA_W-1:0] ivl_rf_wdata;
  wire [VL_RF_DATA_W-1:0] ivl_rf_wmask;
  wire ivl_pix_valid;
  wire ivl_pix_last;
  wire [COEF_BUS_W-1:0] ivl_even;
  wire [COEF_BUS_W-1:0] ivl_odd;
  wire ivl_mark;
  wire ivl_desc_signed;
  wire ivl_desc_rct;
  wire ivl_desc_gray;
  wire [LANES-1:0] ivl_sat;
  // arbor_idwt_out
  wire iout_pop;
  wire iout_clip;
  wire iout_tile_done;
  wire iout_abort_done;
  // Memories
  wire [BANKS*COEF_BUS_W-1:0] mem_rdata;
  wire [RF_DATA_W-1:0] rf_rdata;
  wire [LANES*VL_RF_DATA_W-1:0] vl_rf_rdata;

  // ---------------------------------------------------------------------------
  // Bank-port ownership: the load during LOAD and DISCARD, the sequencer in
  // the passes. iseq_mem_own and both owners' port signals are flops, so
  // every bank input comes from a flop through this one mux level.
  // ---------------------------------------------------------------------------
  wire [BANKS-1:0] bank_ce = iseq_mem_own ? iseq_mem_ce : ild_mem_ce;
  wire [BANKS-1:0] bank_we = iseq_mem_own ? iseq_mem_we : ild_mem_we;
  wire [BANKS*BANK_ADDR_W-1:0] bank_addr = iseq_mem_own ? iseq_mem_addr : ild_mem_addr;
  wire [BANKS*COEF_BUS_W-1:0] bank_wdata = iseq_mem_own ? iseq_mem_wdata : ild_mem_wdata;

  // ---------------------------------------------------------------------------
  // Registers and configuration
  // ---------------------------------------------------------------------------
  arbor_idwt_regs #(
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
      .ireg_shd_enable(ireg_shd_enable),
      .ireg_shd_signed(ireg_shd_signed),
      .ireg_shd_rct(ireg_shd_rct),
      .ireg_shd_gray(ireg_shd_gray),
      .ireg_shd_levels(ireg_shd_levels),
      .ireg_shd_width(ireg_shd_width),
      .ireg_shd_height(ireg_shd_height),
      .ireg_start(ireg_start),
      .ireg_abort(ireg_abort),
      .ireg_pending(ireg_pending),
      .iseq_pending_clr(iseq_pending_clr),
      .iseq_busy(iseq_busy),
      .iseq_phase(iseq_phase),
      .iseq_level(iseq_level),
      .cfg_act_enable(cfg_act_enable),
      .cfg_act_signed(cfg_act_signed),
      .cfg_act_rct(cfg_act_rct),
      .cfg_act_gray(cfg_act_gray),
      .cfg_act_levels(cfg_act_levels),
      .cfg_act_log2w(cfg_act_log2w),
      .cfg_act_log2h(cfg_act_log2h),
      .cfg_reject(cfg_reject),
      .ild_dup_err(ild_dup_err),
      .ild_tag_err(ild_tag_err),
      .ild_lane_err(ild_lane_err),
      .ild_short_err(ild_short_err),
      .ild_long_err(ild_long_err),
      .ild_mark_err(ild_mark_err),
      .ilift_sat(ivl_sat),
      .iout_clip(iout_clip),
      .iout_tile_done(iout_tile_done),
      .iout_abort_done(iout_abort_done),
      .irq(irq)
  );

  // arbor-dwt's configuration unit, unchanged: same shadow set, same rules.
  arbor_dwt_cfg #(
      .PIX_W(PIX_W),
      .MAX_TILE(MAX_TILE),
      .LEVELS_MAX(LEVELS_MAX)
  ) u_cfg (
      .clk(clk),
      .rst_n(rst_n),
      .regs_shd_enable(ireg_shd_enable),
      .regs_shd_signed(ireg_shd_signed),
      .regs_shd_rct(ireg_shd_rct),
      .regs_shd_gray(ireg_shd_gray),
      .regs_shd_levels(ireg_shd_levels),
      .regs_shd_width(ireg_shd_width),
      .regs_shd_height(ireg_shd_height),
      .seq_cfg_req(iseq_cfg_req),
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
  // Load, occupancy bitmap and sequencer
  // ---------------------------------------------------------------------------
  arbor_idwt_load #(
      .PIX_W(PIX_W),
      .MAX_TILE(MAX_TILE),
      .LEVELS_MAX(LEVELS_MAX)
  ) u_load (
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
      .iseq_ld_abort(iseq_ld_abort),
      .iseq_desc_log2w(iseq_desc_log2w),
      .iseq_desc_log2h(iseq_desc_log2h),
      .iseq_desc_levels(iseq_desc_levels),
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
      .ild_rf_raddr(ild_rf_raddr),
      .rf_rdata(rf_rdata),
      .ild_rf_wen(ild_rf_wen),
      .ild_rf_waddr(ild_rf_waddr),
      .ild_rf_wdata(ild_rf_wdata),
      .ild_rf_wmask(ild_rf_wmask)
  );

  arbor_rf_1r1w #(
      .ADDR_W(RF_ADDR_W),
      .DATA_W(RF_DATA_W)
  ) u_bitmap (
      .clk(clk),
      .rf_ren(ild_rf_ren),
      .rf_raddr(ild_rf_raddr),
      .rf_rdata(rf_rdata),
      .rf_wen(ild_rf_wen),
      .rf_waddr(ild_rf_waddr),
      .rf_wdata(ild_rf_wdata),
      .rf_wmask(ild_rf_wmask)
  );

  arbor_idwt_seq #(
      .PIX_W(PIX_W),
      .MAX_TILE(MAX_TILE),
      .LEVELS_MAX(LEVELS_MAX)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .ireg_start(ireg_start),
      .ireg_abort(ireg_abort),
      .ireg_pending(ireg_pending),
      .iseq_pending_clr(iseq_pending_clr),
      .iseq_busy(iseq_busy),
      .iseq_phase(iseq_phase),
      .iseq_level(iseq_level),
      .iseq_cfg_req(iseq_cfg_req),
      .cfg_done(cfg_done),
      .cfg_reject(cfg_reject),
      .cfg_act_enable(cfg_act_enable),
      .cfg_act_signed(cfg_act_signed),
      .cfg_act_rct(cfg_act_rct),
      .cfg_act_gray(cfg_act_gray),
      .cfg_act_levels(cfg_act_levels),
      .cfg_act_log2w(cfg_act_log2w),
      .cfg_act_log2h(cfg_act_log2h),
      .iseq_ld_start(iseq_ld_start),
      .iseq_ld_abort(iseq_ld_abort),
      .iseq_desc_log2w(iseq_desc_log2w),
      .iseq_desc_log2h(iseq_desc_log2h),
      .iseq_desc_levels(iseq_desc_levels),
      .iseq_desc_signed(iseq_desc_signed),
      .iseq_desc_rct(iseq_desc_rct),
      .iseq_desc_gray(iseq_desc_gray),
      .ild_done(ild_done),
      .ild_err(ild_err),
      .ild_abort_taken(ild_abort_taken),
      .ild_discard_done(ild_discard_done),
      .ild_clr_busy(ild_clr_busy),
      .iseq_mem_own(iseq_mem_own),
      .iseq_mem_ce(iseq_mem_ce),
      .iseq_mem_we(iseq_mem_we),
      .iseq_mem_addr(iseq_mem_addr),
      .iseq_mem_wdata(iseq_mem_wdata),
      .mem_rdata(mem_rdata),
      .iseq_lift_valid(iseq_lift_valid),
      .iseq_lift_ctx(iseq_lift_ctx),
      .iseq_lift_first(iseq_lift_first),
      .iseq_lift_last(iseq_lift_last),
      .iseq_lift_data(iseq_lift_data),
      .ilift_even(ilift_even),
      .ilift_odd(ilift_odd),
      .iseq_vl_valid(iseq_vl_valid),
      .iseq_vl_flush(iseq_vl_flush),
      .iseq_vl_odd(iseq_vl_odd),
      .iseq_vl_pair(iseq_vl_pair),
      .iseq_pix_valid(iseq_pix_valid),
      .iseq_pix_last(iseq_pix_last),
      .iseq_mark(iseq_mark),
      .iout_pop(iout_pop)
  );

  // ---------------------------------------------------------------------------
  // Tile memory: bank b of lane l is u_bank of g_bank[b].g_lane[l]; the
  // lanes of one bank share its address, chip enable and write enable.
  // ---------------------------------------------------------------------------
  genvar bank_idx;
  genvar lane_idx;
  generate
    for (bank_idx = 0; bank_idx < BANKS; bank_idx = bank_idx + 1) begin : g_bank
      for (lane_idx = 0; lane_idx < LANES; lane_idx = lane_idx + 1) begin : g_lane
        arbor_sram_sp #(
            .ADDR_W(BANK_ADDR_W),
            .DATA_W(COEF_W)
        ) u_bank (
            .clk(clk),
            .mem_ce(bank_ce[bank_idx]),
            .mem_we(bank_we[bank_idx]),
            .mem_addr(bank_addr[bank_idx*BANK_ADDR_W+:BANK_ADDR_W]),
            .mem_wdata(bank_wdata[(bank_idx*LANES+lane_idx)*COEF_W+:COEF_W]),
            .mem_rdata(mem_rdata[(bank_idx*LANES+lane_idx)*COEF_W+:COEF_W])
        );
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Inverse lifting engines, one per lane, on the sequencer's shared controls
  // ---------------------------------------------------------------------------
  arbor_idwt_lift #(
      .PIX_W(PIX_W),
      .MAX_TILE(MAX_TILE),
      .LEVELS_MAX(LEVELS_MAX)
  ) u_lift0 (
      .clk(clk),
      .rst_n(rst_n),
      .iseq_lift_valid(iseq_lift_valid),
      .iseq_lift_ctx(iseq_lift_ctx),
      .iseq_lift_first(iseq_lift_first),
      .iseq_lift_last(iseq_lift_last),
      .iseq_lift_data(iseq_lift_data[0*COEF_W+:COEF_W]),
      .ilift_valid(ilift_valid[0]),
      .ilift_ctx(ilift_ctx[0*CTX_W+:CTX_W]),
      .ilift_tail(ilift_tail[0]),
      .ilift_even(ilift_even[0*COEF_W+:COEF_W]),
      .ilift_odd(ilift_odd[0*COEF_W+:COEF_W]),
      .ilift_sat(ilift_sat[0])
  );

  arbor_idwt_lift #(
      .PIX_W(PIX_W),
      .MAX_TILE(MAX_TILE),
      .LEVELS_MAX(LEVELS_MAX)
  ) u_lift1 (
      .clk(clk),
      .rst_n(rst_n),
      .iseq_lift_valid(iseq_lift_valid),
      .iseq_lift_ctx(iseq_lift_ctx),
      .iseq_lift_first(iseq_lift_first),
      .iseq_lift_last(iseq_lift_last),
      .iseq_lift_data(iseq_lift_data[1*COEF_W+:COEF_W]),
      .ilift_valid(ilift_valid[1]),
      .ilift_ctx(ilift_ctx[1*CTX_W+:CTX_W]),
      .ilift_tail(ilift_tail[1]),
      .ilift_even(ilift_even[1*COEF_W+:COEF_W]),
      .ilift_odd(ilift_odd[1*COEF_W+:COEF_W]),
      .ilift_sat(ilift_sat[1])
  );

  arbor_idwt_lift #(
      .PIX_W(PIX_W),
      .MAX_TILE(MAX_TILE),
      .LEVELS_MAX(LEVELS_MAX)
  ) u_lift2 (
      .clk(clk),
      .rst_n(rst_n),
      .iseq_lift_valid(iseq_lift_valid),
      .iseq_lift_ctx(iseq_lift_ctx),
      .iseq_lift_first(iseq_lift_first),
      .iseq_lift_last(iseq_lift_last),
      .iseq_lift_data(iseq_lift_data[2*COEF_W+:COEF_W]),
      .ilift_valid(ilift_valid[2]),
      .ilift_ctx(ilift_ctx[2*CTX_W+:CTX_W]),
      .ilift_tail(ilift_tail[2]),
      .ilift_even(ilift_even[2*COEF_W+:COEF_W]),
      .ilift_odd(ilift_odd[2*COEF_W+:COEF_W]),
      .ilift_sat(ilift_sat[2])
  );

  // ---------------------------------------------------------------------------
  // Vertical unit: the level-1 column lifting behind the level-1 row pass,
  // its per-column state in one register file per lane (shared port
  // controls, the data of lane l at slice l)
  // ---------------------------------------------------------------------------
  arbor_idwt_vlift #(
      .PIX_W(PIX_W),
      .MAX_TILE(MAX_TILE),
      .LEVELS_MAX(LEVELS_MAX)
  ) u_vlift (
      .clk(clk),
      .rst_n(rst_n),
      .iseq_vl_valid(iseq_vl_valid),
      .iseq_vl_flush(iseq_vl_flush),
      .iseq_vl_odd(iseq_vl_odd),
      .iseq_vl_pair(iseq_vl_pair),
      .iseq_pix_valid(iseq_pix_valid),
      .iseq_pix_last(iseq_pix_last),
      .iseq_mark(iseq_mark),
      .iseq_desc_signed(iseq_desc_signed),
      .iseq_desc_rct(iseq_desc_rct),
      .iseq_desc_gray(iseq_desc_gray),
      .ilift_even(ilift_even),
      .ilift_odd(ilift_odd),
      .ilift_sat(ilift_sat),
      .ivl_rf_ren(ivl_rf_ren),
      .ivl_rf_raddr(ivl_rf_raddr),
      .vl_rf_rdata(vl_rf_rdata),
      .ivl_rf_wen(ivl_rf_wen),
      .ivl_rf_waddr(ivl_rf_waddr),
      .ivl_rf_wdata(ivl_rf_wdata),
      .ivl_rf_wmask(ivl_rf_wmask),
      .ivl_pix_valid(ivl_pix_valid),
      .ivl_pix_last(ivl_pix_last),
      .ivl_even(ivl_even),
      .ivl_odd(ivl_odd),
      .ivl_mark(ivl_mark),
      .ivl_desc_signed(ivl_desc_signed),
      .ivl_desc_rct(ivl_desc_rct),
      .ivl_desc_gray(ivl_desc_gray),
      .ivl_sat(ivl_sat)
  );

  genvar vstate_idx;
  generate
    for (vstate_idx = 0; vstate_idx < LANES; vstate_idx = vstate_idx + 1) begin : g_vstate
      arbor_rf_1r1w #(
          .ADDR_W(VL_RF_ADDR_W),
          .DATA_W(VL_RF_DATA_W)
      ) u_vstate (
          .clk(clk),
          .rf_ren(ivl_rf_ren),
          .rf_raddr(ivl_rf_raddr),
          .rf_rdata(vl_rf_rdata[vstate_idx*VL_RF_DATA_W+:VL_RF_DATA_W]),
          .rf_wen(ivl_rf_wen),
          .rf_waddr(ivl_rf_waddr),
          .rf_wdata(ivl_rf_wdata[vstate_idx*VL_RF_DATA_W+:VL_RF_DATA_W]),
          .rf_wmask(ivl_rf_wmask)
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Output: inverse RCT, level shift, clamp, pixel FIFO, fed by the vertical
  // unit (the unit's ports keep the names of their first sources)
  // ---------------------------------------------------------------------------
  arbor_idwt_out #(
      .PIX_W(PIX_W),
      .MAX_TILE(MAX_TILE),
      .LEVELS_MAX(LEVELS_MAX)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .iseq_pix_valid(ivl_pix_valid),
      .iseq_pix_last(ivl_pix_last),
      .iseq_mark(ivl_mark),
      .iseq_desc_signed(ivl_desc_signed),
      .iseq_desc_rct(ivl_desc_rct),
      .iseq_desc_gray(ivl_desc_gray),
      .ilift_even(ivl_even),
      .ilift_odd(ivl_odd),
      .pix_valid(pix_valid),
      .pix_ready(pix_ready),
      .pix_data(pix_data),
      .pix_last(pix_last),
      .pix_abort(pix_abort),
      .iout_pop(iout_pop),
      .iout_clip(iout_clip),
      .iout_tile_done(iout_tile_done),
      .iout_abort_done(iout_abort_done)
  );

endmodule
