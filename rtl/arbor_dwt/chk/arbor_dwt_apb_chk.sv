// arbor-dwt APB and register-file checker: setup/access sequencing, stable
// transfer signals, PSLVERR exactly on an unmapped or unaligned address, read
// data zero outside a read's access phase and on an error, ID and VERSION
// constants, START forwarded exactly when the sequencer was idle at its
// write, and sticky bits changed only by their event or a write-one clear.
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
    apb_pslverr,
    regs_start,
    regs_sticky_q,
    seq_busy,
    cfg_reject,
    ing_short_err,
    ing_long_err,
    out_tile_done,
    out_abort_done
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
  input wire regs_start;
  input wire [STICKY_W-1:0] regs_sticky_q;
  input wire seq_busy;
  input wire cfg_reject;
  input wire ing_short_err;
  input wire ing_long_err;
  input wire out_tile_done;
  input wire out_abort_done;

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
      REG_ACT_CFG, REG_ACT_SIZE, REG_STICKY, REG_IRQ_EN, REG_TILE_CNT, REG_ABORT_CNT, REG_VERSION};
  wire chk_unmapped = !(chk_listed && chk_aligned);

  // disable iff samples rst_n on the clock while the unit's flops use it as
  // an asynchronous reset; that mix is intended in a checker.
  /* verilator lint_off SYNCASYNCNET */

  // Requester side.
  a_penable_with_psel :
  assert property (@(posedge clk) disable iff (!rst_n) apb_penable |-> apb_psel)
  else $error("APB: PENABLE high without PSEL");

  // An access phase follows the setup phase of its transfer, or continues
  // an access phase that the completer extended with PREADY low.
  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) apb_access |-> $past(apb_to_access))
  else $error("APB: access phase without a preceding setup phase");

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_setup |=> apb_access)
  else $error("APB: setup phase not followed by an access phase");

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) apb_access |-> $stable(apb_request))
  else $error("APB: PADDR or PWRITE changed between setup and access");

  a_write_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) apb_write |-> $stable(apb_write_payload))
  else $error("APB: PWDATA or PSTRB changed between setup and access");

  // Completer side. PREADY is tied high in this unit, so the next property
  // cannot fail here; it states the zero-wait-state guarantee of the port.
  a_no_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n) apb_access |-> apb_pready)
  else $error("APB: PREADY low in an access phase");

  a_pslverr_only_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_access)
  else $error("APB: PSLVERR high outside an access phase");

  // The error response follows the register map: high on an address that is
  // not listed or not a multiple of 4, low on every mapped register.
  a_pslverr_iff_unmapped :
  assert property (@(posedge clk) disable iff (!rst_n) apb_access |-> apb_pslverr == chk_unmapped)
  else $error("APB: PSLVERR does not match the register map");

  a_error_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_access && !apb_pwrite && chk_unmapped |-> apb_prdata == {APB_DATA_W{1'b0}})
  else $error("APB: erroring read returned non-zero data");

  // Read data is a flop loaded at the end of a read's setup phase, and zero
  // otherwise, so the bus sees nothing outside a read's access phase.
  a_read_data_only_in_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(apb_access && !apb_pwrite) |-> apb_prdata == {APB_DATA_W{1'b0}})
  else $error("APB: PRDATA %h outside the access phase of a read", apb_prdata);

  a_read_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_access && !apb_pwrite && chk_addr_q == REG_ID |-> apb_prdata == ID_VALUE)
  else $error("APB: ID read %h", apb_prdata);

  a_read_version :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_access && !apb_pwrite && chk_addr_q == REG_VERSION |-> apb_prdata == VERSION_VALUE)
  else $error("APB: VERSION read %h, release %0d.%0d", apb_prdata, VERSION_MAJOR, VERSION_MINOR);

  // ---------------------------------------------------------------------------
  // Register file (the specification, sections Commands and Register map)
  // ---------------------------------------------------------------------------
  // Writes decoded from the bus: a CMD or STICKY write with byte lane 0
  // strobed, at the address captured in the setup phase.
  wire chk_low_byte_write = apb_write && apb_pstrb[0];
  wire chk_start_write = chk_low_byte_write && (chk_addr_q == REG_CMD) && apb_pwdata[CMD_START_BIT];
  wire chk_start_taken = chk_start_write && !seq_busy;
  wire [STICKY_W-1:0] chk_sticky_clear =
      (chk_low_byte_write && (chk_addr_q == REG_STICKY)) ? apb_pwdata[STICKY_W-1:0] : '0;
  logic [STICKY_W-1:0] chk_sticky_event;
  always_comb begin
    chk_sticky_event = '0;
    chk_sticky_event[STICKY_TILE_DONE] = out_tile_done;
    chk_sticky_event[STICKY_ABORT_DONE] = out_abort_done;
    chk_sticky_event[STICKY_CFG_ERR] = cfg_reject;
    chk_sticky_event[STICKY_START_ERR] = chk_start_write && seq_busy;
    chk_sticky_event[STICKY_SHORT_ERR] = ing_short_err;
    chk_sticky_event[STICKY_LONG_ERR] = ing_long_err;
  end

  // START is forwarded in the cycle after its access phase exactly when
  // seq_busy was low at that access; while busy it only sets START_ERR.
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) chk_start_taken |=> regs_start)
  else $error("regs: START written while idle was not forwarded");

  a_start_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !chk_start_taken |=> !regs_start)
  else $error("regs: regs_start without a START written while idle");

  // Sticky bits, one at a time: a bit rises only by its event and falls only
  // by a write-one clear; an event sets it even against a clear in the same
  // cycle, and a clear without an event clears it.
  genvar sticky_bit;
  generate
    for (sticky_bit = 0; sticky_bit < STICKY_W; sticky_bit = sticky_bit + 1) begin : g_sticky
      a_sticky_rises_by_event :
      assert property (@(posedge clk) disable iff (!rst_n)
          !regs_sticky_q[sticky_bit] && !chk_sticky_event[sticky_bit] |=>
          !regs_sticky_q[sticky_bit])
      else $error("regs: STICKY bit %0d set without its event", sticky_bit);

      a_sticky_falls_by_clear :
      assert property (@(posedge clk) disable iff (!rst_n)
          regs_sticky_q[sticky_bit] && !chk_sticky_clear[sticky_bit] |=>
          regs_sticky_q[sticky_bit])
      else $error("regs: STICKY bit %0d cleared without a write of one", sticky_bit);

      a_sticky_event_wins :
      assert property (@(posedge clk) disable iff (!rst_n)
          chk_sticky_event[sticky_bit] |=> regs_sticky_q[sticky_bit])
      else $error("regs: STICKY bit %0d not set by its event", sticky_bit);

      a_sticky_clear_clears :
      assert property (@(posedge clk) disable iff (!rst_n)
          chk_sticky_clear[sticky_bit] && !chk_sticky_event[sticky_bit] |=>
          !regs_sticky_q[sticky_bit])
      else $error("regs: STICKY bit %0d not cleared by a write of one", sticky_bit);
    end
  endgenerate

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
    .apb_pslverr(apb_pslverr),
    .regs_start(regs_start),
    .regs_sticky_q(regs_sticky_q),
    .seq_busy(seq_busy),
    .cfg_reject(cfg_reject),
    .ing_short_err(ing_short_err),
    .ing_long_err(ing_long_err),
    .out_tile_done(out_tile_done),
    .out_abort_done(out_abort_done)
);
