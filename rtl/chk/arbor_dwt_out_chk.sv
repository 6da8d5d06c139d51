// arbor-dwt output unit checker: FIFO never written beyond its depth, abort
// marker never with a beat, coefficient handshake, beat format on the stream
// and the transfer events returned to the sequencer and the registers.

module arbor_dwt_out_chk (
    clk,
    rst_n,
    seq_beat_lo_valid,
    seq_beat_hi_valid,
    seq_mark,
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
    out_write_count
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  `include "arbor_dwt_defs.vh"

  localparam integer DATA_W = LANES * COEF_W;
  localparam integer BEAT_W = DATA_W + LANES + LEVEL_W + 2 + 2 * POS_W + 2;

  input wire clk;
  input wire rst_n;
  input wire seq_beat_lo_valid;
  input wire seq_beat_hi_valid;
  input wire seq_mark;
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

  localparam [OUT_CREDIT_W:0] FIFO_DEPTH_BEATS = OUT_FIFO_DEPTH[OUT_CREDIT_W:0];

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

  a_valid_when_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) coef_valid == (out_count_q != 0))
  else $error("coef_valid disagrees with the FIFO occupancy");

  a_mark_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_mark |-> !(seq_beat_lo_valid || seq_beat_hi_valid))
  else $error("abort marker written in the same cycle as a beat");

  arbor_dwt_hs_chk #(
      .PAYLOAD_W(BEAT_W)
  ) u_coef_hs_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(coef_valid),
      .ready(coef_ready),
      .payload({
        coef_data, coef_lanes, coef_level, coef_band, coef_row, coef_col, coef_last, coef_abort
      })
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
    .seq_mark(seq_mark),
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
    .out_write_count(out_write_count)
);
