// Formal harness of the pixel ingest: pix_ready low whenever the ingest is
// idle, at most one end event per started tile, and no memory write while
// idle. Tile and discard state are tracked from the ports; the sequencer side
// is held to its obligations in the specification, the pixel source is free.

module arbor_dwt_ingest_formal (
    clk,
    rst_n,
    pix_valid,
    pix_data,
    pix_last,
    seq_ing_start,
    seq_ing_abort,
    seq_desc_log2w,
    seq_desc_log2h,
    seq_desc_signed,
    seq_desc_rct,
    seq_desc_gray
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 8;
  parameter LEVELS_MAX = 2;
  `include "arbor_dwt_defs.vh"

  // State encoding of arbor_dwt_ingest.
  localparam [1:0] ING_IDLE = 2'd0;

  input wire clk;
  input wire rst_n;
  input wire pix_valid;
  input wire [LANES*PIX_W-1:0] pix_data;
  input wire pix_last;
  input wire seq_ing_start;
  input wire seq_ing_abort;
  input wire [LOG2W_W-1:0] seq_desc_log2w;
  input wire [LOG2W_W-1:0] seq_desc_log2h;
  input wire seq_desc_signed;
  input wire seq_desc_rct;
  input wire seq_desc_gray;

  wire pix_ready;
  wire ing_load_done;
  wire ing_short_err;
  wire ing_long_err;
  wire ing_abort_taken;
  wire ing_discard_done;
  wire ing_mem_ce;
  wire ing_mem_we;
  wire [MEM_ADDR_W-1:0] ing_mem_addr;
  wire [LANES*WORD_W-1:0] ing_mem_wdata;

  arbor_dwt_ingest #(
      .PIX_W(PIX_W),
      .MAX_TILE(MAX_TILE),
      .LEVELS_MAX(LEVELS_MAX)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .pix_valid(pix_valid),
      .pix_data(pix_data),
      .pix_last(pix_last),
      .pix_ready(pix_ready),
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
      .ing_mem_ce(ing_mem_ce),
      .ing_mem_we(ing_mem_we),
      .ing_mem_addr(ing_mem_addr),
      .ing_mem_wdata(ing_mem_wdata)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle only; every harness register starts from it.
  // ---------------------------------------------------------------------------
  reg formal_started_q = 1'b0;
  always @(posedge clk) formal_started_q <= 1'b1;

  assume property (@(posedge clk) rst_n == formal_started_q);

  // ---------------------------------------------------------------------------
  // Tile and discard state seen at the ports
  // ---------------------------------------------------------------------------
  wire [3:0] end_events = {ing_load_done, ing_short_err, ing_long_err, ing_abort_taken};
  wire tile_end = (end_events != 4'd0);

  reg tile_open_q;  // started, its end event not yet seen
  reg discard_open_q;  // dropping pixels through the next pix_last
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_open_q <= 1'b0;
      discard_open_q <= 1'b0;
    end else begin
      if (seq_ing_start) tile_open_q <= 1'b1;
      else if (tile_end) tile_open_q <= 1'b0;
      if (ing_long_err || (ing_abort_taken && !ing_discard_done)) discard_open_q <= 1'b1;
      else if (ing_discard_done) discard_open_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer: a tile is started only from a boundary, after the previous
  // tile and its discard have ended; ABORT reaches the ingest only in LOAD
  // (from the start pulse until the end event), never with an end event.
  // ---------------------------------------------------------------------------
  wire ingest_quiet = !tile_open_q && !discard_open_q && !tile_end && !ing_discard_done;
  assume property (@(posedge clk) !seq_ing_start || ingest_quiet);
  assume property (@(posedge clk) !seq_ing_abort || ((seq_ing_start || tile_open_q) && !tile_end));

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  wire ingest_idle = (dut.ing_state_q == ING_IDLE);
  wire end_events_onehot0 = ((end_events & (end_events - 4'd1)) == 4'd0);

  // pix_ready low while idle: in the ingest's own state, and at the ports
  // (no tile open and no discard pending).
  ing_ready_low_when_idle :
  assert property (@(posedge clk) !pix_ready || !ingest_idle);

  ing_ready_only_open :
  assert property (@(posedge clk) !pix_ready || tile_open_q || discard_open_q);

  // Conversely the ingest is idle once its tile and any discard have ended
  // (it cannot be left waiting for pixels it no longer asks for).
  ing_idle_when_closed :
  assert property (@(posedge clk) tile_open_q || discard_open_q || ingest_idle);

  // At most one end event per started tile: one at a time, and only while
  // the tile is open.
  ing_one_end_event_at_a_time :
  assert property (@(posedge clk) end_events_onehot0);

  ing_end_only_open_tile :
  assert property (@(posedge clk) !tile_end || tile_open_q);

  // No memory write while idle, nor once the tile has ended; every access is
  // a write.
  ing_no_write_when_idle :
  assert property (@(posedge clk) !ing_mem_ce || !ingest_idle);

  ing_write_only_open_tile :
  assert property (@(posedge clk) !ing_mem_ce || (tile_open_q && !tile_end));

  ing_access_is_write :
  assert property (@(posedge clk) ing_mem_ce == ing_mem_we);

  // ---------------------------------------------------------------------------
  // Reachability, so that the proof cannot pass vacuously: every end event,
  // a discard that ends, and a memory write.
  // ---------------------------------------------------------------------------
  cover property (@(posedge clk) ing_load_done);
  cover property (@(posedge clk) ing_short_err);
  cover property (@(posedge clk) ing_long_err);
  cover property (@(posedge clk) ing_abort_taken);
  cover property (@(posedge clk) discard_open_q && ing_discard_done);
  cover property (@(posedge clk) ing_mem_ce);

endmodule
