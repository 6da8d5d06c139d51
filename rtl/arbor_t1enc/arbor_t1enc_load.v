// arbor_t1enc load: descriptor pop, sample handshake, sign-magnitude or two's
// complement conversion and range check, the OR of magnitudes, the sample
// count against the descriptor with early and late cb_last, the per-bank
// write queues into the double-buffered code-block memory, buffer ownership
// and the block token. A sample is converted, counted and paired at the edge
// that takes it; its word leaves in the next write slot of its bank.

module arbor_t1enc_load (
    clk,
    rst_n,
    cb_valid,
    cb_data,
    cb_last,
    cb_ready,
    regs_desc_valid,
    regs_desc_width,
    regs_desc_height,
    regs_desc_orient,
    regs_desc_style,
    regs_desc_fmt,
    ld_desc_pop,
    ld_active,
    ld_short_err,
    ld_long_err,
    ld_range_err,
    ctx_slot,
    ld_cbm_ce,
    ld_cbm_addr,
    ld_cbm_wdata,
    ld_blk_valid,
    ctx_blk_ready,
    ld_blk_buf,
    ld_blk_width,
    ld_blk_height,
    ld_blk_orient,
    ld_blk_style,
    ld_blk_fmt,
    ld_blk_seq,
    ld_blk_planes,
    ld_blk_discard,
    ld_blk_cause,
    ctx_buf_release,
    ctx_buf_release_id
);
  parameter MAG_W = 17;
  `include "arbor_t1enc_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire cb_valid;
  input wire [SMP_W-1:0] cb_data;
  input wire cb_last;
  output reg cb_ready;
  input wire regs_desc_valid;
  input wire [SIDE_W-1:0] regs_desc_width;
  input wire [SIDE_W-1:0] regs_desc_height;
  input wire [ORIENT_W-1:0] regs_desc_orient;
  input wire [STYLE_W-1:0] regs_desc_style;
  input wire regs_desc_fmt;
  output reg ld_desc_pop;
  output reg ld_active;
  output reg ld_short_err;
  output reg ld_long_err;
  output reg ld_range_err;
  input wire ctx_slot;
  output reg [CBM_BANKS-1:0] ld_cbm_ce;
  output reg [CBM_BANKS*CBM_ADDR_W-1:0] ld_cbm_addr;
  output reg [CBM_BANKS*CBM_DATA_W-1:0] ld_cbm_wdata;
  output reg ld_blk_valid;
  input wire ctx_blk_ready;
  output reg ld_blk_buf;
  output reg [SIDE_W-1:0] ld_blk_width;
  output reg [SIDE_W-1:0] ld_blk_height;
  output reg [ORIENT_W-1:0] ld_blk_orient;
  output reg [STYLE_W-1:0] ld_blk_style;
  output reg ld_blk_fmt;
  output reg [SEQ_W-1:0] ld_blk_seq;
  output reg [PLANE_W-1:0] ld_blk_planes;
  output reg ld_blk_discard;
  output reg [CAUSE_W-1:0] ld_blk_cause;
  input wire ctx_buf_release;
  input wire ctx_buf_release_id;

  // Front states. WAIT: the block has ended but the token register is still
  // taken. DROP: after a LONG error, samples are taken and dropped through the
  // next cb_last; no block is held.
  localparam integer FSM_W = 2;
  localparam [FSM_W-1:0] LDS_IDLE = 2'd0;
  localparam [FSM_W-1:0] LDS_LOAD = 2'd1;
  localparam [FSM_W-1:0] LDS_WAIT = 2'd2;
  localparam [FSM_W-1:0] LDS_DROP = 2'd3;

  // Write queue entry: word address below the unused top bit, then the word.
  localparam integer WQ_ADDR_W = CBM_ADDR_W - 1;
  localparam integer WQE_W = WQ_ADDR_W + CBM_DATA_W;
  localparam integer WQ_CNT_W = 2;
  localparam [WQ_CNT_W-1:0] WQ_NONE = 2'd0;
  localparam [WQ_CNT_W-1:0] WQ_ONE = 2'd1;
  localparam [WQ_CNT_W-1:0] WQ_TWO = 2'd2;

  localparam [COL_W-1:0] COL_START = {COL_W{1'b0}};
  localparam [ROW_W-1:0] ROW_START = {ROW_W{1'b0}};
  localparam [COL_W-1:0] SIDE_MINUS_TWO = 2;
  localparam [SIDE_W-1:0] SIDE_SINGLE = 1;
  localparam [MAG_W-1:0] MAG_ZERO = {MAG_W{1'b0}};
  localparam [SMP_W-1:0] SMP_ZERO = {SMP_W{1'b0}};
  // The one two's complement code whose magnitude has no MAG_W-bit form.
  localparam [SMP_W-1:0] TWOS_MOST_NEGATIVE = {1'b1, MAG_ZERO};
  localparam [CAUSE_W-1:0] CAUSE_NONE = {CAUSE_W{1'b0}};
  localparam [SEQ_W-1:0] SEQ_ONE = 1;
  localparam [PLANE_W-1:0] PLANES_NONE = {PLANE_W{1'b0}};

  // Bit length of the OR of magnitudes: the number of bit-planes.
  function [PLANE_W-1:0] bit_length;
    input [MAG_W-1:0] value;
    integer plane_idx;
    begin
      bit_length = PLANES_NONE;
      for (plane_idx = 0; plane_idx < MAG_W; plane_idx = plane_idx + 1) begin
        if (value[plane_idx]) begin
          bit_length = plane_idx[PLANE_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Block being loaded (the front)
  // ---------------------------------------------------------------------------
  reg [FSM_W-1:0] ld_state_q;
  reg [FSM_W-1:0] ld_state_d;
  reg ld_buf_q;
  reg [SIDE_W-1:0] ld_width_q;
  reg [SIDE_W-1:0] ld_height_q;
  reg [ORIENT_W-1:0] ld_orient_q;
  reg [STYLE_W-1:0] ld_style_q;
  reg ld_fmt_q;
  reg [SEQ_W-1:0] ld_seq_q;
  reg [SEQ_W-1:0] ld_seq_next_q;  // sequence number of the next pop
  reg [CAUSE_W-1:0] ld_cause_q;
  reg ld_drop_after_q;  // WAIT entered on a LONG error: DROP follows
  reg [MAG_W-1:0] ld_or_q;
  reg [1:0] ld_busy_q;  // buffer b holds a block (loading, waiting or coding)

  // Raster position of the next sample. The end-of-row and end-of-column
  // flags are prepared one sample ahead against W - 2 and H - 2, so the
  // compare never follows the counter increment in one cycle.
  reg [COL_W-1:0] ld_col_q;
  reg [ROW_W-1:0] ld_row_q;
  reg ld_col_last_q;
  reg ld_row_last_q;
  reg [COL_W-1:0] ld_wm2_q;
  reg [ROW_W-1:0] ld_hm2_q;
  reg ld_w_one_q;

  // Token register
  reg ld_tok_drain_q;  // the token waits for its block's writes
  reg [MAG_W-1:0] ld_tok_or_q;

  wire ld_fire = cb_valid & cb_ready;
  wire ld_take = ld_fire & (ld_state_q == LDS_LOAD);
  wire ld_final = ld_col_last_q & ld_row_last_q;
  wire ld_short = cb_last & ~ld_final;
  wire ld_long = ld_final & ~cb_last;
  wire ld_end = ld_take & (ld_final | cb_last);

  // ---------------------------------------------------------------------------
  // Format conversion and range check on the sample being taken
  // ---------------------------------------------------------------------------
  wire ld_in_sign = cb_data[MAG_W];
  wire [MAG_W-1:0] ld_in_low = cb_data[MAG_W-1:0];
  wire ld_twos = (ld_fmt_q == FMT_TWOS);
  // abs(v) of a negative two's complement value: the one adder of this stage.
  wire [MAG_W-1:0] ld_in_mag = (ld_twos & ld_in_sign) ? (~ld_in_low + 1'b1) : ld_in_low;
  wire [SMP_W-1:0] ld_in_smp = {ld_in_sign, ld_in_mag};
  wire ld_in_range_err = ld_twos & (cb_data == TWOS_MOST_NEGATIVE);

  wire [CAUSE_W-1:0] ld_take_cause = {ld_in_range_err, ld_long, ld_short};
  wire [MAG_W-1:0] ld_or_d = ld_take ? (ld_or_q | ld_in_mag) : ld_or_q;

  // ---------------------------------------------------------------------------
  // Token register room, buffer choice, front FSM
  // ---------------------------------------------------------------------------
  wire ld_tok_taken = ld_blk_valid & ctx_blk_ready;
  wire ld_tok_room = (~ld_blk_valid & ~ld_tok_drain_q) | ld_tok_taken;
  wire [1:0] ld_release_mask = {
    ctx_buf_release & ctx_buf_release_id, ctx_buf_release & ~ctx_buf_release_id
  };
  wire [1:0] ld_buf_free = ~ld_busy_q | ld_release_mask;
  wire ld_pop_now = (ld_state_q == LDS_IDLE) & regs_desc_valid & ~ld_desc_pop & (|ld_buf_free);
  wire ld_pop_buf = ~ld_buf_free[0];  // buffer 0 when both are free
  // The block's end moves it to the token register: at its last sample, or
  // later from WAIT.
  wire ld_handoff = (ld_end | (ld_state_q == LDS_WAIT)) & ld_tok_room;
  wire [CAUSE_W-1:0] ld_hand_cause = (ld_state_q == LDS_WAIT) ? ld_cause_q
                                                               : (ld_cause_q | ld_take_cause);

  always @(*) begin
    ld_state_d = ld_state_q;
    case (ld_state_q)
      LDS_IDLE: begin
        if (ld_pop_now) begin
          ld_state_d = LDS_LOAD;
        end
      end
      LDS_LOAD: begin
        if (ld_end) begin
          if (!ld_tok_room) begin
            ld_state_d = LDS_WAIT;
          end else if (ld_long) begin
            ld_state_d = LDS_DROP;
          end else begin
            ld_state_d = LDS_IDLE;
          end
        end
      end
      LDS_WAIT: begin
        if (ld_tok_room) begin
          ld_state_d = ld_drop_after_q ? LDS_DROP : LDS_IDLE;
        end
      end
      default: begin  // LDS_DROP
        if (ld_fire && cb_last) begin
          ld_state_d = LDS_IDLE;
        end
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_state_q <= LDS_IDLE;
      cb_ready <= 1'b0;
      ld_desc_pop <= 1'b0;
    end else begin
      ld_state_q <= ld_state_d;
      cb_ready <= (ld_state_d == LDS_LOAD) | (ld_state_d == LDS_DROP);
      ld_desc_pop <= ld_pop_now;
    end
  end

  // Error pulses, registered from the sample that shows the error.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      {ld_range_err, ld_long_err, ld_short_err} <= CAUSE_NONE;
    end else begin
      {ld_range_err, ld_long_err, ld_short_err} <= {CAUSE_W{ld_take}} & ld_take_cause;
    end
  end

  // Descriptor of the block being loaded, its sequence number and causes.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_buf_q <= 1'b0;
      ld_width_q <= SIDE_SINGLE;
      ld_height_q <= SIDE_SINGLE;
      ld_orient_q <= ORIENT_LL;
      ld_style_q <= {STYLE_W{1'b0}};
      ld_fmt_q <= FMT_SIGN_MAG;
      ld_seq_q <= {SEQ_W{1'b0}};
      ld_seq_next_q <= {SEQ_W{1'b0}};
      ld_cause_q <= CAUSE_NONE;
      ld_drop_after_q <= 1'b0;
      ld_or_q <= MAG_ZERO;
    end else begin
      if (ld_pop_now) begin
        ld_buf_q <= ld_pop_buf;
        ld_width_q <= regs_desc_width;
        ld_height_q <= regs_desc_height;
        ld_orient_q <= regs_desc_orient;
        ld_style_q <= regs_desc_style;
        ld_fmt_q <= regs_desc_fmt;
        ld_seq_q <= ld_seq_next_q;
        ld_seq_next_q <= ld_seq_next_q + SEQ_ONE;
        ld_cause_q <= CAUSE_NONE;
        ld_or_q <= MAG_ZERO;
      end else begin
        if (ld_take) begin
          ld_cause_q <= ld_cause_q | ld_take_cause;
          ld_drop_after_q <= ld_long;
        end
        ld_or_q <= ld_or_d;
      end
    end
  end

  // Raster counter.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_col_q <= COL_START;
      ld_row_q <= ROW_START;
      ld_col_last_q <= 1'b1;
      ld_row_last_q <= 1'b1;
      ld_wm2_q <= COL_START;
      ld_hm2_q <= ROW_START;
      ld_w_one_q <= 1'b1;
    end else if (ld_pop_now) begin
      // W - 2 and H - 2 wrap for a side of 1; they are then never compared.
      ld_col_q <= COL_START;
      ld_row_q <= ROW_START;
      ld_col_last_q <= (regs_desc_width == SIDE_SINGLE);
      ld_row_last_q <= (regs_desc_height == SIDE_SINGLE);
      ld_wm2_q <= regs_desc_width[COL_W-1:0] - SIDE_MINUS_TWO;
      ld_hm2_q <= regs_desc_height[ROW_W-1:0] - SIDE_MINUS_TWO;
      ld_w_one_q <= (regs_desc_width == SIDE_SINGLE);
    end else if (ld_take && !ld_end) begin
      if (ld_col_last_q) begin
        ld_col_q <= COL_START;
        ld_col_last_q <= ld_w_one_q;
        ld_row_q <= ld_row_q + 1'b1;
        ld_row_last_q <= (ld_row_q == ld_hm2_q);
      end else begin
        ld_col_q <= ld_col_q + 1'b1;
        ld_col_last_q <= (ld_col_q == ld_wm2_q);
      end
    end
  end

  // Buffers: taken at the pop; freed by the modeller after its last read (or
  // at once for a zero-plane block), and by this unit when a discarded
  // block's token is offered.
  wire ld_tok_drained;
  wire ld_tok_offer = ld_tok_drain_q & ld_tok_drained;
  wire [1:0] ld_discard_free = {2{ld_tok_offer & ld_blk_discard}} & {ld_blk_buf, ~ld_blk_buf};
  wire [1:0] ld_pop_mask = {2{ld_pop_now}} & {ld_pop_buf, ~ld_pop_buf};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_busy_q <= 2'b00;
    end else begin
      ld_busy_q <= (ld_busy_q & ~ld_release_mask & ~ld_discard_free) | ld_pop_mask;
    end
  end

  // ---------------------------------------------------------------------------
  // Word pairing: the even column waits for its odd neighbour; at the end of
  // a row of odd width the word closes with a zero odd half
  // ---------------------------------------------------------------------------
  reg [SMP_W-1:0] ld_even_q;
  always @(posedge clk) begin
    if (ld_take && !ld_col_q[0]) begin
      ld_even_q <= ld_in_smp;
    end
  end

  wire ld_word_valid = ld_take & (ld_col_q[0] | ld_col_last_q);
  wire [CBM_DATA_W-1:0] ld_word_data = ld_col_q[0] ? {ld_in_smp, ld_even_q} : {SMP_ZERO, ld_in_smp};
  wire [WQ_ADDR_W-1:0] ld_word_addr = {ld_buf_q, ld_row_q[ROW_W-1:2], ld_col_q[COL_W-1:1]};
  wire [1:0] ld_word_bank = ld_row_q[1:0];
  wire [WQE_W-1:0] ld_word_entry = {ld_word_addr, ld_word_data};
  // The next cycle is a write slot: each bank's port is loaded at this edge.
  wire ld_port_load = (ctx_slot == SLOT_READ);

  // ---------------------------------------------------------------------------
  // Per-bank write queues (LD_WQ_DEPTH entries) and port flops; an empty
  // queue passes the word straight to the port
  // ---------------------------------------------------------------------------
  wire [CBM_BANKS-1:0] ld_wq_holds_tok_buf;
  // Overflow is impossible at one sample per clock (see the specification);
  // only the bound checker reads these, to show it in simulation.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CBM_BANKS-1:0] ld_wq_push;
  wire [CBM_BANKS*WQ_CNT_W-1:0] ld_wq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar bank;
  generate
    for (bank = 0; bank < CBM_BANKS; bank = bank + 1) begin : g_bank
      localparam [1:0] BANK_ID = bank;
      reg [WQ_CNT_W-1:0] ld_wq_cnt_q;
      reg [WQE_W-1:0] ld_wq_head_q;
      reg [WQE_W-1:0] ld_wq_tail_q;

      wire ld_push = ld_word_valid & (ld_word_bank == BANK_ID);
      wire ld_pop = ld_port_load & (ld_wq_cnt_q != WQ_NONE);
      wire ld_bypass = ld_port_load & (ld_wq_cnt_q == WQ_NONE) & ld_push;
      wire ld_enq = ld_push & ~ld_bypass;
      wire [WQE_W-1:0] ld_port_entry = ld_pop ? ld_wq_head_q : ld_word_entry;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ld_wq_cnt_q <= WQ_NONE;
        end else if (ld_enq && !ld_pop) begin
          ld_wq_cnt_q <= ld_wq_cnt_q + WQ_ONE;
        end else if (ld_pop && !ld_enq) begin
          ld_wq_cnt_q <= ld_wq_cnt_q - WQ_ONE;
        end
      end

      // Head and tail of the two-entry queue: datapath, valid by the count.
      always @(posedge clk) begin
        if (ld_pop) begin
          ld_wq_head_q <= ld_enq && (ld_wq_cnt_q == WQ_ONE) ? ld_word_entry : ld_wq_tail_q;
        end else if (ld_enq && (ld_wq_cnt_q == WQ_NONE)) begin
          ld_wq_head_q <= ld_word_entry;
        end
        if (ld_enq && (ld_wq_cnt_q == (ld_pop ? WQ_TWO : WQ_ONE))) begin
          ld_wq_tail_q <= ld_word_entry;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ld_cbm_ce[bank] <= 1'b0;
        end else begin
          ld_cbm_ce[bank] <= ld_pop | ld_bypass;
        end
      end

      always @(posedge clk) begin
        if (ld_pop || ld_bypass) begin
          ld_cbm_addr[bank*CBM_ADDR_W+:CBM_ADDR_W]  <= {1'b0, ld_port_entry[CBM_DATA_W+:WQ_ADDR_W]};
          ld_cbm_wdata[bank*CBM_DATA_W+:CBM_DATA_W] <= ld_port_entry[0+:CBM_DATA_W];
        end
      end

      // Words of the token's buffer still queued (the port's word is written
      // at the edge that ends this cycle, so it does not count).
      wire ld_head_tok = (ld_wq_cnt_q != WQ_NONE) & (ld_wq_head_q[WQE_W-1] == ld_blk_buf);
      wire ld_tail_tok = (ld_wq_cnt_q == WQ_TWO) & (ld_wq_tail_q[WQE_W-1] == ld_blk_buf);
      assign ld_wq_holds_tok_buf[bank] = ld_head_tok | ld_tail_tok;
      assign ld_wq_push[bank] = ld_push;
      assign ld_wq_count[bank*WQ_CNT_W+:WQ_CNT_W] = ld_wq_cnt_q;
    end
  endgenerate

  // The front is already on the next block (another buffer) while the token
  // drains, so only words tagged with the token's buffer are waited for.
  assign ld_tok_drained = ~|ld_wq_holds_tok_buf;

  // ---------------------------------------------------------------------------
  // Block token
  // ---------------------------------------------------------------------------
  wire [PLANE_W-1:0] ld_tok_planes = bit_length(ld_tok_or_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_blk_valid <= 1'b0;
      ld_tok_drain_q <= 1'b0;
      ld_blk_buf <= 1'b0;
      ld_blk_width <= SIDE_SINGLE;
      ld_blk_height <= SIDE_SINGLE;
      ld_blk_orient <= ORIENT_LL;
      ld_blk_style <= {STYLE_W{1'b0}};
      ld_blk_fmt <= FMT_SIGN_MAG;
      ld_blk_seq <= {SEQ_W{1'b0}};
      ld_blk_planes <= PLANES_NONE;
      ld_blk_discard <= 1'b0;
      ld_blk_cause <= CAUSE_NONE;
      ld_tok_or_q <= MAG_ZERO;
    end else begin
      if (ld_handoff) begin
        ld_blk_valid <= 1'b0;
        ld_tok_drain_q <= 1'b1;
        ld_blk_buf <= ld_buf_q;
        ld_blk_width <= ld_width_q;
        ld_blk_height <= ld_height_q;
        ld_blk_orient <= ld_orient_q;
        ld_blk_style <= ld_style_q;
        ld_blk_fmt <= ld_fmt_q;
        ld_blk_seq <= ld_seq_q;
        ld_blk_discard <= |ld_hand_cause;
        ld_blk_cause <= ld_hand_cause;
        ld_tok_or_q <= ld_or_d;
      end else if (ld_tok_offer) begin
        ld_blk_valid   <= 1'b1;
        ld_tok_drain_q <= 1'b0;
      end else if (ld_tok_taken) begin
        ld_blk_valid <= 1'b0;
      end
      // Planes of the draining token; a discarded block reports none.
      if (ld_tok_drain_q) begin
        ld_blk_planes <= ld_blk_discard ? PLANES_NONE : ld_tok_planes;
      end
    end
  end

  // STATUS.LOAD: from the pop to the token being taken.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_active <= 1'b0;
    end else begin
      ld_active <= (ld_state_d == LDS_LOAD) | (ld_state_d == LDS_WAIT) | ld_handoff
          | ld_tok_drain_q | (ld_blk_valid & ~ld_tok_taken);
    end
  end

endmodule
