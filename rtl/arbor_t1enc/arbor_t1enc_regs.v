// arbor_t1enc register file: APB4 completer without wait states, the
// descriptor queue with its legality and full checks, STATUS, W1C sticky
// events, interrupt enable and level interrupt, block and error counters.
// The setup phase registers the verdict, the read word and the write intents;
// the access phase performs the push or write. PREADY is a constant.

module arbor_t1enc_regs (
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
    regs_desc_valid,
    regs_desc_width,
    regs_desc_height,
    regs_desc_orient,
    regs_desc_style,
    regs_desc_fmt,
    ld_desc_pop,
    ld_active,
    ctx_active,
    ctx_plane,
    ctx_ptype,
    out_active,
    ld_short_err,
    ld_long_err,
    ld_range_err,
    out_block_done,
    out_marker_done,
    irq
);
  parameter MAG_W = 17;
  `include "arbor_t1enc_defs.vh"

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
  output reg regs_desc_valid;
  output wire [SIDE_W-1:0] regs_desc_width;
  output wire [SIDE_W-1:0] regs_desc_height;
  output wire [ORIENT_W-1:0] regs_desc_orient;
  output wire [STYLE_W-1:0] regs_desc_style;
  output wire regs_desc_fmt;
  input wire ld_desc_pop;
  input wire ld_active;
  input wire ctx_active;
  input wire [PLANE_W-1:0] ctx_plane;
  input wire [PTYPE_W-1:0] ctx_ptype;
  input wire out_active;
  input wire ld_short_err;
  input wire ld_long_err;
  input wire ld_range_err;
  input wire out_block_done;
  input wire out_marker_done;
  output reg irq;

  // A queue entry: the DESC fields that the load needs, packed.
  localparam integer QE_WIDTH_LSB = 0;
  localparam integer QE_HEIGHT_LSB = QE_WIDTH_LSB + SIDE_W;
  localparam integer QE_ORIENT_LSB = QE_HEIGHT_LSB + SIDE_W;
  localparam integer QE_STYLE_LSB = QE_ORIENT_LSB + ORIENT_W;
  localparam integer QE_FMT_BIT = QE_STYLE_LSB + STYLE_W;
  localparam integer QENTRY_W = QE_FMT_BIT + 1;

  localparam [QCOUNT_W-1:0] QCOUNT_ZERO = {QCOUNT_W{1'b0}};
  localparam [QCOUNT_W-1:0] QCOUNT_ONE = {{(QCOUNT_W - 1) {1'b0}}, 1'b1};
  localparam [QCOUNT_W-1:0] QCOUNT_FULL = QUEUE_DEPTH[QCOUNT_W-1:0];
  localparam [SIDE_W-1:0] SIDE_ZERO = {SIDE_W{1'b0}};
  localparam [SIDE_W-1:0] SIDE_LIMIT = CB_SIDE_MAX[SIDE_W-1:0];
  localparam [APB_DATA_W/8-1:0] STRB_ALL = {(APB_DATA_W / 8) {1'b1}};
  localparam integer COUNTER_W = 32;
  localparam integer STICKY_LANE = 0;  // every sticky and enable bit is in byte 0

  localparam [APB_DATA_W-1:0] PARAM_WORD = (MAG_W << PARAM_MAG_W_LSB)
      | (QUEUE_DEPTH << PARAM_QDEPTH_LSB) | (CB_SIDE_MAX << PARAM_SIDE_LSB)
      | (PASS_MAX << PARAM_PASS_MAX_LSB);
  localparam [APB_DATA_W-9:0] VERSION_PAD = 0;
  localparam [APB_DATA_W-1:0] VERSION_WORD = ({VERSION_PAD, VERSION_MAJOR} << VERSION_MAJOR_LSB)
      | ({VERSION_PAD, VERSION_MINOR} << VERSION_MINOR_LSB);

  // ---------------------------------------------------------------------------
  // Setup phase: map, descriptor checks, queue room
  // ---------------------------------------------------------------------------
  wire regs_setup_ph = apb_psel & ~apb_penable;
  wire regs_access_ph = apb_psel & apb_penable;
  wire regs_setup_wr = regs_setup_ph & apb_pwrite;

  reg  regs_addr_mapped;
  always @(*) begin
    // Every offset is a multiple of 4, so an unaligned address is unmapped.
    case (apb_paddr)
      REG_ID, REG_PARAM, REG_VERSION, REG_DESC, REG_STATUS, REG_STICKY, REG_IRQ_EN,
          REG_BLOCK_CNT, REG_ERROR_CNT:
      regs_addr_mapped = 1'b1;
      default: regs_addr_mapped = 1'b0;
    endcase
  end

  wire [SIDE_W-1:0] regs_wr_width = apb_pwdata[DESC_WIDTH_LSB+:SIDE_W];
  wire [SIDE_W-1:0] regs_wr_height = apb_pwdata[DESC_HEIGHT_LSB+:SIDE_W];
  // The two side checks are parallel compares against constants.
  wire regs_width_bad = (regs_wr_width == SIDE_ZERO) | (regs_wr_width > SIDE_LIMIT);
  wire regs_height_bad = (regs_wr_height == SIDE_ZERO) | (regs_wr_height > SIDE_LIMIT);
  wire regs_desc_illegal = regs_width_bad | regs_height_bad
      | apb_pwdata[DESC_STYLE_LSB+STYLE_PTERM_BIT] | (|(apb_pwdata & DESC_RESERVED_MASK))
      | (apb_pstrb != STRB_ALL);

  reg [QCOUNT_W-1:0] regs_qcount_q;
  // Room is judged at this edge, after a pop taken at the same edge.
  wire regs_queue_full_now = (regs_qcount_q == QCOUNT_FULL) & ~ld_desc_pop;

  wire regs_desc_setup = regs_setup_wr & (apb_paddr == REG_DESC);
  wire regs_desc_rej_illegal = regs_desc_setup & regs_desc_illegal;
  wire regs_desc_rej_full = regs_desc_setup & ~regs_desc_illegal & regs_queue_full_now;

  // Write intents, live for exactly the access phase that follows.
  reg regs_push_arm_q;
  reg regs_rej_illegal_q;
  reg regs_rej_full_q;
  reg regs_sticky_arm_q;
  reg regs_irq_en_arm_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_push_arm_q <= 1'b0;
      regs_rej_illegal_q <= 1'b0;
      regs_rej_full_q <= 1'b0;
      regs_sticky_arm_q <= 1'b0;
      regs_irq_en_arm_q <= 1'b0;
      apb_pslverr <= 1'b0;
    end else begin
      regs_push_arm_q <= regs_desc_setup & ~regs_desc_illegal & ~regs_queue_full_now;
      regs_rej_illegal_q <= regs_desc_rej_illegal;
      regs_rej_full_q <= regs_desc_rej_full;
      regs_sticky_arm_q <= regs_setup_wr & (apb_paddr == REG_STICKY);
      regs_irq_en_arm_q <= regs_setup_wr & (apb_paddr == REG_IRQ_EN);
      apb_pslverr <= regs_setup_ph & (~regs_addr_mapped | regs_desc_rej_illegal
          | regs_desc_rej_full);
    end
  end

  assign apb_pready = 1'b1;

  wire regs_push = regs_access_ph & regs_push_arm_q;
  wire regs_desc_err_evt = regs_access_ph & regs_rej_illegal_q;
  wire regs_qfull_err_evt = regs_access_ph & regs_rej_full_q;
  wire regs_sticky_wr = regs_access_ph & regs_sticky_arm_q & apb_pstrb[STICKY_LANE];
  wire regs_irq_en_wr = regs_access_ph & regs_irq_en_arm_q & apb_pstrb[STICKY_LANE];

  // ---------------------------------------------------------------------------
  // Descriptor queue: a shift register whose entry 0 is the head, so the
  // head fields leave the unit straight from flops
  // ---------------------------------------------------------------------------
  reg [QUEUE_DEPTH*QENTRY_W-1:0] regs_queue_q;  // entry i at [i*QENTRY_W +: QENTRY_W]

  wire [QENTRY_W-1:0] regs_push_entry = {
    apb_pwdata[DESC_FMT_BIT],
    apb_pwdata[DESC_STYLE_LSB+:STYLE_W],
    apb_pwdata[DESC_ORIENT_LSB+:ORIENT_W],
    apb_pwdata[DESC_HEIGHT_LSB+:SIDE_W],
    apb_pwdata[DESC_WIDTH_LSB+:SIDE_W]
  };
  // A push lands behind the entries that stay: one place lower on a pop.
  wire [QCOUNT_W-1:0] regs_push_slot = ld_desc_pop ? regs_qcount_q - QCOUNT_ONE : regs_qcount_q;
  reg [QCOUNT_W-1:0] regs_qcount_d;
  always @(*) begin
    case ({
      regs_push, ld_desc_pop
    })
      2'b10:   regs_qcount_d = regs_qcount_q + QCOUNT_ONE;
      2'b01:   regs_qcount_d = regs_qcount_q - QCOUNT_ONE;
      default: regs_qcount_d = regs_qcount_q;
    endcase
  end

  genvar entry_idx;
  generate
    for (entry_idx = 0; entry_idx < QUEUE_DEPTH; entry_idx = entry_idx + 1) begin : g_qentry
      localparam [QCOUNT_W-1:0] SLOT_ID = entry_idx;
      // The last entry has nothing behind it to shift in; it keeps its value.
      localparam integer BEHIND = (entry_idx < QUEUE_DEPTH - 1) ? entry_idx + 1 : entry_idx;
      wire [QENTRY_W-1:0] regs_behind = regs_queue_q[BEHIND*QENTRY_W+:QENTRY_W];
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_queue_q[entry_idx*QENTRY_W+:QENTRY_W] <= {QENTRY_W{1'b0}};
        end else if (regs_push && (regs_push_slot == SLOT_ID)) begin
          regs_queue_q[entry_idx*QENTRY_W+:QENTRY_W] <= regs_push_entry;
        end else if (ld_desc_pop) begin
          regs_queue_q[entry_idx*QENTRY_W+:QENTRY_W] <= regs_behind;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_qcount_q   <= QCOUNT_ZERO;
      regs_desc_valid <= 1'b0;
    end else begin
      regs_qcount_q   <= regs_qcount_d;
      regs_desc_valid <= (regs_qcount_d != QCOUNT_ZERO);
    end
  end

  wire [QENTRY_W-1:0] regs_head = regs_queue_q[0+:QENTRY_W];
  assign regs_desc_width = regs_head[QE_WIDTH_LSB+:SIDE_W];
  assign regs_desc_height = regs_head[QE_HEIGHT_LSB+:SIDE_W];
  assign regs_desc_orient = regs_head[QE_ORIENT_LSB+:ORIENT_W];
  assign regs_desc_style = regs_head[QE_STYLE_LSB+:STYLE_W];
  assign regs_desc_fmt = regs_head[QE_FMT_BIT];

  // ---------------------------------------------------------------------------
  // Sticky events (W1C, an event beats a clear), interrupt enable, interrupt
  // ---------------------------------------------------------------------------
  reg [STICKY_W-1:0] regs_sticky_q;
  reg [STICKY_W-1:0] regs_irq_en_q;
  wire [STICKY_W-1:0] regs_events = {
    regs_qfull_err_evt,
    regs_desc_err_evt,
    ld_range_err,
    ld_long_err,
    ld_short_err,
    out_marker_done,
    out_block_done
  };
  wire [STICKY_W-1:0] regs_w1c_mask = {STICKY_W{regs_sticky_wr}} & apb_pwdata[STICKY_W-1:0];
  wire [STICKY_W-1:0] regs_sticky_next = regs_events | (regs_sticky_q & ~regs_w1c_mask);
  wire [STICKY_W-1:0] regs_irq_en_next = regs_irq_en_wr ? apb_pwdata[STICKY_W-1:0] : regs_irq_en_q;

  // One flop per sticky bit: its event sets it, else a written 1 clears it.
  genvar sticky_bit;
  generate
    for (sticky_bit = 0; sticky_bit < STICKY_W; sticky_bit = sticky_bit + 1) begin : g_sticky
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_sticky_q[sticky_bit] <= 1'b0;
        end else if (regs_events[sticky_bit]) begin
          regs_sticky_q[sticky_bit] <= 1'b1;
        end else if (regs_w1c_mask[sticky_bit]) begin
          regs_sticky_q[sticky_bit] <= 1'b0;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_irq_en_q <= {STICKY_W{1'b0}};
    end else if (regs_irq_en_wr) begin
      regs_irq_en_q <= apb_pwdata[STICKY_W-1:0];
    end
  end

  // The level is taken from the values the two registers load at this edge,
  // so irq changes with them and still leaves the unit from a flop.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(regs_sticky_next & regs_irq_en_next);
    end
  end

  // ---------------------------------------------------------------------------
  // Records sent: blocks and markers, wrapping counters
  // ---------------------------------------------------------------------------
  // Each counter adds its event bit every cycle.
  localparam [COUNTER_W-2:0] COUNT_PAD = 0;
  reg [COUNTER_W-1:0] regs_block_cnt_q;
  reg [COUNTER_W-1:0] regs_error_cnt_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_block_cnt_q <= {COUNTER_W{1'b0}};
      regs_error_cnt_q <= {COUNTER_W{1'b0}};
    end else begin
      regs_block_cnt_q <= regs_block_cnt_q + {COUNT_PAD, out_block_done};
      regs_error_cnt_q <= regs_error_cnt_q + {COUNT_PAD, out_marker_done};
    end
  end

  // ---------------------------------------------------------------------------
  // Read word, chosen in the setup phase of a read and held in the read data
  // flop for its access phase; zero otherwise, on DESC and when unmapped
  // ---------------------------------------------------------------------------
  wire regs_busy = (regs_qcount_q != QCOUNT_ZERO) | ld_active | ctx_active | out_active;
  reg [APB_DATA_W-1:0] regs_status_word;
  always @(*) begin
    regs_status_word = {APB_DATA_W{1'b0}};
    regs_status_word[STATUS_BUSY_BIT] = regs_busy;
    regs_status_word[STATUS_LOAD_BIT] = ld_active;
    regs_status_word[STATUS_CODE_BIT] = ctx_active;
    regs_status_word[STATUS_QFULL_BIT] = (regs_qcount_q == QCOUNT_FULL);
    regs_status_word[STATUS_QCOUNT_LSB+:QCOUNT_W] = regs_qcount_q;
    regs_status_word[STATUS_PLANE_LSB+:PLANE_W] = ctx_plane;
    regs_status_word[STATUS_PASS_LSB+:PTYPE_W] = ctx_ptype;
  end

  reg [APB_DATA_W-1:0] regs_read_word;
  always @(*) begin
    regs_read_word = {APB_DATA_W{1'b0}};
    if (regs_setup_ph && !apb_pwrite) begin
      case (apb_paddr)
        REG_ID: regs_read_word = ID_VALUE;
        REG_PARAM: regs_read_word = PARAM_WORD;
        REG_VERSION: regs_read_word = VERSION_WORD;
        REG_STATUS: regs_read_word = regs_status_word;
        REG_STICKY: regs_read_word[STICKY_W-1:0] = regs_sticky_q;
        REG_IRQ_EN: regs_read_word[STICKY_W-1:0] = regs_irq_en_q;
        REG_BLOCK_CNT: regs_read_word = regs_block_cnt_q;
        REG_ERROR_CNT: regs_read_word = regs_error_cnt_q;
        default: regs_read_word = {APB_DATA_W{1'b0}};
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_prdata <= {APB_DATA_W{1'b0}};
    end else begin
      apb_prdata <= regs_read_word;
    end
  end

endmodule
