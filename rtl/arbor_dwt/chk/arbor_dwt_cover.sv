// arbor-dwt test-plan cover points: every phase, ABORT in each phase, the
// error table of the specification, configuration changes at boundaries,
// backpressure, a full output FIFO and a full write queue, and the corner
// cases of the requirements. Counted by the coverage build only.

module arbor_dwt_cover (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_paddr_low,
    apb_pslverr,
    irq,
    pix_valid,
    pix_ready,
    pix_data,
    pix_last,
    coef_valid,
    coef_ready,
    regs_abort,
    regs_start_req,
    regs_update_req,
    regs_start_err,
    regs_shadow_wr,
    seq_phase,
    seq_level,
    seq_state_q,
    seq_start_check_q,
    seq_col_pass_q,
    seq_last_level,
    seq_pending_clr,
    seq_ing_start,
    seq_ing_abort,
    seq_desc_log2w,
    seq_desc_log2h,
    seq_desc_signed,
    seq_desc_rct,
    seq_desc_gray,
    seq_tile_levels_q,
    seq_credit_stall,
    seq_last_read_due,
    seq_wq_valid_q,
    cfg_done,
    cfg_reject,
    cfg_act_enable,
    cfg_act_levels,
    cfg_act_log2w,
    cfg_act_log2h,
    ing_state_q,
    ing_any_pix_q,
    ing_load_done,
    ing_short_err,
    ing_long_err,
    ing_discard_done,
    out_count_q,
    out_tile_done,
    out_abort_done
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  `include "arbor_dwt_defs.vh"

  // State encodings of arbor_dwt_seq and arbor_dwt_ingest.
  localparam int STATE_W = 4;
  localparam logic [STATE_W-1:0] ST_IDLE = 4'd0;
  localparam logic [STATE_W-1:0] ST_BOUND_WAIT = 4'd2;
  localparam logic [STATE_W-1:0] ST_LOAD = 4'd3;
  localparam logic [STATE_W-1:0] ST_DISCARD = 4'd4;
  localparam logic [STATE_W-1:0] ST_ROW = 4'd5;
  localparam logic [STATE_W-1:0] ST_COL = 4'd6;
  localparam logic [STATE_W-1:0] ST_DRAIN = 4'd7;
  localparam logic [1:0] ING_LOAD = 2'd1;
  localparam logic [1:0] ING_FLUSH = 2'd2;

  // Smallest legal side, and the largest level count it allows
  // ((8 >> L) >= 2).
  localparam logic [LOG2W_W-1:0] MIN_LOG2 = 3;
  localparam int SMALL_TILE_LEVELS = (LEVELS_MAX < 2) ? LEVELS_MAX : 2;
  localparam logic [LOG2W_W-1:0] MAX_LOG2 = LOG2_TILE[LOG2W_W-1:0];
  // A stall of a whole row of the largest tile, in beats.
  localparam int STALL_CYCLES = MAX_TILE;
  localparam int STALL_W = $clog2(STALL_CYCLES + 1);
  localparam logic [STALL_W-1:0] STALL_DONE = STALL_CYCLES[STALL_W-1:0];
  // Every credit held in the output unit: the FIFO one short of the pool,
  // the last beat in the output register.
  localparam logic [OUT_CREDIT_W-1:0] FIFO_FULL = OUT_CREDITS[OUT_CREDIT_W-1:0] - 1'b1;

  input logic clk;
  // disable iff samples the asynchronous reset on the clock, as a checker
  // should; Verilator reports that as mixed synchronous and async use.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic apb_psel;
  input logic apb_penable;
  input logic [1:0] apb_paddr_low;  // an aligned address has these bits zero
  input logic apb_pslverr;
  input logic irq;
  input logic pix_valid;
  input logic pix_ready;
  // Only a 12-bit build reads the samples (the full-scale cover point).
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [LANES*PIX_W-1:0] pix_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input logic pix_last;
  input logic coef_valid;
  input logic coef_ready;
  input logic regs_abort;
  input logic regs_start_req;
  input logic regs_update_req;
  input logic regs_start_err;
  input logic regs_shadow_wr;
  input logic [PHASE_W-1:0] seq_phase;
  input logic [LEVEL_W-1:0] seq_level;
  input logic [STATE_W-1:0] seq_state_q;
  input logic seq_start_check_q;
  input logic seq_col_pass_q;
  input logic seq_last_level;
  input logic seq_pending_clr;
  input logic seq_ing_start;
  input logic seq_ing_abort;
  input logic [LOG2W_W-1:0] seq_desc_log2w;
  input logic [LOG2W_W-1:0] seq_desc_log2h;
  input logic seq_desc_signed;
  input logic seq_desc_rct;
  input logic seq_desc_gray;
  input logic [LEVEL_W-1:0] seq_tile_levels_q;
  input logic seq_credit_stall;
  // The pass's last read is decided in this cycle unless ABORT stops it.
  input logic seq_last_read_due;
  input logic [COL_WQ_DEPTH-1:0] seq_wq_valid_q;  // column-pass write queue
  input logic cfg_done;
  input logic cfg_reject;
  input logic cfg_act_enable;
  input logic [LEVEL_W-1:0] cfg_act_levels;
  input logic [LOG2W_W-1:0] cfg_act_log2w;
  input logic [LOG2W_W-1:0] cfg_act_log2h;
  input logic [1:0] ing_state_q;
  input logic ing_any_pix_q;
  input logic ing_load_done;
  input logic ing_short_err;
  input logic ing_long_err;
  input logic ing_discard_done;
  input logic [OUT_CREDIT_W-1:0] out_count_q;
  input logic out_tile_done;
  input logic out_abort_done;

  wire pix_fire = pix_valid && pix_ready;
  wire last_pixel = pix_fire && pix_last;
  wire boundary_answer = cfg_done && !seq_start_check_q;
  wire tile_start_8x8 = seq_ing_start && (seq_desc_log2w == MIN_LOG2)
      && (seq_desc_log2h == MIN_LOG2);

  // Consecutive cycles with a beat offered and refused, saturating.
  logic [STALL_W-1:0] stall_cycles_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stall_cycles_q <= '0;
    else if (!(coef_valid && !coef_ready)) stall_cycles_q <= '0;
    else if (stall_cycles_q != STALL_DONE) stall_cycles_q <= stall_cycles_q + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Every STATUS.PHASE, and the last level's passes
  // ---------------------------------------------------------------------------
  c_phase_idle :
  cover property (@(posedge clk) disable iff (!rst_n) seq_phase == PHASE_IDLE);
  c_phase_bound :
  cover property (@(posedge clk) disable iff (!rst_n) seq_phase == PHASE_BOUND);
  c_phase_load :
  cover property (@(posedge clk) disable iff (!rst_n) seq_phase == PHASE_LOAD);
  c_phase_discard :
  cover property (@(posedge clk) disable iff (!rst_n) seq_phase == PHASE_DISCARD);
  c_phase_row :
  cover property (@(posedge clk) disable iff (!rst_n) seq_phase == PHASE_ROW);
  c_phase_col :
  cover property (@(posedge clk) disable iff (!rst_n) seq_phase == PHASE_COL);
  c_phase_drain :
  cover property (@(posedge clk) disable iff (!rst_n) seq_phase == PHASE_DRAIN);
  c_phase_mark :
  cover property (@(posedge clk) disable iff (!rst_n) seq_phase == PHASE_MARK);
  c_col_pass_levels_max :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_phase == PHASE_COL && seq_level == LEVELS_MAX[LEVEL_W-1:0]);

  // ---------------------------------------------------------------------------
  // ABORT, taken in every phase with a tile in flight, and ignored without one
  // ---------------------------------------------------------------------------
  c_abort_load :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_ing_abort && ing_any_pix_q && ing_state_q == ING_LOAD);
  c_abort_load_on_last_pixel :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_ing_abort && ing_any_pix_q && ing_state_q == ING_LOAD && last_pixel);
  c_abort_load_after_last_pixel :
  cover property (@(posedge clk) disable iff (!rst_n) seq_ing_abort && ing_state_q == ING_FLUSH);
  c_abort_on_load_done :
  cover property (@(posedge clk) disable iff (!rst_n)
      regs_abort && seq_state_q == ST_LOAD && ing_load_done);
  c_abort_row :
  cover property (@(posedge clk) disable iff (!rst_n) regs_abort && seq_state_q == ST_ROW);
  c_abort_col :
  cover property (@(posedge clk) disable iff (!rst_n) regs_abort && seq_state_q == ST_COL);
  c_abort_drain :
  cover property (@(posedge clk) disable iff (!rst_n) regs_abort && seq_state_q == ST_DRAIN);
  c_abort_after_last_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      regs_abort && seq_state_q == ST_DRAIN && !seq_col_pass_q && seq_last_level);
  c_abort_on_last_column_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      regs_abort && seq_state_q == ST_COL && seq_last_read_due);
  c_abort_drain_words_queued :
  cover property (@(posedge clk) disable iff (!rst_n)
      regs_abort && seq_state_q == ST_DRAIN && seq_wq_valid_q[0]);
  c_abort_ignored_idle :
  cover property (@(posedge clk) disable iff (!rst_n) regs_abort && seq_state_q == ST_IDLE);
  c_abort_ignored_before_first_pixel :
  cover property (@(posedge clk) disable iff (!rst_n)
      regs_abort && seq_state_q == ST_LOAD && !ing_any_pix_q && !pix_fire);
  c_abort_ignored_discard :
  cover property (@(posedge clk) disable iff (!rst_n) regs_abort && seq_state_q == ST_DISCARD);

  // ---------------------------------------------------------------------------
  // The error table
  // ---------------------------------------------------------------------------
  c_short_err :
  cover property (@(posedge clk) disable iff (!rst_n) ing_short_err);
  c_long_err :
  cover property (@(posedge clk) disable iff (!rst_n) ing_long_err);
  c_discard_ended :
  cover property (@(posedge clk) disable iff (!rst_n) seq_state_q == ST_DISCARD && ing_discard_done);
  c_marker_transferred :
  cover property (@(posedge clk) disable iff (!rst_n) out_abort_done);
  c_tile_transferred :
  cover property (@(posedge clk) disable iff (!rst_n) out_tile_done);
  c_start_while_busy :
  cover property (@(posedge clk) disable iff (!rst_n) regs_start_err);
  c_apb_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable && apb_pslverr);
  c_apb_unaligned :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_psel && !apb_penable && apb_paddr_low != 2'b00);
  c_irq_raised :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq));
  // Without disable iff: the reset itself is the event.
  c_reset_in_load :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(seq_phase) == PHASE_LOAD);
  c_reset_in_passes :
  cover property (@(posedge clk) !rst_n && $past(
      rst_n
  ) && ($past(
      seq_phase
  ) == PHASE_ROW || $past(
      seq_phase
  ) == PHASE_COL || $past(
      seq_phase
  ) == PHASE_DRAIN));

  // ---------------------------------------------------------------------------
  // Configuration: START, UPDATE and the boundary
  // ---------------------------------------------------------------------------
  c_cfg_change_at_boundary :
  cover property (@(posedge clk) disable iff (!rst_n)
      boundary_answer && !cfg_reject && (cfg_act_log2w != $past(
      cfg_act_log2w
  ) || cfg_act_log2h != $past(
      cfg_act_log2h
  ) || cfg_act_levels != $past(
      cfg_act_levels
  )));
  c_cfg_rejected_at_boundary :
  cover property (@(posedge clk) disable iff (!rst_n) boundary_answer && cfg_reject);
  c_cfg_rejected_at_start :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_done && seq_start_check_q && cfg_reject);
  c_disabled_at_boundary :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_state_q == ST_BOUND_WAIT && boundary_answer && !cfg_reject && !cfg_act_enable);
  c_update_as_pending_consumed :
  cover property (@(posedge clk) disable iff (!rst_n) regs_update_req && seq_pending_clr);
  c_start_with_update :
  cover property (@(posedge clk) disable iff (!rst_n)
      regs_start_req && regs_update_req && seq_state_q == ST_IDLE);
  c_shadow_write_on_last_pixel :
  cover property (@(posedge clk) disable iff (!rst_n) regs_shadow_wr && last_pixel);
  c_update_on_last_pixel :
  cover property (@(posedge clk) disable iff (!rst_n) regs_update_req && last_pixel);

  // ---------------------------------------------------------------------------
  // Flow control
  // ---------------------------------------------------------------------------
  c_backpressure_whole_row :
  cover property (@(posedge clk) disable iff (!rst_n) stall_cycles_q == STALL_DONE);
  c_output_unit_full :
  cover property (@(posedge clk) disable iff (!rst_n) out_count_q == FIFO_FULL && coef_valid);
  c_read_waits_for_credit :
  cover property (@(posedge clk) disable iff (!rst_n) seq_credit_stall);
  c_write_queue_peak :
  cover property (@(posedge clk) disable iff (!rst_n) &seq_wq_valid_q);

  // ---------------------------------------------------------------------------
  // Tiles: component modes, sizes, and 12-bit full scale at three levels
  // ---------------------------------------------------------------------------
  c_tile_rct :
  cover property (@(posedge clk) disable iff (!rst_n) seq_ing_start && seq_desc_rct);
  c_tile_bypass :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_ing_start && !seq_desc_rct && !seq_desc_gray);
  c_tile_gray :
  cover property (@(posedge clk) disable iff (!rst_n) seq_ing_start && seq_desc_gray);
  c_tile_signed :
  cover property (@(posedge clk) disable iff (!rst_n) seq_ing_start && seq_desc_signed);
  c_tile_8x8_most_levels :
  cover property (@(posedge clk) disable iff (!rst_n)
      tile_start_8x8 && seq_tile_levels_q == SMALL_TILE_LEVELS[LEVEL_W-1:0]);
  c_tile_largest_most_levels :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_ing_start && seq_desc_log2w == MAX_LOG2 && seq_desc_log2h == MAX_LOG2
      && seq_tile_levels_q == LEVELS_MAX[LEVEL_W-1:0]);
  c_tile_not_square :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_ing_start && seq_desc_log2w != seq_desc_log2h);
  // Only a 12-bit build can see 12-bit full scale.
  if (PIX_W == 12) begin : g_pix12
    c_full_scale_pix12_three_levels :
    cover property (@(posedge clk) disable iff (!rst_n)
        seq_state_q == ST_LOAD && seq_tile_levels_q == 3 && !seq_desc_signed
        && pix_fire && (&pix_data));
  end

endmodule

bind arbor_dwt arbor_dwt_cover #(
    .PIX_W(PIX_W),
    .MAX_TILE(MAX_TILE),
    .LEVELS_MAX(LEVELS_MAX)
) u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_paddr_low(apb_paddr[1:0]),
    .apb_pslverr(apb_pslverr),
    .irq(irq),
    .pix_valid(pix_valid),
    .pix_ready(pix_ready),
    .pix_data(pix_data),
    .pix_last(pix_last),
    .coef_valid(coef_valid),
    .coef_ready(coef_ready),
    .regs_abort(regs_abort),
    .regs_start_req(u_regs.regs_start_req),
    .regs_update_req(u_regs.regs_update_req),
    .regs_start_err(u_regs.regs_start_err),
    .regs_shadow_wr(u_regs.regs_cfg_wr || u_regs.regs_size_wr),
    .seq_phase(seq_phase),
    .seq_level(seq_level),
    .seq_state_q(u_seq.seq_state_q),
    .seq_start_check_q(u_seq.seq_start_check_q),
    .seq_col_pass_q(u_seq.seq_col_pass_q),
    .seq_last_level(u_seq.seq_last_level),
    .seq_pending_clr(seq_pending_clr),
    .seq_ing_start(seq_ing_start),
    .seq_ing_abort(seq_ing_abort),
    .seq_desc_log2w(seq_desc_log2w),
    .seq_desc_log2h(seq_desc_log2h),
    .seq_desc_signed(seq_desc_signed),
    .seq_desc_rct(seq_desc_rct),
    .seq_desc_gray(seq_desc_gray),
    .seq_tile_levels_q(u_seq.seq_tile_levels_q),
    .seq_credit_stall(u_seq.seq_reading && !u_seq.seq_read_slot_q && !regs_abort
        && u_seq.seq_rd_makes_beats && !u_seq.seq_credit_read_ok_q),
    .seq_last_read_due(u_seq.seq_reading && !u_seq.seq_read_slot_q && u_seq.seq_rd_last_read),
    .seq_wq_valid_q(u_seq.seq_wq_valid_q),
    .cfg_done(cfg_done),
    .cfg_reject(cfg_reject),
    .cfg_act_enable(cfg_act_enable),
    .cfg_act_levels(cfg_act_levels),
    .cfg_act_log2w(cfg_act_log2w),
    .cfg_act_log2h(cfg_act_log2h),
    .ing_state_q(u_ingest.ing_state_q),
    .ing_any_pix_q(u_ingest.ing_any_pix_q),
    .ing_load_done(ing_load_done),
    .ing_short_err(ing_short_err),
    .ing_long_err(ing_long_err),
    .ing_discard_done(ing_discard_done),
    .out_count_q(u_out.out_count_q),
    .out_tile_done(out_tile_done),
    .out_abort_done(out_abort_done)
);
