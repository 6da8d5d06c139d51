// arbor-dwt tile-memory port checker: one owner drives the port, and the
// three lifting engines present their outputs together with the beat tags.

module arbor_dwt_mem_chk (
    clk,
    rst_n,
    seq_mem_own,
    seq_mem_ce,
    ing_mem_ce,
    ing_mem_we,
    seq_beat_lo_valid,
    seq_beat_hi_valid,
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
  // Lifting engines: the beat tags are decoded for the cycle in which the
  // engines present the matching pair, and the three engines see the same
  // control, so they present their pairs together and in the same context.
  // ---------------------------------------------------------------------------
  a_beat_with_engine_output :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_beat_lo_valid || seq_beat_hi_valid) |-> lift_valid[0])
  else $error("beat tagged in a cycle without a lifting engine output");

  a_engines_valid_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lift_valid[1] == lift_valid[0]) && (lift_valid[2] == lift_valid[0]))
  else $error("lifting engines disagree on lift_valid: %b", lift_valid);

  a_engines_ctx_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      lift_valid[0] |-> (lift_ctx[CTX_W+:CTX_W] == lift_ctx[0+:CTX_W])
          && (lift_ctx[2*CTX_W+:CTX_W] == lift_ctx[0+:CTX_W]))
  else $error("lifting engines disagree on lift_ctx");

endmodule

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
    .lift_valid(lift_valid),
    .lift_ctx(lift_ctx)
);
