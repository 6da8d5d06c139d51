// arbor-dwt output unit: registers up to two tagged beats per clock (or one
// abort marker), applies the lane mask, queues them in a flop FIFO of
// OUT_FIFO_DEPTH beats and drives the valid/ready coefficient stream from an
// output register. Every transferred beat returns one credit (out_pop).

module arbor_dwt_out (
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
    out_abort_done
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  `include "arbor_dwt_defs.vh"

  // Beat word as stored in the FIFO, most significant field first:
  // {data, lanes, level, band, row, col, last, abort}.
  localparam integer DATA_W = LANES * COEF_W;
  localparam integer BEAT_W = DATA_W + LANES + LEVEL_W + 2 + 2 * POS_W + 2;
  localparam integer PTR_W = $clog2(OUT_FIFO_DEPTH);
  // Field positions in the beat word.
  localparam integer BEAT_ABORT_BIT = 0;
  localparam integer BEAT_LAST_BIT = 1;
  localparam integer BEAT_COL_LSB = 2;
  localparam integer BEAT_ROW_LSB = BEAT_COL_LSB + POS_W;
  localparam integer BEAT_BAND_LSB = BEAT_ROW_LSB + POS_W;
  localparam integer BEAT_LEVEL_LSB = BEAT_BAND_LSB + 2;
  localparam integer BEAT_LANES_LSB = BEAT_LEVEL_LSB + LEVEL_W;
  localparam integer BEAT_DATA_LSB = BEAT_LANES_LSB + LANES;

  // FIFO occupancy events, {beats written, beat read}, and the count change
  // of each (two's complement, so that the update is a single adder).
  localparam [2:0] WRITE_TWO_NO_READ = 3'b100;
  localparam [2:0] WRITE_ONE_NO_READ = 3'b010;
  localparam [2:0] WRITE_TWO_AND_READ = 3'b101;
  localparam [2:0] READ_ONLY = 3'b001;
  localparam [OUT_CREDIT_W-1:0] COUNT_STEP_NONE = 0;
  localparam [OUT_CREDIT_W-1:0] COUNT_STEP_UP_ONE = 1;
  localparam [OUT_CREDIT_W-1:0] COUNT_STEP_UP_TWO = 2;
  localparam [OUT_CREDIT_W-1:0] COUNT_STEP_DOWN_ONE = {OUT_CREDIT_W{1'b1}};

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
  output wire coef_valid;
  input wire coef_ready;
  output wire [DATA_W-1:0] coef_data;
  output wire [LANES-1:0] coef_lanes;
  output wire [LEVEL_W-1:0] coef_level;
  output wire [1:0] coef_band;
  output wire [POS_W-1:0] coef_row;
  output wire [POS_W-1:0] coef_col;
  output wire coef_last;
  output wire coef_abort;
  output wire out_pop;
  output wire out_tile_done;
  output wire out_abort_done;

  integer lane;

  // ---------------------------------------------------------------------------
  // Input stage: the beat tags are combinational in the sequencer, so they are
  // registered here before the FIFO write decode. The first slot takes the lo
  // beat, or the hi beat when it comes alone, or the abort marker; the second
  // slot takes the hi beat when both come in the same cycle. Beats in this
  // stage already hold a credit, so the extra cycle cannot overflow the FIFO.
  // ---------------------------------------------------------------------------
  reg [DATA_W-1:0] out_lo_masked;
  reg [DATA_W-1:0] out_hi_masked;
  reg [BEAT_W-1:0] out_first_beat_d;
  wire [BEAT_W-1:0] out_second_beat_d;
  wire out_first_valid_d;
  wire out_second_valid_d;

  // A lane outside the tile's lane mask is sent as zero.
  always @(*) begin
    out_lo_masked = {DATA_W{1'b0}};
    out_hi_masked = {DATA_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (seq_beat_lanes[lane]) begin
        out_lo_masked[lane*COEF_W+:COEF_W] = lift_lo[lane*COEF_W+:COEF_W];
        out_hi_masked[lane*COEF_W+:COEF_W] = lift_hi[lane*COEF_W+:COEF_W];
      end
    end
  end

  always @(*) begin
    if (seq_beat_lo_valid) begin
      out_first_beat_d = {
        out_lo_masked,
        seq_beat_lanes,
        seq_beat_level,
        seq_beat_band_lo,
        seq_beat_row,
        seq_beat_col,
        1'b0,
        1'b0
      };
    end else if (seq_beat_hi_valid) begin
      out_first_beat_d = {
        out_hi_masked,
        seq_beat_lanes,
        seq_beat_level,
        seq_beat_band_hi,
        seq_beat_row,
        seq_beat_col,
        seq_beat_last,
        1'b0
      };
    end else begin
      // Abort marker: lane mask and every field zero, last and abort set.
      out_first_beat_d = {{(BEAT_W - 2) {1'b0}}, 1'b1, 1'b1};
    end
  end

  assign out_second_beat_d = {
    out_hi_masked,
    seq_beat_lanes,
    seq_beat_level,
    seq_beat_band_hi,
    seq_beat_row,
    seq_beat_col,
    seq_beat_last,
    1'b0
  };
  assign out_first_valid_d = seq_beat_lo_valid | seq_beat_hi_valid | seq_mark;
  assign out_second_valid_d = seq_beat_lo_valid & seq_beat_hi_valid;

  reg out_first_valid_s0;
  reg out_second_valid_s0;
  reg [BEAT_W-1:0] out_first_beat_s0;
  reg [BEAT_W-1:0] out_second_beat_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_first_valid_s0  <= 1'b0;
      out_second_valid_s0 <= 1'b0;
    end else begin
      out_first_valid_s0  <= out_first_valid_d;
      out_second_valid_s0 <= out_second_valid_d;
    end
  end

  // Payload is only written to the FIFO under its valid bit: no reset needed.
  always @(posedge clk) begin
    out_first_beat_s0  <= out_first_beat_d;
    out_second_beat_s0 <= out_second_beat_d;
  end

  // ---------------------------------------------------------------------------
  // FIFO: two writes (first slot at the write pointer, second slot after it)
  // and one read per clock into the output register. The output unit holds
  // at most OUT_CREDITS beats, one of them in the output register whenever
  // the FIFO holds three or more, so the FIFO never fills all its entries.
  // ---------------------------------------------------------------------------
  reg [BEAT_W-1:0] out_fifo_q[0:OUT_FIFO_DEPTH-1];
  reg [PTR_W-1:0] out_wr_ptr_q;
  reg [PTR_W-1:0] out_rd_ptr_q;
  reg [OUT_CREDIT_W-1:0] out_count_q;
  reg out_fifo_valid_q;

  // Output register: the beat on the port. Valid, last and abort are reset
  // so that the stream's control outputs are defined from reset on; the
  // other fields are payload, only seen with coef_valid.
  reg out_head_valid_q;
  reg out_head_last_q;
  reg out_head_abort_q;
  reg [BEAT_W-1:BEAT_COL_LSB] out_head_q;

  wire [PTR_W-1:0] out_second_slot_ptr;
  wire [1:0] out_write_count;
  wire out_read;
  wire out_fifo_read;
  wire [2:0] out_count_event;
  reg [OUT_CREDIT_W-1:0] out_count_step;
  wire out_fifo_valid_d;
  wire out_head_valid_d;
  wire [BEAT_W-1:0] out_fifo_head;

  assign out_second_slot_ptr = out_wr_ptr_q + 1'b1;
  assign out_write_count = {1'b0, out_first_valid_s0} + {1'b0, out_second_valid_s0};
  // The consumer takes the beat of the output register.
  assign out_read = out_head_valid_q & coef_ready;
  // The register takes the FIFO head when it is empty or is being emptied,
  // so it refills in the cycle of a transfer and the stream has no bubble.
  assign out_fifo_read = out_fifo_valid_q & (~out_head_valid_q | coef_ready);
  assign out_count_event = {out_write_count, out_fifo_read};

  always @(posedge clk) begin
    if (out_first_valid_s0) begin
      out_fifo_q[out_wr_ptr_q] <= out_first_beat_s0;
    end
    if (out_second_valid_s0) begin
      out_fifo_q[out_second_slot_ptr] <= out_second_beat_s0;
    end
  end

  // One write with one read, and no access at all, leave the count as it is.
  always @(*) begin
    case (out_count_event)
      WRITE_TWO_NO_READ:  out_count_step = COUNT_STEP_UP_TWO;
      WRITE_ONE_NO_READ:  out_count_step = COUNT_STEP_UP_ONE;
      WRITE_TWO_AND_READ: out_count_step = COUNT_STEP_UP_ONE;
      READ_ONLY:          out_count_step = COUNT_STEP_DOWN_ONE;
      default:            out_count_step = COUNT_STEP_NONE;
    endcase
  end

  // FIFO not empty next cycle: a write now, two or more entries, or one
  // entry that is not read now.
  assign out_fifo_valid_d = (out_write_count != 2'd0) | (out_count_q[OUT_CREDIT_W-1:1] != 0)
      | (out_count_q[0] & ~out_fifo_read);
  // A beat in the output register next cycle: one is loaded now, or the one
  // there does not transfer now.
  assign out_head_valid_d = out_fifo_valid_q | (out_head_valid_q & ~coef_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_wr_ptr_q <= {PTR_W{1'b0}};
      out_rd_ptr_q <= {PTR_W{1'b0}};
      out_count_q <= {OUT_CREDIT_W{1'b0}};
      out_fifo_valid_q <= 1'b0;
    end else begin
      out_wr_ptr_q <= out_wr_ptr_q + {{(PTR_W - 2) {1'b0}}, out_write_count};
      out_rd_ptr_q <= out_rd_ptr_q + {{(PTR_W - 1) {1'b0}}, out_fifo_read};
      out_count_q <= out_count_q + out_count_step;
      out_fifo_valid_q <= out_fifo_valid_d;
    end
  end

  assign out_fifo_head = out_fifo_q[out_rd_ptr_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_head_valid_q <= 1'b0;
      out_head_last_q  <= 1'b0;
      out_head_abort_q <= 1'b0;
    end else begin
      out_head_valid_q <= out_head_valid_d;
      if (out_fifo_read) begin
        out_head_last_q  <= out_fifo_head[BEAT_LAST_BIT];
        out_head_abort_q <= out_fifo_head[BEAT_ABORT_BIT];
      end
    end
  end

  // Payload is only seen on the port with coef_valid: no reset needed.
  always @(posedge clk) begin
    if (out_fifo_read) begin
      out_head_q <= out_fifo_head[BEAT_W-1:BEAT_COL_LSB];
    end
  end

  // Every coef_* port is a flop of the output register.
  assign coef_valid = out_head_valid_q;
  assign coef_data  = out_head_q[BEAT_DATA_LSB+:DATA_W];
  assign coef_lanes = out_head_q[BEAT_LANES_LSB+:LANES];
  assign coef_level = out_head_q[BEAT_LEVEL_LSB+:LEVEL_W];
  assign coef_band  = out_head_q[BEAT_BAND_LSB+:2];
  assign coef_row   = out_head_q[BEAT_ROW_LSB+:POS_W];
  assign coef_col   = out_head_q[BEAT_COL_LSB+:POS_W];
  assign coef_last  = out_head_last_q;
  assign coef_abort = out_head_abort_q;

  // ---------------------------------------------------------------------------
  // Transfer events, registered: each pulse is high in the cycle after the
  // rising edge on which the beat transferred.
  // ---------------------------------------------------------------------------
  reg out_pop_q;
  reg out_tile_done_q;
  reg out_abort_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_pop_q        <= 1'b0;
      out_tile_done_q  <= 1'b0;
      out_abort_done_q <= 1'b0;
    end else begin
      out_pop_q        <= out_read;
      out_tile_done_q  <= out_read & coef_last & ~coef_abort;
      out_abort_done_q <= out_read & coef_abort;
    end
  end

  assign out_pop = out_pop_q;
  assign out_tile_done = out_tile_done_q;
  assign out_abort_done = out_abort_done_q;

endmodule
