// arbor-dwt APB checker: setup/access sequencing, transfer signals stable
// from setup to access, and the slave's zero-wait-state response.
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

  // Completer side: zero wait states, errors only in an access phase, and
  // an erroring read returns zero.
  assert property (@(posedge clk) disable iff (!rst_n) apb_access |-> apb_pready)
  else $error("APB: PREADY low in an access phase");

  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_access)
  else $error("APB: PSLVERR high outside an access phase");

  assert property (@(posedge clk) disable iff (!rst_n)
      apb_access && !apb_pwrite && apb_pslverr |-> apb_prdata == {APB_DATA_W{1'b0}})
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
