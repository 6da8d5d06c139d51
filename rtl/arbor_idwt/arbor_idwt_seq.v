// arbor_idwt sequencer: tile FSM and descriptor, the inverse row and column
// passes from level L down to 2 (both banks per cycle, in place), the
// level-1 row pass and the flush tokens that feed the vertical unit, bank
// addresses and the read/write slot schedule, the write queue, pass
// barriers, output credits and the pair and pixel tags of level 1.

module arbor_idwt_seq (
    clk,
    rst_n,
    ireg_start,
    ireg_abort,
    ireg_pending,
    iseq_pending_clr,
    iseq_busy,
    iseq_phase,
    iseq_level,
    iseq_cfg_req,
    cfg_done,
    cfg_reject,
    cfg_act_enable,
    cfg_act_signed,
    cfg_act_rct,
    cfg_act_gray,
    cfg_act_levels,
    cfg_act_log2w,
    cfg_act_log2h,
    iseq_ld_start,
    iseq_ld_abort,
    iseq_desc_log2w,
    iseq_desc_log2h,
    iseq_desc_levels,
    iseq_desc_signed,
    iseq_desc_rct,
    iseq_desc_gray,
    ild_done,
    ild_err,
    ild_abort_taken,
    ild_discard_done,
    ild_clr_busy,
    iseq_mem_own,
    iseq_mem_ce,
    iseq_mem_we,
    iseq_mem_addr,
    iseq_mem_wdata,
    mem_rdata,
    iseq_lift_valid,
    iseq_lift_ctx,
    iseq_lift_first,
    iseq_lift_last,
    iseq_lift_data,
    ilift_even,
    ilift_odd,
    iseq_vl_valid,
    iseq_vl_flush,
    iseq_vl_odd,
    iseq_vl_pair,
    iseq_pix_valid,
    iseq_pix_last,
    iseq_mark,
    iout_pop
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  `include "arbor_idwt_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire ireg_start;
  input wire ireg_abort;
  input wire ireg_pending;
  output reg iseq_pending_clr;
  output reg iseq_busy;
  output reg [PHASE_W-1:0] iseq_phase;
  output reg [LEVEL_W-1:0] iseq_level;
  output reg iseq_cfg_req;
  input wire cfg_done;
  input wire cfg_reject;
  input wire cfg_act_enable;
  input wire cfg_act_signed;
  input wire cfg_act_rct;
  input wire cfg_act_gray;
  input wire [LEVEL_W-1:0] cfg_act_levels;
  input wire [LOG2W_W-1:0] cfg_act_log2w;
  input wire [LOG2W_W-1:0] cfg_act_log2h;
  output reg iseq_ld_start;
  output reg iseq_ld_abort;
  output reg [LOG2W_W-1:0] iseq_desc_log2w;
  output reg [LOG2W_W-1:0] iseq_desc_log2h;
  output reg [LEVEL_W-1:0] iseq_desc_levels;
  output reg iseq_desc_signed;
  output reg iseq_desc_rct;
  output reg iseq_desc_gray;
  input wire ild_done;
  input wire ild_err;
  input wire ild_abort_taken;
  input wire ild_discard_done;
  input wire ild_clr_busy;
  output reg iseq_mem_own;
  output reg [BANKS-1:0] iseq_mem_ce;
  output reg [BANKS-1:0] iseq_mem_we;
  output reg [BANKS*BANK_ADDR_W-1:0] iseq_mem_addr;
  output reg [BANKS*COEF_BUS_W-1:0] iseq_mem_wdata;
  input wire [BANKS*COEF_BUS_W-1:0] mem_rdata;
  output reg iseq_lift_valid;
  output reg [CTX_W-1:0] iseq_lift_ctx;
  output reg iseq_lift_first;
  output reg iseq_lift_last;
  output reg [COEF_BUS_W-1:0] iseq_lift_data;
  input wire [COEF_BUS_W-1:0] ilift_even;
  input wire [COEF_BUS_W-1:0] ilift_odd;
  output reg iseq_vl_valid;
  output reg iseq_vl_flush;
  output reg iseq_vl_odd;
  output reg [POS_W-1:0] iseq_vl_pair;
  output reg iseq_pix_valid;
  output reg iseq_pix_last;
  output reg iseq_mark;
  input wire iout_pop;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  // Tile FSM. BOUND has three sub-states (decide, wait for cfg, wait for the
  // bitmap clear); an abort flush reports DRAIN.
  localparam integer STATE_W = 4;
  localparam [STATE_W-1:0] ST_IDLE = 4'd0;
  localparam [STATE_W-1:0] ST_BND_CHECK = 4'd1;  // boundary: validate if PENDING
  localparam [STATE_W-1:0] ST_BND_WAIT = 4'd2;  // cfg validating the shadow set
  localparam [STATE_W-1:0] ST_BND_READY = 4'd3;  // set final, bitmap clear running
  localparam [STATE_W-1:0] ST_LOAD = 4'd4;
  localparam [STATE_W-1:0] ST_DISCARD = 4'd5;
  localparam [STATE_W-1:0] ST_ROW = 4'd6;
  localparam [STATE_W-1:0] ST_COL = 4'd7;
  localparam [STATE_W-1:0] ST_DRAIN = 4'd8;  // pass barrier, or the final flush token
  localparam [STATE_W-1:0] ST_FLUSH = 4'd9;  // abort: issued reads complete
  localparam [STATE_W-1:0] ST_MARK = 4'd10;

  localparam [LEVEL_W-1:0] LEVEL_NONE = 0;
  localparam [LEVEL_W-1:0] LEVEL_STEP = 1;
  localparam [LEVEL_W-1:0] RST_LEVELS = LEVELS_MAX[LEVEL_W-1:0];
  localparam [LOG2W_W-1:0] RST_LOG2 = LOG2_TILE[LOG2W_W-1:0];
  localparam integer RST_SPAN_VALUE = LOG2_TILE - LEVELS_MAX;
  localparam [LOG2W_W-1:0] RST_SPAN = RST_SPAN_VALUE[LOG2W_W-1:0];

  // Credits: pixels a read, a flush token (one pair, as a mid-row read) or
  // a marker reserves, and the count changes.
  localparam integer RES_W = 3;
  localparam [RES_W-1:0] RES_NONE = 3'd0;
  localparam [RES_W-1:0] RES_MARK = RESERVE_MARK[RES_W-1:0];
  localparam [RES_W-1:0] RES_MID = RESERVE_MID[RES_W-1:0];
  localparam [RES_W-1:0] RES_LAST = RESERVE_LAST[RES_W-1:0];
  localparam [OUT_CREDIT_W-1:0] CREDIT_INIT = OUT_FIFO_DEPTH[OUT_CREDIT_W-1:0];
  localparam [OUT_CREDIT_W-1:0] CREDIT_SAME = {OUT_CREDIT_W{1'b0}};
  localparam [OUT_CREDIT_W-1:0] CREDIT_PLUS_1 = 1;
  localparam [OUT_CREDIT_W-1:0] CREDIT_MINUS_1 = (1 << OUT_CREDIT_W) - 1;
  localparam [OUT_CREDIT_W-1:0] CREDIT_MINUS_2 = (1 << OUT_CREDIT_W) - 2;
  localparam [OUT_CREDIT_W-1:0] CREDIT_MINUS_3 = (1 << OUT_CREDIT_W) - 3;
  localparam [OUT_CREDIT_W-1:0] CREDIT_MINUS_4 = (1 << OUT_CREDIT_W) - 4;

  // Read info, set when a read is issued and carried through the read
  // stages s0 (port) .. s3 (second sample formed). Bit fields from 0 up.
  localparam integer RI_COL = 0;  // column pass
  localparam integer RI_VERT = 1;  // level-1 row pass: pairs go to the vertical unit
  localparam integer RI_PIX = 2;  // ... and make pixels (rows 2 and on)
  localparam integer RI_FIRST = 3;  // the read starts its lines
  localparam integer RI_LAST = 4;  // the read ends its lines
  localparam integer RI_PAIR1 = 5;  // the second sample triggers a pair
  localparam integer RI_SWAP = 6;  // even column in bank 1: par(j)
  localparam integer RI_SHIFT = 7;  // level k - 1
  localparam integer RI_LINE = RI_SHIFT + LEVEL_W;  // row pass: row i; column pass: g
  localparam integer RI_BASE = RI_LINE + ROW_W;  // row pass: j; column pass: i / 2
  localparam integer RI_W = RI_BASE + POS_W;

  // Sample tag, entering the engines with its sample and following it for
  // LIFT_LAT cycles (a tail pair for two more).
  localparam integer TG_PAIR = 0;  // the sample triggers a pair
  localparam integer TG_TAIL = 1;  // the sample also returns its line's tail
  localparam integer TG_CTX = 2;
  localparam integer TG_COL = TG_CTX + CTX_W;
  localparam integer TG_VERT = TG_COL + 1;
  localparam integer TG_PIX = TG_VERT + 1;
  localparam integer TG_SHIFT = TG_PIX + 1;
  localparam integer TG_LINE = TG_SHIFT + LEVEL_W;
  localparam integer TG_QPAIR = TG_LINE + ROW_W;  // index q of the triggered pair
  localparam integer TG_QTAIL = TG_QPAIR + POS_W;  // index q of the tail pair
  localparam integer TG_W = TG_QTAIL + POS_W;

  // Write queue entry, already in bank order: {addr 1, addr 0, data 1,
  // data 0}.
  localparam integer WQ_DATA0 = 0;  // data 1 above it, COEF_BUS_W wide each
  localparam integer WQ_ADDR0 = 2 * COEF_BUS_W;
  localparam integer WQ_ADDR1 = WQ_ADDR0 + BANK_ADDR_W;
  localparam integer WQ_ENTRY_W = WQ_ADDR1 + BANK_ADDR_W;
  localparam integer WQ_PTR_W = $clog2(WQ_DEPTH);
  localparam integer WQ_CNT_W = WQ_PTR_W + 1;
  localparam [WQ_CNT_W-1:0] WQ_EMPTY = {WQ_CNT_W{1'b0}};
  // Row writes new in a cycle, and the queue count changes (push - pop).
  localparam [WQ_CNT_W-1:0] NEW_NONE = 0;
  localparam [WQ_CNT_W-1:0] NEW_ONE = 1;
  localparam [WQ_CNT_W-1:0] NEW_TWO = 2;
  localparam [WQ_CNT_W-1:0] WQ_DOWN_ONE = {WQ_CNT_W{1'b1}};

  // Flush token in flight, TOKEN_LAT stages from its slot to the vertical
  // unit: {final, flush row B, pair q}.
  localparam integer TK_PAIR = 0;
  localparam integer TK_ODD = POS_W;
  localparam integer TK_FINAL = TK_ODD + 1;
  localparam integer TK_W = TK_FINAL + 1;
  // The flush is two rows: row mask 1.
  localparam [ROW_W-1:0] FLUSH_RMASK = {{(ROW_W - 1) {1'b0}}, 1'b1};

  function [PHASE_W-1:0] phase_code;
    input [STATE_W-1:0] state;
    begin
      case (state)
        ST_BND_CHECK, ST_BND_WAIT, ST_BND_READY: phase_code = PHASE_BOUND;
        ST_LOAD: phase_code = PHASE_LOAD;
        ST_DISCARD: phase_code = PHASE_DISCARD;
        ST_ROW: phase_code = PHASE_ROW;
        ST_COL: phase_code = PHASE_COL;
        ST_DRAIN, ST_FLUSH: phase_code = PHASE_DRAIN;
        ST_MARK: phase_code = PHASE_MARK;
        default: phase_code = PHASE_IDLE;
      endcase
    end
  endfunction

  // The bank words of one level-array pair: the even column 2j goes to bank
  // par(j) at {row, j << shift}, the odd one to the other bank at that
  // column word with bit shift - 1 set (the same word at level 1).
  function [BANKS*BANK_ADDR_W-1:0] pair_addrs;
    input [ROW_W-1:0] phys_row;
    input [POS_W-1:0] pair_index;
    input [LEVEL_W-1:0] shift;
    reg [POS_W-1:0] word_even;
    reg [POS_W-1:0] word_odd;
    begin
      word_even = pair_index << shift;
      word_odd  = word_even | ({{(POS_W - 1) {1'b0}}, 1'b1} << shift >> 1);
      if (^pair_index) begin
        pair_addrs = {phys_row, word_even, phys_row, word_odd};
      end else begin
        pair_addrs = {phys_row, word_odd, phys_row, word_even};
      end
    end
  endfunction

  // Extent - 1 of the top level's array along one side as a bit mask,
  // from span = log2 side - L: bits 0 .. span - 1 for the pairs of a row
  // (W_L / 2 - 1), bits 0 .. span for its rows (H_L - 1). A decode of a
  // register against constants.
  function [ROW_W-1:0] top_extent;
    input [LOG2W_W-1:0] span;
    input with_top;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < ROW_W; bit_index = bit_index + 1) begin
        top_extent[bit_index] = (bit_index < span) | (with_top & (bit_index[LOG2W_W-1:0] == span));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  reg [STATE_W-1:0] iseq_state_q;
  reg [STATE_W-1:0] iseq_state_d;
  reg iseq_start_check_q;  // the validation in progress is a START's
  reg iseq_discard_wait_q;  // the load still drops beats of a failed tile
  reg [LOG2W_W-1:0] iseq_span_w_q;  // log2 W - L, with the descriptor
  reg [LOG2W_W-1:0] iseq_span_h_q;  // log2 H - L

  // Pass registers: the pass being read (from its last read on, the next
  // one), its level k and shift k - 1, and the masks W_k / 2 - 1 (pairs
  // of a row, column pairs) and H_k - 1 (rows).
  reg iseq_pass_col_q;
  reg iseq_pass_vert_q;  // ROW(1): its pairs go to the vertical unit
  reg iseq_pass_vflush_q;  // COL(1): flush tokens, no bank access
  reg [LEVEL_W-1:0] iseq_pass_level_q;
  reg [LEVEL_W-1:0] iseq_pass_shift_q;
  reg [POS_W-1:0] iseq_pass_pmask_q;
  reg [ROW_W-1:0] iseq_pass_rmask_q;
  reg iseq_tile_final_q;  // the tile's last flush token is issued

  // Read position: level row i and pair (or column pair) j.
  reg [ROW_W-1:0] iseq_rd_row_q;
  reg [POS_W-1:0] iseq_rd_pair_q;

  reg iseq_slot_q;
  reg [OUT_CREDIT_W-1:0] iseq_credit_q;

  reg [RI_W-1:0] iseq_ri_s0;
  reg [RI_W-1:0] iseq_ri_s1;
  reg [RI_W-1:0] iseq_ri_s2;
  reg [RI_W-1:0] iseq_ri_s3;
  reg iseq_rd_s0;
  reg iseq_rd_s1;
  reg iseq_rd_s2;
  reg iseq_rd_s3;
  reg [BANKS*COEF_BUS_W-1:0] iseq_rdata_s2;

  reg [TG_W-1:0] iseq_tag_s0;
  reg [TG_W-1:0] iseq_tag_s1;
  reg [TG_W-1:0] iseq_tag_s2;
  reg [TG_W-1:0] iseq_tag_s3;
  reg [TG_W-1:0] iseq_tail_s4;
  reg [TG_W-1:0] iseq_tail_s5;

  // Flush tokens: element 0 in the cycle the token's slot is on the port
  // (as read stage s0), element TOKEN_LAT - 1 in the cycle before the unit.
  reg [TOKEN_LAT-1:0] iseq_tok_valid_q;
  reg [TK_W-1:0] iseq_tok_info_q[0:TOKEN_LAT-1];

  // Output tag: the pair the engines present in this cycle and where it goes.
  reg iseq_otag_valid;
  reg [CTX_W-1:0] iseq_otag_ctx;
  // The tail flag is kept for the bound checker, which compares it with
  // the engines' ilift_tail.
  /* verilator lint_off UNUSEDSIGNAL */
  reg iseq_otag_tail;
  /* verilator lint_on UNUSEDSIGNAL */
  reg iseq_otag_col;
  reg iseq_otag_vert;
  reg [ROW_W-1:0] iseq_otag_row_a;  // row pass: the row; column pass: row 2q
  reg [ROW_W-1:0] iseq_otag_row_b;  // column pass: row 2q + 1
  reg [POS_W-1:0] iseq_otag_pair;  // row pass: q; column pass: g
  reg [LEVEL_W-1:0] iseq_otag_shift;

  // Column pass: context 0's pair, waiting for context 1's.
  reg [COEF_BUS_W-1:0] iseq_hold_even_q;
  reg [COEF_BUS_W-1:0] iseq_hold_odd_q;

  reg [WQ_ENTRY_W-1:0] iseq_wq_q[0:WQ_DEPTH-1];
  reg [WQ_PTR_W-1:0] iseq_wq_wr_ptr_q;
  reg [WQ_PTR_W-1:0] iseq_wq_rd_ptr_q;
  reg [WQ_CNT_W-1:0] iseq_wq_count_q;

  // ---------------------------------------------------------------------------
  // Read issue
  // ---------------------------------------------------------------------------
  wire iseq_state_reading = (iseq_state_q == ST_ROW) || (iseq_state_q == ST_COL);
  wire iseq_rd_pair_first = (iseq_rd_pair_q == {POS_W{1'b0}});
  wire iseq_rd_pair_last = (iseq_rd_pair_q == iseq_pass_pmask_q);
  wire iseq_rd_row_first = (iseq_rd_row_q == {ROW_W{1'b0}});
  wire iseq_rd_row_last = (iseq_rd_row_q == iseq_pass_rmask_q);
  wire iseq_rd_pass_last = iseq_rd_pair_last & iseq_rd_row_last;

  // Pixels a level-1 row-pass read creates at the vertical unit's output:
  // none in rows 0 and 1 (the unit runs two rows behind); then none for
  // j = 0, its own pair and the tail for the row's last, else the previous
  // pair. A flush token creates one pair. The count is covered when its
  // upper bits say so (no magnitude compare).
  wire iseq_rd_row_pixels = (iseq_rd_row_q[ROW_W-1:1] != {POS_W{1'b0}});
  wire [RES_W-1:0] iseq_rd_reserve = iseq_pass_vflush_q ? RES_MID
      : !(iseq_pass_vert_q && iseq_rd_row_pixels) ? RES_NONE : iseq_rd_pair_first ? RES_NONE
      : iseq_rd_pair_last ? RES_LAST : RES_MID;
  wire iseq_credit_has_2 = |iseq_credit_q[OUT_CREDIT_W-1:1];
  wire iseq_credit_has_4 = |iseq_credit_q[OUT_CREDIT_W-1:2];
  wire iseq_rd_covered = (iseq_rd_reserve == RES_NONE) | ((iseq_rd_reserve == RES_MID)
      & iseq_credit_has_2) | ((iseq_rd_reserve == RES_LAST) & iseq_credit_has_4);

  // Everything a pass started is done but for a write now on the port: no
  // read in flight, no flush token in flight, no pair to come, the write
  // queue empty. In the cycle it first holds, the last write is performed,
  // so a read issued now (on the port next cycle) sees every word written.
  wire iseq_pipe_idle = ~(iseq_rd_s0 | iseq_rd_s1 | iseq_rd_s2 | iseq_rd_s3) & ~(|iseq_tok_valid_q)
      & ~(|{iseq_tag_s0[TG_TAIL:TG_PAIR], iseq_tag_s1[TG_TAIL:TG_PAIR],
            iseq_tag_s2[TG_TAIL:TG_PAIR], iseq_tag_s3[TG_TAIL:TG_PAIR]})
      & ~iseq_tail_s4[TG_TAIL] & ~iseq_tail_s5[TG_TAIL] & ~iseq_otag_valid
      & (iseq_wq_count_q == WQ_EMPTY);

  // Reads are decided in write slots (the port holds them in the read slot
  // after). The first read of a pass after the first is decided in DRAIN,
  // at the barrier, but COL(1)'s first token is decided in COL (ROW(1)
  // writes nothing, so it needs no barrier); none is issued in the cycle of
  // an ABORT.
  wire iseq_rd_allowed = iseq_state_reading | ((iseq_state_q == ST_DRAIN) & ~iseq_tile_final_q
      & iseq_pipe_idle);
  wire iseq_rd_issue = iseq_rd_allowed & (iseq_slot_q == SLOT_WRITE) & ~ireg_abort
      & iseq_rd_covered;
  // A read that waits for credits only (a cover point; no logic uses it).
  /* verilator lint_off UNUSEDSIGNAL */
  wire iseq_credit_stall = iseq_rd_allowed & (iseq_slot_q == SLOT_WRITE) & ~ireg_abort
      & ~iseq_rd_covered;
  /* verilator lint_on UNUSEDSIGNAL */
  wire iseq_rd_tile_last = iseq_rd_issue & iseq_rd_pass_last & iseq_pass_vflush_q;
  // An issued slot of the flush carries a token and reads no bank.
  wire iseq_bank_rd = iseq_rd_issue & ~iseq_pass_vflush_q;
  wire iseq_tok_issue = iseq_rd_issue & iseq_pass_vflush_q;

  wire [ROW_W-1:0] iseq_rd_phys_row = iseq_rd_row_q << iseq_pass_shift_q;
  wire [BANKS*BANK_ADDR_W-1:0] iseq_rd_addr = pair_addrs(
      iseq_rd_phys_row, iseq_rd_pair_q, iseq_pass_shift_q
  );

  // Column pass: rows 3, 5, .., N - 1 (odd, past H[0]) trigger pair
  // (i - 3) / 2 of both columns. Row pass: pairs j >= 1 trigger pair j - 1.
  wire iseq_rd_col_trig = iseq_rd_row_q[0] & (iseq_rd_row_q[ROW_W-1:1] != {POS_W{1'b0}});
  wire [RI_W-1:0] iseq_ri_d;
  assign iseq_ri_d[RI_COL] = iseq_pass_col_q;
  assign iseq_ri_d[RI_VERT] = iseq_pass_vert_q;
  assign iseq_ri_d[RI_PIX] = iseq_pass_vert_q & iseq_rd_row_pixels;
  assign iseq_ri_d[RI_FIRST] = iseq_pass_col_q ? iseq_rd_row_first : iseq_rd_pair_first;
  assign iseq_ri_d[RI_LAST] = iseq_pass_col_q ? iseq_rd_row_last : iseq_rd_pair_last;
  assign iseq_ri_d[RI_PAIR1] = iseq_pass_col_q ? iseq_rd_col_trig : ~iseq_rd_pair_first;
  assign iseq_ri_d[RI_SWAP] = ^iseq_rd_pair_q;
  assign iseq_ri_d[RI_SHIFT+:LEVEL_W] = iseq_pass_shift_q;
  assign iseq_ri_d[RI_LINE+:ROW_W] = iseq_pass_col_q ? {1'b0, iseq_rd_pair_q} : iseq_rd_row_q;
  assign iseq_ri_d[RI_BASE+:POS_W] = iseq_pass_col_q ? iseq_rd_row_q[ROW_W-1:1] : iseq_rd_pair_q;

  // ---------------------------------------------------------------------------
  // Tile FSM
  // ---------------------------------------------------------------------------
  wire iseq_abort_in_load = ireg_abort | iseq_ld_abort;
  wire iseq_tile_go = (iseq_state_q == ST_LOAD) & ild_done & ~iseq_abort_in_load;
  wire iseq_mark_send = (iseq_state_q == ST_MARK) & (iseq_credit_q != {OUT_CREDIT_W{1'b0}});
  wire iseq_cfg_req_d = ((iseq_state_q == ST_IDLE) & ireg_start)
      | ((iseq_state_q == ST_BND_CHECK) & ireg_pending);
  wire [STATE_W-1:0] iseq_state_go = ild_clr_busy ? ST_BND_READY : cfg_act_enable ? ST_LOAD
      : ST_IDLE;

  always @(*) begin
    iseq_state_d = iseq_state_q;
    case (iseq_state_q)
      ST_IDLE: begin
        if (ireg_start) begin
          iseq_state_d = ST_BND_WAIT;
        end
      end
      ST_BND_CHECK: begin
        iseq_state_d = ireg_pending ? ST_BND_WAIT : iseq_state_go;
      end
      ST_BND_WAIT: begin
        if (cfg_done) begin
          // A rejected START keeps the block idle; a rejected boundary set
          // keeps the old one and goes on.
          iseq_state_d = (iseq_start_check_q && cfg_reject) ? ST_IDLE : iseq_state_go;
        end
      end
      ST_BND_READY: begin
        iseq_state_d = iseq_state_go;
      end
      ST_LOAD: begin
        if (ild_err || ild_abort_taken) begin
          iseq_state_d = ST_MARK;
        end else if (ild_done) begin
          // An ABORT the load can no longer take: the tile is in memory and
          // in flight, so it is dropped here.
          iseq_state_d = iseq_abort_in_load ? ST_MARK : ST_ROW;
        end
      end
      ST_DISCARD: begin
        if (ild_discard_done) begin
          iseq_state_d = ST_BND_CHECK;
        end
      end
      ST_ROW, ST_COL: begin
        if (ireg_abort) begin
          iseq_state_d = ST_FLUSH;
        end else if (iseq_rd_issue && iseq_rd_pass_last) begin
          // ROW(1) goes straight on to its flush: it wrote nothing, and
          // the flush reads nothing.
          iseq_state_d = iseq_pass_vert_q ? ST_COL : ST_DRAIN;
        end
      end
      ST_DRAIN: begin
        // The tile is in flight up to and including the cycle its final
        // token is handed to the vertical unit.
        if (ireg_abort) begin
          iseq_state_d = ST_FLUSH;
        end else if (iseq_tile_final_q) begin
          if (iseq_pix_last) begin
            iseq_state_d = ST_BND_CHECK;
          end
        end else if (iseq_rd_issue) begin
          iseq_state_d = iseq_pass_col_q ? ST_COL : ST_ROW;
        end
      end
      ST_FLUSH: begin
        if (iseq_pipe_idle) begin
          iseq_state_d = ST_MARK;
        end
      end
      ST_MARK: begin
        if (iseq_mark_send) begin
          iseq_state_d = (iseq_discard_wait_q && !ild_discard_done) ? ST_DISCARD : ST_BND_CHECK;
        end
      end
      default: iseq_state_d = ST_IDLE;
    endcase
  end

  wire iseq_tile_start = (iseq_state_d == ST_LOAD) & (iseq_state_q != ST_LOAD);
  wire iseq_in_pass_d = (iseq_state_d == ST_ROW) | (iseq_state_d == ST_COL)
      | (iseq_state_d == ST_DRAIN) | (iseq_state_d == ST_FLUSH);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iseq_state_q <= ST_IDLE;
      iseq_phase <= PHASE_IDLE;
      iseq_busy <= 1'b0;
      iseq_cfg_req <= 1'b0;
      iseq_pending_clr <= 1'b0;
      iseq_start_check_q <= 1'b0;
      iseq_ld_start <= 1'b0;
      iseq_ld_abort <= 1'b0;
      iseq_mem_own <= 1'b0;
      iseq_mark <= 1'b0;
      iseq_discard_wait_q <= 1'b0;
    end else begin
      iseq_state_q <= iseq_state_d;
      // Status describes the state the FSM is in.
      iseq_phase <= phase_code(iseq_state_d);
      iseq_busy <= (iseq_state_d != ST_IDLE);
      iseq_cfg_req <= iseq_cfg_req_d;
      // START's own PENDING clear is the register unit's.
      iseq_pending_clr <= (iseq_state_q == ST_BND_CHECK) & ireg_pending;
      if (iseq_cfg_req_d) begin
        iseq_start_check_q <= (iseq_state_q == ST_IDLE);
      end
      iseq_ld_start <= iseq_tile_start;
      // The load takes an ABORT from the cycle after; one in the cycle its
      // tile ends is the sequencer's alone.
      iseq_ld_abort <= (iseq_state_q == ST_LOAD) & ireg_abort
          & ~(ild_done | ild_err | ild_abort_taken);
      // The sequencer owns the banks from the cycle after ild_done (the
      // load drives nothing from ild_done on) until its passes are over.
      iseq_mem_own <= iseq_in_pass_d;
      iseq_mark <= iseq_mark_send;
      if ((iseq_state_q == ST_LOAD) && (ild_err || ild_abort_taken)) begin
        iseq_discard_wait_q <= ~ild_discard_done;
      end else if (ild_discard_done) begin
        iseq_discard_wait_q <= 1'b0;
      end
    end
  end

  // Tile descriptor, frozen in the cycle the load is started.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iseq_desc_log2w <= RST_LOG2;
      iseq_desc_log2h <= RST_LOG2;
      iseq_desc_levels <= RST_LEVELS;
      iseq_desc_signed <= RST_SIGNED;
      iseq_desc_rct <= RST_RCT;
      iseq_desc_gray <= RST_GRAY;
      iseq_span_w_q <= RST_SPAN;
      iseq_span_h_q <= RST_SPAN;
    end else if (iseq_tile_start) begin
      iseq_desc_log2w <= cfg_act_log2w;
      iseq_desc_log2h <= cfg_act_log2h;
      iseq_desc_levels <= cfg_act_levels;
      iseq_desc_signed <= cfg_act_signed;
      iseq_desc_rct <= cfg_act_rct;
      iseq_desc_gray <= cfg_act_gray;
      // log2 side - L of the top level (at least 1 in a legal set).
      iseq_span_w_q <= cfg_act_log2w - {{(LOG2W_W - LEVEL_W) {1'b0}}, cfg_act_levels};
      iseq_span_h_q <= cfg_act_log2h - {{(LOG2W_W - LEVEL_W) {1'b0}}, cfg_act_levels};
    end
  end

  // ---------------------------------------------------------------------------
  // Pass registers, read position and STATUS.LEVEL
  // ---------------------------------------------------------------------------
  wire [LEVEL_W-1:0] iseq_top_shift = iseq_desc_levels - LEVEL_STEP;
  /* verilator lint_off UNUSEDSIGNAL */
  // At most W / 4 pairs at the top level: the top bit is always zero.
  wire [  ROW_W-1:0] iseq_top_pairs = top_extent(iseq_span_w_q, 1'b0);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iseq_pass_col_q    <= 1'b0;
      iseq_pass_vert_q   <= 1'b0;
      iseq_pass_vflush_q <= 1'b0;
      iseq_pass_level_q  <= RST_LEVELS;
      iseq_pass_shift_q  <= LEVEL_NONE;
      iseq_pass_pmask_q  <= {POS_W{1'b0}};
      iseq_pass_rmask_q  <= {ROW_W{1'b0}};
      iseq_tile_final_q  <= 1'b0;
    end else if (iseq_tile_go) begin
      // ROW(L) first: the level-1 extents divided by 2^(L-1).
      iseq_pass_col_q    <= 1'b0;
      iseq_pass_vert_q   <= (iseq_top_shift == LEVEL_NONE);
      iseq_pass_vflush_q <= 1'b0;
      iseq_pass_level_q  <= iseq_desc_levels;
      iseq_pass_shift_q  <= iseq_top_shift;
      iseq_pass_pmask_q  <= iseq_top_pairs[POS_W-1:0];
      iseq_pass_rmask_q  <= top_extent(iseq_span_h_q, 1'b1);
      iseq_tile_final_q  <= 1'b0;
    end else if (iseq_rd_issue && iseq_rd_pass_last) begin
      // From a pass's last read on, the pass registers describe the next
      // pass; the reads in flight carry what they need.
      if (iseq_pass_vflush_q) begin
        iseq_tile_final_q <= 1'b1;
      end else if (iseq_pass_vert_q) begin
        // COL(1): two flush rows of W / 2 tokens each.
        iseq_pass_col_q    <= 1'b1;
        iseq_pass_vert_q   <= 1'b0;
        iseq_pass_vflush_q <= 1'b1;
        iseq_pass_rmask_q  <= FLUSH_RMASK;
      end else if (!iseq_pass_col_q) begin
        // COL(k) after ROW(k), over the same array.
        iseq_pass_col_q <= 1'b1;
      end else begin
        // ROW(k - 1) works on the level-(k - 1) array: twice the extents.
        iseq_pass_col_q   <= 1'b0;
        iseq_pass_vert_q  <= (iseq_pass_shift_q == LEVEL_STEP);
        iseq_pass_level_q <= iseq_pass_level_q - LEVEL_STEP;
        iseq_pass_shift_q <= iseq_pass_shift_q - LEVEL_STEP;
        iseq_pass_pmask_q <= {iseq_pass_pmask_q[POS_W-2:0], 1'b1};
        iseq_pass_rmask_q <= {iseq_pass_rmask_q[ROW_W-2:0], 1'b1};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iseq_rd_row_q  <= {ROW_W{1'b0}};
      iseq_rd_pair_q <= {POS_W{1'b0}};
    end else if (iseq_tile_go || (iseq_rd_issue && iseq_rd_pass_last)) begin
      iseq_rd_row_q  <= {ROW_W{1'b0}};
      iseq_rd_pair_q <= {POS_W{1'b0}};
    end else if (iseq_rd_issue) begin
      if (iseq_pass_col_q && !iseq_pass_vflush_q) begin
        // Column pass: down the rows of a column pair, then the next pair.
        if (iseq_rd_row_last) begin
          iseq_rd_row_q  <= {ROW_W{1'b0}};
          iseq_rd_pair_q <= iseq_rd_pair_q + 1'b1;
        end else begin
          iseq_rd_row_q <= iseq_rd_row_q + 1'b1;
        end
      end else if (iseq_rd_pair_last) begin
        // Row pass and flush: along the pairs of a row, then the next row.
        iseq_rd_pair_q <= {POS_W{1'b0}};
        iseq_rd_row_q  <= iseq_rd_row_q + 1'b1;
      end else begin
        iseq_rd_pair_q <= iseq_rd_pair_q + 1'b1;
      end
    end
  end

  // STATUS.LEVEL: the level of the pass in progress, kept through its DRAIN
  // (the pass registers move on at the pass's last read).
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iseq_level <= LEVEL_NONE;
    end else if (!iseq_in_pass_d) begin
      iseq_level <= LEVEL_NONE;
    end else if (iseq_tile_go) begin
      iseq_level <= iseq_desc_levels;
    end else if ((iseq_state_q == ST_DRAIN) && iseq_rd_issue) begin
      iseq_level <= iseq_pass_level_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Credits: free output-FIFO entries not yet reserved, one adder.
  // ---------------------------------------------------------------------------
  wire [RES_W-1:0] iseq_credit_take = iseq_rd_issue ? iseq_rd_reserve : iseq_mark_send ? RES_MARK
      : RES_NONE;
  // Count change: a pop returns one pixel, a reservation takes its pixels.
  function [OUT_CREDIT_W-1:0] credit_step;
    input [RES_W-1:0] take;
    input pop;
    begin
      case (take)
        RES_MARK: credit_step = pop ? CREDIT_SAME : CREDIT_MINUS_1;
        RES_MID:  credit_step = pop ? CREDIT_MINUS_1 : CREDIT_MINUS_2;
        RES_LAST: credit_step = pop ? CREDIT_MINUS_3 : CREDIT_MINUS_4;
        default:  credit_step = pop ? CREDIT_PLUS_1 : CREDIT_SAME;
      endcase
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iseq_credit_q <= CREDIT_INIT;
    end else begin
      iseq_credit_q <= iseq_credit_q + credit_step(iseq_credit_take, iout_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Read stages and samples
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iseq_rd_s0 <= 1'b0;
      iseq_rd_s1 <= 1'b0;
      iseq_rd_s2 <= 1'b0;
      iseq_rd_s3 <= 1'b0;
      iseq_ri_s0 <= {RI_W{1'b0}};
      iseq_ri_s1 <= {RI_W{1'b0}};
      iseq_ri_s2 <= {RI_W{1'b0}};
      iseq_ri_s3 <= {RI_W{1'b0}};
    end else begin
      iseq_rd_s0 <= iseq_bank_rd;
      iseq_rd_s1 <= iseq_rd_s0;
      iseq_rd_s2 <= iseq_rd_s1;
      iseq_rd_s3 <= iseq_rd_s2;
      if (iseq_bank_rd) begin
        iseq_ri_s0 <= iseq_ri_d;
      end
      iseq_ri_s1 <= iseq_ri_s0;
      iseq_ri_s2 <= iseq_ri_s1;
      iseq_ri_s3 <= iseq_ri_s2;
    end
  end

  // Bank read data registered before any logic; it holds while both
  // samples of the read go out (reads are two cycles apart).
  always @(posedge clk) begin
    if (iseq_rd_s1) begin
      iseq_rdata_s2 <= mem_rdata;
    end
  end

  // First sample (read stage s2): the even column 2j, from bank par(j),
  // context 0. Second (s3): the odd column from the other bank, context 0
  // in a row pass, 1 in a column pass. A row-pass line is a row, so only
  // its first sample opens it and only its second closes it; a column-pass
  // read is one sample of each of two lines.
  wire iseq_smp_odd = ~iseq_rd_s2;
  wire [RI_W-1:0] iseq_smp_ri = iseq_rd_s2 ? iseq_ri_s2 : iseq_ri_s3;
  wire iseq_smp_valid = iseq_rd_s2 | iseq_rd_s3;
  wire iseq_smp_col = iseq_smp_ri[RI_COL];
  wire iseq_smp_bank = iseq_smp_ri[RI_SWAP] ^ iseq_smp_odd;
  wire iseq_smp_first = iseq_smp_ri[RI_FIRST] & (iseq_smp_col | ~iseq_smp_odd);
  wire iseq_smp_last = iseq_smp_ri[RI_LAST] & (iseq_smp_col | iseq_smp_odd);
  wire iseq_smp_pair = iseq_smp_ri[RI_PAIR1] & (iseq_smp_col | iseq_smp_odd);
  wire [CTX_W-1:0] iseq_smp_ctx = {{(CTX_W - 1) {1'b0}}, iseq_smp_col & iseq_smp_odd};
  wire [POS_W-1:0] iseq_smp_base = iseq_smp_ri[RI_BASE+:POS_W];
  wire [TG_W-1:0] iseq_tag_d;
  assign iseq_tag_d[TG_PAIR] = iseq_smp_valid & iseq_smp_pair;
  assign iseq_tag_d[TG_TAIL] = iseq_smp_valid & iseq_smp_last;
  assign iseq_tag_d[TG_CTX+:CTX_W] = iseq_smp_ctx;
  assign iseq_tag_d[TG_COL] = iseq_smp_col;
  assign iseq_tag_d[TG_VERT] = iseq_smp_ri[RI_VERT];
  assign iseq_tag_d[TG_PIX] = iseq_smp_ri[RI_PIX];
  assign iseq_tag_d[TG_SHIFT+:LEVEL_W] = iseq_smp_ri[RI_SHIFT+:LEVEL_W];
  assign iseq_tag_d[TG_LINE+:ROW_W] = iseq_smp_ri[RI_LINE+:ROW_W];
  assign iseq_tag_d[TG_QPAIR+:POS_W] = iseq_smp_base - 1'b1;
  assign iseq_tag_d[TG_QTAIL+:POS_W] = iseq_smp_base;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iseq_lift_valid <= 1'b0;
      iseq_lift_ctx <= {CTX_W{1'b0}};
      iseq_lift_first <= 1'b0;
      iseq_lift_last <= 1'b0;
      iseq_tag_s0 <= {TG_W{1'b0}};
      iseq_tag_s1 <= {TG_W{1'b0}};
      iseq_tag_s2 <= {TG_W{1'b0}};
      iseq_tag_s3 <= {TG_W{1'b0}};
      iseq_tail_s4 <= {TG_W{1'b0}};
      iseq_tail_s5 <= {TG_W{1'b0}};
    end else begin
      iseq_lift_valid <= iseq_smp_valid;
      iseq_lift_ctx <= iseq_smp_ctx;
      iseq_lift_first <= iseq_smp_valid & iseq_smp_first;
      iseq_lift_last <= iseq_smp_valid & iseq_smp_last;
      iseq_tag_s0 <= iseq_tag_d;
      iseq_tag_s1 <= iseq_tag_s0;
      iseq_tag_s2 <= iseq_tag_s1;
      iseq_tag_s3 <= iseq_tag_s2;
      iseq_tail_s4 <= iseq_tag_s3;
      iseq_tail_s5 <= iseq_tail_s4;
    end
  end

  always @(posedge clk) begin
    iseq_lift_data <= iseq_smp_bank ? iseq_rdata_s2[COEF_BUS_W+:COEF_BUS_W]
        : iseq_rdata_s2[0+:COEF_BUS_W];
  end

  // ---------------------------------------------------------------------------
  // Flush tokens: a slot's token reaches the vertical unit TOKEN_LAT after
  // the slot, as the pair of a read in that slot would, so the unit sees
  // the flush rows straight after ROW(1)'s last tail pair.
  // ---------------------------------------------------------------------------
  wire [TK_W-1:0] iseq_tok_d = {iseq_rd_tile_last, iseq_rd_row_q[0], iseq_rd_pair_q};
  wire iseq_tok_due = iseq_tok_valid_q[TOKEN_LAT-1];
  wire [TK_W-1:0] iseq_tok_due_info = iseq_tok_info_q[TOKEN_LAT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iseq_tok_valid_q <= {TOKEN_LAT{1'b0}};
    end else begin
      iseq_tok_valid_q <= {iseq_tok_valid_q[TOKEN_LAT-2:0], iseq_tok_issue};
    end
  end

  integer tok_stage;
  always @(posedge clk) begin
    iseq_tok_info_q[0] <= iseq_tok_d;
    for (tok_stage = 1; tok_stage < TOKEN_LAT; tok_stage = tok_stage + 1) begin
      iseq_tok_info_q[tok_stage] <= iseq_tok_info_q[tok_stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Output tag: a trigger's pair LIFT_LAT after its sample, a tail pair
  // LIFT_TAIL_LAT after it (never both in one cycle: no trigger comes
  // LIFT_TAIL_GAP after a last sample). Rows and words are resolved here,
  // a cycle ahead, so the write path starts from flops.
  // ---------------------------------------------------------------------------
  wire iseq_out_tail_d = iseq_tail_s5[TG_TAIL];
  wire [TG_W-1:0] iseq_out_src = iseq_out_tail_d ? iseq_tail_s5 : iseq_tag_s3;
  wire iseq_otag_valid_d = iseq_out_tail_d | iseq_tag_s3[TG_PAIR];
  wire [POS_W-1:0] iseq_out_q = iseq_out_tail_d ? iseq_tail_s5[TG_QTAIL+:POS_W]
      : iseq_tag_s3[TG_QPAIR+:POS_W];
  wire iseq_out_col = iseq_out_src[TG_COL];
  wire [LEVEL_W-1:0] iseq_out_shift = iseq_out_src[TG_SHIFT+:LEVEL_W];
  wire [ROW_W-1:0] iseq_out_line = iseq_out_src[TG_LINE+:ROW_W];
  wire [ROW_W-1:0] iseq_out_row_a = (iseq_out_col ? {iseq_out_q, 1'b0} : iseq_out_line)
      << iseq_out_shift;
  wire [ROW_W-1:0] iseq_out_row_b = {iseq_out_q, 1'b1} << iseq_out_shift;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iseq_otag_valid <= 1'b0;
      iseq_otag_ctx   <= {CTX_W{1'b0}};
      iseq_otag_tail  <= 1'b0;
      iseq_otag_col   <= 1'b0;
      iseq_otag_vert  <= 1'b0;
      iseq_vl_valid   <= 1'b0;
      iseq_vl_flush   <= 1'b0;
      iseq_pix_valid  <= 1'b0;
      iseq_pix_last   <= 1'b0;
    end else begin
      iseq_otag_valid <= iseq_otag_valid_d;
      iseq_otag_ctx   <= iseq_out_src[TG_CTX+:CTX_W];
      iseq_otag_tail  <= iseq_out_tail_d;
      iseq_otag_col   <= iseq_out_col;
      iseq_otag_vert  <= iseq_out_src[TG_VERT];
      // A ROW(1) pair or a flush token for the vertical unit (never both:
      // tokens follow the pass's last tail pair).
      iseq_vl_valid   <= (iseq_otag_valid_d & iseq_out_src[TG_VERT]) | iseq_tok_due;
      iseq_vl_flush   <= iseq_tok_due;
      iseq_pix_valid  <= (iseq_otag_valid_d & iseq_out_src[TG_PIX]) | iseq_tok_due;
      iseq_pix_last   <= iseq_tok_due & iseq_tok_due_info[TK_FINAL];
    end
  end

  // Row parity and pair of a ROW(1) pair (its line is the level-1 row) or
  // of a token; payload, seen only with iseq_vl_valid.
  always @(posedge clk) begin
    iseq_vl_odd  <= iseq_tok_due ? iseq_tok_due_info[TK_ODD] : iseq_out_line[0];
    iseq_vl_pair <= iseq_tok_due ? iseq_tok_due_info[TK_PAIR+:POS_W] : iseq_out_q;
  end

  always @(posedge clk) begin
    iseq_otag_row_a <= iseq_out_row_a;
    iseq_otag_row_b <= iseq_out_row_b;
    iseq_otag_pair  <= iseq_out_col ? iseq_out_line[POS_W-1:0] : iseq_out_q;
    iseq_otag_shift <= iseq_out_shift;
  end

  // ---------------------------------------------------------------------------
  // Write-back: a row pass writes its pair to the words it was read from; a
  // column pass holds context 0's pair and, with context 1's, writes rows
  // 2q and 2q + 1 of the column pair. The level-1 row pass writes nothing.
  // ---------------------------------------------------------------------------
  wire iseq_wr_row = iseq_otag_valid & ~iseq_otag_col & ~iseq_otag_vert;
  wire iseq_wr_hold = iseq_otag_valid & iseq_otag_col & (iseq_otag_ctx == {CTX_W{1'b0}});
  wire iseq_wr_cols = iseq_otag_valid & iseq_otag_col & (iseq_otag_ctx != {CTX_W{1'b0}});
  wire [WQ_CNT_W-1:0] iseq_new_count = iseq_wr_cols ? NEW_TWO : iseq_wr_row ? NEW_ONE : NEW_NONE;

  always @(posedge clk) begin
    if (iseq_wr_hold) begin
      iseq_hold_even_q <= ilift_even;
      iseq_hold_odd_q  <= ilift_odd;
    end
  end

  // Queue entries in bank order: the even column's sample to bank par(j).
  wire iseq_wr_swap = ^iseq_otag_pair;
  wire [BANKS*BANK_ADDR_W-1:0] iseq_wr_addr_a = pair_addrs(
      iseq_otag_row_a, iseq_otag_pair, iseq_otag_shift
  );
  wire [BANKS*BANK_ADDR_W-1:0] iseq_wr_addr_b = pair_addrs(
      iseq_otag_row_b, iseq_otag_pair, iseq_otag_shift
  );
  wire [COEF_BUS_W-1:0] iseq_wr_even_a = iseq_otag_col ? iseq_hold_even_q : ilift_even;
  wire [COEF_BUS_W-1:0] iseq_wr_odd_a = iseq_otag_col ? ilift_even : ilift_odd;
  wire [WQ_ENTRY_W-1:0] iseq_new_first = iseq_wr_swap ?
      {iseq_wr_addr_a, iseq_wr_even_a, iseq_wr_odd_a} : {iseq_wr_addr_a, iseq_wr_odd_a, iseq_wr_even_a};
  wire [WQ_ENTRY_W-1:0] iseq_new_second = iseq_wr_swap ?
      {iseq_wr_addr_b, iseq_hold_odd_q, ilift_odd} : {iseq_wr_addr_b, ilift_odd, iseq_hold_odd_q};

  // In a read slot the port is loaded for the write slot after it: the
  // queue's head first, else the first new write straight from the engines.
  // Everything else of this cycle joins the queue.
  wire iseq_wq_nonempty = (iseq_wq_count_q != WQ_EMPTY);
  wire iseq_in_read_slot = (iseq_slot_q == SLOT_READ);
  wire iseq_wq_pop = iseq_in_read_slot & iseq_wq_nonempty;
  wire iseq_take_new = iseq_in_read_slot & ~iseq_wq_nonempty & (iseq_new_count != NEW_NONE);
  wire iseq_wr_go = iseq_wq_pop | iseq_take_new;
  wire [WQ_ENTRY_W-1:0] iseq_wr_entry = iseq_wq_nonempty ? iseq_wq_q[iseq_wq_rd_ptr_q]
      : iseq_new_first;
  wire [WQ_CNT_W-1:0] iseq_wq_push = (iseq_take_new && (iseq_new_count == NEW_TWO)) ? NEW_ONE
      : iseq_take_new ? NEW_NONE : iseq_new_count;
  // Count change push - pop, from -1 to +2.
  wire [WQ_CNT_W-1:0] iseq_wq_step = !iseq_wq_pop ? iseq_wq_push
      : (iseq_wq_push == NEW_NONE) ? WQ_DOWN_ONE : (iseq_wq_push == NEW_TWO) ? NEW_ONE : NEW_NONE;
  wire [WQ_ENTRY_W-1:0] iseq_push_first = iseq_take_new ? iseq_new_second : iseq_new_first;
  wire [WQ_PTR_W-1:0] iseq_wq_wr_next = iseq_wq_wr_ptr_q + 1'b1;

  always @(posedge clk) begin
    if (iseq_wq_push != NEW_NONE) begin
      iseq_wq_q[iseq_wq_wr_ptr_q] <= iseq_push_first;
    end
    if (iseq_wq_push == NEW_TWO) begin
      iseq_wq_q[iseq_wq_wr_next] <= iseq_new_second;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iseq_wq_wr_ptr_q <= {WQ_PTR_W{1'b0}};
      iseq_wq_rd_ptr_q <= {WQ_PTR_W{1'b0}};
      iseq_wq_count_q  <= WQ_EMPTY;
    end else begin
      iseq_wq_wr_ptr_q <= iseq_wq_wr_ptr_q + iseq_wq_push[WQ_PTR_W-1:0];
      iseq_wq_rd_ptr_q <= iseq_wq_rd_ptr_q + {{(WQ_PTR_W - 1) {1'b0}}, iseq_wq_pop};
      iseq_wq_count_q  <= iseq_wq_count_q + iseq_wq_step;
    end
  end

  // ---------------------------------------------------------------------------
  // Bank ports, straight from flops: a read in a read slot, a write in a
  // write slot, both banks at once.
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iseq_slot_q   <= SLOT_READ;
      iseq_mem_ce   <= {BANKS{1'b0}};
      iseq_mem_we   <= {BANKS{1'b0}};
      iseq_mem_addr <= {(BANKS * BANK_ADDR_W) {1'b0}};
    end else begin
      iseq_slot_q <= ~iseq_slot_q;
      if (iseq_in_read_slot) begin
        iseq_mem_ce <= {BANKS{iseq_wr_go}};
        iseq_mem_we <= {BANKS{iseq_wr_go}};
        if (iseq_wr_go) begin
          iseq_mem_addr <= iseq_wr_entry[WQ_ADDR0+:BANKS*BANK_ADDR_W];
        end
      end else begin
        iseq_mem_ce <= {BANKS{iseq_bank_rd}};
        iseq_mem_we <= {BANKS{1'b0}};
        if (iseq_bank_rd) begin
          iseq_mem_addr <= iseq_rd_addr;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (iseq_wr_go) begin
      iseq_mem_wdata <= iseq_wr_entry[WQ_DATA0+:BANKS*COEF_BUS_W];
    end
  end

endmodule
