// Round-trip test harness (not a product module): arbor_dwt's coefficient
// output port wired straight to arbor_idwt's coefficient input, each block
// with its own APB slave and interrupt, pixels into arbor_dwt and out of
// arbor_idwt. The coefficient stream between them is brought out for the
// bench's monitor only.

module arbor_idwt_roundtrip_tb (
    clk,
    rst_n,
    dwt_apb_psel,
    dwt_apb_penable,
    dwt_apb_pwrite,
    dwt_apb_paddr,
    dwt_apb_pwdata,
    dwt_apb_pstrb,
    dwt_apb_prdata,
    dwt_apb_pready,
    dwt_apb_pslverr,
    dwt_irq,
    idwt_apb_psel,
    idwt_apb_penable,
    idwt_apb_pwrite,
    idwt_apb_paddr,
    idwt_apb_pwdata,
    idwt_apb_pstrb,
    idwt_apb_prdata,
    idwt_apb_pready,
    idwt_apb_pslverr,
    idwt_irq,
    dwt_pix_valid,
    dwt_pix_ready,
    dwt_pix_data,
    dwt_pix_last,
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
    pix_valid,
    pix_ready,
    pix_data,
    pix_last,
    pix_abort
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  // Port widths of the coefficient stream, derived as both blocks derive them.
  `include "arbor_dwt_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire dwt_apb_psel;
  input wire dwt_apb_penable;
  input wire dwt_apb_pwrite;
  input wire [APB_ADDR_W-1:0] dwt_apb_paddr;
  input wire [APB_DATA_W-1:0] dwt_apb_pwdata;
  input wire [APB_DATA_W/8-1:0] dwt_apb_pstrb;
  output wire [APB_DATA_W-1:0] dwt_apb_prdata;
  output wire dwt_apb_pready;
  output wire dwt_apb_pslverr;
  output wire dwt_irq;
  input wire idwt_apb_psel;
  input wire idwt_apb_penable;
  input wire idwt_apb_pwrite;
  input wire [APB_ADDR_W-1:0] idwt_apb_paddr;
  input wire [APB_DATA_W-1:0] idwt_apb_pwdata;
  input wire [APB_DATA_W/8-1:0] idwt_apb_pstrb;
  output wire [APB_DATA_W-1:0] idwt_apb_prdata;
  output wire idwt_apb_pready;
  output wire idwt_apb_pslverr;
  output wire idwt_irq;
  input wire dwt_pix_valid;
  output wire dwt_pix_ready;
  input wire [LANES*PIX_W-1:0] dwt_pix_data;
  input wire dwt_pix_last;
  output wire coef_valid;
  output wire coef_ready;
  output wire [LANES*COEF_W-1:0] coef_data;
  output wire [LANES-1:0] coef_lanes;
  output wire [LEVEL_W-1:0] coef_level;
  output wire [1:0] coef_band;
  output wire [POS_W-1:0] coef_row;
  output wire [POS_W-1:0] coef_col;
  output wire coef_last;
  output wire coef_abort;
  output wire pix_valid;
  input wire pix_ready;
  output wire [LANES*PIX_W-1:0] pix_data;
  output wire pix_last;
  output wire pix_abort;

  arbor_dwt #(
      .PIX_W(PIX_W),
      .MAX_TILE(MAX_TILE),
      .LEVELS_MAX(LEVELS_MAX)
  ) u_dwt (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(dwt_apb_psel),
      .apb_penable(dwt_apb_penable),
      .apb_pwrite(dwt_apb_pwrite),
      .apb_paddr(dwt_apb_paddr),
      .apb_pwdata(dwt_apb_pwdata),
      .apb_pstrb(dwt_apb_pstrb),
      .apb_prdata(dwt_apb_prdata),
      .apb_pready(dwt_apb_pready),
      .apb_pslverr(dwt_apb_pslverr),
      .irq(dwt_irq),
      .pix_valid(dwt_pix_valid),
      .pix_ready(dwt_pix_ready),
      .pix_data(dwt_pix_data),
      .pix_last(dwt_pix_last),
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

  arbor_idwt #(
      .PIX_W(PIX_W),
      .MAX_TILE(MAX_TILE),
      .LEVELS_MAX(LEVELS_MAX)
  ) u_idwt (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(idwt_apb_psel),
      .apb_penable(idwt_apb_penable),
      .apb_pwrite(idwt_apb_pwrite),
      .apb_paddr(idwt_apb_paddr),
      .apb_pwdata(idwt_apb_pwdata),
      .apb_pstrb(idwt_apb_pstrb),
      .apb_prdata(idwt_apb_prdata),
      .apb_pready(idwt_apb_pready),
      .apb_pslverr(idwt_apb_pslverr),
      .irq(idwt_irq),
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
      .pix_valid(pix_valid),
      .pix_ready(pix_ready),
      .pix_data(pix_data),
      .pix_last(pix_last),
      .pix_abort(pix_abort)
  );

endmodule
