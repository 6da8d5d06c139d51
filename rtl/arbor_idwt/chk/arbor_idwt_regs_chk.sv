// arbor_idwt register checker: the requester's APB sequencing and stable
// transfer signals, PSLVERR and zero read data exactly on an address outside
// the register map, the constant registers, START forwarded only from idle,
// and STICKY and irq against a reference model built here from the events.

module arbor_idwt_regs_chk (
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
    ireg_start,
    iseq_busy,
    cfg_reject,
    ild_dup_err,
    ild_tag_err,
    ild_lane_err,
    ild_short_err,
    ild_long_err,
    ild_mark_err,
    ilift_sat,
    iout_clip,
    iout_tile_done,
    iout_abort_done,
    irq,
    ireg_sticky_q,
    ireg_irq_en_q
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  `include "arbor_idwt_defs.vh"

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
  input logic ireg_start;
  input logic iseq_busy;
  input logic cfg_reject;
  input logic ild_dup_err;
  input logic ild_tag_err;
  input logic ild_lane_err;
  input logic ild_short_err;
  input logic ild_long_err;
  input logic ild_mark_err;
  input logic [LANES-1:0] ilift_sat;
  input logic iout_clip;
  input logic iout_tile_done;
  input logic iout_abort_done;
  input logic irq;
  input logic [STICKY_W-1:0] ireg_sticky_q;
  input logic [STICKY_W-1:0] ireg_irq_en_q;

  localparam logic [APB_DATA_W-1:0] PARAM_EXPECTED = APB_DATA_W'(PIX_W)
      | (APB_DATA_W'(COEF_W) << 8) | (APB_DATA_W'(LEVELS_MAX) << 16)
      | (APB_DATA_W'(LOG2_TILE) << 24);

  // ---------------------------------------------------------------------------
  // The transfer seen on the bus, its setup-phase address kept for the
  // access phase and decoded against the register map table
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    BUS_IDLE,
    BUS_SETUP,
    BUS_ACCESS
  } bus_phase_t;
  bus_phase_t chk_phase;
  assign chk_phase = !apb_psel ? BUS_IDLE : (apb_penable ? BUS_ACCESS : BUS_SETUP);

  logic [APB_ADDR_W-1:0] chk_setup_addr_q;
  logic chk_setup_write_q;
  logic [APB_DATA_W-1:0] chk_setup_wdata_q;
  logic [APB_DATA_W/8-1:0] chk_setup_strb_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_setup_addr_q  <= '0;
      chk_setup_write_q <= 1'b0;
      chk_setup_wdata_q <= '0;
      chk_setup_strb_q  <= '0;
    end else if (chk_phase == BUS_SETUP) begin
      chk_setup_addr_q  <= apb_paddr;
      chk_setup_write_q <= apb_pwrite;
      chk_setup_wdata_q <= apb_pwdata;
      chk_setup_strb_q  <= apb_pstrb;
    end
  end

  function automatic logic in_register_map(input logic [APB_ADDR_W-1:0] offset);
    case (offset)
      REG_ID, REG_PARAM, REG_CFG, REG_SIZE, REG_CMD, REG_STATUS, REG_ACT_CFG, REG_ACT_SIZE,
      REG_STICKY, REG_IRQ_EN, REG_TILE_CNT, REG_ABORT_CNT, REG_VERSION:
      in_register_map = 1'b1;
      default: in_register_map = 1'b0;
    endcase
  endfunction

  wire chk_access = (chk_phase == BUS_ACCESS);
  wire chk_read_access = chk_access && !apb_pwrite;
  wire chk_write_access = chk_access && apb_pwrite;
  wire chk_mapped = in_register_map(chk_setup_addr_q);

  /* verilator lint_off SYNCASYNCNET */

  // Requester duties: every access phase follows its setup phase (no wait
  // states here), and address, direction and write payload hold across both.
  a_bus_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_phase == BUS_SETUP) |=> (chk_phase == BUS_ACCESS))
  else $error("regs: APB setup phase not followed by its access phase");

  a_bus_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) chk_access |-> $past(chk_phase == BUS_SETUP))
  else $error("regs: APB access phase without a setup phase before it");

  a_bus_stable :
  assert property (@(posedge clk) disable iff (!rst_n) chk_access |->
      apb_paddr == chk_setup_addr_q && apb_pwrite == chk_setup_write_q
      && (!apb_pwrite || (apb_pwdata == chk_setup_wdata_q && apb_pstrb == chk_setup_strb_q)))
  else $error("regs: APB address, direction or write payload changed in the access phase");

  // Completer duties.
  a_bus_pready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready)
  else $error("regs: PREADY low");

  a_bus_pslverr :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr == (chk_access && !chk_mapped))
  else
    $error(
        "regs: PSLVERR %b for offset %h (mapped %b, access %b)",
        apb_pslverr,
        chk_setup_addr_q,
        chk_mapped,
        chk_access
    );

  a_bus_rdata_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(chk_read_access && chk_mapped) |-> apb_prdata == '0)
  else $error("regs: PRDATA %h outside a mapped read's access phase", apb_prdata);

  a_bus_constants :
  assert property (@(posedge clk) disable iff (!rst_n) chk_read_access |->
      (chk_setup_addr_q != REG_ID || apb_prdata == ID_VALUE)
      && (chk_setup_addr_q != REG_VERSION || apb_prdata == VERSION_VALUE)
      && (chk_setup_addr_q != REG_PARAM || apb_prdata == PARAM_EXPECTED)
      && (chk_setup_addr_q != REG_CMD || apb_prdata == '0))
  else $error("regs: offset %h read %h", chk_setup_addr_q, apb_prdata);

  // ---------------------------------------------------------------------------
  // Commands and sticky bits, from the bus and the event inputs
  // ---------------------------------------------------------------------------
  wire chk_lane0_write = chk_write_access && chk_mapped && apb_pstrb[0];
  wire chk_start_written = chk_lane0_write && (chk_setup_addr_q == REG_CMD)
      && apb_pwdata[CMD_START_BIT];

  a_start_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n) ireg_start == $past(
      chk_start_written && !iseq_busy
  ))
  else
    $error(
        "regs: ireg_start %b, START written while idle in the cycle before: %b",
        ireg_start,
        $past(
            chk_start_written && !iseq_busy
        )
    );

  // Reference STICKY: set by its event, cleared by a one written to the byte
  // lane of the bit, the event winning over the clear.
  logic [STICKY_W-1:0] chk_event;
  logic [STICKY_W-1:0] chk_clear;
  always_comb begin
    chk_event = '0;
    chk_event[STICKY_TILE_DONE] = iout_tile_done;
    chk_event[STICKY_ABORT_DONE] = iout_abort_done;
    chk_event[STICKY_CFG_ERR] = cfg_reject;
    chk_event[STICKY_START_ERR] = chk_start_written && iseq_busy;
    chk_event[STICKY_DUP_ERR] = ild_dup_err;
    chk_event[STICKY_TAG_ERR] = ild_tag_err;
    chk_event[STICKY_LANE_ERR] = ild_lane_err;
    chk_event[STICKY_SHORT_ERR] = ild_short_err;
    chk_event[STICKY_LONG_ERR] = ild_long_err;
    chk_event[STICKY_MARK_ERR] = ild_mark_err;
    chk_event[STICKY_CLIP] = iout_clip || (ilift_sat != '0);
    chk_clear = '0;
    if (chk_write_access && chk_setup_addr_q == REG_STICKY) begin
      for (int sticky_bit = 0; sticky_bit < STICKY_W; sticky_bit++) begin
        chk_clear[sticky_bit] = apb_pwdata[sticky_bit] && apb_pstrb[sticky_bit/8];
      end
    end
  end

  logic [STICKY_W-1:0] chk_sticky_ref_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_sticky_ref_q <= '0;
    end else begin
      chk_sticky_ref_q <= (chk_sticky_ref_q & ~chk_clear) | chk_event;
    end
  end

  a_sticky_reference :
  assert property (@(posedge clk) disable iff (!rst_n) ireg_sticky_q == chk_sticky_ref_q)
  else $error("regs: STICKY %h, reference %h", ireg_sticky_q, chk_sticky_ref_q);

  a_irq_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq == ((ireg_sticky_q & ireg_irq_en_q) != '0))
  else $error("regs: irq %b with STICKY %h and IRQ_EN %h", irq, ireg_sticky_q, ireg_irq_en_q);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind arbor_idwt_regs arbor_idwt_regs_chk #(
    .PIX_W(PIX_W),
    .MAX_TILE(MAX_TILE),
    .LEVELS_MAX(LEVELS_MAX)
) u_regs_chk (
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
    .ireg_start(ireg_start),
    .iseq_busy(iseq_busy),
    .cfg_reject(cfg_reject),
    .ild_dup_err(ild_dup_err),
    .ild_tag_err(ild_tag_err),
    .ild_lane_err(ild_lane_err),
    .ild_short_err(ild_short_err),
    .ild_long_err(ild_long_err),
    .ild_mark_err(ild_mark_err),
    .ilift_sat(ilift_sat),
    .iout_clip(iout_clip),
    .iout_tile_done(iout_tile_done),
    .iout_abort_done(iout_abort_done),
    .irq(irq),
    .ireg_sticky_q(ireg_sticky_q),
    .ireg_irq_en_q(ireg_irq_en_q)
);
