// arbor_idwt shared definitions: derived widths, latencies, register map and
// codes. Included inside every module body after PIX_W, MAX_TILE and
// LEVELS_MAX are declared; the localparams are module-scoped, so there is no
// include guard.

// Every unit includes all definitions and uses only some of them.
/* verilator lint_off UNUSEDPARAM */

// ---------------------------------------------------------------------------
// Derived widths (the specification, sections Parameters and Tile memory)
// ---------------------------------------------------------------------------
localparam integer LANES = 3;
localparam integer BANKS = 2;  // per component, split by column parity
localparam integer LOG2_TILE = $clog2(MAX_TILE);
localparam integer ROW_W = LOG2_TILE;  // physical row
localparam integer COL_W = LOG2_TILE;  // physical column
localparam integer BANK_ADDR_W = ROW_W + COL_W - 1;
localparam integer BANK_DEPTH = MAX_TILE * MAX_TILE / 2;
// Same bound and width as arbor-dwt, so its coefficient port connects here:
// 4 * M_L with M_1 = 2^PIX_W - 1 and M_(k+1) <= 2.25 * M_k + 1.875.
localparam integer COEF_BOUND = ((9 ** (LEVELS_MAX - 1)) * ((2 ** (PIX_W + 2)) + 2))
    / (4 ** (LEVELS_MAX - 1)) - 6;
localparam integer COEF_W = $clog2(COEF_BOUND + 1) + 1;
localparam integer COEF_BUS_W = LANES * COEF_W;
localparam integer PIX_BUS_W = LANES * PIX_W;
localparam integer RCT_W = COEF_W + 2;  // R and B of the inverse RCT
localparam integer LEVEL_W = $clog2(LEVELS_MAX + 1);
localparam integer POS_W = LOG2_TILE - 1;  // row or column inside a subband
localparam integer LOG2W_W = $clog2(LOG2_TILE + 1);  // log2 of a tile side
localparam integer SIZE_W = 16;  // WIDTH and HEIGHT register fields
localparam integer CFG_LEVELS_W = 4;  // LEVELS register field
localparam integer BEAT_CNT_W = 2 * LOG2_TILE + 1;  // counts up to MAX_TILE^2
localparam integer CTX_W = 1;  // lifting line context, 0 or 1
localparam integer LIFT_CTX = 2;
// Saturation bounds of every lifting result (two's complement COEF_W)
localparam integer COEF_MAX = (1 << (COEF_W - 1)) - 1;
localparam integer COEF_MIN = -(1 << (COEF_W - 1));

// ---------------------------------------------------------------------------
// Occupancy bitmap: one register-file word per physical row
// ---------------------------------------------------------------------------
localparam integer RF_ADDR_W = ROW_W;
localparam integer RF_DATA_W = MAX_TILE;
localparam integer RF_DEPTH = MAX_TILE;

// ---------------------------------------------------------------------------
// Vertical unit: one state-file word per tile column, {lc, hp, xe} in the
// low 3 x COEF_W bits (at most 63 for every legal parameter set), in the
// shape of the platform's register-file macro at the defaults
// ---------------------------------------------------------------------------
localparam integer VL_RF_ADDR_W = COL_W;
localparam integer VL_RF_DATA_W = 64;
localparam integer VL_STATE_W = 3 * COEF_W;
localparam integer VL_XE_LSB = 0;  // latest even result x[2n]
localparam integer VL_HP_LSB = COEF_W;  // latest H row value
localparam integer VL_LC_LSB = 2 * COEF_W;  // latest L row value

// ---------------------------------------------------------------------------
// Pipeline and flow-control constants
// ---------------------------------------------------------------------------
localparam integer CFG_LAT = 2;  // arbor_dwt_cfg: request to done
localparam integer LOAD_LAT = 5;  // beat accept edge to its write performed
localparam integer DUP_FWD = 3;  // good beats compared past the bitmap read
localparam integer SAMPLE_LAT = 3;  // read performed to first sample at lift
localparam integer LIFT_LAT = 4;  // trigger sample to output pair
localparam integer LIFT_TAIL_LAT = 6;  // last sample of a line to tail pair
localparam integer LIFT_TAIL_GAP = 2;  // no trigger this many cycles after a last
localparam integer OUT_LAT = 4;  // pixel pair to FIFO entry
localparam integer VL_LAT = 8;  // vertical unit: row pair or token to pixel pair
localparam integer TOKEN_LAT = 10;  // flush token issue to the vertical unit
localparam integer ROW_BARRIER = 10;  // row pass span beyond W_k x H_k
localparam integer COL_BARRIER = 14;  // column pass span beyond W_k x H_k
localparam integer WQ_DEPTH = 4;  // sequencer write queue, row writes
localparam integer OUT_FIFO_DEPTH = 32;  // pixels
localparam integer OUT_CREDIT_W = $clog2(OUT_FIFO_DEPTH + 1);
localparam integer RESERVE_MID = 2;  // pixels reserved by a mid-row read or a token
localparam integer RESERVE_LAST = 4;  // pixels reserved by a row's last read
localparam integer RESERVE_MARK = 1;

// Port slots (free-running toggle in the sequencer)
localparam SLOT_READ = 1'b0;
localparam SLOT_WRITE = 1'b1;

// ---------------------------------------------------------------------------
// Subband codes (coef_band) and lane masks (coef_lanes), as arbor-dwt's
// ---------------------------------------------------------------------------
localparam [1:0] BAND_LL = 2'd0;
localparam [1:0] BAND_HL = 2'd1;
localparam [1:0] BAND_LH = 2'd2;
localparam [1:0] BAND_HH = 2'd3;
localparam [2:0] LANES_ALL = 3'b111;
localparam [2:0] LANES_GRAY = 3'b001;
localparam [2:0] LANES_NONE = 3'b000;

// ---------------------------------------------------------------------------
// Tile FSM states, reported in STATUS.PHASE
// ---------------------------------------------------------------------------
localparam integer PHASE_W = 3;
localparam [PHASE_W-1:0] PHASE_IDLE = 3'd0;
localparam [PHASE_W-1:0] PHASE_BOUND = 3'd1;
localparam [PHASE_W-1:0] PHASE_LOAD = 3'd2;
localparam [PHASE_W-1:0] PHASE_DISCARD = 3'd3;
localparam [PHASE_W-1:0] PHASE_ROW = 3'd4;
localparam [PHASE_W-1:0] PHASE_COL = 3'd5;
localparam [PHASE_W-1:0] PHASE_DRAIN = 3'd6;
localparam [PHASE_W-1:0] PHASE_MARK = 3'd7;

// ---------------------------------------------------------------------------
// APB register map (byte offsets)
// ---------------------------------------------------------------------------
localparam integer APB_ADDR_W = 8;
localparam integer APB_DATA_W = 32;
localparam [APB_ADDR_W-1:0] REG_ID = 8'h00;
localparam [APB_ADDR_W-1:0] REG_PARAM = 8'h04;
localparam [APB_ADDR_W-1:0] REG_CFG = 8'h08;
localparam [APB_ADDR_W-1:0] REG_SIZE = 8'h0C;
localparam [APB_ADDR_W-1:0] REG_CMD = 8'h10;
localparam [APB_ADDR_W-1:0] REG_STATUS = 8'h14;
localparam [APB_ADDR_W-1:0] REG_ACT_CFG = 8'h18;
localparam [APB_ADDR_W-1:0] REG_ACT_SIZE = 8'h1C;
localparam [APB_ADDR_W-1:0] REG_STICKY = 8'h20;
localparam [APB_ADDR_W-1:0] REG_IRQ_EN = 8'h24;
localparam [APB_ADDR_W-1:0] REG_TILE_CNT = 8'h28;
localparam [APB_ADDR_W-1:0] REG_ABORT_CNT = 8'h2C;
localparam [APB_ADDR_W-1:0] REG_VERSION = 8'h30;

localparam [31:0] ID_VALUE = 32'h4149_4457;  // "AIDW"
localparam [31:0] VERSION_VALUE = 32'h0000_0100;  // 1.0
localparam integer VERSION_MINOR_LSB = 0;
localparam integer VERSION_MAJOR_LSB = 8;

// CFG and ACT_CFG fields
localparam integer CFG_ENABLE_BIT = 0;
localparam integer CFG_SIGNED_BIT = 1;
localparam integer CFG_RCT_BIT = 2;
localparam integer CFG_GRAY_BIT = 3;
localparam integer CFG_LEVELS_LSB = 8;
// SIZE and ACT_SIZE fields
localparam integer SIZE_WIDTH_LSB = 0;
localparam integer SIZE_HEIGHT_LSB = 16;
// CMD fields (write-one pulses)
localparam integer CMD_START_BIT = 0;
localparam integer CMD_UPDATE_BIT = 1;
localparam integer CMD_ABORT_BIT = 2;
// STATUS fields
localparam integer STATUS_BUSY_BIT = 0;
localparam integer STATUS_PENDING_BIT = 1;
localparam integer STATUS_PHASE_LSB = 4;
localparam integer STATUS_LEVEL_LSB = 8;
// PARAM fields
localparam integer PARAM_PIX_W_LSB = 0;
localparam integer PARAM_COEF_W_LSB = 8;
localparam integer PARAM_LEVELS_LSB = 16;
localparam integer PARAM_LOG2_TILE_LSB = 24;
// STICKY and IRQ_EN bits
localparam integer STICKY_W = 11;
localparam integer STICKY_TILE_DONE = 0;
localparam integer STICKY_ABORT_DONE = 1;
localparam integer STICKY_CFG_ERR = 2;
localparam integer STICKY_START_ERR = 3;
localparam integer STICKY_DUP_ERR = 4;
localparam integer STICKY_TAG_ERR = 5;
localparam integer STICKY_LANE_ERR = 6;
localparam integer STICKY_SHORT_ERR = 7;
localparam integer STICKY_LONG_ERR = 8;
localparam integer STICKY_MARK_ERR = 9;
localparam integer STICKY_CLIP = 10;

// Shadow and active set reset values (LEVELS_MAX levels, MAX_TILE sides)
localparam RST_ENABLE = 1'b0;
localparam RST_SIGNED = 1'b0;
localparam RST_RCT = 1'b1;
localparam RST_GRAY = 1'b0;
/* verilator lint_on UNUSEDPARAM */
