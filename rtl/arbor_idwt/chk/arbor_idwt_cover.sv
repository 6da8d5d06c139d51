// arbor_idwt test-plan cover points, group by group as the specification's
// test plan lists them: phases, beat orders, errors, ABORT, configuration,
// bitmap, clamp, flow control and tile kinds. Counted by coverage builds;
// the design does not use them.

module arbor_idwt_cover (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pslverr,
    coef_valid,
    coef_ready,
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
    pix_abort,
    ireg_abort,
    iseq_phase,
    iseq_level,
    iseq_busy,
    iseq_pending_clr,
    iseq_ld_start,
    iseq_ld_abort,
    iseq_desc_log2w,
    iseq_desc_log2h,
    iseq_desc_levels,
    iseq_desc_signed,
    iseq_desc_rct,
    iseq_desc_gray,
    cfg_done,
    cfg_reject,
    cfg_act_enable,
    cfg_act_levels,
    cfg_act_log2w,
    cfg_act_log2h,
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
    ild_mem_we,
    iseq_start_check_q,
    iseq_tile_final_q,
    iseq_credit_stall,
    iseq_wq_fill,
    iout_fill_q,
    iout_clamp_pos,
    iout_clamp_neg,
    ilift_step1_sat,
    ilift_step2_sat,
    ivl_step1_sat,
    ivl_step2_sat,
    iseq_token_stall
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  `include "arbor_idwt_defs.vh"

  localparam logic [LOG2W_W-1:0] SIDE_8 = 3;
  localparam logic [LOG2W_W-1:0] SIDE_MAX = LOG2_TILE[LOG2W_W-1:0];
  localparam logic [LEVEL_W-1:0] LEVEL_TOP = LEVELS_MAX[LEVEL_W-1:0];
  localparam logic [LEVEL_W-1:0] LEVEL_ONE = 1;
  localparam logic [LEVEL_W-1:0] LEVEL_TWO = (LEVELS_MAX < 2) ? 1 : 2;
  // Forwarding distances in cycles: DUP_FWD in flight, and one beyond.
  localparam int DUP_HIST = DUP_FWD + 1;
  localparam int TAG_W = LEVEL_W + 2 + 2 * POS_W;
  localparam int ROW_STALL = MAX_TILE;
  localparam int STALL_W = $clog2(ROW_STALL + 1);
  localparam int WQ_FILL_W = $clog2(WQ_DEPTH) + 1;

  input logic clk;
  // disable iff samples the asynchronous reset on the clock, as a checker
  // should; Verilator reports that as mixed synchronous and async use.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic apb_psel;
  input logic apb_penable;
  input logic apb_pwrite;
  input logic [APB_ADDR_W-1:0] apb_paddr;
  // Only the command bits and the fields they gate are looked at.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [APB_DATA_W-1:0] apb_pwdata;
  /* verilator lint_on UNUSEDSIGNAL */
  input logic apb_pslverr;
  input logic coef_valid;
  input logic coef_ready;
  input logic [LEVEL_W-1:0] coef_level;
  input logic [1:0] coef_band;
  input logic [POS_W-1:0] coef_row;
  input logic [POS_W-1:0] coef_col;
  input logic coef_last;
  input logic coef_abort;
  input logic pix_valid;
  input logic pix_ready;
  // Only a 12-bit build reads the samples (the full-scale cover point).
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [PIX_BUS_W-1:0] pix_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input logic pix_last;
  input logic pix_abort;
  input logic ireg_abort;
  input logic [PHASE_W-1:0] iseq_phase;
  input logic [LEVEL_W-1:0] iseq_level;
  input logic iseq_busy;
  input logic iseq_pending_clr;
  input logic iseq_ld_start;
  input logic iseq_ld_abort;
  input logic [LOG2W_W-1:0] iseq_desc_log2w;
  input logic [LOG2W_W-1:0] iseq_desc_log2h;
  input logic [LEVEL_W-1:0] iseq_desc_levels;
  input logic iseq_desc_signed;
  input logic iseq_desc_rct;
  input logic iseq_desc_gray;
  input logic cfg_done;
  input logic cfg_reject;
  input logic cfg_act_enable;
  input logic [LEVEL_W-1:0] cfg_act_levels;
  input logic [LOG2W_W-1:0] cfg_act_log2w;
  input logic [LOG2W_W-1:0] cfg_act_log2h;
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
  input logic [BANKS-1:0] ild_mem_we;
  input logic iseq_start_check_q;
  input logic iseq_tile_final_q;
  input logic iseq_credit_stall;
  // Write-queue entries in the cycle, its pushes counted before its pop.
  input logic [WQ_FILL_W-1:0] iseq_wq_fill;
  input logic [OUT_CREDIT_W-1:0] iout_fill_q;
  input logic iout_clamp_pos;
  input logic iout_clamp_neg;
  input logic ilift_step1_sat;
  input logic ilift_step2_sat;
  input logic ivl_step1_sat;
  input logic ivl_step2_sat;
  input logic iseq_token_stall;

  // ---------------------------------------------------------------------------
  // Event decodes
  // ---------------------------------------------------------------------------
  wire beat_fire = coef_valid && coef_ready;
  wire pix_fire = pix_valid && pix_ready;
  wire apb_access = apb_psel && apb_penable;
  wire apb_cmd_wr = apb_access && apb_pwrite && (apb_paddr == REG_CMD);
  wire apb_start_wr = apb_cmd_wr && apb_pwdata[CMD_START_BIT];
  wire apb_update_wr = apb_cmd_wr && apb_pwdata[CMD_UPDATE_BIT];
  wire apb_shadow_wr = apb_access && apb_pwrite
      && ((apb_paddr == REG_CFG) || (apb_paddr == REG_SIZE));
  wire boundary_answer = cfg_done && !iseq_start_check_q;
  wire in_load = (iseq_phase == PHASE_LOAD);
  wire [TAG_W-1:0] beat_tag = {coef_level, coef_band, coef_row, coef_col};

  // Beats of the open tile so far (0, 1 or more) and the first beat's tag.
  logic [1:0] tile_beats_q;
  logic [TAG_W-1:0] first_tag_q;
  logic discarded_q;  // the last tile ended by an error or an abort
  logic after_reset_q;  // no tile started since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_beats_q  <= '0;
      first_tag_q   <= '0;
      discarded_q   <= 1'b0;
      after_reset_q <= 1'b1;
    end else begin
      if (iseq_ld_start) tile_beats_q <= '0;
      else if (beat_fire && in_load && (tile_beats_q != 2'd2)) tile_beats_q <= tile_beats_q + 1'b1;
      if (beat_fire && in_load && (tile_beats_q == 2'd0)) first_tag_q <= beat_tag;
      if (ild_err || ild_abort_taken) discarded_q <= 1'b1;
      else if (iseq_ld_start) discarded_q <= 1'b0;
      if (iseq_ld_start) after_reset_q <= 1'b0;
    end
  end

  wire second_beat = beat_fire && in_load && (tile_beats_q == 2'd1);
  wire [TAG_W-1:0] tag_emission_0 = {LEVEL_ONE, BAND_LH, {POS_W{1'b0}}, {POS_W{1'b0}}};
  wire [TAG_W-1:0] tag_emission_1 = {LEVEL_ONE, BAND_HL, {POS_W{1'b0}}, {POS_W{1'b0}}};
  wire [TAG_W-1:0] tag_resolution_0 = {iseq_desc_levels, BAND_LL, {POS_W{1'b0}}, {POS_W{1'b0}}};
  wire [TAG_W-1:0] tag_resolution_1 = {
    iseq_desc_levels, BAND_LL, {POS_W{1'b0}}, {{(POS_W - 1) {1'b0}}, 1'b1}
  };

  // Accepted beats of the last DUP_HIST cycles, for duplicate distances.
  logic [DUP_HIST-1:0] hist_fire_q;
  logic [TAG_W-1:0] hist_tag_q[DUP_HIST];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_fire_q <= '0;
      for (int age = 0; age < DUP_HIST; age++) hist_tag_q[age] <= '0;
    end else begin
      hist_fire_q   <= {hist_fire_q[DUP_HIST-2:0], beat_fire && in_load};
      hist_tag_q[0] <= beat_tag;
      for (int age = 1; age < DUP_HIST; age++) hist_tag_q[age] <= hist_tag_q[age-1];
    end
  end

  // Consecutive cycles of a pixel offered and refused, saturating.
  logic [STALL_W-1:0] stall_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stall_q <= '0;
    else if (!(pix_valid && !pix_ready)) stall_q <= '0;
    else if (stall_q != STALL_W'(ROW_STALL)) stall_q <= stall_q + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  genvar phase;
  generate
    for (phase = 0; phase < (1 << PHASE_W); phase = phase + 1) begin : g_phase
      c_phase_reached :
      cover property (@(posedge clk) disable iff (!rst_n) iseq_phase == PHASE_W'(phase));
    end
  endgenerate
  c_col_top_level :
  cover property (@(posedge clk) disable iff (!rst_n)
      iseq_phase == PHASE_COL && iseq_level == LEVEL_TOP);
  c_row_top_level :
  cover property (@(posedge clk) disable iff (!rst_n)
      iseq_phase == PHASE_ROW && iseq_level == LEVEL_TOP);
  c_col_level_one :
  cover property (@(posedge clk) disable iff (!rst_n)
      iseq_phase == PHASE_COL && iseq_level == LEVEL_ONE);
  c_row_level_one :
  cover property (@(posedge clk) disable iff (!rst_n)
      iseq_phase == PHASE_ROW && iseq_level == LEVEL_ONE);

  // ---------------------------------------------------------------------------
  // Beat order
  // ---------------------------------------------------------------------------
  c_order_emission :
  cover property (@(posedge clk) disable iff (!rst_n)
      second_beat && first_tag_q == tag_emission_0 && beat_tag == tag_emission_1);
  c_order_resolution :
  cover property (@(posedge clk) disable iff (!rst_n)
      second_beat && first_tag_q == tag_resolution_0 && beat_tag == tag_resolution_1);
  c_order_permuted :
  cover property (@(posedge clk) disable iff (!rst_n)
      second_beat && first_tag_q != tag_emission_0 && first_tag_q != tag_resolution_0);

  genvar distance;
  generate
    for (distance = 1; distance <= DUP_HIST; distance = distance + 1) begin : g_dup
      c_duplicate_at_distance :
      cover property (@(posedge clk) disable iff (!rst_n)
          beat_fire && in_load && hist_fire_q[distance-1] && hist_tag_q[distance-1] == beat_tag);
    end
  endgenerate

  genvar level;
  genvar band;
  generate
    for (level = 1; level <= LEVELS_MAX; level = level + 1) begin : g_level
      for (band = 0; band < 4; band = band + 1) begin : g_band
        // LL exists at the last level only.
        if (band != 0 || level == LEVELS_MAX) begin : g_exists
          c_band_at_level :
          cover property (@(posedge clk) disable iff (!rst_n)
              beat_fire && in_load && coef_level == LEVEL_W'(level) && coef_band == 2'(band)
              && (band != 0 || iseq_desc_levels == LEVEL_W'(level)));
        end
      end
    end
  endgenerate

  c_load_writes_bank0 :
  cover property (@(posedge clk) disable iff (!rst_n) ild_mem_we[0]);
  c_load_writes_bank1 :
  cover property (@(posedge clk) disable iff (!rst_n) ild_mem_we[1]);

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------
  // The six causes, DUP_ERR .. MARK_ERR.
  wire [5:0] err_causes = {
    ild_mark_err, ild_long_err, ild_short_err, ild_lane_err, ild_tag_err, ild_dup_err
  };
  genvar cause;
  generate
    for (cause = 0; cause < 6; cause = cause + 1) begin : g_cause
      c_err_cause :
      cover property (@(posedge clk) disable iff (!rst_n) err_causes[cause]);
    end
  endgenerate
  c_err_end_seen :
  cover property (@(posedge clk) disable iff (!rst_n) ild_err && ild_discard_done);
  c_err_then_discard :
  cover property (@(posedge clk) disable iff (!rst_n)
      iseq_phase == PHASE_DISCARD && ild_discard_done);
  c_marker_first_beat :
  cover property (@(posedge clk) disable iff (!rst_n)
      beat_fire && in_load && coef_abort && tile_beats_q == 2'd0);
  c_start_while_busy :
  cover property (@(posedge clk) disable iff (!rst_n) apb_start_wr && iseq_busy);
  c_apb_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n) apb_access && apb_pslverr);
  c_apb_unaligned :
  cover property (@(posedge clk) disable iff (!rst_n) apb_access && apb_paddr[1:0] != 2'b00);
  // Without disable iff: the reset is the event.
  c_reset_in_load :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(iseq_phase) == PHASE_LOAD);
  c_reset_in_passes :
  cover property (@(posedge clk) !rst_n && $past(
      rst_n
  ) && ($past(
      iseq_phase
  ) inside {PHASE_ROW, PHASE_COL, PHASE_DRAIN}));

  // ---------------------------------------------------------------------------
  // ABORT
  // ---------------------------------------------------------------------------
  c_abort_load_before_beat :
  cover property (@(posedge clk) disable iff (!rst_n) ireg_abort && in_load && tile_beats_q == 2'd0);
  c_abort_load_mid_tile :
  cover property (@(posedge clk) disable iff (!rst_n)
      ireg_abort && in_load && tile_beats_q != 2'd0 && !ild_done);
  c_abort_on_load_done :
  cover property (@(posedge clk) disable iff (!rst_n) ireg_abort && in_load && ild_done);
  c_abort_with_error :
  cover property (@(posedge clk) disable iff (!rst_n) iseq_ld_abort && ild_err);
  c_abort_col_upper :
  cover property (@(posedge clk) disable iff (!rst_n)
      ireg_abort && iseq_phase == PHASE_COL && iseq_level != LEVEL_ONE);
  // COL(1): the flush behind ROW(1).
  c_abort_col_one :
  cover property (@(posedge clk) disable iff (!rst_n)
      ireg_abort && iseq_phase == PHASE_COL && iseq_level == LEVEL_ONE);
  c_abort_row_upper :
  cover property (@(posedge clk) disable iff (!rst_n)
      ireg_abort && iseq_phase == PHASE_ROW && iseq_level != LEVEL_ONE);
  c_abort_row_one :
  cover property (@(posedge clk) disable iff (!rst_n)
      ireg_abort && iseq_phase == PHASE_ROW && iseq_level == LEVEL_ONE);
  c_abort_drain :
  cover property (@(posedge clk) disable iff (!rst_n)
      ireg_abort && iseq_phase == PHASE_DRAIN && !iseq_tile_final_q);
  c_abort_after_last_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      ireg_abort && iseq_phase == PHASE_DRAIN && iseq_tile_final_q);
  // Phases in which no tile is in flight.
  localparam logic [3*PHASE_W-1:0] IDLE_PHASES = {PHASE_MARK, PHASE_DISCARD, PHASE_IDLE};
  genvar quiet;
  generate
    for (quiet = 0; quiet < 3; quiet = quiet + 1) begin : g_abort_ignored
      c_abort_ignored :
      cover property (@(posedge clk) disable iff (!rst_n)
          ireg_abort && iseq_phase == IDLE_PHASES[quiet*PHASE_W+:PHASE_W]);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  c_change_at_boundary :
  cover property (@(posedge clk) disable iff (!rst_n)
      boundary_answer && !cfg_reject && (cfg_act_log2w != $past(
      cfg_act_log2w
  ) || cfg_act_log2h != $past(
      cfg_act_log2h
  ) || cfg_act_levels != $past(
      cfg_act_levels
  )));
  c_reject_at_boundary :
  cover property (@(posedge clk) disable iff (!rst_n) boundary_answer && cfg_reject);
  c_reject_at_start :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_done && iseq_start_check_q && cfg_reject);
  c_enable_cleared :
  cover property (@(posedge clk) disable iff (!rst_n)
      boundary_answer && !cfg_reject && !cfg_act_enable);
  c_start_with_update :
  cover property (@(posedge clk) disable iff (!rst_n) apb_start_wr && apb_update_wr && !iseq_busy);
  c_update_as_consumed :
  cover property (@(posedge clk) disable iff (!rst_n) $past(apb_update_wr) && iseq_pending_clr);
  c_shadow_write_last_beat :
  cover property (@(posedge clk) disable iff (!rst_n) apb_shadow_wr && beat_fire && coef_last);
  c_update_last_beat :
  cover property (@(posedge clk) disable iff (!rst_n) apb_update_wr && beat_fire && coef_last);

  // ---------------------------------------------------------------------------
  // Bitmap
  // ---------------------------------------------------------------------------
  c_bound_waits_clear_discard :
  cover property (@(posedge clk) disable iff (!rst_n)
      iseq_phase == PHASE_BOUND && ild_clr_busy && discarded_q);
  c_bound_waits_clear_reset :
  cover property (@(posedge clk) disable iff (!rst_n)
      iseq_phase == PHASE_BOUND && ild_clr_busy && after_reset_q);

  // ---------------------------------------------------------------------------
  // Clamp and saturation
  // ---------------------------------------------------------------------------
  c_clamp_high :
  cover property (@(posedge clk) disable iff (!rst_n) iout_clamp_pos);
  c_clamp_low :
  cover property (@(posedge clk) disable iff (!rst_n) iout_clamp_neg);
  c_saturate_step1 :
  cover property (@(posedge clk) disable iff (!rst_n) ilift_step1_sat);
  c_saturate_step2 :
  cover property (@(posedge clk) disable iff (!rst_n) ilift_step2_sat);
  c_saturate_vertical_step1 :
  cover property (@(posedge clk) disable iff (!rst_n) ivl_step1_sat);
  c_saturate_vertical_step2 :
  cover property (@(posedge clk) disable iff (!rst_n) ivl_step2_sat);

  // ---------------------------------------------------------------------------
  // Flow control
  // ---------------------------------------------------------------------------
  c_stall_whole_row :
  cover property (@(posedge clk) disable iff (!rst_n) stall_q == STALL_W'(ROW_STALL));
  c_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) iout_fill_q == OUT_CREDIT_W'(OUT_FIFO_DEPTH));
  c_read_waits_credit :
  cover property (@(posedge clk) disable iff (!rst_n) iseq_credit_stall);
  c_token_waits_credit :
  cover property (@(posedge clk) disable iff (!rst_n) iseq_token_stall);
  c_write_queue_three :
  cover property (@(posedge clk) disable iff (!rst_n) iseq_wq_fill == WQ_FILL_W'(3));

  // ---------------------------------------------------------------------------
  // Tiles
  // ---------------------------------------------------------------------------
  c_tile_rct :
  cover property (@(posedge clk) disable iff (!rst_n) iseq_ld_start && iseq_desc_rct);
  c_tile_bypass :
  cover property (@(posedge clk) disable iff (!rst_n)
      iseq_ld_start && !iseq_desc_rct && !iseq_desc_gray);
  c_tile_gray :
  cover property (@(posedge clk) disable iff (!rst_n) iseq_ld_start && iseq_desc_gray);
  c_tile_signed :
  cover property (@(posedge clk) disable iff (!rst_n) iseq_ld_start && iseq_desc_signed);
  c_tile_unsigned :
  cover property (@(posedge clk) disable iff (!rst_n) iseq_ld_start && !iseq_desc_signed);
  c_tile_8x8_two_levels :
  cover property (@(posedge clk) disable iff (!rst_n)
      iseq_ld_start && iseq_desc_log2w == SIDE_8 && iseq_desc_log2h == SIDE_8
      && iseq_desc_levels == LEVEL_TWO);
  c_tile_largest_most_levels :
  cover property (@(posedge clk) disable iff (!rst_n)
      iseq_ld_start && iseq_desc_log2w == SIDE_MAX && iseq_desc_log2h == SIDE_MAX
      && iseq_desc_levels == LEVEL_TOP);
  c_tile_not_square :
  cover property (@(posedge clk) disable iff (!rst_n)
      iseq_ld_start && iseq_desc_log2w != iseq_desc_log2h);
  c_tile_done :
  cover property (@(posedge clk) disable iff (!rst_n) pix_fire && pix_last && !pix_abort);
  c_marker_done :
  cover property (@(posedge clk) disable iff (!rst_n) pix_fire && pix_abort);
  if (PIX_W == 12) begin : g_pix12
    c_full_scale_three_levels :
    cover property (@(posedge clk) disable iff (!rst_n)
        pix_fire && !pix_abort && !iseq_desc_signed && iseq_desc_levels == 3 && (&pix_data));
  end

endmodule

bind arbor_idwt arbor_idwt_cover #(
    .PIX_W(PIX_W),
    .MAX_TILE(MAX_TILE),
    .LEVELS_MAX(LEVELS_MAX)
) u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite(apb_pwrite),
    .apb_paddr(apb_paddr),
    .apb_pwdata(apb_pwdata),
    .apb_pslverr(apb_pslverr),
    .coef_valid(coef_valid),
    .coef_ready(coef_ready),
    .coef_level(coef_level),
    .coef_band(coef_band),
    .coef_row(coef_row),
    .coef_col(coef_col),
    .coef_last(coef_last),
    .coef_abort(coef_abort),
    .pix_valid(pix_valid),
    .pix_ready(pix_ready),
    .pix_data(pix_data),
    .pix_last(pix_last),
    .pix_abort(pix_abort),
    .ireg_abort(ireg_abort),
    .iseq_phase(iseq_phase),
    .iseq_level(iseq_level),
    .iseq_busy(iseq_busy),
    .iseq_pending_clr(iseq_pending_clr),
    .iseq_ld_start(iseq_ld_start),
    .iseq_ld_abort(iseq_ld_abort),
    .iseq_desc_log2w(iseq_desc_log2w),
    .iseq_desc_log2h(iseq_desc_log2h),
    .iseq_desc_levels(iseq_desc_levels),
    .iseq_desc_signed(iseq_desc_signed),
    .iseq_desc_rct(iseq_desc_rct),
    .iseq_desc_gray(iseq_desc_gray),
    .cfg_done(cfg_done),
    .cfg_reject(cfg_reject),
    .cfg_act_enable(cfg_act_enable),
    .cfg_act_levels(cfg_act_levels),
    .cfg_act_log2w(cfg_act_log2w),
    .cfg_act_log2h(cfg_act_log2h),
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
    .ild_mem_we(ild_mem_we),
    .iseq_start_check_q(u_seq.iseq_start_check_q),
    .iseq_tile_final_q(u_seq.iseq_tile_final_q),
    .iseq_credit_stall(u_seq.iseq_credit_stall),
    // The tail pairs of a column pass join a queue that still holds one.
    .iseq_wq_fill(u_seq.iseq_wq_count_q + u_seq.iseq_wq_push),
    .iout_fill_q(u_out.iout_fill_q),
    .iout_clamp_pos(u_out.iout_pair_s2 && !u_out.g_pixel[0].g_lane[0].iout_fits
        && !u_out.g_pixel[0].g_lane[0].iout_value[RCT_W-1]),
    .iout_clamp_neg(u_out.iout_pair_s2 && !u_out.g_pixel[0].g_lane[0].iout_fits
        && u_out.g_pixel[0].g_lane[0].iout_value[RCT_W-1]),
    .ilift_step1_sat(u_lift0.ilift_xe_sat_d),
    .ilift_step2_sat(u_lift0.ilift_xo_sat_d),
    .ivl_step1_sat(u_vlift.ivl_xn_sat_d[0]),
    .ivl_step2_sat(u_vlift.ivl_xo_sat_d[0]),
    .iseq_token_stall(u_seq.iseq_credit_stall && u_seq.iseq_pass_vflush_q)
);
