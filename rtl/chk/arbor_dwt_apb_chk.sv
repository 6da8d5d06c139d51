// arbor-dwt APB checker: setup/access sequencing, transfer signals stable
// from setup to access, and the slave's response: PSLVERR exactly on an
// unmapped or unaligned address of the register map, read data zero then.
module arbor_dwt_apb_chk (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_prdata,
    apb_pready,
    apb_pslverr
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  `include "arbor_dwt_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [APB_ADDR_W-1:0] apb_paddr;
  input wire [APB_DATA_W-1:0] apb_pwdata;
  input wire [APB_DATA_W/8-1:0] apb_pstrb;
  input wire [APB_DATA_W-1:0] apb_prdata;
  input wire apb_pready;
  input wire apb_pslverr;

  wire apb_setup = apb_psel && !apb_penable;
  wire apb_access = apb_psel && apb_penable;
  wire apb_write = apb_access && apb_pwrite;
  // Phases after which the next cycle may be an access phase.
  wire apb_to_access = apb_setup || (apb_access && !apb_pready);
  wire [APB_ADDR_W:0] apb_request = {apb_pwrite, apb_paddr};
  wire [APB_DATA_W+APB_DATA_W/8-1:0] apb_write_payload = {apb_pwdata, apb_pstrb};

  // Address of the transfer, captured in its setup phase, and the register
  // map decoded from it independently of the unit's own decode.
  logic [APB_ADDR_W-1:0] chk_addr_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_addr_q <= {APB_ADDR_W{1'b0}};
    end else if (apb_setup) begin
      chk_addr_q <= apb_paddr;
    end
  end

  wire chk_aligned = (chk_addr_q[1:0] == 2'b00);
  wire chk_listed = chk_addr_q inside {REG_ID, REG_PARAM, REG_CFG, REG_SIZE, REG_CMD, REG_STATUS,
      REG_ACT_CFG, REG_ACT_SIZE, REG_STICKY, REG_IRQ_EN, REG_TILE_CNT, REG_ABORT_CNT};
  wire chk_unmapped = !(chk_listed && chk_aligned);

  // disable iff samples rst_n on the clock while the unit's flops use it as
  // an asynchronous reset; that mix is intended in a checker.
  /* verilator lint_off SYNCASYNCNET */

  // Requester side.
  assert property (@(posedge clk) disable iff (!rst_n) apb_penable |-> apb_psel)
  else $error("APB: PENABLE high without PSEL");

  // An access phase follows the setup phase of its transfer, or continues
  // an access phase that the completer extended with PREADY low.
  assert property (@(posedge clk) disable iff (!rst_n) apb_access |-> $past(apb_to_access))
  else $error("APB: access phase without a preceding setup phase");

  assert property (@(posedge clk) disable iff (!rst_n) apb_setup |=> apb_access)
  else $error("APB: setup phase not followed by an access phase");

  assert property (@(posedge clk) disable iff (!rst_n) apb_access |-> $stable(apb_request))
  else $error("APB: PADDR or PWRITE changed between setup and access");

  assert property (@(posedge clk) disable iff (!rst_n) apb_write |-> $stable(apb_write_payload))
  else $error("APB: PWDATA or PSTRB changed between setup and access");

  // Completer side. PREADY is tied high in this unit, so the next property
  // cannot fail here; it states the zero-wait-state guarantee of the port.
  assert property (@(posedge clk) disable iff (!rst_n) apb_access |-> apb_pready)
  else $error("APB: PREADY low in an access phase");

  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_access)
  else $error("APB: PSLVERR high outside an access phase");

  // The error response follows the register map: high on an address that is
  // not listed or not a multiple of 4, low on every mapped register.
  assert property (@(posedge clk) disable iff (!rst_n) apb_access |-> apb_pslverr == chk_unmapped)
  else $error("APB: PSLVERR does not match the register map");

  assert property (@(posedge clk) disable iff (!rst_n)
      apb_access && !apb_pwrite && chk_unmapped |-> apb_prdata == {APB_DATA_W{1'b0}})
  else $error("APB: erroring read returned non-zero data");

  /* verilator lint_on SYNCASYNCNET */

endmodule



bind arbor_dwt_regs arbor_dwt_apb_chk #(
    .PIX_W(PIX_W),
    .MAX_TILE(MAX_TILE),
    .LEVELS_MAX(LEVELS_MAX)
) apb_chk (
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
    .apb_pslverr(apb_pslverr)
);
