// arbor-dwt register file: APB4 slave with zero wait states, shadow
// configuration, command pulses, status, sticky events, interrupt, counters.
// The address is decoded in the setup phase and the write selects, the error
// response and the read data are registered at its end; writes take effect
// in the access phase. Every APB output is a flop (PREADY a constant).
module arbor_dwt_regs (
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
    regs_shd_enable,
    regs_shd_signed,
    regs_shd_rct,
    regs_shd_gray,
    regs_shd_levels,
    regs_shd_width,
    regs_shd_height,
    regs_start,
    regs_abort,
    regs_pending,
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
    out_abort_done,
    irq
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
  output reg [APB_DATA_W-1:0] apb_prdata;
  output wire apb_pready;
  output reg apb_pslverr;
  output reg regs_shd_enable;
  output reg regs_shd_signed;
  output reg regs_shd_rct;
  output reg regs_shd_gray;
  output reg [CFG_LEVELS_W-1:0] regs_shd_levels;
  output reg [SIZE_W-1:0] regs_shd_width;
  output reg [SIZE_W-1:0] regs_shd_height;
  output reg regs_start;
  output reg regs_abort;
  output reg regs_pending;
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
  output reg irq;

  // Read-select positions, one per mapped register.
  localparam integer SEL_ID = 0;
  localparam integer SEL_PARAM = 1;
  localparam integer SEL_CFG = 2;
  localparam integer SEL_SIZE = 3;
  localparam integer SEL_CMD = 4;
  localparam integer SEL_STATUS = 5;
  localparam integer SEL_ACT_CFG = 6;
  localparam integer SEL_ACT_SIZE = 7;
  localparam integer SEL_STICKY = 8;
  localparam integer SEL_IRQ_EN = 9;
  localparam integer SEL_TILE_CNT = 10;
  localparam integer SEL_ABORT_CNT = 11;
  localparam integer SEL_VERSION = 12;
  localparam integer SEL_COUNT = 13;

  localparam integer CNT_W = 32;
  localparam integer BYTE_W = 8;
  // Byte lane of every writable field, for the write strobes.
  localparam integer CFG_FLAGS_LANE = CFG_ENABLE_BIT / BYTE_W;
  localparam integer CFG_LEVELS_LANE = CFG_LEVELS_LSB / BYTE_W;
  localparam integer SIZE_WIDTH_LANE = SIZE_WIDTH_LSB / BYTE_W;
  localparam integer SIZE_HEIGHT_LANE = SIZE_HEIGHT_LSB / BYTE_W;
  localparam integer SIZE_LANES = SIZE_W / BYTE_W;
  localparam integer CMD_LANE = CMD_START_BIT / BYTE_W;
  localparam integer STICKY_LANE = 0;

  localparam [APB_DATA_W-1:0] PARAM_VALUE = (PIX_W << PARAM_PIX_W_LSB)
      | (COEF_W << PARAM_COEF_W_LSB) | (LEVELS_MAX << PARAM_LEVELS_LSB)
      | (LOG2_TILE << PARAM_LOG2_TILE_LSB);
  localparam [CFG_LEVELS_W-1:0] RST_LEVELS = LEVELS_MAX[CFG_LEVELS_W-1:0];
  localparam [SIZE_W-1:0] RST_SIDE = MAX_TILE[SIZE_W-1:0];
  localparam [SIZE_W-1:0] ONE_SAMPLE = 1;

  // ---------------------------------------------------------------------------
  // APB phases and the setup-phase address decode
  // ---------------------------------------------------------------------------
  wire regs_apb_setup = apb_psel & ~apb_penable;
  wire regs_apb_access = apb_psel & apb_penable;

  reg [SEL_COUNT-1:0] regs_decode_d;
  always @(*) begin
    regs_decode_d = {SEL_COUNT{1'b0}};
    // Offsets are multiples of 4, so an unaligned address matches nothing.
    case (apb_paddr)
      REG_ID: regs_decode_d[SEL_ID] = 1'b1;
      REG_PARAM: regs_decode_d[SEL_PARAM] = 1'b1;
      REG_CFG: regs_decode_d[SEL_CFG] = 1'b1;
      REG_SIZE: regs_decode_d[SEL_SIZE] = 1'b1;
      REG_CMD: regs_decode_d[SEL_CMD] = 1'b1;
      REG_STATUS: regs_decode_d[SEL_STATUS] = 1'b1;
      REG_ACT_CFG: regs_decode_d[SEL_ACT_CFG] = 1'b1;
      REG_ACT_SIZE: regs_decode_d[SEL_ACT_SIZE] = 1'b1;
      REG_STICKY: regs_decode_d[SEL_STICKY] = 1'b1;
      REG_IRQ_EN: regs_decode_d[SEL_IRQ_EN] = 1'b1;
      REG_TILE_CNT: regs_decode_d[SEL_TILE_CNT] = 1'b1;
      REG_ABORT_CNT: regs_decode_d[SEL_ABORT_CNT] = 1'b1;
      REG_VERSION: regs_decode_d[SEL_VERSION] = 1'b1;
      default: regs_decode_d = {SEL_COUNT{1'b0}};
    endcase
  end

  // Read selects of the setup phase of a read: the read data flop is loaded
  // at its end, for exactly the access phase that follows.
  wire [SEL_COUNT-1:0] regs_rd_sel_d =
      (regs_apb_setup && !apb_pwrite) ? regs_decode_d : {SEL_COUNT{1'b0}};

  // Write selects live for exactly the access phase that follows.
  reg regs_wr_cfg_q;
  reg regs_wr_size_q;
  reg regs_wr_cmd_q;
  reg regs_wr_sticky_q;
  reg regs_wr_irq_en_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_wr_cfg_q <= 1'b0;
      regs_wr_size_q <= 1'b0;
      regs_wr_cmd_q <= 1'b0;
      regs_wr_sticky_q <= 1'b0;
      regs_wr_irq_en_q <= 1'b0;
      apb_pslverr <= 1'b0;
    end else begin
      regs_wr_cfg_q <= regs_apb_setup & apb_pwrite & regs_decode_d[SEL_CFG];
      regs_wr_size_q <= regs_apb_setup & apb_pwrite & regs_decode_d[SEL_SIZE];
      regs_wr_cmd_q <= regs_apb_setup & apb_pwrite & regs_decode_d[SEL_CMD];
      regs_wr_sticky_q <= regs_apb_setup & apb_pwrite & regs_decode_d[SEL_STICKY];
      regs_wr_irq_en_q <= regs_apb_setup & apb_pwrite & regs_decode_d[SEL_IRQ_EN];
      apb_pslverr <= regs_apb_setup & ~|regs_decode_d;
    end
  end

  assign apb_pready = 1'b1;

  // Access-phase write strobes of each writable register.
  wire regs_cfg_wr = regs_apb_access & regs_wr_cfg_q;
  wire regs_size_wr = regs_apb_access & regs_wr_size_q;
  wire regs_cmd_wr = regs_apb_access & regs_wr_cmd_q & apb_pstrb[CMD_LANE];
  wire regs_sticky_wr = regs_apb_access & regs_wr_sticky_q & apb_pstrb[STICKY_LANE];
  wire regs_irq_en_wr = regs_apb_access & regs_wr_irq_en_q & apb_pstrb[STICKY_LANE];

  // ---------------------------------------------------------------------------
  // Shadow set, read back as written
  // ---------------------------------------------------------------------------
  integer byte_idx;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_shd_enable <= RST_ENABLE;
      regs_shd_signed <= RST_SIGNED;
      regs_shd_rct <= RST_RCT;
      regs_shd_gray <= RST_GRAY;
      regs_shd_levels <= RST_LEVELS;
      regs_shd_width <= RST_SIDE;
      regs_shd_height <= RST_SIDE;
    end else begin
      if (regs_cfg_wr && apb_pstrb[CFG_FLAGS_LANE]) begin
        regs_shd_enable <= apb_pwdata[CFG_ENABLE_BIT];
        regs_shd_signed <= apb_pwdata[CFG_SIGNED_BIT];
        regs_shd_rct <= apb_pwdata[CFG_RCT_BIT];
        regs_shd_gray <= apb_pwdata[CFG_GRAY_BIT];
      end
      if (regs_cfg_wr && apb_pstrb[CFG_LEVELS_LANE]) begin
        regs_shd_levels <= apb_pwdata[CFG_LEVELS_LSB+:CFG_LEVELS_W];
      end
      for (byte_idx = 0; byte_idx < SIZE_LANES; byte_idx = byte_idx + 1) begin
        if (regs_size_wr && apb_pstrb[SIZE_WIDTH_LANE+byte_idx]) begin
          regs_shd_width[byte_idx*BYTE_W+:BYTE_W] <=
              apb_pwdata[SIZE_WIDTH_LSB+byte_idx*BYTE_W+:BYTE_W];
        end
        if (regs_size_wr && apb_pstrb[SIZE_HEIGHT_LANE+byte_idx]) begin
          regs_shd_height[byte_idx*BYTE_W+:BYTE_W] <=
              apb_pwdata[SIZE_HEIGHT_LSB+byte_idx*BYTE_W+:BYTE_W];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commands: write-one pulses in the cycle after the access phase
  // ---------------------------------------------------------------------------
  wire regs_start_req = regs_cmd_wr & apb_pwdata[CMD_START_BIT];
  wire regs_update_req = regs_cmd_wr & apb_pwdata[CMD_UPDATE_BIT];
  wire regs_abort_req = regs_cmd_wr & apb_pwdata[CMD_ABORT_BIT];
  // START is forwarded only from an idle sequencer; otherwise it is flagged.
  wire regs_start_err = regs_start_req & seq_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_start   <= 1'b0;
      regs_abort   <= 1'b0;
      regs_pending <= 1'b0;
    end else begin
      regs_start <= regs_start_req & ~seq_busy;
      regs_abort <= regs_abort_req;
      // START applies the shadow set, so it clears PENDING in its own write;
      // an UPDATE in the same write (START is taken first) or in the cycle a
      // boundary consumes PENDING keeps it set.
      regs_pending <= regs_update_req
          | (regs_pending & ~seq_pending_clr & ~(regs_start_req & ~seq_busy));
    end
  end

  // ---------------------------------------------------------------------------
  // Sticky events, interrupt enable and the interrupt
  // ---------------------------------------------------------------------------
  reg [STICKY_W-1:0] regs_sticky_q;
  reg [STICKY_W-1:0] regs_irq_en_q;
  reg [STICKY_W-1:0] regs_sticky_set;
  wire [STICKY_W-1:0] regs_sticky_clr =
      regs_sticky_wr ? apb_pwdata[STICKY_W-1:0] : {STICKY_W{1'b0}};
  // An event in the same cycle as a write-one-to-clear wins.
  wire [STICKY_W-1:0] regs_sticky_d = (regs_sticky_q & ~regs_sticky_clr) | regs_sticky_set;
  wire [STICKY_W-1:0] regs_irq_en_d = regs_irq_en_wr ? apb_pwdata[STICKY_W-1:0] : regs_irq_en_q;

  always @(*) begin
    regs_sticky_set = {STICKY_W{1'b0}};
    regs_sticky_set[STICKY_TILE_DONE] = out_tile_done;
    regs_sticky_set[STICKY_ABORT_DONE] = out_abort_done;
    regs_sticky_set[STICKY_CFG_ERR] = cfg_reject;
    regs_sticky_set[STICKY_START_ERR] = regs_start_err;
    regs_sticky_set[STICKY_SHORT_ERR] = ing_short_err;
    regs_sticky_set[STICKY_LONG_ERR] = ing_long_err;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_sticky_q <= {STICKY_W{1'b0}};
      regs_irq_en_q <= {STICKY_W{1'b0}};
      irq <= 1'b0;
    end else begin
      regs_sticky_q <= regs_sticky_d;
      regs_irq_en_q <= regs_irq_en_d;
      // Built from the next-state values so that irq tracks the registers
      // cycle for cycle while still leaving the block from a flop.
      irq <= |(regs_sticky_d & regs_irq_en_d);
    end
  end

  // ---------------------------------------------------------------------------
  // Event counters, wrapping at 2^32
  // ---------------------------------------------------------------------------
  reg [CNT_W-1:0] regs_tile_cnt_q;
  reg [CNT_W-1:0] regs_abort_cnt_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_tile_cnt_q  <= {CNT_W{1'b0}};
      regs_abort_cnt_q <= {CNT_W{1'b0}};
    end else begin
      if (out_tile_done) begin
        regs_tile_cnt_q <= regs_tile_cnt_q + 1'b1;
      end
      if (out_abort_done) begin
        regs_abort_cnt_q <= regs_abort_cnt_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data: AND-OR multiplexer of the setup-phase selects into the read
  // data flop; CMD and reserved bits read as zero, an unmapped access selects
  // nothing, and the flop holds zero outside the access phase of a read.
  // ---------------------------------------------------------------------------
  reg [APB_DATA_W-1:0] regs_rdata_d;
  reg [APB_DATA_W-1:0] regs_cfg_word;
  reg [APB_DATA_W-1:0] regs_size_word;
  reg [APB_DATA_W-1:0] regs_status_word;
  reg [APB_DATA_W-1:0] regs_act_cfg_word;
  reg [APB_DATA_W-1:0] regs_act_size_word;
  reg [APB_DATA_W-1:0] regs_sticky_word;
  reg [APB_DATA_W-1:0] regs_irq_en_word;
  always @(*) begin
    regs_cfg_word = {APB_DATA_W{1'b0}};
    regs_cfg_word[CFG_ENABLE_BIT] = regs_shd_enable;
    regs_cfg_word[CFG_SIGNED_BIT] = regs_shd_signed;
    regs_cfg_word[CFG_RCT_BIT] = regs_shd_rct;
    regs_cfg_word[CFG_GRAY_BIT] = regs_shd_gray;
    regs_cfg_word[CFG_LEVELS_LSB+:CFG_LEVELS_W] = regs_shd_levels;

    regs_size_word = {APB_DATA_W{1'b0}};
    regs_size_word[SIZE_WIDTH_LSB+:SIZE_W] = regs_shd_width;
    regs_size_word[SIZE_HEIGHT_LSB+:SIZE_W] = regs_shd_height;

    // A forwarded START makes the sequencer busy one cycle later; BUSY
    // covers that cycle, so a read that follows a START write sees it.
    regs_status_word = {APB_DATA_W{1'b0}};
    regs_status_word[STATUS_BUSY_BIT] = seq_busy | regs_start;
    regs_status_word[STATUS_PENDING_BIT] = regs_pending;
    regs_status_word[STATUS_PHASE_LSB+:PHASE_W] = seq_phase;
    regs_status_word[STATUS_LEVEL_LSB+:LEVEL_W] = seq_level;

    regs_act_cfg_word = {APB_DATA_W{1'b0}};
    regs_act_cfg_word[CFG_ENABLE_BIT] = cfg_act_enable;
    regs_act_cfg_word[CFG_SIGNED_BIT] = cfg_act_signed;
    regs_act_cfg_word[CFG_RCT_BIT] = cfg_act_rct;
    regs_act_cfg_word[CFG_GRAY_BIT] = cfg_act_gray;
    regs_act_cfg_word[CFG_LEVELS_LSB+:LEVEL_W] = cfg_act_levels;

    // The active sides are held as log2; the register reports samples.
    regs_act_size_word = {APB_DATA_W{1'b0}};
    regs_act_size_word[SIZE_WIDTH_LSB+:SIZE_W] = ONE_SAMPLE << cfg_act_log2w;
    regs_act_size_word[SIZE_HEIGHT_LSB+:SIZE_W] = ONE_SAMPLE << cfg_act_log2h;

    regs_sticky_word = {APB_DATA_W{1'b0}};
    regs_sticky_word[STICKY_W-1:0] = regs_sticky_q;

    regs_irq_en_word = {APB_DATA_W{1'b0}};
    regs_irq_en_word[STICKY_W-1:0] = regs_irq_en_q;

    regs_rdata_d = ({APB_DATA_W{regs_rd_sel_d[SEL_ID]}} & ID_VALUE)
        | ({APB_DATA_W{regs_rd_sel_d[SEL_PARAM]}} & PARAM_VALUE)
        | ({APB_DATA_W{regs_rd_sel_d[SEL_CFG]}} & regs_cfg_word)
        | ({APB_DATA_W{regs_rd_sel_d[SEL_SIZE]}} & regs_size_word)
        | ({APB_DATA_W{regs_rd_sel_d[SEL_STATUS]}} & regs_status_word)
        | ({APB_DATA_W{regs_rd_sel_d[SEL_ACT_CFG]}} & regs_act_cfg_word)
        | ({APB_DATA_W{regs_rd_sel_d[SEL_ACT_SIZE]}} & regs_act_size_word)
        | ({APB_DATA_W{regs_rd_sel_d[SEL_STICKY]}} & regs_sticky_word)
        | ({APB_DATA_W{regs_rd_sel_d[SEL_IRQ_EN]}} & regs_irq_en_word)
        | ({APB_DATA_W{regs_rd_sel_d[SEL_TILE_CNT]}} & regs_tile_cnt_q)
        | ({APB_DATA_W{regs_rd_sel_d[SEL_ABORT_CNT]}} & regs_abort_cnt_q)
        | ({APB_DATA_W{regs_rd_sel_d[SEL_VERSION]}} & VERSION_VALUE);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_prdata <= {APB_DATA_W{1'b0}};
    end else begin
      apb_prdata <= regs_rdata_d;
    end
  end

endmodule
