// arbor-dwt shared definitions: derived widths, register map and codes.
// Included inside every module body after PIX_W, MAX_TILE and LEVELS_MAX are
// declared; the localparams are module-scoped, so there is no include guard.

// Every unit includes all definitions and uses only some of them.
/* verilator lint_off UNUSEDPARAM */

// ---------------------------------------------------------------------------
// Derived widths (the specification, section Coefficient width)
// ---------------------------------------------------------------------------
localparam integer LANES = 3;
localparam integer LOG2_TILE = $clog2(MAX_TILE);
localparam integer ROW_W = LOG2_TILE;  // physical row index
localparam integer WCOL_W = LOG2_TILE - 1;  // physical word column index
localparam integer MEM_ADDR_W = ROW_W + WCOL_W;
localparam integer MEM_DEPTH = MAX_TILE * MAX_TILE / 2;
localparam integer IN_W = PIX_W + 1;  // sample width at the input of level 1
// Magnitude bound of every value the transform produces: 4 * M_L with
// M_1 = 2^PIX_W - 1 and M_(k+1) <= 2.25 * M_k + 1.875, in closed form.
localparam integer COEF_BOUND = ((9 ** (LEVELS_MAX - 1)) * ((2 ** (PIX_W + 2)) + 2))
    / (4 ** (LEVELS_MAX - 1)) - 6;
localparam integer COEF_W = $clog2(COEF_BOUND + 1) + 1;
localparam integer WORD_W = 2 * COEF_W;  // two samples per memory word
localparam integer LEVEL_W = $clog2(LEVELS_MAX + 1);
localparam integer POS_W = LOG2_TILE - 1;  // row or column inside a subband
localparam integer LOG2W_W = $clog2(LOG2_TILE + 1);  // log2 of a tile side
localparam integer SIZE_W = 16;  // WIDTH and HEIGHT register fields
localparam integer CFG_LEVELS_W = 4;  // LEVELS register field
localparam integer CTX_W = 2;  // lifting line context, 0 to 3

// ---------------------------------------------------------------------------
// Pipeline and flow-control constants
// ---------------------------------------------------------------------------
localparam integer LIFT_LAT = 4;  // lifting engine: input to output pair
localparam integer CFG_LAT = 2;  // cfg: request to done
localparam integer OUT_FIFO_DEPTH = 32;
// Credit pool: beats the output unit may hold, FIFO and output register
// together; the register's beat keeps its credit as a FIFO entry does.
localparam integer OUT_CREDITS = 32;
localparam integer OUT_CREDIT_W = $clog2(OUT_CREDITS + 1);
localparam integer BEATS_PER_READ_MAX = 4;
// Column-pass write queue, in words. A pair row of a column group read from
// cycle t queues two words in each of two write-slot cycles two cycles apart
// (t + 7 and t + 9); the last two rows of a group both complete pairs, four
// cycles apart, so eight words arrive in seven cycles against three write
// slots, and five wait at the peak.
localparam integer COL_WQ_DEPTH = 5;
// A push appends the L and the H word of a column-pass context pair: two
// valid bits of the queue's thermometer at once.
localparam integer COL_WQ_PUSH_WORDS = 2;
localparam [COL_WQ_PUSH_WORDS-1:0] COL_WQ_PUSH_VALID = {COL_WQ_PUSH_WORDS{1'b1}};

// ---------------------------------------------------------------------------
// Subband codes (coef_band)
// ---------------------------------------------------------------------------
localparam [1:0] BAND_LL = 2'd0;
localparam [1:0] BAND_HL = 2'd1;
localparam [1:0] BAND_LH = 2'd2;
localparam [1:0] BAND_HH = 2'd3;

// ---------------------------------------------------------------------------
// Lane masks (coef_lanes)
// ---------------------------------------------------------------------------
localparam [2:0] LANES_ALL = 3'b111;
localparam [2:0] LANES_GRAY = 3'b001;
localparam [2:0] LANES_NONE = 3'b000;

// ---------------------------------------------------------------------------
// Tile phase, reported in STATUS.PHASE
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

localparam [31:0] ID_VALUE = 32'h4144_5754;  // "ADWT"
// VERSION: hardware release MAJOR.MINOR
localparam [7:0] VERSION_MAJOR = 8'd2;
localparam [7:0] VERSION_MINOR = 8'd0;
localparam integer VERSION_MINOR_LSB = 0;
localparam integer VERSION_MAJOR_LSB = 8;
localparam [31:0] VERSION_VALUE = ({24'd0, VERSION_MAJOR} << VERSION_MAJOR_LSB)
    | ({24'd0, VERSION_MINOR} << VERSION_MINOR_LSB);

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
localparam integer STICKY_W = 6;
localparam integer STICKY_TILE_DONE = 0;
localparam integer STICKY_ABORT_DONE = 1;
localparam integer STICKY_CFG_ERR = 2;
localparam integer STICKY_START_ERR = 3;
localparam integer STICKY_SHORT_ERR = 4;
localparam integer STICKY_LONG_ERR = 5;

// Shadow and active set reset values
localparam RST_ENABLE = 1'b0;
localparam RST_SIGNED = 1'b0;
localparam RST_RCT = 1'b1;
localparam RST_GRAY = 1'b0;
/* verilator lint_on UNUSEDPARAM */
