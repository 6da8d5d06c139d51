// Formal harness of the register file, under an APB4 requester: PSLVERR
// exactly for unmapped or unaligned accesses, read data only in a read's
// access phase (ID and VERSION constant, STICKY as of setup), START only when
// seq_busy was low, sticky bits changed only by their event or a W1C.

module arbor_dwt_regs_formal (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    seq_pending_clr,
    seq_busy,
    seq_phase,
    seq_level,
    cfg_act_enable,
    cfg_act_signed,
    cfg_act_rct,
    cfg_act_gray,
    cfg_act_levels,
    cfg_act_log2w,
    cfg_act_log2h,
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

  // Highest mapped offset (ABORT_CNT).
  localparam [APB_ADDR_W-1:0] LAST_OFFSET = 8'h30;

  input wire clk;
  input wire rst_n;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [APB_ADDR_W-1:0] apb_paddr;
  input wire [APB_DATA_W-1:0] apb_pwdata;
  input wire [APB_DATA_W/8-1:0] apb_pstrb;
  input wire seq_pending_clr;
  input wire seq_busy;
  input wire [PHASE_W-1:0] seq_phase;
  input wire [LEVEL_W-1:0] seq_level;
  input wire cfg_act_enable;
  input wire cfg_act_signed;
  input wire cfg_act_rct;
  input wire cfg_act_gray;
  input wire [LEVEL_W-1:0] cfg_act_levels;
  input wire [LOG2W_W-1:0] cfg_act_log2w;
  input wire [LOG2W_W-1:0] cfg_act_log2h;
  input wire cfg_reject;
  input wire ing_short_err;
  input wire ing_long_err;
  input wire out_tile_done;
  input wire out_abort_done;

  wire [APB_DATA_W-1:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;
  wire regs_shd_enable;
  wire regs_shd_signed;
  wire regs_shd_rct;
  wire regs_shd_gray;
  wire [CFG_LEVELS_W-1:0] regs_shd_levels;
  wire [SIZE_W-1:0] regs_shd_width;
  wire [SIZE_W-1:0] regs_shd_height;
  wire regs_start;
  wire regs_abort;
  wire regs_pending;
  wire irq;

  arbor_dwt_regs #(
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
      .regs_shd_enable(regs_shd_enable),
      .regs_shd_signed(regs_shd_signed),
      .regs_shd_rct(regs_shd_rct),
      .regs_shd_gray(regs_shd_gray),
      .regs_shd_levels(regs_shd_levels),
      .regs_shd_width(regs_shd_width),
      .regs_shd_height(regs_shd_height),
      .regs_start(regs_start),
      .regs_abort(regs_abort),
      .regs_pending(regs_pending),
      .seq_pending_clr(seq_pending_clr),
      .seq_busy(seq_busy),
      .seq_phase(seq_phase),
      .seq_level(seq_level),
      .cfg_act_enable(cfg_act_enable),
      .cfg_act_signed(cfg_act_signed),
      .cfg_act_rct(cfg_act_rct),
      .cfg_act_gray(cfg_act_gray),
      .cfg_act_levels(cfg_act_levels),
      .cfg_act_log2w(cfg_act_log2w),
      .cfg_act_log2h(cfg_act_log2h),
      .cfg_reject(cfg_reject),
      .ing_short_err(ing_short_err),
      .ing_long_err(ing_long_err),
      .out_tile_done(out_tile_done),
      .out_abort_done(out_abort_done),
      .irq(irq)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle only; every harness register starts from it.
  // ---------------------------------------------------------------------------
  reg formal_started_q = 1'b0;
  always @(posedge clk) formal_started_q <= 1'b1;

  assume property (@(posedge clk) rst_n == formal_started_q);

  // ---------------------------------------------------------------------------
  // APB4 requester: every setup phase is followed by its access phase (the
  // slave has no wait states), an access phase only follows a setup phase,
  // and the transfer signals are held from setup to access.
  // ---------------------------------------------------------------------------
  wire apb_setup = apb_psel && !apb_penable;
  wire apb_access = apb_psel && apb_penable;

  reg apb_setup_q;
  reg apb_pwrite_q;
  reg [APB_ADDR_W-1:0] apb_paddr_q;
  reg [APB_DATA_W-1:0] apb_pwdata_q;
  reg [APB_DATA_W/8-1:0] apb_pstrb_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) apb_setup_q <= 1'b0;
    else apb_setup_q <= apb_setup;
  end
  always @(posedge clk) begin
    apb_pwrite_q <= apb_pwrite;
    apb_paddr_q  <= apb_paddr;
    apb_pwdata_q <= apb_pwdata;
    apb_pstrb_q  <= apb_pstrb;
  end

  assume property (@(posedge clk) !apb_penable || apb_psel);
  assume property (@(posedge clk) apb_access == apb_setup_q);
  assume property (@(posedge clk) !apb_access || ((apb_pwrite == apb_pwrite_q)
      && (apb_paddr == apb_paddr_q) && (apb_pwdata == apb_pwdata_q) && (apb_pstrb == apb_pstrb_q)));

  // ---------------------------------------------------------------------------
  // The accesses and events of this cycle, decoded from the ports
  // ---------------------------------------------------------------------------
  wire apb_unmapped = (apb_paddr[1:0] != 2'b00) || (apb_paddr > LAST_OFFSET);
  wire apb_write_low_byte = apb_access && apb_pwrite && apb_pstrb[0];
  wire start_write = apb_write_low_byte && (apb_paddr == REG_CMD) && apb_pwdata[CMD_START_BIT];
  wire [STICKY_W-1:0] sticky_clear = (apb_write_low_byte && (apb_paddr == REG_STICKY))
      ? apb_pwdata[STICKY_W-1:0] : {STICKY_W{1'b0}};
  wire [STICKY_W-1:0] sticky_event = {
    ing_long_err, ing_short_err, start_write && seq_busy, cfg_reject, out_abort_done, out_tile_done
  };

  reg start_idle_q;  // a START write found seq_busy low
  reg [STICKY_W-1:0] sticky_q;
  reg [STICKY_W-1:0] sticky_clear_q;
  reg [STICKY_W-1:0] sticky_event_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_idle_q <= 1'b0;
      sticky_q <= {STICKY_W{1'b0}};
      sticky_clear_q <= {STICKY_W{1'b0}};
      sticky_event_q <= {STICKY_W{1'b0}};
    end else begin
      start_idle_q <= start_write && !seq_busy;
      sticky_q <= dut.regs_sticky_q;
      sticky_clear_q <= sticky_clear;
      sticky_event_q <= sticky_event;
    end
  end

  wire [STICKY_W-1:0] sticky_now = dut.regs_sticky_q;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // PSLVERR only in the access phase of an unmapped or unaligned address,
  // and always there.
  regs_pslverr_only_unmapped_access :
  assert property (@(posedge clk) !apb_pslverr || (apb_access && apb_unmapped));

  regs_pslverr_on_unmapped_access :
  assert property (@(posedge clk) !(apb_access && apb_unmapped) || apb_pslverr);

  // Read data: zero outside the access phase of a read; the constants of ID
  // and VERSION; STICKY as it was in the setup phase, reserved bits zero.
  wire apb_read = apb_access && !apb_pwrite;
  wire [APB_DATA_W-1:0] sticky_read_word = {{(APB_DATA_W - STICKY_W) {1'b0}}, sticky_q};

  regs_rdata_only_in_read :
  assert property (@(posedge clk) apb_read || (apb_prdata == {APB_DATA_W{1'b0}}));

  regs_rdata_id :
  assert property (@(posedge clk) !(apb_read && (apb_paddr == REG_ID)) || (apb_prdata == ID_VALUE));

  regs_rdata_version :
  assert property (@(posedge clk)
      !(apb_read && (apb_paddr == REG_VERSION)) || (apb_prdata == VERSION_VALUE));

  regs_rdata_sticky_of_setup :
  assert property (@(posedge clk)
      !(apb_read && (apb_paddr == REG_STICKY)) || (apb_prdata == sticky_read_word));

  // START is forwarded, the cycle after its access, exactly when seq_busy
  // was low at that access.
  regs_start_only_not_busy :
  assert property (@(posedge clk) !regs_start || start_idle_q);

  regs_start_when_not_busy :
  assert property (@(posedge clk) !start_idle_q || regs_start);

  // Sticky bits: a bit rises only by its event and falls only by a write-one
  // clear; an event always sets it (it wins over a clear in the same cycle),
  // and a clear without an event clears it.
  regs_sticky_rises_by_event :
  assert property (@(posedge clk) (sticky_now & ~sticky_q & ~sticky_event_q) == {STICKY_W{1'b0}});

  regs_sticky_falls_by_clear :
  assert property (@(posedge clk) (~sticky_now & sticky_q & ~sticky_clear_q) == {STICKY_W{1'b0}});

  regs_sticky_event_wins :
  assert property (@(posedge clk) (sticky_event_q & ~sticky_now) == {STICKY_W{1'b0}});

  regs_sticky_clear_clears :
  assert property (@(posedge clk)
      (sticky_clear_q & ~sticky_event_q & sticky_now) == {STICKY_W{1'b0}});

  // ---------------------------------------------------------------------------
  // Reachability, so that the proof cannot pass vacuously: an error response,
  // a forwarded START, a sticky bit cleared, and an event beating a clear.
  // ---------------------------------------------------------------------------
  cover property (@(posedge clk) apb_pslverr);
  cover property (@(posedge clk) apb_read && (apb_paddr == REG_VERSION));
  cover property (@(posedge clk) apb_read && (apb_paddr == REG_STICKY) && (sticky_q != 0));
  cover property (@(posedge clk) regs_start);
  cover property (@(posedge clk) (sticky_q & ~sticky_now) != {STICKY_W{1'b0}});
  cover property (@(posedge clk) (sticky_q & sticky_clear_q & sticky_event_q) != {STICKY_W{1'b0}});

endmodule
