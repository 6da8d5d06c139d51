// arbor-dwt top-level checkers: one owner drives the tile-memory port; the
// engines present a pair exactly when the sequencer's stage-s4 tag expects
// one, in its context; output credits conserved across the sequencer and the
// output unit; and every port access of a pass against the specification's
// pass geometry, with the column pass's writes against a reference queue.

module arbor_dwt_mem_chk (
    clk,
    rst_n,
    seq_mem_own,
    seq_mem_ce,
    ing_mem_ce,
    ing_mem_we,
    seq_beat_lo_valid,
    seq_beat_hi_valid,
    seq_pair_out_valid,
    seq_pair_out_ctx,
    lift_valid,
    lift_ctx
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  `include "arbor_dwt_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire seq_mem_own;
  input wire seq_mem_ce;
  input wire ing_mem_ce;
  input wire ing_mem_we;
  input wire seq_beat_lo_valid;
  input wire seq_beat_hi_valid;
  input wire seq_pair_out_valid;
  input wire [CTX_W-1:0] seq_pair_out_ctx;
  input wire [LANES-1:0] lift_valid;
  input wire [LANES*CTX_W-1:0] lift_ctx;

  // ---------------------------------------------------------------------------
  // Ownership
  // ---------------------------------------------------------------------------
  a_ingest_idle_when_seq_owns :
  assert property (@(posedge clk) disable iff (!rst_n) seq_mem_own |-> !ing_mem_ce)
  else $error("ingest drives the memory chip enable while the sequencer owns the port");

  a_seq_idle_when_ingest_owns :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_mem_own |-> !seq_mem_ce)
  else $error("sequencer drives the memory chip enable while the ingest owns the port");

  // The ingest only stores pixels: every access it makes is a write.
  a_ingest_writes_only :
  assert property (@(posedge clk) disable iff (!rst_n) ing_mem_ce |-> ing_mem_we)
  else $error("ingest issued a memory read");

  // ---------------------------------------------------------------------------
  // Lifting engines against the sequencer's own tags: the pair tag of stage
  // s4 is decoded in the cycle the engines present the pair its sample
  // triggered, and the beat tags come from it. The engines compute their
  // valid and context independently (LIFT_LAT after the triggering sample),
  // so a tag pipeline out of step with them, or a wrong context, shows here.
  // The three engines share their control inputs, so all lanes are compared
  // with the one tag.
  // ---------------------------------------------------------------------------
  a_beat_with_engine_output :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_beat_lo_valid || seq_beat_hi_valid) |-> lift_valid[0])
  else $error("beat tagged in a cycle without a lifting engine output");

  a_engine_output_when_tagged :
  assert property (@(posedge clk) disable iff (!rst_n) lift_valid == {LANES{seq_pair_out_valid}})
  else
    $error(
        "lifting engine output %b where the pair tag expects %b", lift_valid, seq_pair_out_valid
    );

  a_engine_context_of_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      lift_valid[0] |-> lift_ctx == {LANES{seq_pair_out_ctx}})
  else
    $error(
        "lifting engine context %h where the pair tag has context %0d", lift_ctx, seq_pair_out_ctx
    );

endmodule

// Credit conservation across the sequencer and the output unit, bound to the
// top level to see both. Every credit of the pool is, in each cycle, exactly
// one of: free; reserved by a read or marker whose beat has not yet been
// handed to the output unit; a beat in the output unit's input register; a
// beat in the FIFO; the beat in the output register; or a beat that
// transferred whose credit (out_pop, a flop) reaches the count at the next
// edge. Like the engine checks above it
// spans two units, so it is bound to the top level from this file, under
// its own module name.
/* verilator lint_off DECLFILENAME */
module arbor_dwt_credit_chk (
    clk,
    rst_n,
    seq_phase,
    seq_credit_q,
    seq_rd_issue,
    seq_rd_beats,
    seq_mark_send,
    seq_beat_lo_valid,
    seq_beat_hi_valid,
    seq_mark,
    out_first_valid_s0,
    out_second_valid_s0,
    out_count_q,
    out_head_valid_q,
    out_pop
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  `include "arbor_dwt_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [PHASE_W-1:0] seq_phase;
  input logic [OUT_CREDIT_W-1:0] seq_credit_q;
  input logic seq_rd_issue;
  input logic [2:0] seq_rd_beats;
  input logic seq_mark_send;
  input logic seq_beat_lo_valid;
  input logic seq_beat_hi_valid;
  input logic seq_mark;
  input logic out_first_valid_s0;
  input logic out_second_valid_s0;
  input logic [OUT_CREDIT_W-1:0] out_count_q;
  input logic out_head_valid_q;
  input logic out_pop;

  // Beats reserved in this cycle (a read's beats, or one for a marker) and
  // beats handed to the output unit in this cycle.
  int chk_reserved_now;
  int chk_handed_now;
  assign chk_reserved_now = (seq_rd_issue ? int'(seq_rd_beats) : 0) + int'(seq_mark_send);
  assign chk_handed_now   = int'(seq_beat_lo_valid) + int'(seq_beat_hi_valid) + int'(seq_mark);

  // Credits reserved and not yet handed to the output unit.
  int chk_reserved_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_reserved_q <= 0;
    end else begin
      chk_reserved_q <= chk_reserved_q + chk_reserved_now - chk_handed_now;
    end
  end

  int chk_staged_beats;
  int chk_credits_accounted;
  assign chk_staged_beats = int'(out_first_valid_s0) + int'(out_second_valid_s0);
  assign chk_credits_accounted = int'(seq_credit_q) + chk_reserved_q + chk_staged_beats
      + int'(out_count_q) + int'(out_head_valid_q) + int'(out_pop);

  a_credits_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) chk_credits_accounted == OUT_CREDITS)
  else
    $error(
        "credits not conserved: %0d free + %0d reserved + %0d staged + %0d in FIFO + %0d in register + %0d popped != %0d",
        seq_credit_q,
        chk_reserved_q,
        chk_staged_beats,
        out_count_q,
        out_head_valid_q,
        out_pop,
        OUT_CREDITS
    );

  // A beat handed over without a reservation would show as a negative count.
  a_beats_reserved_first :
  assert property (@(posedge clk) disable iff (!rst_n) chk_reserved_q >= 0)
  else $error("%0d more beats handed to the output unit than reserved", -chk_reserved_q);

  // Between tiles nothing is in flight: a read that reserved more beats than
  // its pairs produced would leave credits reserved for ever.
  a_no_reservation_between_tiles :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_phase inside {PHASE_IDLE, PHASE_BOUND, PHASE_LOAD, PHASE_DISCARD} |-> chk_reserved_q == 0)
  else $error("%0d credits still reserved between tiles", chk_reserved_q);

endmodule

// Tile-memory port against the passes (the specification, sections Tile
// memory and Port schedule), bound to the top level to see the sequencer's
// port and the engines' outputs. Every expected value comes from STATUS.PHASE
// and LEVEL, the tile descriptor, the engine outputs and the specification's
// address rule; none from the sequencer's counters, pair tags or queue.
//
// Per pass (a COL or ROW phase and the DRAIN after it): every access lies in
// the level array; no word is read twice, nor read after it was written, nor
// written before it was read or twice; a row-pass write goes to a word of
// the next level (even level row and word); a pass that ends normally (its
// DRAIN leaves for the next pass or the boundary) has made W_k * H_k / 2
// reads, as many writes in a column pass, W_k * H_k / 8 in a row pass below
// the last level and none at it. The count at that edge holds every write of
// the pass, so no write is pending when the next pass starts.
//
// Column pass: the engines present the pairs of a group's four contexts in
// order 0 .. 3, pair index n = 0 .. H_k / 2 - 1, group g = 0 .. W_k / 4 - 1;
// the pairs of contexts 2h and 2h + 1 make the L word {lo(2h + 1), lo(2h)}
// for level word (2n, 2g + h) and then the H word {hi(2h + 1), hi(2h)} for
// (2n + 1, 2g + h). The port's writes must be these words, in this order,
// and no more than COL_WQ_DEPTH of them may wait for the port.
module arbor_dwt_port_chk (
    clk,
    rst_n,
    seq_phase,
    seq_level,
    seq_desc_log2w,
    seq_desc_log2h,
    seq_tile_levels,
    seq_mem_ce,
    seq_mem_we,
    seq_mem_addr,
    seq_mem_wdata,
    lift_valid,
    lift_ctx,
    lift_lo,
    lift_hi
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  `include "arbor_dwt_defs.vh"

  localparam integer DATA_W = LANES * WORD_W;
  localparam integer ENTRY_W = MEM_ADDR_W + DATA_W;
  localparam integer GROUP_CONTEXTS = 4;  // contexts of a column group
  localparam integer WORDS_PER_CONTEXT_PAIR = 2;  // the L and the H word
  // Reference queue: room beyond COL_WQ_DEPTH, so that an overfull design
  // shows in the depth check before the reference wraps.
  localparam integer REF_DEPTH = 4 * COL_WQ_DEPTH;
  // A row-pass write-back word per four words of the pass's array.
  localparam integer ROW_WRITE_RATIO = 4;

  input logic clk;
  // disable iff samples the asynchronous reset on the clock, as a checker
  // should; Verilator reports that as mixed synchronous and async use.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic [PHASE_W-1:0] seq_phase;
  input logic [LEVEL_W-1:0] seq_level;
  input logic [LOG2W_W-1:0] seq_desc_log2w;
  input logic [LOG2W_W-1:0] seq_desc_log2h;
  input logic [LEVEL_W-1:0] seq_tile_levels;
  input logic seq_mem_ce;
  input logic seq_mem_we;
  input logic [MEM_ADDR_W-1:0] seq_mem_addr;
  input logic [DATA_W-1:0] seq_mem_wdata;
  // Only lane 0's valid and context are used; arbor_dwt_mem_chk holds the
  // three lanes equal.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [LANES-1:0] lift_valid;
  input logic [LANES*CTX_W-1:0] lift_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [LANES*COEF_W-1:0] lift_lo;
  input logic [LANES*COEF_W-1:0] lift_hi;

  // Side of the level-k array: W >> (k - 1) or H >> (k - 1).
  function automatic int level_side(input logic [LOG2W_W-1:0] log2_side,
                                    input logic [LEVEL_W-1:0] level);
    level_side = (level == '0) ? 0 : (1 << (int'(log2_side) - int'(level) + 1));
  endfunction

  // Physical address of level word (row, word) of level k.
  function automatic logic [MEM_ADDR_W-1:0] level_address(input int row, input int word,
                                                          input int shift);
    logic [ ROW_W-1:0] phys_row;
    logic [WCOL_W-1:0] phys_wcol;
    phys_row = ROW_W'(row << shift);
    phys_wcol = WCOL_W'(word << shift);
    level_address = {phys_row, phys_wcol};
  endfunction

  // ---------------------------------------------------------------------------
  // The pass in progress, from STATUS.PHASE: it starts with COL or ROW and
  // goes on through the DRAIN after it.
  // ---------------------------------------------------------------------------
  logic [PHASE_W-1:0] chk_prev_phase_q;
  wire chk_phase_in_pass = seq_phase inside {PHASE_COL, PHASE_ROW, PHASE_DRAIN};
  wire chk_phase_reading = seq_phase inside {PHASE_COL, PHASE_ROW};
  wire chk_pass_start = chk_phase_reading && !(chk_prev_phase_q inside {PHASE_COL, PHASE_ROW});
  // An ABORT's flush also reports DRAIN, and leaves for MARK.
  wire chk_pass_end = (chk_prev_phase_q == PHASE_DRAIN)
      && (seq_phase inside {PHASE_COL, PHASE_ROW, PHASE_BOUND});
  wire chk_passes_left = (chk_prev_phase_q inside {PHASE_COL, PHASE_ROW, PHASE_DRAIN})
      && !chk_phase_in_pass;

  logic chk_col_q;  // the pass is a column pass
  logic [LEVEL_W-1:0] chk_level_q;
  logic [MEM_DEPTH-1:0] chk_read_map_q;  // words read in this pass
  logic [MEM_DEPTH-1:0] chk_write_map_q;  // words written in this pass
  int chk_reads_q;
  int chk_writes_q;
  int chk_pairs_q;  // column pass: pairs the engines presented

  // The pass as seen in this cycle: a pass starting now has no access yet.
  wire chk_col = chk_pass_start ? (seq_phase == PHASE_COL) : chk_col_q;
  wire [LEVEL_W-1:0] chk_level = chk_pass_start ? seq_level : chk_level_q;
  wire [MEM_DEPTH-1:0] chk_read_map = chk_pass_start ? '0 : chk_read_map_q;
  wire [MEM_DEPTH-1:0] chk_write_map = chk_pass_start ? '0 : chk_write_map_q;
  int chk_pairs;
  assign chk_pairs = chk_pass_start ? 0 : chk_pairs_q;

  int chk_shift;  // k - 1
  int chk_words;  // W_k / 2, level words per row
  int chk_rows;  // H_k
  assign chk_shift = (chk_level == '0) ? 0 : int'(chk_level) - 1;
  assign chk_words = level_side(seq_desc_log2w, chk_level) / 2;
  assign chk_rows  = level_side(seq_desc_log2h, chk_level);

  // ---------------------------------------------------------------------------
  // Port accesses
  // ---------------------------------------------------------------------------
  wire chk_read = seq_mem_ce && !seq_mem_we;
  wire chk_write = seq_mem_ce && seq_mem_we;
  int  chk_phys_row;
  int  chk_phys_wcol;
  assign chk_phys_row  = int'(seq_mem_addr[MEM_ADDR_W-1:WCOL_W]);
  assign chk_phys_wcol = int'(seq_mem_addr[WCOL_W-1:0]);
  wire chk_on_grid = ((chk_phys_row % (1 << chk_shift)) == 0)
      && ((chk_phys_wcol % (1 << chk_shift)) == 0);
  int chk_level_row;
  int chk_level_word;
  assign chk_level_row  = chk_phys_row >> chk_shift;
  assign chk_level_word = chk_phys_wcol >> chk_shift;
  wire chk_was_read = chk_read_map[seq_mem_addr];
  wire chk_was_written = chk_write_map[seq_mem_addr];

  // Expected accesses of the pass that ends now (registered view).
  int  chk_pass_words;  // W_k * H_k / 2
  assign chk_pass_words = level_side(
      seq_desc_log2w, chk_level_q
  ) * level_side(
      seq_desc_log2h, chk_level_q
  ) / 2;
  int chk_pass_writes;
  assign chk_pass_writes = chk_col_q ? chk_pass_words
      : (chk_level_q == seq_tile_levels) ? 0 : chk_pass_words / ROW_WRITE_RATIO;

  // ---------------------------------------------------------------------------
  // Column pass: reference queue of the write-back words
  // ---------------------------------------------------------------------------
  wire chk_col_pair = chk_phase_in_pass && chk_col && lift_valid[0];
  int  chk_pair_context;  // 0 .. 3 in the order of the group's columns
  int  chk_pair_index;  // n
  int  chk_pair_group;  // g
  assign chk_pair_context = chk_pairs % GROUP_CONTEXTS;
  assign chk_pair_index   = (chk_pairs / GROUP_CONTEXTS) % ((chk_rows / 2 == 0) ? 1 : chk_rows / 2);
  assign chk_pair_group   = (chk_rows / 2 == 0) ? 0 : chk_pairs / GROUP_CONTEXTS / (chk_rows / 2);
  // Context 2h + 1 completes the words of level word 2g + h.
  wire chk_words_complete = chk_col_pair && chk_pair_context[0];
  int  chk_pair_word;
  assign chk_pair_word = 2 * chk_pair_group + chk_pair_context / 2;

  logic [LANES*COEF_W-1:0] chk_lo_held_q;  // the pair of context 2h
  logic [LANES*COEF_W-1:0] chk_hi_held_q;
  logic chk_held_q;
  logic [DATA_W-1:0] chk_l_word;
  logic [DATA_W-1:0] chk_h_word;
  always_comb begin
    for (int lane_index = 0; lane_index < LANES; lane_index++) begin
      chk_l_word[lane_index*WORD_W+:WORD_W] = {
        lift_lo[lane_index*COEF_W+:COEF_W], chk_lo_held_q[lane_index*COEF_W+:COEF_W]
      };
      chk_h_word[lane_index*WORD_W+:WORD_W] = {
        lift_hi[lane_index*COEF_W+:COEF_W], chk_hi_held_q[lane_index*COEF_W+:COEF_W]
      };
    end
  end
  wire [ENTRY_W-1:0] chk_l_entry = {
    level_address(2 * chk_pair_index, chk_pair_word, chk_shift), chk_l_word
  };
  wire [ENTRY_W-1:0] chk_h_entry = {
    level_address(2 * chk_pair_index + 1, chk_pair_word, chk_shift), chk_h_word
  };

  logic [ENTRY_W-1:0] chk_ref_q[REF_DEPTH];
  int chk_ref_head_q;
  int chk_ref_count_q;
  wire [ENTRY_W-1:0] chk_ref_head = chk_ref_q[chk_ref_head_q];
  wire chk_col_write = chk_write && chk_col;
  wire chk_ref_pop = chk_col_write && (chk_ref_count_q > 0);
  // Words complete and not yet on the port: the ones the design must hold.
  int chk_words_waiting;
  assign chk_words_waiting = chk_ref_count_q - int'(chk_ref_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_prev_phase_q <= PHASE_IDLE;
      chk_col_q <= 1'b0;
      chk_level_q <= '0;
      chk_read_map_q <= '0;
      chk_write_map_q <= '0;
      chk_reads_q <= 0;
      chk_writes_q <= 0;
      chk_pairs_q <= 0;
      chk_held_q <= 1'b0;
      chk_lo_held_q <= '0;
      chk_hi_held_q <= '0;
      chk_ref_head_q <= 0;
      chk_ref_count_q <= 0;
    end else begin
      chk_prev_phase_q <= seq_phase;
      if (!chk_phase_in_pass) begin
        chk_col_q <= 1'b0;
        chk_level_q <= '0;
        chk_read_map_q <= '0;
        chk_write_map_q <= '0;
        chk_reads_q <= 0;
        chk_writes_q <= 0;
        chk_pairs_q <= 0;
        chk_held_q <= 1'b0;
        chk_ref_head_q <= 0;
        chk_ref_count_q <= 0;
      end else begin
        chk_col_q <= chk_col;
        chk_level_q <= chk_level;
        chk_read_map_q <= chk_read_map | (chk_read ? (MEM_DEPTH'(1) << seq_mem_addr) : '0);
        chk_write_map_q <= chk_write_map | (chk_write ? (MEM_DEPTH'(1) << seq_mem_addr) : '0);
        chk_reads_q <= (chk_pass_start ? 0 : chk_reads_q) + int'(chk_read);
        chk_writes_q <= (chk_pass_start ? 0 : chk_writes_q) + int'(chk_write);
        chk_pairs_q <= chk_pairs + int'(chk_col_pair);
        if (chk_col_pair) begin
          chk_held_q <= !chk_pair_context[0];
          chk_lo_held_q <= lift_lo;
          chk_hi_held_q <= lift_hi;
        end
        if (chk_words_complete) begin
          chk_ref_q[(chk_ref_head_q+chk_ref_count_q)%REF_DEPTH]   <= chk_l_entry;
          chk_ref_q[(chk_ref_head_q+chk_ref_count_q+1)%REF_DEPTH] <= chk_h_entry;
        end
        chk_ref_head_q <= (chk_ref_head_q + int'(chk_ref_pop)) % REF_DEPTH;
        chk_ref_count_q <= chk_ref_count_q - int'(chk_ref_pop)
            + (chk_words_complete ? WORDS_PER_CONTEXT_PAIR : 0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions: the accesses of a pass
  // ---------------------------------------------------------------------------
  a_port_access_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) seq_mem_ce |-> chk_phase_in_pass)
  else $error("tile-memory access by the sequencer in phase %0d, outside the passes", seq_phase);

  a_access_in_level_array :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_mem_ce |-> chk_on_grid && (chk_level_row < chk_rows) && (chk_level_word < chk_words))
  else
    $error(
        "access (write %0b) of physical row %0d word column %0d outside the %0d x %0d word array of level %0d",
        seq_mem_we,
        chk_phys_row,
        chk_phys_wcol,
        chk_words,
        chk_rows,
        chk_level
    );

  a_read_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_read |-> !(chk_was_read && !chk_was_written))
  else $error("level word (%0d, %0d) read twice in one pass", chk_level_row, chk_level_word);

  a_no_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) chk_read |-> !chk_was_written)
  else
    $error(
        "level word (%0d, %0d) read after the pass wrote it back", chk_level_row, chk_level_word
    );

  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) chk_write |-> chk_was_read)
  else
    $error("level word (%0d, %0d) written before the pass read it", chk_level_row, chk_level_word);

  a_write_once :
  assert property (@(posedge clk) disable iff (!rst_n) chk_write |-> !chk_was_written)
  else $error("level word (%0d, %0d) written twice in one pass", chk_level_row, chk_level_word);

  a_row_write_to_next_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_write && !chk_col |-> (chk_level_row % 2 == 0) && (chk_level_word % 2 == 0))
  else
    $error(
        "row-pass write to level word (%0d, %0d), not a word of the next level",
        chk_level_row,
        chk_level_word
    );

  a_pass_reads :
  assert property (@(posedge clk) disable iff (!rst_n) chk_pass_end |-> chk_reads_q == chk_pass_words)
  else
    $error(
        "pass of level %0d (column pass %0b) ended after %0d reads, expected %0d",
        chk_level_q,
        chk_col_q,
        chk_reads_q,
        chk_pass_words
    );

  a_pass_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_pass_end |-> chk_writes_q == chk_pass_writes)
  else
    $error(
        "pass of level %0d (column pass %0b) ended after %0d writes, expected %0d",
        chk_level_q,
        chk_col_q,
        chk_writes_q,
        chk_pass_writes
    );

  // ---------------------------------------------------------------------------
  // Assertions: the column pass's write-back words
  // ---------------------------------------------------------------------------
  a_column_pair_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_col_pair |-> int'(lift_ctx[CTX_W-1:0]) == chk_pair_context)
  else
    $error(
        "column-pass pair %0d in context %0d, expected %0d",
        chk_pairs,
        lift_ctx[CTX_W-1:0],
        chk_pair_context
    );

  a_column_write_completed :
  assert property (@(posedge clk) disable iff (!rst_n) chk_col_write |-> chk_ref_count_q > 0)
  else $error("column-pass write of physical word %0h before any word is complete", seq_mem_addr);

  a_column_write_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_ref_pop |-> seq_mem_addr == chk_ref_head[ENTRY_W-1:DATA_W])
  else
    $error(
        "column-pass write to physical word %0h, expected %0h (the oldest complete word)",
        seq_mem_addr,
        chk_ref_head[ENTRY_W-1:DATA_W]
    );

  a_column_write_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_ref_pop |-> seq_mem_wdata == chk_ref_head[DATA_W-1:0])
  else
    $error(
        "column-pass write of %h to physical word %0h, expected %h",
        seq_mem_wdata,
        seq_mem_addr,
        chk_ref_head[DATA_W-1:0]
    );

  a_write_queue_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n) chk_words_waiting <= COL_WQ_DEPTH)
  else
    $error(
        "%0d complete column-pass words wait for the port, more than the %0d of the write queue",
        chk_words_waiting,
        COL_WQ_DEPTH
    );

  a_pass_starts_with_nothing_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_pass_start |-> (chk_ref_count_q == 0) && !chk_held_q)
  else $error("pass started with %0d column-pass words not written", chk_ref_count_q);

  a_passes_end_with_nothing_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_passes_left |-> (chk_ref_count_q == 0) && !chk_held_q)
  else $error("passes over with %0d column-pass words not written", chk_ref_count_q);

endmodule
/* verilator lint_on DECLFILENAME */

bind arbor_dwt arbor_dwt_mem_chk #(
    .PIX_W(PIX_W),
    .MAX_TILE(MAX_TILE),
    .LEVELS_MAX(LEVELS_MAX)
) u_mem_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_mem_own(seq_mem_own),
    .seq_mem_ce(seq_mem_ce),
    .ing_mem_ce(ing_mem_ce),
    .ing_mem_we(ing_mem_we),
    .seq_beat_lo_valid(seq_beat_lo_valid),
    .seq_beat_hi_valid(seq_beat_hi_valid),
    .seq_pair_out_valid(u_seq.seq_pair_out_valid),
    .seq_pair_out_ctx(u_seq.seq_pair_out_ctx),
    .lift_valid(lift_valid),
    .lift_ctx(lift_ctx)
);

bind arbor_dwt arbor_dwt_credit_chk #(
    .PIX_W(PIX_W),
    .MAX_TILE(MAX_TILE),
    .LEVELS_MAX(LEVELS_MAX)
) u_credit_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_phase(seq_phase),
    .seq_credit_q(u_seq.seq_credit_q),
    .seq_rd_issue(u_seq.seq_rd_issue),
    .seq_rd_beats(u_seq.seq_rd_beats),
    .seq_mark_send(u_seq.seq_mark_send),
    .seq_beat_lo_valid(seq_beat_lo_valid),
    .seq_beat_hi_valid(seq_beat_hi_valid),
    .seq_mark(seq_mark),
    .out_first_valid_s0(u_out.out_first_valid_s0),
    .out_second_valid_s0(u_out.out_second_valid_s0),
    .out_count_q(u_out.out_count_q),
    .out_head_valid_q(u_out.out_head_valid_q),
    .out_pop(out_pop)
);

bind arbor_dwt arbor_dwt_port_chk #(
    .PIX_W(PIX_W),
    .MAX_TILE(MAX_TILE),
    .LEVELS_MAX(LEVELS_MAX)
) u_port_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_phase(seq_phase),
    .seq_level(seq_level),
    .seq_desc_log2w(seq_desc_log2w),
    .seq_desc_log2h(seq_desc_log2h),
    .seq_tile_levels(u_seq.seq_tile_levels_q),
    .seq_mem_ce(seq_mem_ce),
    .seq_mem_we(seq_mem_we),
    .seq_mem_addr(seq_mem_addr),
    .seq_mem_wdata(seq_mem_wdata),
    .lift_valid(lift_valid),
    .lift_ctx(lift_ctx),
    .lift_lo(lift_lo),
    .lift_hi(lift_hi)
);
