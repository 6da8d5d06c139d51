// arbor_t1enc packer and output unit: codeword bytes into 32-bit words (first
// byte in bits [7:0]), the pass table of V_k = N_k + EXTRA_k, and at a block's
// end the partial last word, R0, R1 and the pass words from the last pass
// down with their truncation lengths; the output register and done events.

module arbor_t1enc_out (
    clk,
    rst_n,
    mq_out_valid,
    out_mq_ready,
    mq_out_kind,
    mq_out_byte,
    mq_out_info,
    cw_valid,
    cw_ready,
    cw_data,
    cw_rec,
    cw_bytes,
    cw_last,
    out_active,
    out_block_done,
    out_marker_done
);
  parameter MAG_W = 17;
  `include "arbor_t1enc_defs.vh"

  // Sequencer: taking items, then the record words of a block in order.
  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_STREAM = 3'd0;  // bytes, pass ends, block start
  localparam [STATE_W-1:0] ST_TAIL = 3'd1;  // partial last codeword word
  localparam [STATE_W-1:0] ST_R0 = 3'd2;
  localparam [STATE_W-1:0] ST_R1 = 3'd3;
  localparam [STATE_W-1:0] ST_PASS = 3'd4;  // pass words, last pass first

  // Pass table entry: {terminated, raw, pass type, V}.
  localparam integer PT_W = LEN_W + 4;
  localparam integer PT_V_LSB = 0;
  localparam integer PT_PTYPE_LSB = LEN_W;
  localparam integer PT_RAW_BIT = LEN_W + 2;
  localparam integer PT_TERM_BIT = LEN_W + 3;
  localparam [PASS_W-1:0] PASS_LIMIT = PASS_MAX[PASS_W-1:0];
  // Table index width; every index used is below PASS_MAX.
  localparam integer PT_IDX_W = $clog2(PASS_MAX);
  localparam [PASS_W-1:0] PASS_ZERO = {PASS_W{1'b0}};
  localparam [PASS_W-1:0] PASS_ONE = {{(PASS_W - 1) {1'b0}}, 1'b1};
  localparam [LEN_W-1:0] LEN_ZERO = {LEN_W{1'b0}};
  localparam [LEN_W-1:0] LEN_ONE = {{(LEN_W - 1) {1'b0}}, 1'b1};
  localparam [LEN_W-1:0] LEN_MAX = {LEN_W{1'b1}};

  // Byte packer: three bytes held, the fourth completes a word.
  localparam integer PACK_W = 24;
  localparam integer PACK_CNT_W = 2;
  localparam [PACK_CNT_W-1:0] PACK_EMPTY = 2'd0;
  localparam [PACK_CNT_W-1:0] PACK_THREE = 2'd3;
  localparam [CW_BYTES_W-1:0] CW_BYTES_FULL = 3'd4;
  localparam [CW_BYTES_W-1:0] CW_BYTES_NONE = 3'd0;
  localparam integer REC_TYPE_W = 4;
  localparam integer COUNT8_W = 8;  // planes and passes fields of R0

  input wire clk;
  input wire rst_n;
  input wire mq_out_valid;
  output wire out_mq_ready;
  input wire [KIND_W-1:0] mq_out_kind;
  input wire [7:0] mq_out_byte;
  input wire [INFO_W-1:0] mq_out_info;
  output wire cw_valid;
  input wire cw_ready;
  output wire [CW_W-1:0] cw_data;
  output wire cw_rec;
  output wire [CW_BYTES_W-1:0] cw_bytes;
  output wire cw_last;
  output wire out_active;
  output wire out_block_done;
  output wire out_marker_done;

  // ---------------------------------------------------------------------------
  // Input: registered ready, the item register s0 and one skid register
  // ---------------------------------------------------------------------------
  reg out_mq_ready_q;
  reg out_v_s0;
  reg [KIND_W-1:0] out_kind_s0;
  reg [7:0] out_byte_s0;
  reg [INFO_W-1:0] out_info_s0;
  reg out_skid_v_q;
  reg [KIND_W-1:0] out_skid_kind_q;
  reg [7:0] out_skid_byte_q;
  reg [INFO_W-1:0] out_skid_info_q;

  // Sequencer and block state
  reg [STATE_W-1:0] out_state_q;
  reg [PACK_W-1:0] out_pack_q;
  reg [PACK_CNT_W-1:0] out_pack_cnt_q;
  reg [LEN_W-1:0] out_len_q;  // N: codeword bytes of the block so far
  reg [PASS_W-1:0] out_pass_cnt_q;
  reg [PASS_W-1:0] out_pass_idx_q;  // pass word being sent
  reg [LEN_W-1:0] out_min_q;  // L of the pass word sent last
  reg out_blk_open_q;
  reg [ORIENT_W-1:0] out_orient_q;
  reg [STYLE_W-1:0] out_style_q;
  reg out_fmt_q;
  reg [SEQ_W-1:0] out_seq_q;
  reg [COUNT8_W-1:0] out_planes_q;
  reg [COUNT8_W-1:0] out_passes_q;
  reg [CAUSE_W-1:0] out_cause_q;
  reg out_marker_q;
  reg [PT_W-1:0] out_ptab_q[0:PASS_MAX-1];

  // Output register
  reg out_cw_valid_q;
  reg [CW_W-1:0] out_cw_data_q;
  reg out_cw_rec_q;
  reg [CW_BYTES_W-1:0] out_cw_bytes_q;
  reg out_cw_last_q;
  reg out_cw_marker_q;  // the word belongs to a marker record

  wire out_take = mq_out_valid & out_mq_ready_q;
  // The output register is free, or its word transfers now.
  wire out_load = !out_cw_valid_q | cw_ready;
  wire out_streaming = (out_state_q == ST_STREAM);
  wire out_is_byte = (out_kind_s0 == KIND_BYTE);
  wire out_word_full = out_is_byte & (out_pack_cnt_q == PACK_THREE);
  // An item is consumed in ST_STREAM; the byte that completes a word waits
  // for the output register.
  wire out_consume = out_v_s0 & out_streaming & (!out_word_full | out_load);
  wire out_s0_free = !out_v_s0 | out_consume;
  wire out_skid_v_d = !out_s0_free & (out_skid_v_q | out_take);

  wire out_c_byte = out_consume & out_is_byte;
  wire out_c_pass = out_consume & (out_kind_s0 == KIND_PASS);
  wire out_c_start = out_consume & (out_kind_s0 == KIND_BLOCK_START);
  wire out_c_end = out_consume & (out_kind_s0 == KIND_BLOCK_END);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_mq_ready_q <= 1'b0;
      out_v_s0 <= 1'b0;
      out_kind_s0 <= KIND_BYTE;
      out_skid_v_q <= 1'b0;
      out_skid_kind_q <= KIND_BYTE;
    end else begin
      out_mq_ready_q <= !out_skid_v_d;
      out_skid_v_q   <= out_skid_v_d;
      if (out_s0_free) begin
        out_v_s0 <= out_skid_v_q | out_take;
        out_kind_s0 <= out_skid_v_q ? out_skid_kind_q : mq_out_kind;
      end else if (out_take) begin
        out_skid_kind_q <= mq_out_kind;
      end
    end
  end

  // Item payload, used only under its valid bit.
  always @(posedge clk) begin
    if (out_s0_free) begin
      out_byte_s0 <= out_skid_v_q ? out_skid_byte_q : mq_out_byte;
      out_info_s0 <= out_skid_v_q ? out_skid_info_q : mq_out_info;
    end else if (out_take) begin
      out_skid_byte_q <= mq_out_byte;
      out_skid_info_q <= mq_out_info;
    end
  end

  // ---------------------------------------------------------------------------
  // Pass table: V_k = N_k + EXTRA_k and the pass flags, one entry per pass end
  // ---------------------------------------------------------------------------
  wire [LEN_W-1:0] out_pass_v = out_len_q
      + {{(LEN_W - PINFO_EXTRA_W) {1'b0}}, out_info_s0[PINFO_EXTRA_LSB+:PINFO_EXTRA_W]};
  wire out_ptab_room = (out_pass_cnt_q < PASS_LIMIT);

  always @(posedge clk) begin
    if (out_c_pass && out_ptab_room) begin
      out_ptab_q[out_pass_cnt_q[PT_IDX_W-1:0]] <= {
        out_info_s0[PINFO_TERM_BIT],
        out_info_s0[PINFO_RAW_BIT],
        out_info_s0[PINFO_PTYPE_LSB+:PTYPE_W],
        out_pass_v
      };
    end
  end

  // Truncation length of the pass word on turn: L_k = min(V_k, L_(k+1)),
  // starting from the largest length at the last pass.
  wire [PT_W-1:0] out_ptab_rd = out_ptab_q[out_pass_idx_q[PT_IDX_W-1:0]];
  wire [LEN_W-1:0] out_rd_v = out_ptab_rd[PT_V_LSB+:LEN_W];
  wire [LEN_W-1:0] out_trunc_len = (out_rd_v < out_min_q) ? out_rd_v : out_min_q;

  // ---------------------------------------------------------------------------
  // Words
  // ---------------------------------------------------------------------------
  wire [REC_TYPE_W-1:0] out_rec_type = out_marker_q ? REC_TYPE_MARKER : REC_TYPE_BLOCK;
  reg [CW_W-1:0] out_r0_word;
  reg [CW_W-1:0] out_r1_word;
  reg [CW_W-1:0] out_pass_word;
  always @(*) begin
    out_r0_word = {CW_W{1'b0}};
    out_r0_word[REC0_SEQ_LSB+:SEQ_W] = out_seq_q;
    out_r0_word[REC0_PLANES_LSB+:COUNT8_W] = out_planes_q;
    out_r0_word[REC0_PASSES_LSB+:COUNT8_W] = out_passes_q;
    out_r0_word[REC0_CAUSE_LSB+:CAUSE_W] = out_cause_q;
    out_r0_word[REC0_TYPE_LSB+:REC_TYPE_W] = out_rec_type;
    out_r1_word = {CW_W{1'b0}};
    out_r1_word[REC1_LEN_LSB+:LEN_W] = out_marker_q ? LEN_ZERO : out_len_q;
    out_r1_word[REC1_ORIENT_LSB+:ORIENT_W] = out_orient_q;
    out_r1_word[REC1_STYLE_LSB+:STYLE_W] = out_style_q;
    out_r1_word[REC1_FMT_BIT] = out_fmt_q;
    out_pass_word = {CW_W{1'b0}};
    out_pass_word[RECP_LEN_LSB+:LEN_W] = out_trunc_len;
    out_pass_word[RECP_INDEX_LSB+:PASS_W] = out_pass_idx_q;
    out_pass_word[RECP_PTYPE_LSB+:PTYPE_W] = out_ptab_rd[PT_PTYPE_LSB+:PTYPE_W];
    out_pass_word[RECP_RAW_BIT] = out_ptab_rd[PT_RAW_BIT];
    out_pass_word[RECP_TERM_BIT] = out_ptab_rd[PT_TERM_BIT];
  end

  // The word that enters the output register this cycle, if any.
  reg out_emit;
  reg [CW_W-1:0] out_emit_data;
  reg out_emit_rec;
  reg [CW_BYTES_W-1:0] out_emit_bytes;
  reg out_emit_last;
  always @(*) begin
    out_emit = 1'b0;
    out_emit_data = {out_byte_s0, out_pack_q};
    out_emit_rec = 1'b1;
    out_emit_bytes = CW_BYTES_NONE;
    out_emit_last = 1'b0;
    case (out_state_q)
      ST_STREAM: begin
        out_emit = out_consume & out_word_full;
        out_emit_rec = 1'b0;
        out_emit_bytes = CW_BYTES_FULL;
      end
      ST_TAIL: begin
        // Unused high bytes of the last word are zero.
        out_emit = out_load;
        out_emit_data = {8'h00, out_pack_q};
        out_emit_rec = 1'b0;
        out_emit_bytes = {1'b0, out_pack_cnt_q};
      end
      ST_R0: begin
        out_emit = out_load;
        out_emit_data = out_r0_word;
      end
      ST_R1: begin
        out_emit = out_load;
        out_emit_data = out_r1_word;
        out_emit_last = (out_pass_cnt_q == PASS_ZERO);
      end
      ST_PASS: begin
        out_emit = out_load;
        out_emit_data = out_pass_word;
        out_emit_last = (out_pass_idx_q == PASS_ZERO);
      end
      default: begin
        out_emit = 1'b0;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Sequencer and block state
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_state_q <= ST_STREAM;
      out_pack_q <= {PACK_W{1'b0}};
      out_pack_cnt_q <= PACK_EMPTY;
      out_len_q <= LEN_ZERO;
      out_pass_cnt_q <= PASS_ZERO;
      out_pass_idx_q <= PASS_ZERO;
      out_min_q <= LEN_MAX;
      out_blk_open_q <= 1'b0;
      out_marker_q <= 1'b0;
    end else begin
      case (out_state_q)
        ST_STREAM: begin
          if (out_c_byte) begin
            out_len_q <= out_len_q + LEN_ONE;
            out_pack_cnt_q <= out_pack_cnt_q + 2'd1;
            if (out_word_full) begin
              out_pack_q <= {PACK_W{1'b0}};
            end else begin
              out_pack_q[out_pack_cnt_q*8+:8] <= out_byte_s0;
            end
          end
          if (out_c_pass && out_ptab_room) begin
            out_pass_cnt_q <= out_pass_cnt_q + PASS_ONE;
          end
          if (out_c_start) begin
            out_pack_q <= {PACK_W{1'b0}};
            out_pack_cnt_q <= PACK_EMPTY;
            out_len_q <= LEN_ZERO;
            out_pass_cnt_q <= PASS_ZERO;
            out_blk_open_q <= 1'b1;
          end
          if (out_c_end) begin
            out_blk_open_q <= 1'b0;
            out_marker_q <= out_info_s0[EINFO_MARKER_BIT];
            out_pass_idx_q <= out_pass_cnt_q - PASS_ONE;
            out_min_q <= LEN_MAX;
            out_state_q <= (out_pack_cnt_q != PACK_EMPTY) ? ST_TAIL : ST_R0;
          end
        end
        ST_TAIL: begin
          if (out_load) begin
            out_pack_q <= {PACK_W{1'b0}};
            out_pack_cnt_q <= PACK_EMPTY;
            out_state_q <= ST_R0;
          end
        end
        ST_R0: begin
          if (out_load) begin
            out_state_q <= ST_R1;
          end
        end
        ST_R1: begin
          if (out_load) begin
            out_state_q <= (out_pass_cnt_q == PASS_ZERO) ? ST_STREAM : ST_PASS;
          end
        end
        ST_PASS: begin
          if (out_load) begin
            out_min_q <= out_trunc_len;
            out_pass_idx_q <= out_pass_idx_q - PASS_ONE;
            if (out_pass_idx_q == PASS_ZERO) begin
              out_state_q <= ST_STREAM;
            end
          end
        end
        default: begin
          out_state_q <= ST_STREAM;
        end
      endcase
    end
  end

  // Descriptor and end fields of the block, payload for its record only.
  always @(posedge clk) begin
    if (out_c_start) begin
      out_orient_q <= out_info_s0[SINFO_ORIENT_LSB+:ORIENT_W];
      out_style_q  <= out_info_s0[SINFO_STYLE_LSB+:STYLE_W];
      out_fmt_q    <= out_info_s0[SINFO_FMT_BIT];
    end
    if (out_c_end) begin
      out_seq_q    <= out_info_s0[EINFO_SEQ_LSB+:SEQ_W];
      out_planes_q <= out_info_s0[EINFO_PLANES_LSB+:COUNT8_W];
      out_passes_q <= out_info_s0[EINFO_PASSES_LSB+:COUNT8_W];
      out_cause_q  <= out_info_s0[EINFO_CAUSE_LSB+:CAUSE_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_cw_valid_q  <= 1'b0;
      out_cw_rec_q    <= 1'b0;
      out_cw_bytes_q  <= CW_BYTES_NONE;
      out_cw_last_q   <= 1'b0;
      out_cw_marker_q <= 1'b0;
    end else begin
      out_cw_valid_q <= out_emit | (out_cw_valid_q & !cw_ready);
      if (out_emit) begin
        out_cw_rec_q    <= out_emit_rec;
        out_cw_bytes_q  <= out_emit_bytes;
        out_cw_last_q   <= out_emit_last;
        out_cw_marker_q <= out_marker_q;
      end
    end
  end

  // Word data is payload, only seen with cw_valid.
  always @(posedge clk) begin
    if (out_emit) begin
      out_cw_data_q <= out_emit_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Status and events, registered: a done pulse is high in the cycle after
  // the edge on which the record's final word transferred.
  // ---------------------------------------------------------------------------
  reg  out_active_q;
  reg  out_block_done_q;
  reg  out_marker_done_q;
  wire out_final_xfer = out_cw_valid_q & cw_ready & out_cw_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_active_q <= 1'b0;
      out_block_done_q <= 1'b0;
      out_marker_done_q <= 1'b0;
    end else begin
      out_active_q <= out_blk_open_q | !out_streaming | out_cw_valid_q | out_v_s0 | out_skid_v_q;
      out_block_done_q <= out_final_xfer & !out_cw_marker_q;
      out_marker_done_q <= out_final_xfer & out_cw_marker_q;
    end
  end

  assign out_mq_ready = out_mq_ready_q;
  assign cw_valid = out_cw_valid_q;
  assign cw_data = out_cw_data_q;
  assign cw_rec = out_cw_rec_q;
  assign cw_bytes = out_cw_bytes_q;
  assign cw_last = out_cw_last_q;
  assign out_active = out_active_q;
  assign out_block_done = out_block_done_q;
  assign out_marker_done = out_marker_done_q;

endmodule
