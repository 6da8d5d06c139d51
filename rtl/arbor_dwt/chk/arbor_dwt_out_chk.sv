// arbor-dwt output unit checker: FIFO never written beyond its depth nor read
// empty, its pointers the count apart; the output register held until its
// transfer, refilled without a bubble and within the credit pool; every beat
// leaving in order with the data it entered (reference queue); handshake,
// beat format and the transfer events returned to the sequencer and regs.
module arbor_dwt_out_chk (
    clk,
    rst_n,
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
    lift_lo,
    lift_hi,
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
    out_pop,
    out_tile_done,
    out_abort_done,
    out_count_q,
    out_write_count,
    out_wr_ptr_q,
    out_rd_ptr_q,
    out_fifo_valid_q,
    out_fifo_read
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  `include "arbor_dwt_defs.vh"

  localparam integer DATA_W = LANES * COEF_W;
  localparam integer BEAT_W = DATA_W + LANES + LEVEL_W + 2 + 2 * POS_W + 2;
  localparam integer FIFO_PTR_W = $clog2(OUT_FIFO_DEPTH);

  input wire clk;
  input wire rst_n;
  input wire seq_beat_lo_valid;
  input wire seq_beat_hi_valid;
  input wire [1:0] seq_beat_band_lo;
  input wire [1:0] seq_beat_band_hi;
  input wire [LEVEL_W-1:0] seq_beat_level;
  input wire [POS_W-1:0] seq_beat_row;
  input wire [POS_W-1:0] seq_beat_col;
  input wire seq_beat_last;
  input wire [LANES-1:0] seq_beat_lanes;
  input wire seq_mark;
  input wire [DATA_W-1:0] lift_lo;
  input wire [DATA_W-1:0] lift_hi;
  input wire coef_valid;
  input wire coef_ready;
  input wire [DATA_W-1:0] coef_data;
  input wire [LANES-1:0] coef_lanes;
  input wire [LEVEL_W-1:0] coef_level;
  input wire [1:0] coef_band;
  input wire [POS_W-1:0] coef_row;
  input wire [POS_W-1:0] coef_col;
  input wire coef_last;
  input wire coef_abort;
  input wire out_pop;
  input wire out_tile_done;
  input wire out_abort_done;
  input wire [OUT_CREDIT_W-1:0] out_count_q;
  input wire [1:0] out_write_count;
  input wire [FIFO_PTR_W-1:0] out_wr_ptr_q;
  input wire [FIFO_PTR_W-1:0] out_rd_ptr_q;
  input wire out_fifo_valid_q;
  input wire out_fifo_read;

  localparam [OUT_CREDIT_W:0] FIFO_DEPTH_BEATS = OUT_FIFO_DEPTH[OUT_CREDIT_W:0];
  localparam [OUT_CREDIT_W:0] CREDIT_POOL = OUT_CREDITS[OUT_CREDIT_W:0];

  // The beat on the port, in the FIFO's word layout.
  wire [BEAT_W-1:0] coef_beat = {
    coef_data, coef_lanes, coef_level, coef_band, coef_row, coef_col, coef_last, coef_abort
  };
  wire coef_transfer = coef_valid && coef_ready;
  wire final_transfer = coef_transfer && coef_last && !coef_abort;
  wire marker_transfer = coef_transfer && coef_abort;
  // Occupancy once this cycle's writes land, before this cycle's read.
  wire [OUT_CREDIT_W:0] fill_after_write = {1'b0, out_count_q} + {{(OUT_CREDIT_W - 1) {1'b0}},
      out_write_count};

  // Credits guarantee room for every beat written; a write into a full FIFO
  // (not counting a read in the same cycle, whose credit is not back yet)
  // means the sequencer spent a credit it did not have.
  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fill_after_write <= FIFO_DEPTH_BEATS)
  else $error("output FIFO written beyond its depth of %0d beats", OUT_FIFO_DEPTH);

  // The write pointer leads the read pointer by the occupancy, modulo the
  // depth (a full FIFO has equal pointers and a count of OUT_FIFO_DEPTH).
  wire [FIFO_PTR_W-1:0] chk_ptr_distance = out_wr_ptr_q - out_rd_ptr_q;

  a_pointers_count_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_ptr_distance == out_count_q[FIFO_PTR_W-1:0])
  else $error("FIFO pointers %0d apart, count %0d", chk_ptr_distance, out_count_q);

  a_fifo_valid_when_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) out_fifo_valid_q == (out_count_q != 0))
  else $error("FIFO valid flag disagrees with the FIFO occupancy");

  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_fifo_read |-> out_count_q != 0)
  else $error("output FIFO read while empty");

  // ---------------------------------------------------------------------------
  // Output register (the specification, section Flow control and credits)
  // ---------------------------------------------------------------------------
  // The register's beat keeps its credit: input stage, FIFO and register
  // together never hold more beats than the pool has credits.
  wire [OUT_CREDIT_W:0] chk_unit_beats = fill_after_write + (OUT_CREDIT_W + 1)'(coef_valid);

  a_register_beat_owns_credit :
  assert property (@(posedge clk) disable iff (!rst_n) chk_unit_beats <= CREDIT_POOL)
  else
    $error("output unit holds %0d beats, more than the %0d credits", chk_unit_beats, OUT_CREDITS);

  // Loaded only when empty or when its beat transfers in the same cycle, so
  // a stalled beat is never overwritten.
  a_register_load_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fifo_read |-> (!coef_valid || coef_ready))
  else $error("output register loaded over a beat that did not transfer");

  // Valid and payload of the register held until the transfer: the
  // handshake checker on the coefficient stream below, whose every port is
  // a flop of this register.

  // The register refills from the FIFO in the cycle it is emptied, and takes
  // the FIFO head at once when it is empty: no bubble while beats wait.
  a_register_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_fifo_valid_q && (!coef_valid || coef_ready)) |=> coef_valid)
  else $error("bubble on the port with a beat waiting in the FIFO");

  a_register_empties_only_when_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      (coef_valid && !(coef_ready && !out_fifo_valid_q)) |=> coef_valid)
  else $error("coef_valid fell without a transfer that drained the output unit");

  // Input contract of this unit: a marker comes alone. The sequencer checker
  // asserts the same at its outputs in the full design; this one also holds
  // a unit-level bench to it, and the reference queue below relies on it.
  a_input_mark_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_mark |-> !(seq_beat_lo_valid || seq_beat_hi_valid))
  else $error("abort marker at the output unit's input in the same cycle as a beat");

  // ---------------------------------------------------------------------------
  // Reference queue: every beat the unit takes, formatted from its input ports
  // as the specification describes the stream (lane mask applied, the lo beat
  // before the hi beat of the same cycle, a marker alone), queued with its own
  // pointers. The stream must offer exactly these beats, in this order. The
  // queue holds the unit's input stage and its FIFO, so twice the FIFO depth
  // leaves room to spare.
  // ---------------------------------------------------------------------------
  localparam integer REF_DEPTH = 2 * OUT_FIFO_DEPTH;
  localparam integer REF_PTR_W = $clog2(REF_DEPTH);
  localparam integer REF_COUNT_W = REF_PTR_W + 1;
  localparam logic [REF_COUNT_W-1:0] REF_DEPTH_BEATS = REF_DEPTH[REF_COUNT_W-1:0];

  logic [DATA_W-1:0] ref_lo_data;
  logic [DATA_W-1:0] ref_hi_data;
  always_comb begin
    for (int lane_index = 0; lane_index < LANES; lane_index++) begin
      ref_lo_data[lane_index*COEF_W+:COEF_W] =
          seq_beat_lanes[lane_index] ? lift_lo[lane_index*COEF_W+:COEF_W] : '0;
      ref_hi_data[lane_index*COEF_W+:COEF_W] =
          seq_beat_lanes[lane_index] ? lift_hi[lane_index*COEF_W+:COEF_W] : '0;
    end
  end

  // Beat word {data, lanes, level, band, row, col, last, abort}; only the hi
  // beat can be the final beat of a tile.
  wire [BEAT_W-1:0] ref_lo_beat = {
    ref_lo_data,
    seq_beat_lanes,
    seq_beat_level,
    seq_beat_band_lo,
    seq_beat_row,
    seq_beat_col,
    1'b0,
    1'b0
  };
  wire [BEAT_W-1:0] ref_hi_beat = {
    ref_hi_data,
    seq_beat_lanes,
    seq_beat_level,
    seq_beat_band_hi,
    seq_beat_row,
    seq_beat_col,
    seq_beat_last,
    1'b0
  };
  wire [BEAT_W-1:0] ref_marker = {{(BEAT_W - 2) {1'b0}}, 1'b1, 1'b1};
  wire ref_push_marker = seq_mark && !seq_beat_lo_valid && !seq_beat_hi_valid;
  wire [1:0] ref_push_count = 2'(seq_beat_lo_valid) + 2'(seq_beat_hi_valid) + 2'(ref_push_marker);

  logic [BEAT_W-1:0] ref_queue[REF_DEPTH];
  logic [REF_PTR_W-1:0] ref_wr_ptr_q;
  logic [REF_PTR_W-1:0] ref_rd_ptr_q;
  logic [REF_COUNT_W-1:0] ref_count_q;
  logic [1:0] ref_pushed_q;
  logic [1:0] ref_pushed_s1;
  // The hi beat goes after the lo beat of the same cycle.
  wire [REF_PTR_W-1:0] ref_hi_ptr = ref_wr_ptr_q + REF_PTR_W'(seq_beat_lo_valid);

  always_ff @(posedge clk) begin
    if (seq_beat_lo_valid) begin
      ref_queue[ref_wr_ptr_q] <= ref_lo_beat;
    end
    if (seq_beat_hi_valid) begin
      ref_queue[ref_hi_ptr] <= ref_hi_beat;
    end
    if (ref_push_marker) begin
      ref_queue[ref_wr_ptr_q] <= ref_marker;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_wr_ptr_q  <= '0;
      ref_rd_ptr_q  <= '0;
      ref_count_q   <= '0;
      ref_pushed_q  <= '0;
      ref_pushed_s1 <= '0;
    end else begin
      ref_wr_ptr_q  <= ref_wr_ptr_q + REF_PTR_W'(ref_push_count);
      ref_rd_ptr_q  <= ref_rd_ptr_q + REF_PTR_W'(coef_transfer);
      ref_count_q   <= ref_count_q + REF_COUNT_W'(ref_push_count) - REF_COUNT_W'(coef_transfer);
      ref_pushed_q  <= ref_push_count;
      ref_pushed_s1 <= ref_pushed_q;
    end
  end

  wire [BEAT_W-1:0] ref_head = ref_queue[ref_rd_ptr_q];

  a_reference_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) ref_count_q <= REF_DEPTH_BEATS)
  else $error("reference queue overflow: more than %0d beats inside the output unit", REF_DEPTH);

  // Checked whenever a beat is offered, so every transferred beat is covered
  // and a wrong beat is reported in the first cycle it shows.
  a_beat_matches_reference :
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_valid |-> (ref_count_q != 0 && coef_beat == ref_head))
  else
    $error(
        "beat %h offered, the reference queue expects %h (%0d queued)",
        coef_beat,
        ref_head,
        ref_count_q
    );

  // Beats taken before the last two rising edges have passed the input stage
  // and the FIFO write, so one of them must be on offer: none is lost or
  // held back.
  a_no_beat_held_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ref_count_q > REF_COUNT_W'(ref_pushed_q) + REF_COUNT_W'(ref_pushed_s1)) |-> coef_valid)
  else $error("%0d beats taken by the output unit, but none offered", ref_count_q);

  arbor_hs_chk #(
      .PAYLOAD_W(BEAT_W)
  ) u_coef_hs_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(coef_valid),
      .ready(coef_ready),
      .payload(coef_beat)
  );

  a_lanes_zero_on_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_valid |-> ((coef_lanes == LANES_NONE) == coef_abort))
  else $error("coef_lanes zero on a beat, or not zero on a marker");

  a_lanes_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_valid |-> (coef_lanes == LANES_ALL || coef_lanes == LANES_GRAY
          || coef_lanes == LANES_NONE))
  else $error("coef_lanes %b is not a legal lane mask", coef_lanes);

  a_marker_fields_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (coef_valid && coef_abort) |-> (coef_last && coef_data == 0 && coef_level == 0
          && coef_band == 0 && coef_row == 0 && coef_col == 0))
  else $error("abort marker without coef_last or with a non-zero field");

  a_beat_level_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (coef_valid && !coef_abort) |-> (coef_level != 0 && int'(coef_level) <= LEVELS_MAX))
  else $error("beat level %0d outside 1 .. LEVELS_MAX", coef_level);

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      a_masked_lane_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
          (coef_valid && !coef_lanes[lane]) |-> (coef_data[lane*COEF_W+:COEF_W] == 0))
      else $error("lane %0d outside the lane mask is not zero", lane);
    end
  endgenerate

  // Credit return and status events are registered: one cycle after the
  // transfer of the beat they report.
  a_pop_per_transfer :
  assert property (@(posedge clk) disable iff (!rst_n) out_pop == $past(coef_transfer))
  else $error("out_pop is not one pulse per transferred beat");

  a_tile_done_per_final_beat :
  assert property (@(posedge clk) disable iff (!rst_n) out_tile_done == $past(final_transfer))
  else $error("out_tile_done does not match a transferred final beat");

  a_abort_done_per_marker :
  assert property (@(posedge clk) disable iff (!rst_n) out_abort_done == $past(marker_transfer))
  else $error("out_abort_done does not match a transferred marker");

endmodule

bind arbor_dwt_out arbor_dwt_out_chk #(
    .PIX_W(PIX_W),
    .MAX_TILE(MAX_TILE),
    .LEVELS_MAX(LEVELS_MAX)
) u_out_chk (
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
    .out_abort_done(out_abort_done),
    .out_count_q(out_count_q),
    .out_write_count(out_write_count),
    .out_wr_ptr_q(out_wr_ptr_q),
    .out_rd_ptr_q(out_rd_ptr_q),
    .out_fifo_valid_q(out_fifo_valid_q),
    .out_fifo_read(out_fifo_read)
);
