// arbor_t1enc memory checker, bound to the top to see both sides of the
// slot multiplexer: in a read slot only the modeller drives the code-block
// banks, and only with reads; in a write slot only the load, and only with
// writes; the modeller reads only the buffer it holds (token take to
// release), and the load never writes that buffer.

module arbor_t1enc_mem_chk (
    clk,
    rst_n,
    ctx_slot,
    ctx_cbm_ce,
    ctx_cbm_addr,
    ld_cbm_ce,
    ld_cbm_addr,
    ctx_stm_ce,
    ctx_stm_we,
    ld_blk_valid,
    ctx_blk_ready,
    ld_blk_buf,
    ld_blk_discard,
    ctx_buf_release,
    ctx_buf_release_id
);
  parameter MAG_W = 17;
  `include "arbor_t1enc_defs.vh"

  input logic clk;
  // disable iff samples the asynchronous reset on the clock, as a checker
  // should; Verilator reports that as mixed synchronous and async use.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic ctx_slot;
  input logic ctx_cbm_ce;
  input logic [CBM_ADDR_W-1:0] ctx_cbm_addr;
  input logic [CBM_BANKS-1:0] ld_cbm_ce;
  input logic [CBM_BANKS*CBM_ADDR_W-1:0] ld_cbm_addr;
  input logic [STM_BANKS-1:0] ctx_stm_ce;
  input logic [STM_BANKS-1:0] ctx_stm_we;
  input logic ld_blk_valid;
  input logic ctx_blk_ready;
  input logic ld_blk_buf;
  input logic ld_blk_discard;
  input logic ctx_buf_release;
  input logic ctx_buf_release_id;

  default clocking mem_cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire chk_read_slot = (ctx_slot == SLOT_READ);

  // ---------------------------------------------------------------------------
  // One driver per slot
  // ---------------------------------------------------------------------------
  p_load_quiet_in_read_slot :
  assert property (chk_read_slot |-> ld_cbm_ce == '0)
  else $error("mem: load drives code-block banks %b in a read slot", ld_cbm_ce);

  p_ctx_quiet_in_write_slot :
  assert property (!chk_read_slot |-> !ctx_cbm_ce)
  else $error("mem: modeller drives the code-block banks in a write slot");

  // The state banks carry reads in read slots and write-backs in write slots.
  p_state_reads_in_read_slot :
  assert property (chk_read_slot |-> ctx_stm_we == '0)
  else $error("mem: state bank write %b in a read slot", ctx_stm_we);

  p_state_writes_in_write_slot :
  assert property (!chk_read_slot |-> ctx_stm_we == ctx_stm_ce)
  else $error("mem: state bank read in a write slot (ce %b, we %b)", ctx_stm_ce, ctx_stm_we);

  // ---------------------------------------------------------------------------
  // The modeller's buffer, from the take of a block it codes to the release
  // ---------------------------------------------------------------------------
  logic [1:0] chk_ctx_holds_q;
  wire chk_take = ld_blk_valid && ctx_blk_ready;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_ctx_holds_q <= '0;
    end else begin
      if (ctx_buf_release) begin
        chk_ctx_holds_q[ctx_buf_release_id] <= 1'b0;
      end
      if (chk_take && !ld_blk_discard) begin
        chk_ctx_holds_q[ld_blk_buf] <= 1'b1;
      end
    end
  end

  p_ctx_reads_own_buffer :
  assert property (ctx_cbm_ce |-> chk_ctx_holds_q[ctx_cbm_addr[CBM_BUF_BIT]])
  else $error("mem: modeller reads buffer %0d, which it does not hold", ctx_cbm_addr[CBM_BUF_BIT]);

  p_token_buffer_free :
  assert property (chk_take && !ld_blk_discard |-> !chk_ctx_holds_q[ld_blk_buf])
  else $error("mem: token for buffer %0d while the modeller still holds it", ld_blk_buf);

  genvar bank;
  generate
    for (bank = 0; bank < CBM_BANKS; bank++) begin : g_bank
      wire chk_wr_buf = ld_cbm_addr[bank*CBM_ADDR_W+CBM_BUF_BIT];
      p_load_spares_ctx_buffer :
      assert property (ld_cbm_ce[bank] |-> !chk_ctx_holds_q[chk_wr_buf])
      else
        $error("mem: bank %0d write into buffer %0d, which the modeller holds", bank, chk_wr_buf);
    end
  endgenerate

endmodule

bind arbor_t1enc arbor_t1enc_mem_chk #(
    .MAG_W(MAG_W)
) u_mem_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ctx_slot(ctx_slot),
    .ctx_cbm_ce(ctx_cbm_ce),
    .ctx_cbm_addr(ctx_cbm_addr),
    .ld_cbm_ce(ld_cbm_ce),
    .ld_cbm_addr(ld_cbm_addr),
    .ctx_stm_ce(ctx_stm_ce),
    .ctx_stm_we(ctx_stm_we),
    .ld_blk_valid(ld_blk_valid),
    .ctx_blk_ready(ctx_blk_ready),
    .ld_blk_buf(ld_blk_buf),
    .ld_blk_discard(ld_blk_discard),
    .ctx_buf_release(ctx_buf_release),
    .ctx_buf_release_id(ctx_buf_release_id)
);
