// Formal harness of the sequencer: tile FSM legal, output credits within the
// credit pool and never overspent, no beat in a column pass, port access only
// while owned and in its slot, marker never with a beat. The configuration,
// ingest and output units are free inputs held to their obligations in the
// specification, the active set to a legal one.

module arbor_dwt_seq_formal (
    clk,
    rst_n,
    regs_start,
    regs_abort,
    regs_pending,
    cfg_done,
    cfg_reject,
    cfg_act_enable,
    cfg_act_signed,
    cfg_act_rct,
    cfg_act_gray,
    cfg_act_levels,
    cfg_act_log2w,
    cfg_act_log2h,
    ing_load_done,
    ing_short_err,
    ing_long_err,
    ing_abort_taken,
    ing_discard_done,
    mem_rdata,
    lift_lo,
    lift_hi,
    out_pop
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 8;
  parameter LEVELS_MAX = 2;
  `include "arbor_dwt_defs.vh"

  // State encoding of arbor_dwt_seq.
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_BOUND_CHECK = 4'd1;
  localparam [3:0] ST_BOUND_WAIT = 4'd2;
  localparam [3:0] ST_LOAD = 4'd3;
  localparam [3:0] ST_DISCARD = 4'd4;
  localparam [3:0] ST_ROW = 4'd5;
  localparam [3:0] ST_COL = 4'd6;
  localparam [3:0] ST_DRAIN = 4'd7;
  localparam [3:0] ST_FLUSH = 4'd8;
  localparam [3:0] ST_MARK = 4'd9;
  // One bit wider than the credit count, so that a model overflow shows.
  localparam integer BEATS_W = OUT_CREDIT_W + 1;
  localparam [BEATS_W-1:0] CREDIT_POOL = OUT_CREDITS[BEATS_W-1:0];
  // Beats a row-pass read reserves (seq_rd_beats): HL alone; one pair or two
  // HLs; two pairs.
  localparam [2:0] READ_BEATS_ONE = 3'd1;
  localparam [2:0] READ_BEATS_TWO = 3'd2;
  localparam [2:0] READ_BEATS_FOUR = 3'd4;
  // Legal active set (the specification, section Validation): sides 8 to
  // MAX_TILE, 1 to LEVELS_MAX levels.
  localparam [LOG2W_W-1:0] LOG2_SIDE_MIN = 3;
  localparam [LOG2W_W-1:0] LOG2_SIDE_MAX = LOG2_TILE[LOG2W_W-1:0];
  localparam [LEVEL_W-1:0] LEVELS_MIN = 1;
  localparam [LEVEL_W-1:0] LEVELS_TOP = LEVELS_MAX[LEVEL_W-1:0];
  localparam integer ACT_W = 4 + LEVEL_W + 2 * LOG2W_W;

  input wire clk;
  input wire rst_n;
  input wire regs_start;
  input wire regs_abort;
  input wire regs_pending;
  input wire cfg_done;
  input wire cfg_reject;
  input wire cfg_act_enable;
  input wire cfg_act_signed;
  input wire cfg_act_rct;
  input wire cfg_act_gray;
  input wire [LEVEL_W-1:0] cfg_act_levels;
  input wire [LOG2W_W-1:0] cfg_act_log2w;
  input wire [LOG2W_W-1:0] cfg_act_log2h;
  input wire ing_load_done;
  input wire ing_short_err;
  input wire ing_long_err;
  input wire ing_abort_taken;
  input wire ing_discard_done;
  input wire [LANES*WORD_W-1:0] mem_rdata;
  input wire [LANES*COEF_W-1:0] lift_lo;
  input wire [LANES*COEF_W-1:0] lift_hi;
  input wire out_pop;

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

  arbor_dwt_seq #(
      .PIX_W(PIX_W),
      .MAX_TILE(MAX_TILE),
      .LEVELS_MAX(LEVELS_MAX)
  ) dut (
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

  // ---------------------------------------------------------------------------
  // Reset in the first cycle only; every harness register starts from it.
  // ---------------------------------------------------------------------------
  reg formal_started_q = 1'b0;
  always @(posedge clk) formal_started_q <= 1'b1;

  assume property (@(posedge clk) rst_n == formal_started_q);

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // cfg answers every request with cfg_done CFG_LAT = 2 cycles later, and
  // rejects only together with done.
  reg cfg_req_s1;
  reg cfg_req_s2;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_req_s1 <= 1'b0;
      cfg_req_s2 <= 1'b0;
    end else begin
      cfg_req_s1 <= seq_cfg_req;
      cfg_req_s2 <= cfg_req_s1;
    end
  end

  assume property (@(posedge clk) cfg_done == cfg_req_s2);
  assume property (@(posedge clk) !cfg_reject || cfg_done);

  // The active set is always legal: power-of-two sides 8 to MAX_TILE,
  // 1 <= L <= LEVELS_MAX, (min(W, H) >> L) >= 2 (log2 W > L and log2 H > L),
  // not GRAY with RCT. It changes only in a cycle with cfg_done and no
  // cfg_reject (a validation that accepts), and is stable otherwise.
  wire act_sides_legal = (cfg_act_log2w >= LOG2_SIDE_MIN) && (cfg_act_log2w <= LOG2_SIDE_MAX)
      && (cfg_act_log2h >= LOG2_SIDE_MIN) && (cfg_act_log2h <= LOG2_SIDE_MAX);
  wire act_levels_legal = (cfg_act_levels >= LEVELS_MIN) && (cfg_act_levels <= LEVELS_TOP)
      && (cfg_act_log2w > cfg_act_levels) && (cfg_act_log2h > cfg_act_levels);
  assume property (@(posedge clk) act_sides_legal && act_levels_legal
      && !(cfg_act_gray && cfg_act_rct));

  wire [ACT_W-1:0] act_set = {
    cfg_act_enable,
    cfg_act_signed,
    cfg_act_rct,
    cfg_act_gray,
    cfg_act_levels,
    cfg_act_log2w,
    cfg_act_log2h
  };
  reg [ACT_W-1:0] act_set_prev_q;  // only compared after the reset cycle
  always @(posedge clk) act_set_prev_q <= act_set;

  assume property (@(posedge clk) !formal_started_q || (act_set == act_set_prev_q)
      || (cfg_done && !cfg_reject));

  // The ingest ends a tile only during LOAD, with one end event at a time.
  wire [3:0] ing_end_events = {ing_load_done, ing_short_err, ing_long_err, ing_abort_taken};
  assume property (@(posedge clk) (ing_end_events == 4'd0) || (seq_phase == PHASE_LOAD));
  assume property (@(posedge clk) (ing_end_events & (ing_end_events - 4'd1)) == 4'd0);

  // The output unit returns a credit only for a beat that exists: a beat or
  // marker the sequencer sent in an earlier cycle and that was not popped.
  // This is looser than the real output unit, which needs four cycles.
  reg [BEATS_W-1:0] beats_outstanding_q;
  wire [1:0] beats_sent = {1'b0, seq_beat_lo_valid} + {1'b0, seq_beat_hi_valid} + {1'b0, seq_mark};
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) beats_outstanding_q <= {BEATS_W{1'b0}};
    else
      beats_outstanding_q <= beats_outstanding_q + {{(BEATS_W - 2) {1'b0}}, beats_sent}
          - {{(BEATS_W - 1) {1'b0}}, out_pop};
  end

  assume property (@(posedge clk) !out_pop || (beats_outstanding_q != {BEATS_W{1'b0}}));

  // ---------------------------------------------------------------------------
  // Credit bookkeeping: credits taken and not yet turned into beats, and the
  // beats the read pipeline and the pair tags still hold. A row-pass read of
  // word p > 0 completes a pair with its even sample, the last word another
  // with its odd sample; a pair makes 1 beat (HL) on an even row below the
  // last level, else 2; a column-pass read makes none; a marker makes 1.
  // ---------------------------------------------------------------------------
  localparam integer PT_VALID = 0;
  localparam integer PT_LO_BEAT = 3;
  localparam integer PT_HI_BEAT = 4;

  reg [BEATS_W-1:0] beats_reserved_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) beats_reserved_q <= {BEATS_W{1'b0}};
    else
      beats_reserved_q <= beats_reserved_q + {{(BEATS_W - 3) {1'b0}}, dut.seq_credit_take}
          - {{(BEATS_W - 2) {1'b0}}, beats_sent};
  end

  function [BEATS_W-1:0] tag_beats;
    input [PT_HI_BEAT:0] tag;
    begin
      tag_beats = tag[PT_VALID] ? ({{(BEATS_W - 1) {1'b0}}, tag[PT_LO_BEAT]}
          + {{(BEATS_W - 1) {1'b0}}, tag[PT_HI_BEAT]}) : {BEATS_W{1'b0}};
    end
  endfunction

  wire [BEATS_W-1:0] tag_beats_s0 = tag_beats(dut.seq_pair_tag_s0[PT_HI_BEAT:0]);
  wire [BEATS_W-1:0] tag_beats_s1 = tag_beats(dut.seq_pair_tag_s1[PT_HI_BEAT:0]);
  wire [BEATS_W-1:0] tag_beats_s2 = tag_beats(dut.seq_pair_tag_s2[PT_HI_BEAT:0]);
  wire [BEATS_W-1:0] tag_beats_s3 = tag_beats(dut.seq_pair_tag_s3[PT_HI_BEAT:0]);
  wire [BEATS_W-1:0] tag_beats_s4 = tag_beats(dut.seq_pair_tag_s4[PT_HI_BEAT:0]);
  function [BEATS_W-1:0] read_beats;
    input valid;
    input even_pair;  // the even sample completes a pair
    input odd_pair;  // the odd sample completes a pair
    input one_beat;  // a pair makes HL alone
    input col_pass;
    reg [BEATS_W-1:0] pair_beats;
    begin
      pair_beats = one_beat ? 1 : 2;
      read_beats = (!valid || col_pass) ? {BEATS_W{1'b0}}
          : (even_pair ? pair_beats : {BEATS_W{1'b0}}) + (odd_pair ? pair_beats : {BEATS_W{1'b0}});
    end
  endfunction

  wire one_beat_s0 = !dut.seq_rd_row_s0[0] && !dut.seq_last_level;
  wire one_beat_s1 = !dut.seq_rd_row_s1[0] && !dut.seq_last_level;
  wire one_beat_s2 = !dut.seq_rd_row_s2[0] && !dut.seq_last_level;
  wire [BEATS_W-1:0] read_beats_s0 = read_beats(
      dut.seq_rd_valid_s0,
      !dut.seq_rd_line_start_s0,
      dut.seq_rd_line_end_s0,
      one_beat_s0,
      dut.seq_col_pass_q
  );
  wire [BEATS_W-1:0] read_beats_s1 = read_beats(
      dut.seq_rd_valid_s1,
      !dut.seq_rd_line_start_s1,
      dut.seq_rd_line_end_s1,
      one_beat_s1,
      dut.seq_col_pass_q
  );
  wire [BEATS_W-1:0] read_beats_s2 = read_beats(
      dut.seq_rd_valid_s2, 1'b0, dut.seq_rd_line_end_s2, one_beat_s2, dut.seq_col_pass_q
  );
  wire [BEATS_W-1:0] beats_in_pipeline = read_beats_s0 + read_beats_s1 + read_beats_s2
      + tag_beats_s0 + tag_beats_s1 + tag_beats_s2 + tag_beats_s3 + tag_beats_s4
      + {{(BEATS_W - 1) {1'b0}}, seq_mark};

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  wire [BEATS_W-1:0] credit_wide = {1'b0, dut.seq_credit_q};
  wire [OUT_CREDIT_W-1:0] rd_beats_wide = {{(OUT_CREDIT_W - 3) {1'b0}}, dut.seq_rd_beats};
  wire [OUT_CREDIT_W-1:0] take_wide = {{(OUT_CREDIT_W - 3) {1'b0}}, dut.seq_credit_take};

  // Tile FSM: one of the named states.
  seq_state_named :
  assert property (@(posedge clk) (dut.seq_state_q == ST_IDLE)
      || (dut.seq_state_q == ST_BOUND_CHECK) || (dut.seq_state_q == ST_BOUND_WAIT)
      || (dut.seq_state_q == ST_LOAD) || (dut.seq_state_q == ST_DISCARD)
      || (dut.seq_state_q == ST_ROW) || (dut.seq_state_q == ST_COL)
      || (dut.seq_state_q == ST_DRAIN) || (dut.seq_state_q == ST_FLUSH)
      || (dut.seq_state_q == ST_MARK));

  // Credits: never above the pool (an underflow would wrap above it too),
  // never more taken in a cycle than are free, and free credits plus beats
  // sent but not yet popped never above the pool (the output unit cannot
  // overflow).
  seq_credit_within_pool :
  assert property (@(posedge clk) credit_wide <= CREDIT_POOL);

  seq_credit_no_underflow :
  assert property (@(posedge clk) take_wide <= dut.seq_credit_q);

  seq_credit_conserved :
  assert property (@(posedge clk) (credit_wide + beats_outstanding_q) <= CREDIT_POOL);

  // Bookkeeping that makes the credit properties inductive: every credit is
  // free, reserved by a read or marker still in the pipeline, or held by a
  // beat sent and not yet popped.
  seq_reserved_in_pipeline :
  assert property (@(posedge clk) beats_reserved_q == beats_in_pipeline);

  seq_outstanding_within_pool :
  assert property (@(posedge clk) beats_outstanding_q <= CREDIT_POOL);

  seq_credits_all_accounted :
  assert property (@(posedge clk)
      (credit_wide + beats_reserved_q + beats_outstanding_q) == CREDIT_POOL);

  seq_read_covered_by_credit :
  assert property (@(posedge clk) !dut.seq_rd_issue || (rd_beats_wide <= dut.seq_credit_q));

  seq_marker_covered_by_credit :
  assert property (@(posedge clk) !dut.seq_mark_send || (dut.seq_credit_q != 0));

  // Memory port: chip enable only while owned; reads in read slots, writes
  // in write slots.
  seq_ce_only_owned :
  assert property (@(posedge clk) !seq_mem_ce || seq_mem_own);

  seq_read_in_read_slot :
  assert property (@(posedge clk) !(seq_mem_ce && !seq_mem_we) || dut.seq_read_slot_q);

  seq_write_in_write_slot :
  assert property (@(posedge clk) !(seq_mem_ce && seq_mem_we) || !dut.seq_read_slot_q);

  // The column pass makes no beat (its reads reserving none is part of
  // seq_reserved_in_pipeline).
  seq_no_beat_in_column_pass :
  assert property (@(posedge clk) !(seq_beat_lo_valid || seq_beat_hi_valid) || !dut.seq_col_pass_q);

  // The abort marker never shares a cycle with a beat.
  seq_mark_without_beat :
  assert property (@(posedge clk) !seq_mark || !(seq_beat_lo_valid || seq_beat_hi_valid));

  // Not proved here: the bound of the column pass's write queue
  // (COL_WQ_DEPTH words). It follows from the port schedule (a pair row's
  // two pushes two cycles apart, the last two rows of a group four cycles
  // apart) and is not inductive without invariants of that schedule;
  // arbor_dwt_seq_chk and arbor_dwt_port_chk assert it in simulation.

  // ---------------------------------------------------------------------------
  // Reachability with legal tiles, so that the proof cannot pass vacuously: a
  // marker, a write on the port, row-pass reads reserving 1 credit (a word
  // p > 0, not the last, of an even row below the last level: HL alone), 2
  // (the last word of such a row, two HLs; or a middle word of an odd row or
  // of any row at the last level: one pair) and 4 (the last word of any row at
  // the last level, whose LL is a beat there, or of an odd row below it: two
  // pairs), and a beat in a cycle that returns a credit. A row pass begins
  // only after LOAD and the whole COL(1) of the 8 x 8 tile, some 86 cycles
  // after reset, so the cover task searches steps 91 to 103
  // (arbor_dwt_seq.sby); it reaches all six there.
  // ---------------------------------------------------------------------------
  cover property (@(posedge clk) seq_mark);
  cover property (@(posedge clk) seq_mem_ce && seq_mem_we);
  cover property (@(posedge clk) dut.seq_rd_issue && (dut.seq_rd_beats == READ_BEATS_ONE));
  cover property (@(posedge clk) dut.seq_rd_issue && (dut.seq_rd_beats == READ_BEATS_TWO));
  cover property (@(posedge clk) dut.seq_rd_issue && (dut.seq_rd_beats == READ_BEATS_FOUR));
  cover property (@(posedge clk) seq_beat_hi_valid && out_pop);

endmodule
