// Formal harness of the top level: the tile-memory port has one driver at a
// time. The ingest drives no chip enable while the sequencer owns the port,
// and the sequencer none while the ingest owns it. Every input is free: APB,
// pixel stream and coef_ready.

module arbor_dwt_top_formal (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    pix_valid,
    pix_data,
    pix_last,
    coef_ready
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 8;
  parameter LEVELS_MAX = 1;
  `include "arbor_dwt_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [APB_ADDR_W-1:0] apb_paddr;
  input wire [APB_DATA_W-1:0] apb_pwdata;
  input wire [APB_DATA_W/8-1:0] apb_pstrb;
  input wire pix_valid;
  input wire [LANES*PIX_W-1:0] pix_data;
  input wire pix_last;
  input wire coef_ready;

  wire [APB_DATA_W-1:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;
  wire irq;
  wire pix_ready;
  wire coef_valid;
  wire [LANES*COEF_W-1:0] coef_data;
  wire [LANES-1:0] coef_lanes;
  wire [LEVEL_W-1:0] coef_level;
  wire [1:0] coef_band;
  wire [POS_W-1:0] coef_row;
  wire [POS_W-1:0] coef_col;
  wire coef_last;
  wire coef_abort;

  arbor_dwt #(
      .PIX_W(PIX_W),
      .MAX_TILE(MAX_TILE),
      .LEVELS_MAX(LEVELS_MAX)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq(irq),
      .pix_valid(pix_valid),
      .pix_ready(pix_ready),
      .pix_data(pix_data),
      .pix_last(pix_last),
      .coef_valid(coef_valid),
      .coef_ready(coef_ready),
      .coef_data(coef_data),
      .coef_lanes(coef_lanes),
      .coef_level(coef_level),
      .coef_band(coef_band),
      .coef_row(coef_row),
      .coef_col(coef_col),
      .coef_last(coef_last),
      .coef_abort(coef_abort)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle only.
  // ---------------------------------------------------------------------------
  reg formal_started_q = 1'b0;
  always @(posedge clk) formal_started_q <= 1'b1;

  assume property (@(posedge clk) rst_n == formal_started_q);

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  top_ingest_quiet_when_seq_owns :
  assert property (@(posedge clk) !(dut.seq_mem_own && dut.ing_mem_ce));

  top_seq_quiet_when_ingest_owns :
  assert property (@(posedge clk) !(!dut.seq_mem_own && dut.seq_mem_ce));

  // ---------------------------------------------------------------------------
  // Reachability, so that the proof cannot pass vacuously: the ingest writes
  // a word, and the sequencer accesses the port.
  // ---------------------------------------------------------------------------
  cover property (@(posedge clk) dut.ing_mem_ce);
  cover property (@(posedge clk) dut.seq_mem_ce);

endmodule
