// arbor_idwt register file: APB4 completer without wait states, the shadow
// configuration set, CMD pulses, STATUS, W1C sticky events and the interrupt,
// the tile and abort counters. The setup phase registers the register index,
// the mapped/unmapped verdict and the read word; the access phase performs the
// write under the byte strobes. Every APB output is a flop (PREADY a constant).

module arbor_idwt_regs (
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
    ireg_shd_enable,
    ireg_shd_signed,
    ireg_shd_rct,
    ireg_shd_gray,
    ireg_shd_levels,
    ireg_shd_width,
    ireg_shd_height,
    ireg_start,
    ireg_abort,
    ireg_pending,
    iseq_pending_clr,
    iseq_busy,
    iseq_phase,
    iseq_level,
    cfg_act_enable,
    cfg_act_signed,
    cfg_act_rct,
    cfg_act_gray,
    cfg_act_levels,
    cfg_act_log2w,
    cfg_act_log2h,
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
    irq
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  `include "arbor_idwt_defs.vh"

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
  output wire ireg_shd_enable;
  output wire ireg_shd_signed;
  output wire ireg_shd_rct;
  output wire ireg_shd_gray;
  output wire [CFG_LEVELS_W-1:0] ireg_shd_levels;
  output wire [SIZE_W-1:0] ireg_shd_width;
  output wire [SIZE_W-1:0] ireg_shd_height;
  output reg ireg_start;
  output reg ireg_abort;
  output reg ireg_pending;
  input wire iseq_pending_clr;
  input wire iseq_busy;
  input wire [PHASE_W-1:0] iseq_phase;
  input wire [LEVEL_W-1:0] iseq_level;
  input wire cfg_act_enable;
  input wire cfg_act_signed;
  input wire cfg_act_rct;
  input wire cfg_act_gray;
  input wire [LEVEL_W-1:0] cfg_act_levels;
  input wire [LOG2W_W-1:0] cfg_act_log2w;
  input wire [LOG2W_W-1:0] cfg_act_log2h;
  input wire cfg_reject;
  input wire ild_dup_err;
  input wire ild_tag_err;
  input wire ild_lane_err;
  input wire ild_short_err;
  input wire ild_long_err;
  input wire ild_mark_err;
  input wire [LANES-1:0] ilift_sat;
  input wire iout_clip;
  input wire iout_tile_done;
  input wire iout_abort_done;
  output reg irq;

  // Register index = byte offset / 4. The map is contiguous from ID (index
  // 0) to VERSION, so an aligned address is mapped exactly when its index is
  // at most that of VERSION.
  localparam integer IDX_W = APB_ADDR_W - 2;
  localparam [IDX_W-1:0] IDX_ID = REG_ID[APB_ADDR_W-1:2];
  localparam [IDX_W-1:0] IDX_PARAM = REG_PARAM[APB_ADDR_W-1:2];
  localparam [IDX_W-1:0] IDX_CFG = REG_CFG[APB_ADDR_W-1:2];
  localparam [IDX_W-1:0] IDX_SIZE = REG_SIZE[APB_ADDR_W-1:2];
  localparam [IDX_W-1:0] IDX_CMD = REG_CMD[APB_ADDR_W-1:2];
  localparam [IDX_W-1:0] IDX_STATUS = REG_STATUS[APB_ADDR_W-1:2];
  localparam [IDX_W-1:0] IDX_ACT_CFG = REG_ACT_CFG[APB_ADDR_W-1:2];
  localparam [IDX_W-1:0] IDX_ACT_SIZE = REG_ACT_SIZE[APB_ADDR_W-1:2];
  localparam [IDX_W-1:0] IDX_STICKY = REG_STICKY[APB_ADDR_W-1:2];
  localparam [IDX_W-1:0] IDX_IRQ_EN = REG_IRQ_EN[APB_ADDR_W-1:2];
  localparam [IDX_W-1:0] IDX_TILE_CNT = REG_TILE_CNT[APB_ADDR_W-1:2];
  localparam [IDX_W-1:0] IDX_ABORT_CNT = REG_ABORT_CNT[APB_ADDR_W-1:2];
  localparam [IDX_W-1:0] IDX_VERSION = REG_VERSION[APB_ADDR_W-1:2];

  localparam integer EVENT_CNT_W = 32;
  localparam [APB_DATA_W-1:0] PARAM_WORD = (PIX_W << PARAM_PIX_W_LSB)
      | (COEF_W << PARAM_COEF_W_LSB) | (LEVELS_MAX << PARAM_LEVELS_LSB)
      | (LOG2_TILE << PARAM_LOG2_TILE_LSB);
  localparam [CFG_LEVELS_W-1:0] SHD_LEVELS_RST = LEVELS_MAX[CFG_LEVELS_W-1:0];
  localparam [SIZE_W-1:0] SHD_SIDE_RST = MAX_TILE[SIZE_W-1:0];
  localparam [SIZE_W-1:0] SIDE_UNIT = 1;

  // ---------------------------------------------------------------------------
  // Setup phase: index, verdict and direction, registered for the access phase
  // ---------------------------------------------------------------------------
  wire ireg_setup = apb_psel & ~apb_penable;
  wire ireg_access = apb_psel & apb_penable;
  wire [IDX_W-1:0] ireg_idx_d = apb_paddr[APB_ADDR_W-1:2];
  wire ireg_mapped_d = (apb_paddr[1:0] == 2'b00) && (ireg_idx_d <= IDX_VERSION);

  reg [IDX_W-1:0] ireg_idx_q;
  reg ireg_wr_q;  // the access phase that follows writes a mapped register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ireg_idx_q  <= {IDX_W{1'b0}};
      ireg_wr_q   <= 1'b0;
      apb_pslverr <= 1'b0;
    end else begin
      if (ireg_setup) begin
        ireg_idx_q <= ireg_idx_d;
      end
      ireg_wr_q   <= ireg_setup & apb_pwrite & ireg_mapped_d;
      // High for exactly the access phase of an unmapped transfer.
      apb_pslverr <= ireg_setup & ~ireg_mapped_d;
    end
  end

  assign apb_pready = 1'b1;

  // Access phase: a write to register i, and the byte lanes it may change.
  wire ireg_write = ireg_access & ireg_wr_q;
  wire [APB_DATA_W-1:0] ireg_lane_mask = {
    {8{apb_pstrb[3]}}, {8{apb_pstrb[2]}}, {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}
  };
  wire [APB_DATA_W-1:0] ireg_wbits = apb_pwdata & ireg_lane_mask;
  wire ireg_cfg_wr = ireg_write && (ireg_idx_q == IDX_CFG);
  wire ireg_size_wr = ireg_write && (ireg_idx_q == IDX_SIZE);
  wire ireg_cmd_wr = ireg_write && (ireg_idx_q == IDX_CMD);
  wire ireg_sticky_wr = ireg_write && (ireg_idx_q == IDX_STICKY);
  wire ireg_irq_en_wr = ireg_write && (ireg_idx_q == IDX_IRQ_EN);

  // A strobed byte takes the write data, an unstrobed one keeps old_word.
  function [APB_DATA_W-1:0] merge_lanes;
    input [APB_DATA_W-1:0] old_word;
    input [APB_DATA_W-1:0] new_word;
    input [APB_DATA_W-1:0] lane_mask;
    begin
      merge_lanes = (old_word & ~lane_mask) | (new_word & lane_mask);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Shadow set: CFG and SIZE held as register words, so that they read back
  // exactly as written; the CFG bits outside its fields are not stored.
  // ---------------------------------------------------------------------------
  localparam [APB_DATA_W-1:0] CFG_FIELDS = (1 << CFG_ENABLE_BIT) | (1 << CFG_SIGNED_BIT)
      | (1 << CFG_RCT_BIT) | (1 << CFG_GRAY_BIT) | (((1 << CFG_LEVELS_W) - 1) << CFG_LEVELS_LSB);
  localparam [APB_DATA_W-1:0] CFG_RST_WORD = ({{(APB_DATA_W - 1) {1'b0}}, RST_ENABLE}
      << CFG_ENABLE_BIT) | ({{(APB_DATA_W - 1) {1'b0}}, RST_SIGNED} << CFG_SIGNED_BIT)
      | ({{(APB_DATA_W - 1) {1'b0}}, RST_RCT} << CFG_RCT_BIT)
      | ({{(APB_DATA_W - 1) {1'b0}}, RST_GRAY} << CFG_GRAY_BIT)
      | ({{(APB_DATA_W - CFG_LEVELS_W) {1'b0}}, SHD_LEVELS_RST} << CFG_LEVELS_LSB);
  localparam [APB_DATA_W-1:0] SIZE_RST_WORD = {SHD_SIDE_RST, SHD_SIDE_RST};

  reg [APB_DATA_W-1:0] ireg_cfg_q;
  reg [APB_DATA_W-1:0] ireg_size_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ireg_cfg_q  <= CFG_RST_WORD;
      ireg_size_q <= SIZE_RST_WORD;
    end else begin
      if (ireg_cfg_wr) begin
        ireg_cfg_q <= merge_lanes(ireg_cfg_q, apb_pwdata, ireg_lane_mask) & CFG_FIELDS;
      end
      if (ireg_size_wr) begin
        ireg_size_q <= merge_lanes(ireg_size_q, apb_pwdata, ireg_lane_mask);
      end
    end
  end

  assign ireg_shd_enable = ireg_cfg_q[CFG_ENABLE_BIT];
  assign ireg_shd_signed = ireg_cfg_q[CFG_SIGNED_BIT];
  assign ireg_shd_rct = ireg_cfg_q[CFG_RCT_BIT];
  assign ireg_shd_gray = ireg_cfg_q[CFG_GRAY_BIT];
  assign ireg_shd_levels = ireg_cfg_q[CFG_LEVELS_LSB+:CFG_LEVELS_W];
  assign ireg_shd_width = ireg_size_q[SIZE_WIDTH_LSB+:SIZE_W];
  assign ireg_shd_height = ireg_size_q[SIZE_HEIGHT_LSB+:SIZE_W];

  // ---------------------------------------------------------------------------
  // CMD: START, UPDATE and ABORT pulse in the cycle after the access phase
  // ---------------------------------------------------------------------------
  wire [APB_DATA_W-1:0] ireg_cmd_bits = ireg_cmd_wr ? ireg_wbits : {APB_DATA_W{1'b0}};
  // START reaches the sequencer only while it is idle; otherwise it is
  // dropped and flagged.
  wire ireg_start_fwd = ireg_cmd_bits[CMD_START_BIT] & ~iseq_busy;
  wire ireg_start_busy = ireg_cmd_bits[CMD_START_BIT] & iseq_busy;
  // START applies the shadow set itself and so consumes PENDING, as a
  // boundary does; an UPDATE in the same write (START goes first) or in the
  // cycle of the boundary sets it again for the next boundary.
  wire ireg_pending_d = ireg_cmd_bits[CMD_UPDATE_BIT]
      | (ireg_pending & ~ireg_start_fwd & ~iseq_pending_clr);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      {ireg_pending, ireg_abort, ireg_start} <= 3'b000;
    end else begin
      {ireg_pending, ireg_abort, ireg_start} <= {
        ireg_pending_d, ireg_cmd_bits[CMD_ABORT_BIT], ireg_start_fwd
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Sticky events, interrupt enable, interrupt
  // ---------------------------------------------------------------------------
  reg [STICKY_W-1:0] ireg_event;
  always @(*) begin
    ireg_event = {STICKY_W{1'b0}};
    ireg_event[STICKY_TILE_DONE] = iout_tile_done;
    ireg_event[STICKY_ABORT_DONE] = iout_abort_done;
    ireg_event[STICKY_CFG_ERR] = cfg_reject;
    ireg_event[STICKY_START_ERR] = ireg_start_busy;
    ireg_event[STICKY_DUP_ERR] = ild_dup_err;
    ireg_event[STICKY_TAG_ERR] = ild_tag_err;
    ireg_event[STICKY_LANE_ERR] = ild_lane_err;
    ireg_event[STICKY_SHORT_ERR] = ild_short_err;
    ireg_event[STICKY_LONG_ERR] = ild_long_err;
    ireg_event[STICKY_MARK_ERR] = ild_mark_err;
    // An engine saturation and an output clamp both report a value that did
    // not fit.
    ireg_event[STICKY_CLIP] = iout_clip | (|ilift_sat);
  end

  // STICKY and IRQ_EN share one flop word, {IRQ_EN, STICKY}. Writing one
  // clears a STICKY bit; an event in the same cycle keeps it set.
  wire [STICKY_W-1:0] ireg_w1c = ireg_sticky_wr ? ireg_wbits[STICKY_W-1:0] : {STICKY_W{1'b0}};
  wire [STICKY_W-1:0] ireg_irq_en_keep = ireg_irq_en_wr ? ~ireg_lane_mask[STICKY_W-1:0]
      : {STICKY_W{1'b1}};
  wire [STICKY_W-1:0] ireg_irq_en_load = ireg_irq_en_wr ? ireg_wbits[STICKY_W-1:0]
      : {STICKY_W{1'b0}};
  reg [2*STICKY_W-1:0] ireg_flag_q;
  wire [STICKY_W-1:0] ireg_sticky_q = ireg_flag_q[0+:STICKY_W];
  wire [STICKY_W-1:0] ireg_irq_en_q = ireg_flag_q[STICKY_W+:STICKY_W];
  wire [2*STICKY_W-1:0] ireg_flag_d = {
    (ireg_irq_en_q & ireg_irq_en_keep) | ireg_irq_en_load, (ireg_sticky_q & ~ireg_w1c) | ireg_event
  };
  // Loaded from the next STICKY and IRQ_EN, so irq is high in exactly the
  // cycles in which STICKY & IRQ_EN is not zero while leaving from a flop.
  wire ireg_irq_d = |(ireg_flag_d[0+:STICKY_W] & ireg_flag_d[STICKY_W+:STICKY_W]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      {irq, ireg_flag_q} <= {(2 * STICKY_W + 1) {1'b0}};
    end else begin
      {irq, ireg_flag_q} <= {ireg_irq_d, ireg_flag_d};
    end
  end

  // ---------------------------------------------------------------------------
  // TILE_CNT (low word) and ABORT_CNT (high word), each wrapping at 2^32
  // ---------------------------------------------------------------------------
  reg  [2*EVENT_CNT_W-1:0] ireg_counts_q;
  wire [  EVENT_CNT_W-1:0] ireg_tile_cnt_q = ireg_counts_q[0+:EVENT_CNT_W];
  wire [  EVENT_CNT_W-1:0] ireg_abort_cnt_q = ireg_counts_q[EVENT_CNT_W+:EVENT_CNT_W];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ireg_counts_q <= {(2 * EVENT_CNT_W) {1'b0}};
    end else begin
      ireg_counts_q <= {
        ireg_abort_cnt_q + {{(EVENT_CNT_W - 1) {1'b0}}, iout_abort_done},
        ireg_tile_cnt_q + {{(EVENT_CNT_W - 1) {1'b0}}, iout_tile_done}
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Read word, selected by the setup-phase index and loaded into the read
  // data flop at the end of the setup phase of a read; zero for CMD, for an
  // unmapped address and outside the access phase of a read.
  // ---------------------------------------------------------------------------
  reg [APB_DATA_W-1:0] ireg_read_word;
  always @(*) begin
    ireg_read_word = {APB_DATA_W{1'b0}};
    case (ireg_idx_d)
      IDX_ID: ireg_read_word = ID_VALUE;
      IDX_PARAM: ireg_read_word = PARAM_WORD;
      IDX_CFG: ireg_read_word = ireg_cfg_q;
      IDX_SIZE: ireg_read_word = ireg_size_q;
      IDX_STATUS: begin
        // BUSY also covers the cycle of a forwarded START, before the
        // sequencer has left IDLE, so a read right after START sees it.
        ireg_read_word[STATUS_BUSY_BIT] = iseq_busy | ireg_start;
        ireg_read_word[STATUS_PENDING_BIT] = ireg_pending;
        ireg_read_word[STATUS_PHASE_LSB+:PHASE_W] = iseq_phase;
        ireg_read_word[STATUS_LEVEL_LSB+:LEVEL_W] = iseq_level;
      end
      IDX_ACT_CFG: begin
        ireg_read_word[CFG_ENABLE_BIT] = cfg_act_enable;
        ireg_read_word[CFG_SIGNED_BIT] = cfg_act_signed;
        ireg_read_word[CFG_RCT_BIT] = cfg_act_rct;
        ireg_read_word[CFG_GRAY_BIT] = cfg_act_gray;
        ireg_read_word[CFG_LEVELS_LSB+:LEVEL_W] = cfg_act_levels;
      end
      IDX_ACT_SIZE: begin
        ireg_read_word[SIZE_WIDTH_LSB+:SIZE_W]  = SIDE_UNIT << cfg_act_log2w;
        ireg_read_word[SIZE_HEIGHT_LSB+:SIZE_W] = SIDE_UNIT << cfg_act_log2h;
      end
      IDX_STICKY: ireg_read_word[STICKY_W-1:0] = ireg_sticky_q;
      IDX_IRQ_EN: ireg_read_word[STICKY_W-1:0] = ireg_irq_en_q;
      IDX_TILE_CNT: ireg_read_word = ireg_tile_cnt_q;
      IDX_ABORT_CNT: ireg_read_word = ireg_abort_cnt_q;
      IDX_VERSION: ireg_read_word = VERSION_VALUE;
      // CMD is write-only and reads as zero, like the unlisted indices.
      default: ireg_read_word = {APB_DATA_W{1'b0}};
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_prdata <= {APB_DATA_W{1'b0}};
    end else if (ireg_setup && !apb_pwrite && ireg_mapped_d) begin
      apb_prdata <= ireg_read_word;
    end else begin
      apb_prdata <= {APB_DATA_W{1'b0}};
    end
  end

endmodule
