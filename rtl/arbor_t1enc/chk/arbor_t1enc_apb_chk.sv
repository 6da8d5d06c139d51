// arbor_t1enc APB checker: a setup phase before every access phase and an
// access phase after every setup phase, request and write payload held
// between them, PREADY always 1, PSLVERR only in an access phase and exactly
// on unmapped or unaligned addresses outside DESC writes, read data zero
// outside a read's access phase, and the constant registers read back.

module arbor_t1enc_apb_chk (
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
  parameter MAG_W = 17;
  `include "arbor_t1enc_defs.vh"

  localparam logic [APB_DATA_W-1:0] PARAM_EXPECT = APB_DATA_W'(MAG_W) << PARAM_MAG_W_LSB
      | APB_DATA_W'(QUEUE_DEPTH) << PARAM_QDEPTH_LSB | APB_DATA_W'(CB_SIDE_MAX) << PARAM_SIDE_LSB
      | APB_DATA_W'(PASS_MAX) << PARAM_PASS_MAX_LSB;
  localparam logic [APB_DATA_W-1:0] VERSION_EXPECT =
      APB_DATA_W'(VERSION_MAJOR) << VERSION_MAJOR_LSB | APB_DATA_W'(VERSION_MINOR) << VERSION_MINOR_LSB;

  input logic clk;
  // disable iff samples the asynchronous reset on the clock, as a checker
  // should; Verilator reports that as mixed synchronous and async use.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic apb_psel;
  input logic apb_penable;
  input logic apb_pwrite;
  input logic [APB_ADDR_W-1:0] apb_paddr;
  input logic [APB_DATA_W-1:0] apb_pwdata;
  input logic [APB_DATA_W/8-1:0] apb_pstrb;
  input logic [APB_DATA_W-1:0] apb_prdata;
  input logic apb_pready;
  input logic apb_pslverr;

  default clocking apb_cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The register map as a list of offsets, independent of the unit's decode.
  function automatic bit offset_listed(input logic [APB_ADDR_W-1:0] addr);
    offset_listed = addr inside {REG_ID, REG_PARAM, REG_VERSION, REG_DESC, REG_STATUS,
                                 REG_STICKY, REG_IRQ_EN, REG_BLOCK_CNT, REG_ERROR_CNT};
  endfunction

  wire chk_setup = apb_psel && !apb_penable;
  wire chk_access = apb_psel && apb_penable;
  wire chk_read_access = chk_access && !apb_pwrite;
  // DESC writes answer PSLVERR by the queue and descriptor rules, which the
  // register checker follows; every other access answers by the map alone.
  wire chk_desc_write = chk_access && apb_pwrite && (apb_paddr == REG_DESC);

  // ---------------------------------------------------------------------------
  // Requester: phase order and stable request
  // ---------------------------------------------------------------------------
  p_enable_needs_select :
  assert property (apb_penable |-> apb_psel)
  else $error("APB: PENABLE without PSEL");

  p_setup_then_access :
  assert property (chk_setup |=> chk_access)
  else $error("APB: the setup phase is not followed by an access phase");

  // PREADY is always high, so every access phase is exactly one cycle long.
  p_access_after_setup :
  assert property (chk_access |-> $past(chk_setup))
  else $error("APB: access phase without its setup phase");

  p_request_held :
  assert property (chk_access |-> $stable(apb_paddr) && $stable(apb_pwrite))
  else $error("APB: PADDR or PWRITE moved between setup and access");

  p_write_payload_held :
  assert property (chk_access && apb_pwrite |-> $stable(apb_pwdata) && $stable(apb_pstrb))
  else $error("APB: PWDATA or PSTRB moved between setup and access");

  // ---------------------------------------------------------------------------
  // Completer: no wait states, error response, read data
  // ---------------------------------------------------------------------------
  p_pready_high :
  assert property (apb_pready)
  else $error("APB: PREADY low");

  p_pslverr_in_access :
  assert property (apb_pslverr |-> chk_access)
  else $error("APB: PSLVERR outside an access phase");

  p_pslverr_unmapped :
  assert property (chk_access && !offset_listed(apb_paddr) |-> apb_pslverr)
  else $error("APB: no PSLVERR on unmapped address %h", apb_paddr);

  p_no_pslverr_mapped :
  assert property (chk_access && offset_listed(apb_paddr) && !chk_desc_write |-> !apb_pslverr)
  else $error("APB: PSLVERR on mapped address %h", apb_paddr);

  p_rdata_quiet :
  assert property (!chk_read_access |-> apb_prdata == '0)
  else $error("APB: PRDATA %h outside the access phase of a read", apb_prdata);

  p_rdata_zero_on_error :
  assert property (chk_read_access && !offset_listed(apb_paddr) |-> apb_prdata == '0)
  else $error("APB: unmapped read returned %h", apb_prdata);

  p_desc_reads_zero :
  assert property (chk_read_access && apb_paddr == REG_DESC |-> apb_prdata == '0)
  else $error("APB: DESC read returned %h", apb_prdata);

  p_id_value :
  assert property (chk_read_access && apb_paddr == REG_ID |-> apb_prdata == ID_VALUE)
  else $error("APB: ID read %h", apb_prdata);

  p_param_value :
  assert property (chk_read_access && apb_paddr == REG_PARAM |-> apb_prdata == PARAM_EXPECT)
  else $error("APB: PARAM read %h, expected %h", apb_prdata, PARAM_EXPECT);

  p_version_value :
  assert property (chk_read_access && apb_paddr == REG_VERSION |-> apb_prdata == VERSION_EXPECT)
  else $error("APB: VERSION read %h, expected %h", apb_prdata, VERSION_EXPECT);

endmodule

bind arbor_t1enc_regs arbor_t1enc_apb_chk #(
    .MAG_W(MAG_W)
) u_apb_chk (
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
