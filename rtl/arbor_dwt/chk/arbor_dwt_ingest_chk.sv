// arbor-dwt ingest checker: pixel handshake, pix_ready and memory writes only
// while a tile or a discard is open and never in the idle state, idle once
// both have ended, pix_ready from the cycle after a start, ABORT taken only
// once a pixel of the tile is in, and exactly one end event per started tile.
// Tile and discard state are tracked from the ports alone.

module arbor_dwt_ingest_chk (
    clk,
    rst_n,
    pix_valid,
    pix_data,
    pix_last,
    pix_ready,
    seq_ing_start,
    seq_ing_abort,
    ing_load_done,
    ing_short_err,
    ing_long_err,
    ing_abort_taken,
    ing_discard_done,
    ing_mem_ce,
    ing_mem_we,
    ing_idle
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  `include "arbor_dwt_defs.vh"

  input logic clk;
  // disable iff samples the asynchronous reset on the clock, as a checker
  // should; Verilator reports that as mixed synchronous and async use.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic pix_valid;
  input logic [LANES*PIX_W-1:0] pix_data;
  input logic pix_last;
  input logic pix_ready;
  input logic seq_ing_start;
  input logic seq_ing_abort;
  input logic ing_load_done;
  input logic ing_short_err;
  input logic ing_long_err;
  input logic ing_abort_taken;
  input logic ing_discard_done;
  input logic ing_mem_ce;
  input logic ing_mem_we;
  // The ingest FSM is in its idle state (decoded in the bind, with the
  // unit's own state code).
  input logic ing_idle;

  // The source must hold the pixel stream to the handshake rule; checking it
  // here catches a misbehaving pixel source or testbench.
  arbor_hs_chk #(
      .PAYLOAD_W(LANES * PIX_W + 1)
  ) u_pix_hs_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(pix_valid),
      .ready(pix_ready),
      .payload({pix_data, pix_last})
  );

  logic [3:0] chk_end_events;
  logic chk_tile_end;
  logic chk_tile_open_q;  // started, its end event not yet seen
  logic chk_discard_q;  // dropping pixels through the next pix_last
  logic chk_ready_q;  // pix_ready of the previous cycle
  logic chk_start_q;  // seq_ing_start of the previous cycle
  logic chk_last_xfer_q;  // the previous cycle transferred a pixel with pix_last
  logic chk_pix_seen_q;  // a pixel of the open tile transferred before this cycle
  logic chk_abort_due_q;  // the previous cycle gave seq_ing_abort with chk_pix_seen_q

  assign chk_end_events = {ing_load_done, ing_short_err, ing_long_err, ing_abort_taken};
  assign chk_tile_end   = |chk_end_events;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_tile_open_q <= 1'b0;
      chk_discard_q <= 1'b0;
      chk_ready_q <= 1'b0;
      chk_start_q <= 1'b0;
      chk_last_xfer_q <= 1'b0;
      chk_pix_seen_q <= 1'b0;
      chk_abort_due_q <= 1'b0;
    end else begin
      chk_ready_q <= pix_ready;
      chk_start_q <= seq_ing_start;
      chk_last_xfer_q <= pix_valid && pix_ready && pix_last;
      // An abort reaches the ingest while the tile is open: from the first
      // accepted pixel through the final write (pixels in, ing_load_done
      // not yet). One in the cycle of the first pixel finds none accepted.
      chk_abort_due_q <= seq_ing_abort && chk_pix_seen_q && chk_tile_open_q && !chk_tile_end;
      if (seq_ing_start) begin
        chk_pix_seen_q <= 1'b0;
      end else if (pix_valid && pix_ready && chk_tile_open_q) begin
        chk_pix_seen_q <= 1'b1;
      end
      if (seq_ing_start) begin
        chk_tile_open_q <= 1'b1;
      end else if (chk_tile_end) begin
        chk_tile_open_q <= 1'b0;
      end
      if (ing_long_err || (ing_abort_taken && !ing_discard_done)) begin
        chk_discard_q <= 1'b1;
      end else if (ing_discard_done) begin
        chk_discard_q <= 1'b0;
      end
    end
  end

  ing_one_end_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(chk_end_events))
  else $error("more than one tile end event in a cycle");

  ing_end_needs_open_tile :
  assert property (@(posedge clk) disable iff (!rst_n) chk_tile_end |-> chk_tile_open_q)
  else $error("tile end event without a started tile, or a second end event");

  ing_start_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_ing_start |-> !chk_tile_open_q && !chk_discard_q)
  else $error("seq_ing_start while a tile or a discard is still open");

  ing_discard_done_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_discard_done |-> chk_discard_q || ing_abort_taken)
  else $error("ing_discard_done outside a discard");

  ing_ready_only_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      pix_ready |-> chk_tile_open_q || chk_discard_q)
  else $error("pix_ready high while the ingest is idle");

  ing_ready_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) seq_ing_start |=> pix_ready)
  else $error("pix_ready low in the cycle after seq_ing_start");

  ing_abort_taken_needs_pixel :
  assert property (@(posedge clk) disable iff (!rst_n) ing_abort_taken |-> chk_abort_due_q)
  else $error("ing_abort_taken without a seq_ing_abort given after a pixel of the tile");

  ing_abort_due_taken :
  assert property (@(posedge clk) disable iff (!rst_n) chk_abort_due_q |-> ing_abort_taken)
  else $error("seq_ing_abort after a pixel of the tile was not taken");

  ing_ready_rises_on_start :
  assert property (@(posedge clk) disable iff (!rst_n) pix_ready && !chk_ready_q |-> chk_start_q)
  else $error("pix_ready rose without seq_ing_start");

  ing_ready_falls_on_last :
  assert property (@(posedge clk) disable iff (!rst_n) !pix_ready && chk_ready_q |-> chk_last_xfer_q)
  else $error("pix_ready fell without a pixel transfer with pix_last");

  ing_write_only_loading :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_mem_ce |-> chk_tile_open_q && !chk_tile_end)
  else $error("ingest memory access while idle or after the tile ended");

  ing_we_needs_ce :
  assert property (@(posedge clk) disable iff (!rst_n) ing_mem_we |-> ing_mem_ce)
  else $error("ing_mem_we without ing_mem_ce");

  // The ingest only stores pixels: every access is a write.
  ing_access_is_write :
  assert property (@(posedge clk) disable iff (!rst_n) ing_mem_ce |-> ing_mem_we)
  else $error("ingest memory read");

  // The ingest's own state against the tile and discard seen at the ports:
  // in the idle state it neither asks for pixels nor writes, and once its
  // tile and any discard have ended it is idle, not left waiting for pixels
  // it no longer asks for.
  ing_ready_low_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) pix_ready |-> !ing_idle)
  else $error("pix_ready high in the ingest's idle state");

  ing_no_write_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ing_mem_ce |-> !ing_idle)
  else $error("ingest memory write in its idle state");

  ing_idle_when_closed :
  assert property (@(posedge clk) disable iff (!rst_n) chk_tile_open_q || chk_discard_q || ing_idle)
  else $error("ingest not idle although its tile and any discard have ended");

endmodule

bind arbor_dwt_ingest arbor_dwt_ingest_chk #(
    .PIX_W(PIX_W),
    .MAX_TILE(MAX_TILE),
    .LEVELS_MAX(LEVELS_MAX)
) u_ingest_chk (
    .*,
    .ing_idle(ing_state_q == ING_IDLE)
);
