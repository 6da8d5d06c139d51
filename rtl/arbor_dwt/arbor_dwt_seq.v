// arbor-dwt sequencer: tile FSM and tile descriptor, the column and row passes
// of every level, tile-memory addresses and the read/write port schedule,
// output-FIFO credits, and the beat tags of the lifting-engine outputs
// (the specification, sections Tile FSM, Tile memory and Output stream).

module arbor_dwt_seq (
    clk,
    rst_n,
    regs_start,
    regs_abort,
    regs_pending,
    seq_pending_clr,
    seq_busy,
    seq_phase,
    seq_level,
    seq_cfg_req,
    cfg_done,
    cfg_reject,
    cfg_act_enable,
    cfg_act_signed,
    cfg_act_rct,
    cfg_act_gray,
    cfg_act_levels,
    cfg_act_log2w,
    cfg_act_log2h,
    seq_ing_start,
    seq_ing_abort,
    seq_desc_log2w,
    seq_desc_log2h,
    seq_desc_signed,
    seq_desc_rct,
    seq_desc_gray,
    ing_load_done,
    ing_short_err,
    ing_long_err,
    ing_abort_taken,
    ing_discard_done,
    seq_mem_own,
    seq_mem_ce,
    seq_mem_we,
    seq_mem_addr,
    seq_mem_wdata,
    mem_rdata,
    seq_lift_valid,
    seq_lift_ctx,
    seq_lift_first,
    seq_lift_last,
    seq_lift_data,
    lift_lo,
    lift_hi,
    seq_beat_lo_valid,
    seq_beat_hi_valid,
    seq_beat_band_lo,
    seq_beat_band_hi,
    seq_beat_level,
    seq_beat_row,
    seq_beat_col,
    seq_beat_last,
    seq_beat_lanes,
    seq_mark,
    out_pop
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  `include "arbor_dwt_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire regs_start;
  input wire regs_abort;
  input wire regs_pending;
  output reg seq_pending_clr;
  output reg seq_busy;
  output reg [PHASE_W-1:0] seq_phase;
  output reg [LEVEL_W-1:0] seq_level;
  output reg seq_cfg_req;
  input wire cfg_done;
  input wire cfg_reject;
  input wire cfg_act_enable;
  input wire cfg_act_signed;
  input wire cfg_act_rct;
  input wire cfg_act_gray;
  input wire [LEVEL_W-1:0] cfg_act_levels;
  input wire [LOG2W_W-1:0] cfg_act_log2w;
  input wire [LOG2W_W-1:0] cfg_act_log2h;
  output reg seq_ing_start;
  output wire seq_ing_abort;
  output reg [LOG2W_W-1:0] seq_desc_log2w;
  output reg [LOG2W_W-1:0] seq_desc_log2h;
  output reg seq_desc_signed;
  output reg seq_desc_rct;
  output reg seq_desc_gray;
  input wire ing_load_done;
  input wire ing_short_err;
  input wire ing_long_err;
  input wire ing_abort_taken;
  input wire ing_discard_done;
  output reg seq_mem_own;
  output reg seq_mem_ce;
  output reg seq_mem_we;
  output reg [MEM_ADDR_W-1:0] seq_mem_addr;
  output reg [LANES*WORD_W-1:0] seq_mem_wdata;
  input wire [LANES*WORD_W-1:0] mem_rdata;
  output reg seq_lift_valid;
  output reg [CTX_W-1:0] seq_lift_ctx;
  output reg seq_lift_first;
  output reg seq_lift_last;
  output wire [LANES*COEF_W-1:0] seq_lift_data;
  input wire [LANES*COEF_W-1:0] lift_lo;
  input wire [LANES*COEF_W-1:0] lift_hi;
  output wire seq_beat_lo_valid;
  output wire seq_beat_hi_valid;
  output wire [1:0] seq_beat_band_lo;
  output wire [1:0] seq_beat_band_hi;
  output wire [LEVEL_W-1:0] seq_beat_level;
  output wire [POS_W-1:0] seq_beat_row;
  output wire [POS_W-1:0] seq_beat_col;
  output wire seq_beat_last;
  output reg [LANES-1:0] seq_beat_lanes;
  output reg seq_mark;
  input wire out_pop;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  // Tile FSM. Every state reports one STATUS.PHASE code; BOUND has a check
  // and a wait sub-state, and an abort flush reports DRAIN.
  localparam integer STATE_W = 4;
  localparam [STATE_W-1:0] ST_IDLE = 4'd0;
  localparam [STATE_W-1:0] ST_BOUND_CHECK = 4'd1;  // boundary: UPDATE pending?
  localparam [STATE_W-1:0] ST_BOUND_WAIT = 4'd2;  // cfg validating the shadow set
  localparam [STATE_W-1:0] ST_LOAD = 4'd3;
  localparam [STATE_W-1:0] ST_DISCARD = 4'd4;
  localparam [STATE_W-1:0] ST_ROW = 4'd5;
  localparam [STATE_W-1:0] ST_COL = 4'd6;
  localparam [STATE_W-1:0] ST_DRAIN = 4'd7;  // pass barrier
  localparam [STATE_W-1:0] ST_FLUSH = 4'd8;  // abort: beats in flight leave
  localparam [STATE_W-1:0] ST_MARK = 4'd9;

  // A row-pass read of word p > 0 completes pair p - 1 of its row, the last
  // word also the row's last pair. A pair makes two beats, or HL alone on an
  // even row below the last level, whose LL is written back. The column pass
  // makes none.
  localparam [2:0] BEATS_NONE = 3'd0;
  localparam [2:0] BEATS_ONE = 3'd1;
  localparam [2:0] BEATS_TWO = 3'd2;
  localparam [2:0] BEATS_FOUR = 3'd4;
  localparam [2:0] BEATS_MARKER = 3'd1;  // equal to BEATS_ONE (guarded below)
  localparam [OUT_CREDIT_W-1:0] CREDIT_FULL = OUT_CREDITS[OUT_CREDIT_W-1:0];
  localparam [OUT_CREDIT_W-1:0] CREDIT_READ_MIN = BEATS_PER_READ_MAX[OUT_CREDIT_W-1:0];
  // Steps of the credit count, two's complement.
  localparam [OUT_CREDIT_W-1:0] CREDIT_KEEP = {OUT_CREDIT_W{1'b0}};
  localparam [OUT_CREDIT_W-1:0] CREDIT_UP_1 = {{(OUT_CREDIT_W - 1) {1'b0}}, 1'b1};
  localparam [OUT_CREDIT_W-1:0] CREDIT_DOWN_1 = {OUT_CREDIT_W{1'b1}};
  localparam [OUT_CREDIT_W-1:0] CREDIT_DOWN_2 = {{(OUT_CREDIT_W - 2) {1'b1}}, 2'b10};
  localparam [OUT_CREDIT_W-1:0] CREDIT_DOWN_3 = {{(OUT_CREDIT_W - 2) {1'b1}}, 2'b01};
  localparam [OUT_CREDIT_W-1:0] CREDIT_DOWN_4 = {{(OUT_CREDIT_W - 3) {1'b1}}, 3'b100};

  localparam [LEVEL_W-1:0] LEVEL_ONE = 1;
  localparam [LEVEL_W-1:0] LEVEL_NONE = 0;
  localparam [LEVEL_W-1:0] RST_LEVELS = LEVELS_MAX[LEVEL_W-1:0];
  localparam [LOG2W_W-1:0] RST_LOG2 = LOG2_TILE[LOG2W_W-1:0];

  // Pair tag: what the engine output triggered by a sample is, carried with
  // the sample for LIFT_LAT cycles. Fields from bit 0 upwards.
  localparam integer PT_VALID = 0;  // the engines present a pair
  localparam integer PT_WRITE = 1;  // the pair completes its write-back words
  localparam integer PT_HOLD = 2;  // the pair is the low half of write-back words
  localparam integer PT_LO_BEAT = 3;  // lo is a beat
  localparam integer PT_HI_BEAT = 4;  // hi is a beat
  localparam integer PT_FINAL = 5;  // hi is the final beat of the tile
  localparam integer PT_CTX = 6;
  localparam integer PT_ROW = PT_CTX + CTX_W;  // row pass: level row i; column: 2n
  localparam integer PT_COL = PT_ROW + ROW_W;  // row pass: pair n; column: word 2g + h
  localparam integer PAIR_TAG_W = PT_COL + POS_W;

  function [PHASE_W-1:0] phase_of;
    input [STATE_W-1:0] state;
    begin
      case (state)
        ST_BOUND_CHECK, ST_BOUND_WAIT: phase_of = PHASE_BOUND;
        ST_LOAD: phase_of = PHASE_LOAD;
        ST_DISCARD: phase_of = PHASE_DISCARD;
        ST_ROW: phase_of = PHASE_ROW;
        ST_COL: phase_of = PHASE_COL;
        ST_DRAIN, ST_FLUSH: phase_of = PHASE_DRAIN;
        ST_MARK: phase_of = PHASE_MARK;
        default: phase_of = PHASE_IDLE;
      endcase
    end
  endfunction

  function in_pass;
    input [STATE_W-1:0] state;
    begin
      in_pass = (state == ST_ROW) || (state == ST_COL) || (state == ST_DRAIN)
          || (state == ST_FLUSH);
    end
  endfunction

  // Level-1 masks, thermometer decodes of the descriptor (no adder):
  // H - 1 = 2^(log2 H) - 1 and W / 2 - 1 = 2^(log2 W - 1) - 1.
  function [ROW_W-1:0] rows_mask;
    input [LOG2W_W-1:0] log2_height;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < ROW_W; bit_index = bit_index + 1) begin
        rows_mask[bit_index] = (bit_index < log2_height);
      end
    end
  endfunction

  function [WCOL_W-1:0] words_mask;
    input [LOG2W_W-1:0] log2_width;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < WCOL_W; bit_index = bit_index + 1) begin
        words_mask[bit_index] = (bit_index + 1 < log2_width);
      end
    end
  endfunction

  function [PAIR_TAG_W-1:0] pair_tag;
    input valid;
    input write;
    input hold;
    input lo_beat;
    input hi_beat;
    input final_beat;
    input [CTX_W-1:0] ctx;
    input [ROW_W-1:0] row;
    input [POS_W-1:0] col;
    begin
      pair_tag = {col, row, ctx, final_beat, hi_beat, lo_beat, hold, write, valid};
    end
  endfunction

  // ---------------------------------------------------------------------------
  // State and descriptor registers
  // ---------------------------------------------------------------------------
  reg [STATE_W-1:0] seq_state_q;
  reg [STATE_W-1:0] seq_state_d;
  reg seq_start_check_q;  // the validation in progress is a START
  reg seq_discard_wait_q;  // the ingest still drops pixels of a failed tile
  reg [LEVEL_W-1:0] seq_tile_levels_q;  // descriptor: levels L

  // Pass registers: level k, its address shift k - 1, the pass kind and the
  // masks W_k / 2 - 1 and H_k - 1 (level-array words per row and rows).
  reg [LEVEL_W-1:0] seq_pass_level_q;
  reg [LEVEL_W-1:0] seq_level_shift_q;
  reg seq_col_pass_q;
  reg [WCOL_W-1:0] seq_word_mask_q;
  reg [ROW_W-1:0] seq_row_mask_q;

  // Read counters: level row i and level word p of the next read. In a
  // column pass the word is 2g + h, h the half of the column group.
  reg [ROW_W-1:0] seq_rd_row_q;
  reg [WCOL_W-1:0] seq_rd_word_q;

  // Port schedule: high in read slots, low in write slots.
  reg seq_read_slot_q;

  // Credits: free places of the output unit (FIFO entries and the output
  // register) not yet reserved, and two registered compares of it.
  reg [OUT_CREDIT_W-1:0] seq_credit_q;
  reg seq_credit_read_ok_q;
  reg seq_credit_mark_ok_q;

  // Read pipeline: s0 while the port holds the address, s1 while the SRAM
  // returns the word, s2 while the registered word feeds the engines.
  reg seq_rd_valid_s0;
  reg seq_rd_valid_s1;
  reg seq_rd_valid_s2;
  reg [ROW_W-1:0] seq_rd_row_s0;
  reg [ROW_W-1:0] seq_rd_row_s1;
  reg [ROW_W-1:0] seq_rd_row_s2;
  reg [WCOL_W-1:0] seq_rd_word_s0;
  reg [WCOL_W-1:0] seq_rd_word_s1;
  reg [WCOL_W-1:0] seq_rd_word_s2;
  reg seq_rd_line_start_s0;  // the word starts its lines
  reg seq_rd_line_start_s1;
  reg seq_rd_line_start_s2;
  reg seq_rd_line_end_s0;  // the word ends its lines
  reg seq_rd_line_end_s1;
  reg seq_rd_line_end_s2;
  reg seq_rd_pair_row_s0;  // column pass: the row completes a pair
  reg seq_rd_pair_row_s1;
  reg seq_rd_pair_row_s2;
  reg seq_rd_final_s0;  // the word holds the tile's final beat
  reg seq_rd_final_s1;
  reg seq_rd_final_s2;
  reg [POS_W-1:0] seq_rd_pair_s1;  // pair index n the word's samples complete
  reg [POS_W-1:0] seq_rd_pair_s2;
  reg [LANES*WORD_W-1:0] seq_rd_data_s2;
  reg seq_lift_odd_q;  // the sample in the engines is the odd half

  // Pair tags: stage s0 travels with the sample into the engines, stage
  // LIFT_LAT = s4 is the cycle in which the engines present its pair.
  reg [PAIR_TAG_W-1:0] seq_pair_tag_s0;
  reg [PAIR_TAG_W-1:0] seq_pair_tag_s1;
  reg [PAIR_TAG_W-1:0] seq_pair_tag_s2;
  reg [PAIR_TAG_W-1:0] seq_pair_tag_s3;
  reg [PAIR_TAG_W-1:0] seq_pair_tag_s4;

  // Write side: the pair waiting for the one that completes its words (row
  // pass: LL of an even pair index; column pass: L and H of context 2h), the
  // row pass's one-entry buffer of a write produced for a read slot, and the
  // column pass's write queue (entry 0 the oldest; the valid bits are a
  // thermometer, entry k valid while more than k words wait).
  reg [LANES*COEF_W-1:0] seq_lo_hold_q;
  reg [LANES*COEF_W-1:0] seq_hi_hold_q;
  reg seq_wbuf_valid_q;
  reg [MEM_ADDR_W-1:0] seq_wbuf_addr_q;
  reg [LANES*WORD_W-1:0] seq_wbuf_data_q;
  reg [COL_WQ_DEPTH-1:0] seq_wq_valid_q;
  reg [COL_WQ_DEPTH*MEM_ADDR_W-1:0] seq_wq_addr_q;
  reg [COL_WQ_DEPTH*LANES*WORD_W-1:0] seq_wq_data_q;

  // ---------------------------------------------------------------------------
  // Read issue
  // ---------------------------------------------------------------------------
  wire seq_last_level = (seq_pass_level_q == seq_tile_levels_q);
  wire seq_rd_last_word = (seq_rd_word_q == seq_word_mask_q);
  wire seq_rd_first_word = (seq_rd_word_q == {WCOL_W{1'b0}});
  wire seq_rd_last_row = (seq_rd_row_q == seq_row_mask_q);
  wire seq_rd_first_row = (seq_rd_row_q == {ROW_W{1'b0}});
  wire seq_rd_last_read = seq_rd_last_word & seq_rd_last_row;
  // Column pass: rows 2, 4, .., H_k - 2 complete pair n = row / 2 - 1 of
  // every column, the last row completes pair H_k / 2 - 1.
  wire seq_rd_pair_row = (~seq_rd_row_q[0] & ~seq_rd_first_row) | seq_rd_last_row;
  // Row pass: the even sample of every word but the first completes a pair,
  // and so does the odd sample of the last word. An even row below the last
  // level keeps its LL for the next level, so its pairs make HL alone.
  wire seq_rd_even_pair = ~seq_rd_first_word;
  wire seq_rd_two_pairs = seq_rd_even_pair & seq_rd_last_word;
  wire seq_rd_makes_beats = ~seq_col_pass_q & (seq_rd_even_pair | seq_rd_last_word);
  wire seq_rd_ll_kept = ~seq_rd_row_q[0] & ~seq_last_level;
  wire [2:0] seq_rd_pair_beats = seq_rd_ll_kept ? BEATS_ONE : BEATS_TWO;
  wire [2:0] seq_rd_two_pair_beats = seq_rd_ll_kept ? BEATS_TWO : BEATS_FOUR;
  wire [2:0] seq_rd_beats = !seq_rd_makes_beats ? BEATS_NONE
      : seq_rd_two_pairs ? seq_rd_two_pair_beats : seq_rd_pair_beats;
  wire seq_reading = (seq_state_q == ST_ROW) || (seq_state_q == ST_COL);

  // A read goes to the port in the next cycle, so it is decided in a write
  // slot. The credit flag was computed from the count of the previous cycle:
  // that was a read slot, in which nothing was reserved (reads are decided
  // only in write slots, markers never during a pass), so the count can only
  // have grown since, and a flag meaning "at least BEATS_PER_READ_MAX free"
  // still covers the beats of this read.
  wire seq_rd_issue = seq_reading & ~seq_read_slot_q & ~regs_abort
      & (~seq_rd_makes_beats | seq_credit_read_ok_q);

  wire [ROW_W-1:0] seq_rd_phys_row = seq_rd_row_q << seq_level_shift_q;
  wire [WCOL_W-1:0] seq_rd_phys_wcol = seq_rd_word_q << seq_level_shift_q;

  // Pair index completed by the word on the port (stage s0): row pass, the
  // even sample of word p completes pair p - 1; column pass, row i completes
  // pair i / 2 - 1 (even i) or i / 2 (the last row, odd). One decrementer
  // serves both.
  wire [POS_W-1:0] seq_rd_pair_base = seq_col_pass_q ? seq_rd_row_s0[ROW_W-1:1] : seq_rd_word_s0;
  wire seq_rd_pair_borrow = ~seq_col_pass_q | ~seq_rd_row_s0[0];
  wire [POS_W-1:0] seq_rd_pair_index = seq_rd_pair_base - {{(POS_W - 1) {1'b0}}, seq_rd_pair_borrow};

  // ---------------------------------------------------------------------------
  // Engine outputs (stage s4): beats and write-back
  // ---------------------------------------------------------------------------
  // Fields of the stage-s4 tag: the pair the engines present in this cycle.
  wire seq_pair_out_valid = seq_pair_tag_s4[PT_VALID];
  // The context is kept for the bound memory checker, which compares it
  // with the engines' lift_ctx; the row pass has one context and the bands
  // follow the level row.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CTX_W-1:0] seq_pair_out_ctx = seq_pair_tag_s4[PT_CTX+:CTX_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ROW_W-1:0] seq_pair_out_row = seq_pair_tag_s4[PT_ROW+:ROW_W];
  wire [POS_W-1:0] seq_pair_out_col = seq_pair_tag_s4[PT_COL+:POS_W];

  // Only the row pass makes beats: an even (vertically low) level row 2m
  // gives LL and HL of subband row m, an odd one LH and HH. The pass level
  // only changes once the pipeline is empty.
  assign seq_beat_lo_valid = seq_pair_out_valid & seq_pair_tag_s4[PT_LO_BEAT];
  assign seq_beat_hi_valid = seq_pair_out_valid & seq_pair_tag_s4[PT_HI_BEAT];
  assign seq_beat_band_lo = seq_pair_out_row[0] ? BAND_LH : BAND_LL;
  assign seq_beat_band_hi = seq_pair_out_row[0] ? BAND_HH : BAND_HL;
  assign seq_beat_level = seq_pass_level_q;
  assign seq_beat_row = seq_pair_out_row[ROW_W-1:1];
  assign seq_beat_col = seq_pair_out_col;
  assign seq_beat_last = seq_pair_out_valid & seq_pair_tag_s4[PT_FINAL];

  // Row pass: LL of pairs n and n + 1 (n even) of row 2m go to level word
  // (2m, n), LL(m, n) in the low half, written with pair n + 1. Column pass:
  // the pairs of contexts 2h and 2h + 1 at pair index n make the L word, to
  // level word (2n, 2g + h), and the H word, to (2n + 1, 2g + h), column
  // 4g + 2h in the low half; both are queued with the pair of context 2h + 1.
  wire seq_wr_pair = seq_pair_out_valid & seq_pair_tag_s4[PT_WRITE];
  wire seq_wr_now = seq_wr_pair & ~seq_col_pass_q;
  wire seq_wq_push = seq_wr_pair & seq_col_pass_q;
  wire seq_wr_hold = seq_pair_out_valid & seq_pair_tag_s4[PT_HOLD];
  wire [ROW_W-1:0] seq_wr_hi_row = {seq_pair_out_row[ROW_W-1:1], 1'b1};
  wire [WCOL_W-1:0] seq_wr_word = seq_col_pass_q ? seq_pair_out_col
      : {seq_pair_out_col[POS_W-1:1], 1'b0};
  wire [ROW_W-1:0] seq_wr_phys_row = seq_pair_out_row << seq_level_shift_q;
  wire [ROW_W-1:0] seq_wr_hi_phys_row = seq_wr_hi_row << seq_level_shift_q;
  wire [WCOL_W-1:0] seq_wr_phys_wcol = seq_wr_word << seq_level_shift_q;
  wire [MEM_ADDR_W-1:0] seq_wr_addr = {seq_wr_phys_row, seq_wr_phys_wcol};
  wire [MEM_ADDR_W-1:0] seq_wr_hi_addr = {seq_wr_hi_phys_row, seq_wr_phys_wcol};
  wire [LANES*WORD_W-1:0] seq_wr_data;  // the LL or L word
  wire [LANES*WORD_W-1:0] seq_wr_hi_data;  // the H word

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign seq_wr_data[lane*WORD_W+:WORD_W] = {
        lift_lo[lane*COEF_W+:COEF_W], seq_lo_hold_q[lane*COEF_W+:COEF_W]
      };
      assign seq_wr_hi_data[lane*WORD_W+:WORD_W] = {
        lift_hi[lane*COEF_W+:COEF_W], seq_hi_hold_q[lane*COEF_W+:COEF_W]
      };
      // The even sample of a word first, the odd one in the next cycle.
      assign seq_lift_data[lane*COEF_W+:COEF_W] = seq_lift_odd_q
          ? seq_rd_data_s2[lane*WORD_W+COEF_W+:COEF_W]
          : seq_rd_data_s2[lane*WORD_W+:COEF_W];
    end
  endgenerate

  // Empty pipeline: no read in flight, no pair still to come from the
  // engines, no write waiting or queued. A beat in s4 is taken by the
  // output unit's input register at the end of this cycle, the same edge at
  // which the pass registers it is decoded with may change; a write on the
  // port is performed at that edge, before any read of the next pass can
  // reach the port.
  wire seq_pipe_busy = seq_rd_valid_s0 | seq_rd_valid_s1 | seq_rd_valid_s2
      | seq_pair_tag_s0[PT_VALID] | seq_pair_tag_s1[PT_VALID] | seq_pair_tag_s2[PT_VALID]
      | seq_pair_tag_s3[PT_VALID] | seq_wr_now | seq_wbuf_valid_q | seq_wq_push
      | seq_wq_valid_q[0];

  // ---------------------------------------------------------------------------
  // Tile FSM
  // ---------------------------------------------------------------------------
  wire seq_tile_ended = ing_load_done | ing_short_err | ing_long_err | ing_abort_taken;
  // ABORT during LOAD is the ingest's to take; not in the cycle its tile ends.
  assign seq_ing_abort = (seq_state_q == ST_LOAD) & regs_abort & ~seq_tile_ended;

  wire seq_cfg_req_d = ((seq_state_q == ST_IDLE) & regs_start)
      | ((seq_state_q == ST_BOUND_CHECK) & regs_pending);
  // The active set is final: no change pending, or cfg answered (a rejected
  // set keeps the old one, except that a rejected START stays idle).
  wire seq_set_final = ((seq_state_q == ST_BOUND_CHECK) & ~regs_pending)
      | ((seq_state_q == ST_BOUND_WAIT) & cfg_done & ~(seq_start_check_q & cfg_reject));
  wire seq_tile_start = seq_set_final & cfg_act_enable;
  wire seq_mark_send = (seq_state_q == ST_MARK) & ~seq_mark & seq_credit_mark_ok_q;

  always @(*) begin
    seq_state_d = seq_state_q;
    case (seq_state_q)
      ST_IDLE: begin
        if (regs_start) begin
          seq_state_d = ST_BOUND_WAIT;
        end
      end
      ST_BOUND_CHECK: begin
        if (regs_pending) begin
          seq_state_d = ST_BOUND_WAIT;
        end else begin
          seq_state_d = cfg_act_enable ? ST_LOAD : ST_IDLE;
        end
      end
      ST_BOUND_WAIT: begin
        if (cfg_done) begin
          seq_state_d = seq_tile_start ? ST_LOAD : ST_IDLE;
        end
      end
      ST_LOAD: begin
        if (ing_short_err || ing_long_err || ing_abort_taken) begin
          seq_state_d = ST_MARK;
        end else if (ing_load_done) begin
          seq_state_d = regs_abort ? ST_MARK : ST_COL;
        end
      end
      ST_DISCARD: begin
        if (ing_discard_done) begin
          seq_state_d = ST_BOUND_CHECK;
        end
      end
      ST_ROW, ST_COL: begin
        if (regs_abort) begin
          seq_state_d = ST_FLUSH;
        end else if (seq_rd_issue && seq_rd_last_read) begin
          seq_state_d = ST_DRAIN;
        end
      end
      ST_DRAIN: begin
        // After the last read of the tile the tile is still in flight until
        // its final beat is handed to the output unit (the tag in s4): an
        // ABORT up to that cycle lets the whole tile out and still ends it
        // with a marker.
        if (regs_abort) begin
          seq_state_d = ST_FLUSH;
        end else if (!seq_pipe_busy) begin
          if (seq_col_pass_q) begin
            seq_state_d = ST_ROW;
          end else if (!seq_last_level) begin
            seq_state_d = ST_COL;
          end else begin
            seq_state_d = ST_BOUND_CHECK;
          end
        end
      end
      ST_FLUSH: begin
        if (!seq_pipe_busy) begin
          seq_state_d = ST_MARK;
        end
      end
      ST_MARK: begin
        // Leave in the cycle the marker pulse is out.
        if (seq_mark) begin
          seq_state_d = (seq_discard_wait_q && !ing_discard_done) ? ST_DISCARD : ST_BOUND_CHECK;
        end
      end
      default: seq_state_d = ST_IDLE;
    endcase
  end

  // Pass starts, as transitions of the FSM: COL(1), ROW(1), COL(2), ..
  wire seq_start_first_col = (seq_state_q == ST_LOAD) & (seq_state_d == ST_COL);
  wire seq_start_row = (seq_state_q == ST_DRAIN) & (seq_state_d == ST_ROW);
  wire seq_start_next_col = (seq_state_q == ST_DRAIN) & (seq_state_d == ST_COL);
  wire seq_pass_start = seq_start_first_col | seq_start_row | seq_start_next_col;
  wire [LEVEL_W-1:0] seq_pass_level_d = seq_start_first_col ? LEVEL_ONE
      : seq_start_next_col ? seq_pass_level_q + 1'b1 : seq_pass_level_q;

  // STATUS outputs are registered from the next state, so they always
  // describe the state the FSM is in.
  wire [PHASE_W-1:0] seq_phase_d = phase_of(seq_state_d);
  wire seq_in_pass_d = in_pass(seq_state_d);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state_q <= ST_IDLE;
      seq_phase <= PHASE_IDLE;
      seq_busy <= 1'b0;
      seq_level <= LEVEL_NONE;
      seq_cfg_req <= 1'b0;
      seq_pending_clr <= 1'b0;
      seq_start_check_q <= 1'b0;
      seq_ing_start <= 1'b0;
      seq_mem_own <= 1'b0;
      seq_mark <= 1'b0;
      seq_discard_wait_q <= 1'b0;
    end else begin
      seq_state_q <= seq_state_d;
      seq_phase <= seq_phase_d;
      seq_busy <= (seq_state_d != ST_IDLE);
      seq_level <= seq_in_pass_d ? seq_pass_level_d : LEVEL_NONE;
      // A boundary consumes PENDING when it validates; START's own clear is
      // done by the register unit in the START write.
      seq_cfg_req <= seq_cfg_req_d;
      seq_pending_clr <= seq_cfg_req_d & (seq_state_q == ST_BOUND_CHECK);
      if (seq_cfg_req_d) begin
        seq_start_check_q <= (seq_state_q == ST_IDLE);
      end
      seq_ing_start <= seq_tile_start;
      // The port is the sequencer's from ing_load_done (the ingest drives
      // no access from that cycle) until the passes are over.
      seq_mem_own <= seq_in_pass_d;
      seq_mark <= seq_mark_send;
      if ((seq_state_q == ST_LOAD) && (ing_long_err || ing_abort_taken)) begin
        seq_discard_wait_q <= ~ing_discard_done;
      end else if (ing_discard_done) begin
        seq_discard_wait_q <= 1'b0;
      end
    end
  end

  // Tile descriptor, frozen when a tile is started: nothing is read from the
  // active set until the next boundary.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_desc_log2w <= RST_LOG2;
      seq_desc_log2h <= RST_LOG2;
      seq_desc_signed <= RST_SIGNED;
      seq_desc_rct <= RST_RCT;
      seq_desc_gray <= RST_GRAY;
      seq_tile_levels_q <= RST_LEVELS;
      seq_beat_lanes <= LANES_ALL;
    end else if (seq_tile_start) begin
      seq_desc_log2w <= cfg_act_log2w;
      seq_desc_log2h <= cfg_act_log2h;
      seq_desc_signed <= cfg_act_signed;
      seq_desc_rct <= cfg_act_rct;
      seq_desc_gray <= cfg_act_gray;
      seq_tile_levels_q <= cfg_act_levels;
      seq_beat_lanes <= cfg_act_gray ? LANES_GRAY : LANES_ALL;
    end
  end

  // ---------------------------------------------------------------------------
  // Pass registers and read counters
  // ---------------------------------------------------------------------------
  wire [WCOL_W-1:0] seq_tile_word_mask = words_mask(seq_desc_log2w);
  wire [ ROW_W-1:0] seq_tile_row_mask = rows_mask(seq_desc_log2h);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_pass_level_q <= LEVEL_ONE;
      seq_level_shift_q <= LEVEL_NONE;
      seq_col_pass_q <= 1'b0;
      seq_word_mask_q <= {WCOL_W{1'b0}};
      seq_row_mask_q <= {ROW_W{1'b0}};
    end else begin
      seq_pass_level_q <= seq_pass_level_d;
      if (seq_start_first_col) begin
        seq_level_shift_q <= LEVEL_NONE;
        seq_col_pass_q <= 1'b1;
        seq_word_mask_q <= seq_tile_word_mask;
        seq_row_mask_q <= seq_tile_row_mask;
      end else if (seq_start_row) begin
        seq_col_pass_q <= 1'b0;
      end else if (seq_start_next_col) begin
        // Level k + 1 works on the LL band: half the words and rows.
        seq_level_shift_q <= seq_level_shift_q + 1'b1;
        seq_col_pass_q <= 1'b1;
        seq_word_mask_q <= seq_word_mask_q >> 1;
        seq_row_mask_q <= seq_row_mask_q >> 1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_rd_row_q  <= {ROW_W{1'b0}};
      seq_rd_word_q <= {WCOL_W{1'b0}};
    end else if (seq_pass_start) begin
      seq_rd_row_q  <= {ROW_W{1'b0}};
      seq_rd_word_q <= {WCOL_W{1'b0}};
    end else if (seq_rd_issue) begin
      if (!seq_col_pass_q) begin
        // Row pass: words of a row left to right, rows top to bottom.
        if (seq_rd_last_word) begin
          seq_rd_word_q <= {WCOL_W{1'b0}};
          seq_rd_row_q  <= seq_rd_row_q + 1'b1;
        end else begin
          seq_rd_word_q <= seq_rd_word_q + 1'b1;
        end
      end else if (!seq_rd_word_q[0]) begin
        // Column pass: the second word of the group in the same row,
        seq_rd_word_q[0] <= 1'b1;
      end else if (seq_rd_last_row) begin
        // then the next group from the top,
        seq_rd_row_q  <= {ROW_W{1'b0}};
        seq_rd_word_q <= seq_rd_word_q + 1'b1;
      end else begin
        // else the first word of the group in the next row.
        seq_rd_row_q <= seq_rd_row_q + 1'b1;
        seq_rd_word_q[0] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------
  wire [2:0] seq_credit_take = seq_rd_issue ? seq_rd_beats : seq_mark_send ? BEATS_MARKER
      : BEATS_NONE;
  // Change of the count in this cycle, one credit back on out_pop less the
  // 0, 1, 2 or 4 taken, as a table of two's-complement constants, so that
  // the update is the one adder of its stage.
  reg [OUT_CREDIT_W-1:0] seq_credit_step;

  always @(*) begin
    case ({
      seq_credit_take, out_pop
    })
      {BEATS_NONE, 1'b1} : seq_credit_step = CREDIT_UP_1;
      {BEATS_ONE, 1'b0}, {BEATS_TWO, 1'b1} : seq_credit_step = CREDIT_DOWN_1;
      {BEATS_TWO, 1'b0} : seq_credit_step = CREDIT_DOWN_2;
      {BEATS_FOUR, 1'b1} : seq_credit_step = CREDIT_DOWN_3;
      {BEATS_FOUR, 1'b0} : seq_credit_step = CREDIT_DOWN_4;
      // Nothing taken and no credit back, or one taken (a marker or an HL
      // alone) and one back.
      default: seq_credit_step = CREDIT_KEEP;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_credit_q <= CREDIT_FULL;
      seq_credit_read_ok_q <= (CREDIT_FULL >= CREDIT_READ_MIN);
      seq_credit_mark_ok_q <= (CREDIT_FULL != {OUT_CREDIT_W{1'b0}});
    end else begin
      seq_credit_q <= seq_credit_q + seq_credit_step;
      seq_credit_read_ok_q <= (seq_credit_q >= CREDIT_READ_MIN);
      seq_credit_mark_ok_q <= (seq_credit_q != {OUT_CREDIT_W{1'b0}});
    end
  end

  // ---------------------------------------------------------------------------
  // Read pipeline and sample stage
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_rd_valid_s0 <= 1'b0;
      seq_rd_row_s0 <= {ROW_W{1'b0}};
      seq_rd_word_s0 <= {WCOL_W{1'b0}};
      seq_rd_line_start_s0 <= 1'b0;
      seq_rd_line_end_s0 <= 1'b0;
      seq_rd_pair_row_s0 <= 1'b0;
      seq_rd_final_s0 <= 1'b0;
      seq_rd_valid_s1 <= 1'b0;
      seq_rd_row_s1 <= {ROW_W{1'b0}};
      seq_rd_word_s1 <= {WCOL_W{1'b0}};
      seq_rd_line_start_s1 <= 1'b0;
      seq_rd_line_end_s1 <= 1'b0;
      seq_rd_pair_row_s1 <= 1'b0;
      seq_rd_final_s1 <= 1'b0;
      seq_rd_pair_s1 <= {POS_W{1'b0}};
      seq_rd_valid_s2 <= 1'b0;
      seq_rd_row_s2 <= {ROW_W{1'b0}};
      seq_rd_word_s2 <= {WCOL_W{1'b0}};
      seq_rd_line_start_s2 <= 1'b0;
      seq_rd_line_end_s2 <= 1'b0;
      seq_rd_pair_row_s2 <= 1'b0;
      seq_rd_final_s2 <= 1'b0;
      seq_rd_pair_s2 <= {POS_W{1'b0}};
    end else begin
      seq_rd_valid_s0 <= seq_rd_issue;
      if (seq_rd_issue) begin
        seq_rd_row_s0 <= seq_rd_row_q;
        seq_rd_word_s0 <= seq_rd_word_q;
        // A row-pass line is a row (two samples per word), a column-pass
        // line a column (one sample per word, all four start and end
        // together).
        seq_rd_line_start_s0 <= seq_col_pass_q ? seq_rd_first_row : seq_rd_first_word;
        seq_rd_line_end_s0 <= seq_col_pass_q ? seq_rd_last_row : seq_rd_last_word;
        seq_rd_pair_row_s0 <= seq_rd_pair_row;
        seq_rd_final_s0 <= ~seq_col_pass_q & seq_last_level & seq_rd_last_read;
      end
      seq_rd_valid_s1 <= seq_rd_valid_s0;
      seq_rd_row_s1 <= seq_rd_row_s0;
      seq_rd_word_s1 <= seq_rd_word_s0;
      seq_rd_line_start_s1 <= seq_rd_line_start_s0;
      seq_rd_line_end_s1 <= seq_rd_line_end_s0;
      seq_rd_pair_row_s1 <= seq_rd_pair_row_s0;
      seq_rd_final_s1 <= seq_rd_final_s0;
      seq_rd_pair_s1 <= seq_rd_pair_index;
      seq_rd_valid_s2 <= seq_rd_valid_s1;
      seq_rd_row_s2 <= seq_rd_row_s1;
      seq_rd_word_s2 <= seq_rd_word_s1;
      seq_rd_line_start_s2 <= seq_rd_line_start_s1;
      seq_rd_line_end_s2 <= seq_rd_line_end_s1;
      seq_rd_pair_row_s2 <= seq_rd_pair_row_s1;
      seq_rd_final_s2 <= seq_rd_final_s1;
      seq_rd_pair_s2 <= seq_rd_pair_s1;
    end
  end

  // SRAM read data is registered before any logic; the word is held while
  // its two samples go out (the next word arrives two cycles later).
  always @(posedge clk) begin
    if (seq_rd_valid_s1) begin
      seq_rd_data_s2 <= mem_rdata;
    end
  end

  // Column pass: the row field holds 2n, the row of the L word of pair
  // index n; for the even sample (word in s1) and for the odd sample (word
  // in s2). Row pass: an even row below the last level keeps its LL.
  wire [ROW_W-1:0] seq_even_pair_row = {seq_rd_pair_s1, 1'b0};
  wire [ROW_W-1:0] seq_odd_pair_row = {seq_rd_pair_s2, 1'b0};
  wire seq_even_ll_kept = ~seq_rd_row_s1[0] & ~seq_last_level;
  wire seq_odd_ll_kept = ~seq_rd_row_s2[0] & ~seq_last_level;

  // The sample of the next cycle: the even half of the word in s1 (it is in
  // s2 next cycle), else the odd half of the word in s2. Reads are at least
  // two cycles apart, so the two never coincide.
  reg seq_lift_valid_d;
  reg [CTX_W-1:0] seq_lift_ctx_d;
  reg seq_lift_first_d;
  reg seq_lift_last_d;
  reg seq_lift_odd_d;
  reg [PAIR_TAG_W-1:0] seq_pair_tag_d;

  always @(*) begin
    seq_lift_valid_d = 1'b0;
    seq_lift_ctx_d   = {CTX_W{1'b0}};
    seq_lift_first_d = 1'b0;
    seq_lift_last_d  = 1'b0;
    seq_lift_odd_d   = 1'b0;
    seq_pair_tag_d   = {PAIR_TAG_W{1'b0}};
    if (seq_rd_valid_s1) begin
      seq_lift_valid_d = 1'b1;
      seq_lift_first_d = seq_rd_line_start_s1;
      if (seq_col_pass_q) begin
        // Context 0 or 2: the low halves of the L and H words.
        seq_lift_ctx_d = {seq_rd_word_s1[0], 1'b0};
        seq_lift_last_d = seq_rd_line_end_s1;
        seq_pair_tag_d = pair_tag(
          seq_rd_pair_row_s1,
          1'b0,
          1'b1,
          1'b0,
          1'b0,
          1'b0,
          seq_lift_ctx_d,
          seq_even_pair_row,
          seq_rd_word_s1
        );
      end else begin
        // Row pass: sample 2p completes pair p - 1 of the row; a kept LL of
        // an even pair index waits for the next pair's, which writes both.
        seq_pair_tag_d = pair_tag(
          ~seq_rd_line_start_s1,
          seq_even_ll_kept & seq_rd_pair_s1[0],
          seq_even_ll_kept & ~seq_rd_pair_s1[0],
          ~seq_even_ll_kept,
          1'b1,
          1'b0,
          seq_lift_ctx_d,
          seq_rd_row_s1,
          seq_rd_pair_s1
        );
      end
    end else if (seq_rd_valid_s2) begin
      seq_lift_valid_d = 1'b1;
      seq_lift_odd_d   = 1'b1;
      seq_lift_last_d  = seq_rd_line_end_s2;
      if (seq_col_pass_q) begin
        // Context 1 or 3: the high halves; the L and H words are complete.
        seq_lift_ctx_d = {seq_rd_word_s2[0], 1'b1};
        seq_lift_first_d = seq_rd_line_start_s2;
        seq_pair_tag_d = pair_tag(
          seq_rd_pair_row_s2,
          1'b1,
          1'b0,
          1'b0,
          1'b0,
          1'b0,
          seq_lift_ctx_d,
          seq_odd_pair_row,
          seq_rd_word_s2
        );
      end else begin
        // Row pass: the last sample of a row completes its last pair, of
        // odd index W_k / 2 - 1, so a kept LL completes its word.
        seq_pair_tag_d = pair_tag(
          seq_rd_line_end_s2,
          seq_odd_ll_kept,
          1'b0,
          ~seq_odd_ll_kept,
          1'b1,
          seq_rd_final_s2,
          seq_lift_ctx_d,
          seq_rd_row_s2,
          seq_rd_word_s2
        );
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_lift_valid <= 1'b0;
      seq_lift_ctx <= {CTX_W{1'b0}};
      seq_lift_first <= 1'b0;
      seq_lift_last <= 1'b0;
      seq_lift_odd_q <= 1'b0;
      seq_pair_tag_s0 <= {PAIR_TAG_W{1'b0}};
      seq_pair_tag_s1 <= {PAIR_TAG_W{1'b0}};
      seq_pair_tag_s2 <= {PAIR_TAG_W{1'b0}};
      seq_pair_tag_s3 <= {PAIR_TAG_W{1'b0}};
      seq_pair_tag_s4 <= {PAIR_TAG_W{1'b0}};
    end else begin
      seq_lift_valid <= seq_lift_valid_d;
      seq_lift_ctx <= seq_lift_ctx_d;
      seq_lift_first <= seq_lift_first_d;
      seq_lift_last <= seq_lift_last_d;
      seq_lift_odd_q <= seq_lift_odd_d;
      seq_pair_tag_s0 <= seq_pair_tag_d;
      seq_pair_tag_s1 <= seq_pair_tag_s0;
      seq_pair_tag_s2 <= seq_pair_tag_s1;
      seq_pair_tag_s3 <= seq_pair_tag_s2;
      seq_pair_tag_s4 <= seq_pair_tag_s3;
    end
  end

  // ---------------------------------------------------------------------------
  // Memory port
  // ---------------------------------------------------------------------------
  // The port flops are loaded for the next cycle: a read when it is a read
  // slot, else the buffered write, the write the engines present now or the
  // head of the write queue. A word read in read slot t feeds its even
  // sample at t + 2 and its odd one at t + 3, so with LIFT_LAT = 4 their
  // pairs reach s4 at t + 6 (a read slot) and t + 7 (a write slot).
  // Row pass: a pair of an even sample writes straight to the write slot
  // t + 7; the last pair of a row, of the odd sample, waits in the buffer
  // for t + 9, and the next row is odd and writes nothing, so the buffer is
  // free again in time. Column pass: the words are completed by the odd
  // samples, in write slots, two at a time, and wait in the queue; it
  // sends one in every write slot while it holds any.
  // (arbor_dwt_seq_chk asserts that neither overflows.)
  wire seq_wq_pop = seq_read_slot_q & seq_wq_valid_q[0] & ~seq_wbuf_valid_q & ~seq_wr_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_read_slot_q <= 1'b0;
      seq_mem_ce <= 1'b0;
      seq_mem_we <= 1'b0;
      seq_mem_addr <= {MEM_ADDR_W{1'b0}};
      seq_wbuf_valid_q <= 1'b0;
      seq_wbuf_addr_q <= {MEM_ADDR_W{1'b0}};
    end else begin
      seq_read_slot_q <= ~seq_read_slot_q;
      if (!seq_read_slot_q) begin
        seq_mem_ce <= seq_rd_issue;
        seq_mem_we <= 1'b0;
        if (seq_rd_issue) begin
          seq_mem_addr <= {seq_rd_phys_row, seq_rd_phys_wcol};
        end
        if (seq_wr_now) begin
          seq_wbuf_valid_q <= 1'b1;
          seq_wbuf_addr_q  <= seq_wr_addr;
        end
      end else begin
        seq_mem_ce <= seq_wbuf_valid_q | seq_wr_now | seq_wq_valid_q[0];
        seq_mem_we <= seq_wbuf_valid_q | seq_wr_now | seq_wq_valid_q[0];
        if (seq_wbuf_valid_q) begin
          seq_mem_addr <= seq_wbuf_addr_q;
          // A write presented now takes the buffer just emptied.
          seq_wbuf_valid_q <= seq_wr_now;
          if (seq_wr_now) begin
            seq_wbuf_addr_q <= seq_wr_addr;
          end
        end else if (seq_wr_now) begin
          seq_mem_addr <= seq_wr_addr;
        end else if (seq_wq_valid_q[0]) begin
          seq_mem_addr <= seq_wq_addr_q[MEM_ADDR_W-1:0];
        end
      end
    end
  end

  // Write queue: a push appends the L word, then the H word, after the last
  // valid entry; a pop shifts every entry one place towards the head. Pushes
  // come in write slots and pops in read slots, so they never meet.
  wire [COL_WQ_DEPTH+COL_WQ_PUSH_WORDS-1:0] seq_wq_filled = {seq_wq_valid_q, COL_WQ_PUSH_VALID};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_wq_valid_q <= {COL_WQ_DEPTH{1'b0}};
    end else if (seq_wq_pop) begin
      seq_wq_valid_q <= {1'b0, seq_wq_valid_q[COL_WQ_DEPTH-1:1]};
    end else if (seq_wq_push) begin
      seq_wq_valid_q <= {seq_wq_valid_q[COL_WQ_DEPTH-COL_WQ_PUSH_WORDS-1:0], COL_WQ_PUSH_VALID};
    end
  end

  integer slot;
  always @(posedge clk) begin
    if (seq_wq_pop) begin
      seq_wq_addr_q <= seq_wq_addr_q >> MEM_ADDR_W;
      seq_wq_data_q <= seq_wq_data_q >> (LANES * WORD_W);
    end else if (seq_wq_push) begin
      for (slot = 0; slot < COL_WQ_DEPTH; slot = slot + 1) begin
        if (seq_wq_filled[slot+1] && !seq_wq_filled[slot+2]) begin
          // The first free entry.
          seq_wq_addr_q[slot*MEM_ADDR_W+:MEM_ADDR_W] <= seq_wr_addr;
          seq_wq_data_q[slot*LANES*WORD_W+:LANES*WORD_W] <= seq_wr_data;
        end else if (seq_wq_filled[slot] && !seq_wq_filled[slot+1]) begin
          // The second free entry.
          seq_wq_addr_q[slot*MEM_ADDR_W+:MEM_ADDR_W] <= seq_wr_hi_addr;
          seq_wq_data_q[slot*LANES*WORD_W+:LANES*WORD_W] <= seq_wr_hi_data;
        end
      end
    end
  end

  // Write data and the held pair: datapath, only used under the flags above.
  always @(posedge clk) begin
    if (seq_wr_hold) begin
      seq_lo_hold_q <= lift_lo;
      seq_hi_hold_q <= lift_hi;
    end
    if (!seq_read_slot_q) begin
      if (seq_wr_now) begin
        seq_wbuf_data_q <= seq_wr_data;
      end
    end else if (seq_wbuf_valid_q) begin
      seq_mem_wdata <= seq_wbuf_data_q;
      if (seq_wr_now) begin
        seq_wbuf_data_q <= seq_wr_data;
      end
    end else if (seq_wr_now) begin
      seq_mem_wdata <= seq_wr_data;
    end else if (seq_wq_valid_q[0]) begin
      seq_mem_wdata <= seq_wq_data_q[LANES*WORD_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Parameter guards: elaboration stops at a module that exists nowhere.
  // ---------------------------------------------------------------------------
  // The credit-step table lists the one-credit steps once, under BEATS_ONE,
  // which covers a marker only while the two codes are equal. The write
  // queue takes COL_WQ_PUSH_WORDS valid bits at a push, so it must be deeper
  // than a push (the shift above keeps COL_WQ_DEPTH - COL_WQ_PUSH_WORDS bits).
  generate
    if (BEATS_MARKER != BEATS_ONE) begin : g_marker_beats_not_one
      arbor_dwt_seq_marker_step_not_in_credit_table u_marker_beats (.clk(clk));
    end
    if (COL_WQ_DEPTH <= COL_WQ_PUSH_WORDS) begin : g_write_queue_too_shallow
      arbor_dwt_seq_write_queue_not_deeper_than_a_push u_write_queue_depth (.clk(clk));
    end
  endgenerate

endmodule
