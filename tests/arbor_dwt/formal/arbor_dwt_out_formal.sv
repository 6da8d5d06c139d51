// Formal harness of the output unit: with a writer that spends only the
// OUT_CREDITS credits that out_pop returns, the FIFO is never written when
// full, the output register's beat keeps its credit, the register refills
// without a bubble, and the stream keeps valid and its payload until the
// transfer. The writer (the sequencer) is modelled by its credit count.

module arbor_dwt_out_formal (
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
    coef_ready
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 8;
  parameter LEVELS_MAX = 1;
  `include "arbor_dwt_defs.vh"

  localparam integer DATA_W = LANES * COEF_W;
  localparam integer BEAT_W = DATA_W + LANES + LEVEL_W + 2 + 2 * POS_W + 2;
  localparam integer PTR_W = $clog2(OUT_FIFO_DEPTH);
  // One bit wider than the credit count, so that a model overflow shows.
  localparam integer BEATS_W = OUT_CREDIT_W + 1;
  localparam [BEATS_W-1:0] FIFO_DEPTH = OUT_FIFO_DEPTH[BEATS_W-1:0];
  localparam [BEATS_W-1:0] CREDIT_POOL = OUT_CREDITS[BEATS_W-1:0];
  // Beats the FIFO may hold while the output register is empty: those of the
  // one write that followed an empty FIFO.
  localparam [BEATS_W-1:0] BEATS_PER_WRITE = 2;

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
  input wire coef_ready;

  wire coef_valid;
  wire [DATA_W-1:0] coef_data;
  wire [LANES-1:0] coef_lanes;
  wire [LEVEL_W-1:0] coef_level;
  wire [1:0] coef_band;
  wire [POS_W-1:0] coef_row;
  wire [POS_W-1:0] coef_col;
  wire coef_last;
  wire coef_abort;
  wire out_pop;
  wire out_tile_done;
  wire out_abort_done;

  arbor_dwt_out #(
      .PIX_W(PIX_W),
      .MAX_TILE(MAX_TILE),
      .LEVELS_MAX(LEVELS_MAX)
  ) dut (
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

  // ---------------------------------------------------------------------------
  // Reset in the first cycle only; every harness register starts from it.
  // ---------------------------------------------------------------------------
  reg formal_started_q = 1'b0;
  always @(posedge clk) formal_started_q <= 1'b1;

  assume property (@(posedge clk) rst_n == formal_started_q);

  // ---------------------------------------------------------------------------
  // Writer: a marker never with a beat, and never more beats in a cycle than
  // free credits. Credits start at the pool and come back by out_pop.
  // ---------------------------------------------------------------------------
  reg [BEATS_W-1:0] writer_credit_q;
  wire [1:0] beats_sent = {1'b0, seq_beat_lo_valid} + {1'b0, seq_beat_hi_valid} + {1'b0, seq_mark};
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) writer_credit_q <= CREDIT_POOL;
    else
      writer_credit_q <= writer_credit_q - {{(BEATS_W - 2) {1'b0}}, beats_sent}
          + {{(BEATS_W - 1) {1'b0}}, out_pop};
  end

  assume property (@(posedge clk) !seq_mark || !(seq_beat_lo_valid || seq_beat_hi_valid));
  assume property (@(posedge clk) {{(BEATS_W - 2) {1'b0}}, beats_sent} <= writer_credit_q);

  // ---------------------------------------------------------------------------
  // Previous cycle of the stream
  // ---------------------------------------------------------------------------
  wire [BEAT_W-1:0] coef_payload = {
    coef_data, coef_lanes, coef_level, coef_band, coef_row, coef_col, coef_last, coef_abort
  };
  reg coef_stalled_q;  // valid and not ready in the previous cycle
  reg refill_due_q;  // FIFO held a beat and the register was free
  reg [BEAT_W-1:0] coef_payload_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_stalled_q <= 1'b0;
      refill_due_q   <= 1'b0;
    end else begin
      coef_stalled_q <= coef_valid && !coef_ready;
      refill_due_q   <= dut.out_fifo_valid_q && (!coef_valid || coef_ready);
    end
  end
  always @(posedge clk) coef_payload_q <= coef_payload;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  wire [BEATS_W-1:0] count_wide = {1'b0, dut.out_count_q};
  wire [BEATS_W-1:0] fill_after_write = count_wide + {{(BEATS_W - 2) {1'b0}}, dut.out_write_count};
  wire [BEATS_W-1:0] beats_in_stage = {{(BEATS_W - 1) {1'b0}}, dut.out_first_valid_s0}
      + {{(BEATS_W - 1) {1'b0}}, dut.out_second_valid_s0};
  wire [BEATS_W-1:0] beat_in_register = {{(BEATS_W - 1) {1'b0}}, coef_valid};

  // FIFO occupancy never above the depth, and no write into a full FIFO.
  out_count_within_depth :
  assert property (@(posedge clk) count_wide <= FIFO_DEPTH);

  out_no_write_when_full :
  assert property (@(posedge clk) fill_after_write <= FIFO_DEPTH);

  // The output register's beat holds a credit: the unit never holds more
  // beats than the pool, so the FIFO keeps one entry free.
  out_register_owns_credit :
  assert property (@(posedge clk) (fill_after_write + beat_in_register) <= CREDIT_POOL);

  out_fifo_below_depth :
  assert property (@(posedge clk) count_wide < FIFO_DEPTH);

  // The register is empty with beats in the FIFO only in the cycle after a
  // write to an empty FIFO.
  out_register_empty_only_after_first_write :
  assert property (@(posedge clk) coef_valid || (count_wide <= BEATS_PER_WRITE));

  // Output register: refilled in the cycle it is emptied, or at once when
  // it is empty, while the FIFO holds a beat (no bubble).
  out_register_no_bubble :
  assert property (@(posedge clk) !refill_due_q || coef_valid);

  // Valid/ready rule of the coefficient stream.
  out_valid_held :
  assert property (@(posedge clk) !coef_stalled_q || coef_valid);

  out_payload_stable :
  assert property (@(posedge clk) !coef_stalled_q || (coef_payload == coef_payload_q));

  // Bookkeeping that makes the above inductive, true properties in their own
  // right: every credit is free, in the input stage, in the FIFO, in the
  // output register or on its way back; the pointers are the count apart;
  // the FIFO valid flag means not empty.
  out_writer_credit_within_pool :
  assert property (@(posedge clk) writer_credit_q <= CREDIT_POOL);

  out_credits_conserved :
  assert property (@(posedge clk)
      (writer_credit_q + beats_in_stage + count_wide + beat_in_register
          + {{(BEATS_W - 1) {1'b0}}, out_pop}) == CREDIT_POOL);

  out_pointers_count_apart :
  assert property (@(posedge clk)
      (dut.out_wr_ptr_q - dut.out_rd_ptr_q) == dut.out_count_q[PTR_W-1:0]);

  out_fifo_valid_is_not_empty :
  assert property (@(posedge clk) dut.out_fifo_valid_q == (dut.out_count_q != 0));

  // ---------------------------------------------------------------------------
  // Reachability, so that the proof cannot pass vacuously: every credit held
  // in the unit (the FIFO one short of full, a beat in the register), two
  // beats written in one cycle, a stalled beat, and a refill on a transfer.
  // ---------------------------------------------------------------------------
  cover property (@(posedge clk) (count_wide == CREDIT_POOL - 1'b1) && coef_valid);
  cover property (@(posedge clk) refill_due_q && coef_valid && coef_ready);
  cover property (@(posedge clk) dut.out_second_valid_s0);
  cover property (@(posedge clk) coef_stalled_q && coef_valid);

endmodule
