// arbor_t1enc shared definitions: widths, register map, contexts, codes.
// Included inside every module body after MAG_W is declared; the localparams
// and functions are module-scoped, so there is no include guard.

// Every unit includes all definitions and uses only some of them.
/* verilator lint_off UNUSEDPARAM */

// ---------------------------------------------------------------------------
// Derived widths (the specification, section Parameters)
// ---------------------------------------------------------------------------
localparam integer SMP_W = MAG_W + 1;  // stored sample: {sign, magnitude}
localparam integer CB_SIDE_MAX = 64;  // largest code-block width or height
localparam integer SIDE_W = 7;  // width and height fields, 1 to 64
localparam integer COL_W = 6;  // column inside a block, 0 to 63
localparam integer ROW_W = 6;  // row inside a block, 0 to 63
localparam integer STRIPE_W = 4;  // stripe index, 0 to 15
localparam integer PAIR_W = 5;  // column-pair index, 0 to 31
localparam integer SAMPLE_CNT_W = 13;  // samples in a block, 0 to 4096
localparam integer PLANE_W = 5;  // bit-plane index or count, 0 to MAG_W
localparam integer PASS_MAX = 3 * MAG_W - 2;  // passes of a block with MAG_W planes
localparam integer PASS_W = 6;  // pass index or count, 0 to PASS_MAX
localparam integer LEN_W = 20;  // codeword length in bytes
localparam integer SEQ_W = 8;  // block sequence number
localparam integer CAUSE_W = 3;  // discard cause mask
localparam integer STYLE_W = 6;  // code-block style flags
localparam integer ORIENT_W = 2;
localparam integer PTYPE_W = 2;  // pass type
localparam integer QUEUE_DEPTH = 4;  // descriptor queue entries
localparam integer QCOUNT_W = 3;  // 0 to QUEUE_DEPTH

// ---------------------------------------------------------------------------
// Code-block memory: four single-port banks, bank j holds rows 4s + j; one
// word is two horizontally adjacent samples, the even column in the low half
// ---------------------------------------------------------------------------
localparam integer CBM_BANKS = 4;
localparam integer CBM_ADDR_W = 11;  // wrapper shape; bit 10 is always 0
localparam integer CBM_DATA_W = 2 * SMP_W;
localparam integer CBM_BUF_BIT = 9;  // address {0, buf, stripe[3:0], pair[4:0]}
localparam integer CBM_STRIPE_LSB = 5;
localparam integer CBM_PAIR_LSB = 0;

// ---------------------------------------------------------------------------
// State memory: two single-port banks, bank s[0] holds stripe s; one word is
// the state of a column pair, the even column in bits [15:0]
// ---------------------------------------------------------------------------
localparam integer STM_BANKS = 2;
localparam integer STM_ADDR_W = 11;  // wrapper shape; bits 10:8 are always 0
localparam integer STM_DATA_W = 32;
localparam integer STM_STRIPE_LSB = 5;  // address {000, stripe[3:1], pair[4:0]}
localparam integer STM_COL_W = 16;  // one column inside a word
localparam integer STM_SIG_LSB = 0;  // significance, rows 0..3
localparam integer STM_VIS_LSB = 4;  // coded in this plane's SPP, rows 0..3
localparam integer STM_REF_LSB = 8;  // refined at least once, rows 0..3
localparam integer STM_SGN_LSB = 12;  // sign (1 = negative), rows 0..3

// Memory-port slots: a free-running toggle in the context modeller
localparam SLOT_READ = 1'b0;  // modeller reads code-block and state banks
localparam SLOT_WRITE = 1'b1;  // load writes code-block banks, modeller writes state

// ---------------------------------------------------------------------------
// Pipeline and flow-control constants (upper bounds the tests measure)
// ---------------------------------------------------------------------------
localparam integer PASS_OVH = 8;  // cycles per pass beyond one per column or decision
localparam integer BLOCK_OVH = 16;  // cycles per block beyond its passes
localparam integer MQ_TERM_CYC = 4;  // cycles the MQ coder spends on a termination
localparam integer MQ_LAT = 4;  // item taken to its first byte offered to out
localparam integer LD_GAP = 4;  // last sample of a block to first of the next
localparam integer LD_DRAIN = 4;  // last sample to the block token
localparam integer LD_WQ_DEPTH = 2;  // write queue per code-block bank
localparam integer COL_ITEMS_MAX = 10;  // items of one stripe column in one pass
localparam integer MQ_EXTRA_OPEN = 5;  // truncation allowance of an open MQ segment

// ---------------------------------------------------------------------------
// Orientation (subband) codes, as arbor-dwt's coef_band
// ---------------------------------------------------------------------------
localparam [ORIENT_W-1:0] ORIENT_LL = 2'd0;
localparam [ORIENT_W-1:0] ORIENT_HL = 2'd1;
localparam [ORIENT_W-1:0] ORIENT_LH = 2'd2;
localparam [ORIENT_W-1:0] ORIENT_HH = 2'd3;

// Code-block style bits, in the order of the COD marker's code-block style
localparam integer STYLE_BYPASS_BIT = 0;  // selective arithmetic coding bypass
localparam integer STYLE_RESET_BIT = 1;  // reset context probabilities each pass
localparam integer STYLE_TERMALL_BIT = 2;  // termination on each coding pass
localparam integer STYLE_VCAUSAL_BIT = 3;  // vertically causal context
localparam integer STYLE_PTERM_BIT = 4;  // predictable termination: not built
localparam integer STYLE_SEGMARK_BIT = 5;  // segmentation symbols
localparam integer BYPASS_FIRST_RAW_PASS = 10;  // first raw pass index

// Input format
localparam FMT_SIGN_MAG = 1'b0;
localparam FMT_TWOS = 1'b1;

// Pass types
localparam [PTYPE_W-1:0] PASS_CUP = 2'd0;
localparam [PTYPE_W-1:0] PASS_SPP = 2'd1;
localparam [PTYPE_W-1:0] PASS_MRP = 2'd2;

// Discard causes (marker record and load events)
localparam integer CAUSE_SHORT_BIT = 0;
localparam integer CAUSE_LONG_BIT = 1;
localparam integer CAUSE_RANGE_BIT = 2;

// ---------------------------------------------------------------------------
// Contexts (JPEG 2000 Part 1, annex D) and their initial MQ states
// ---------------------------------------------------------------------------
localparam integer CX_W = 5;
localparam integer CX_COUNT = 19;
localparam [CX_W-1:0] CX_ZC_FIRST = 5'd0;  // zero coding 0 to 8
localparam [CX_W-1:0] CX_ZC_LAST = 5'd8;
localparam [CX_W-1:0] CX_SC_FIRST = 5'd9;  // sign coding 9 to 13
localparam [CX_W-1:0] CX_SC_LAST = 5'd13;
localparam [CX_W-1:0] CX_MR_FIRST_NONE = 5'd14;  // first refinement, no neighbour
localparam [CX_W-1:0] CX_MR_FIRST_SOME = 5'd15;  // first refinement, a neighbour
localparam [CX_W-1:0] CX_MR_LATER = 5'd16;  // later refinements
localparam [CX_W-1:0] CX_RL = 5'd17;  // cleanup run length
localparam [CX_W-1:0] CX_UNI = 5'd18;  // uniform
localparam integer QE_IDX_W = 6;
localparam integer QE_W = 16;
localparam integer QE_STATES = 47;
localparam [QE_IDX_W-1:0] INIT_IDX_ZC0 = 6'd4;
localparam [QE_IDX_W-1:0] INIT_IDX_RL = 6'd3;
localparam [QE_IDX_W-1:0] INIT_IDX_UNI = 6'd46;
localparam [QE_IDX_W-1:0] INIT_IDX_OTHER = 6'd0;
localparam INIT_MPS = 1'b0;

// MQ coder registers
localparam integer MQ_A_W = 16;
localparam integer MQ_C_W = 28;
localparam integer MQ_CT_W = 4;
localparam [MQ_A_W-1:0] MQ_A_INIT = 16'h8000;
localparam [MQ_CT_W-1:0] MQ_CT_INIT = 4'd12;

// ---------------------------------------------------------------------------
// Item stream, context modeller to MQ coder
// ---------------------------------------------------------------------------
localparam integer OP_W = 3;
localparam [OP_W-1:0] OP_MQ = 3'd0;  // code bit in context cx
localparam [OP_W-1:0] OP_RAW = 3'd1;  // raw bit (bypass)
localparam [OP_W-1:0] OP_MQ_TERM = 3'd2;  // terminate the MQ segment
localparam [OP_W-1:0] OP_RAW_TERM = 3'd3;  // terminate the raw segment
localparam [OP_W-1:0] OP_PASS_END = 3'd4;  // end of a pass, info below
localparam [OP_W-1:0] OP_BLOCK_START = 3'd5;  // new block, info below
localparam [OP_W-1:0] OP_BLOCK_END = 3'd6;  // end of a block, info below
localparam integer INFO_W = 32;
// OP_PASS_END info (also the out unit's KIND_PASS info)
localparam integer PINFO_PTYPE_LSB = 0;  // [1:0]
localparam integer PINFO_RAW_BIT = 2;
localparam integer PINFO_TERM_BIT = 3;
localparam integer PINFO_RESET_BIT = 4;
localparam integer PINFO_EXTRA_LSB = 8;  // [10:8], set by the MQ coder
localparam integer PINFO_EXTRA_W = 3;
// OP_BLOCK_START info
localparam integer SINFO_ORIENT_LSB = 0;  // [1:0]
localparam integer SINFO_STYLE_LSB = 2;  // [7:2]
localparam integer SINFO_FMT_BIT = 8;
// OP_BLOCK_END info
localparam integer EINFO_SEQ_LSB = 0;  // [7:0]
localparam integer EINFO_PLANES_LSB = 8;  // [15:8]
localparam integer EINFO_PASSES_LSB = 16;  // [23:16]
localparam integer EINFO_CAUSE_LSB = 24;  // [26:24]
localparam integer EINFO_MARKER_BIT = 27;

// Byte stream, MQ coder to out
localparam integer KIND_W = 2;
localparam [KIND_W-1:0] KIND_BYTE = 2'd0;
localparam [KIND_W-1:0] KIND_PASS = 2'd1;
localparam [KIND_W-1:0] KIND_BLOCK_START = 2'd2;
localparam [KIND_W-1:0] KIND_BLOCK_END = 2'd3;

// ---------------------------------------------------------------------------
// Output words and records
// ---------------------------------------------------------------------------
localparam integer CW_W = 32;
localparam integer CW_BYTES_W = 3;
localparam [3:0] REC_TYPE_BLOCK = 4'd1;
localparam [3:0] REC_TYPE_MARKER = 4'd2;
// Record word 0
localparam integer REC0_SEQ_LSB = 0;  // [7:0]
localparam integer REC0_PLANES_LSB = 8;  // [15:8]
localparam integer REC0_PASSES_LSB = 16;  // [23:16]
localparam integer REC0_CAUSE_LSB = 24;  // [26:24]
localparam integer REC0_TYPE_LSB = 28;  // [31:28]
// Record word 1
localparam integer REC1_LEN_LSB = 0;  // [19:0]
localparam integer REC1_ORIENT_LSB = 20;  // [21:20]
localparam integer REC1_STYLE_LSB = 22;  // [27:22]
localparam integer REC1_FMT_BIT = 28;
// Pass words, last pass first
localparam integer RECP_LEN_LSB = 0;  // [19:0]
localparam integer RECP_INDEX_LSB = 20;  // [25:20]
localparam integer RECP_PTYPE_LSB = 26;  // [27:26]
localparam integer RECP_RAW_BIT = 28;
localparam integer RECP_TERM_BIT = 29;

// ---------------------------------------------------------------------------
// APB register map (byte offsets)
// ---------------------------------------------------------------------------
localparam integer APB_ADDR_W = 8;
localparam integer APB_DATA_W = 32;
localparam [APB_ADDR_W-1:0] REG_ID = 8'h00;
localparam [APB_ADDR_W-1:0] REG_PARAM = 8'h04;
localparam [APB_ADDR_W-1:0] REG_VERSION = 8'h08;
localparam [APB_ADDR_W-1:0] REG_DESC = 8'h0C;
localparam [APB_ADDR_W-1:0] REG_STATUS = 8'h10;
localparam [APB_ADDR_W-1:0] REG_STICKY = 8'h14;
localparam [APB_ADDR_W-1:0] REG_IRQ_EN = 8'h18;
localparam [APB_ADDR_W-1:0] REG_BLOCK_CNT = 8'h1C;
localparam [APB_ADDR_W-1:0] REG_ERROR_CNT = 8'h20;

localparam [31:0] ID_VALUE = 32'h4154_3145;  // "AT1E"
localparam [7:0] VERSION_MAJOR = 8'd1;
localparam [7:0] VERSION_MINOR = 8'd0;
localparam integer VERSION_MINOR_LSB = 0;
localparam integer VERSION_MAJOR_LSB = 8;
// PARAM fields
localparam integer PARAM_MAG_W_LSB = 0;  // [4:0]
localparam integer PARAM_QDEPTH_LSB = 8;  // [11:8]
localparam integer PARAM_SIDE_LSB = 16;  // [22:16]
localparam integer PARAM_PASS_MAX_LSB = 24;  // [29:24]
// DESC fields
localparam integer DESC_WIDTH_LSB = 0;  // [6:0]
localparam integer DESC_HEIGHT_LSB = 8;  // [14:8]
localparam integer DESC_ORIENT_LSB = 16;  // [17:16]
localparam integer DESC_STYLE_LSB = 18;  // [23:18]
localparam integer DESC_FMT_BIT = 24;
localparam [APB_DATA_W-1:0] DESC_RESERVED_MASK = 32'hFE00_8080;
// STATUS fields
localparam integer STATUS_BUSY_BIT = 0;
localparam integer STATUS_LOAD_BIT = 1;
localparam integer STATUS_CODE_BIT = 2;
localparam integer STATUS_QFULL_BIT = 3;
localparam integer STATUS_QCOUNT_LSB = 4;  // [6:4]
localparam integer STATUS_PLANE_LSB = 8;  // [12:8]
localparam integer STATUS_PASS_LSB = 16;  // [17:16]
// STICKY and IRQ_EN bits
localparam integer STICKY_W = 7;
localparam integer STICKY_BLOCK_DONE = 0;
localparam integer STICKY_MARKER_DONE = 1;
localparam integer STICKY_SHORT_ERR = 2;
localparam integer STICKY_LONG_ERR = 3;
localparam integer STICKY_RANGE_ERR = 4;
localparam integer STICKY_DESC_ERR = 5;
localparam integer STICKY_QFULL_ERR = 6;
/* verilator lint_on UNUSEDPARAM */

// ---------------------------------------------------------------------------
// MQ probability estimation (JPEG 2000 Part 1, annex C, the Qe table)
// ---------------------------------------------------------------------------
function automatic [QE_W-1:0] mq_qe;
  input [QE_IDX_W-1:0] idx;
  begin
    case (idx)
      6'd0: mq_qe = 16'h5601;
      6'd1: mq_qe = 16'h3401;
      6'd2: mq_qe = 16'h1801;
      6'd3: mq_qe = 16'h0AC1;
      6'd4: mq_qe = 16'h0521;
      6'd5: mq_qe = 16'h0221;
      6'd6: mq_qe = 16'h5601;
      6'd7: mq_qe = 16'h5401;
      6'd8: mq_qe = 16'h4801;
      6'd9: mq_qe = 16'h3801;
      6'd10: mq_qe = 16'h3001;
      6'd11: mq_qe = 16'h2401;
      6'd12: mq_qe = 16'h1C01;
      6'd13: mq_qe = 16'h1601;
      6'd14: mq_qe = 16'h5601;
      6'd15: mq_qe = 16'h5401;
      6'd16: mq_qe = 16'h5101;
      6'd17: mq_qe = 16'h4801;
      6'd18: mq_qe = 16'h3801;
      6'd19: mq_qe = 16'h3401;
      6'd20: mq_qe = 16'h3001;
      6'd21: mq_qe = 16'h2801;
      6'd22: mq_qe = 16'h2401;
      6'd23: mq_qe = 16'h2201;
      6'd24: mq_qe = 16'h1C01;
      6'd25: mq_qe = 16'h1801;
      6'd26: mq_qe = 16'h1601;
      6'd27: mq_qe = 16'h1401;
      6'd28: mq_qe = 16'h1201;
      6'd29: mq_qe = 16'h1101;
      6'd30: mq_qe = 16'h0AC1;
      6'd31: mq_qe = 16'h09C1;
      6'd32: mq_qe = 16'h08A1;
      6'd33: mq_qe = 16'h0521;
      6'd34: mq_qe = 16'h0441;
      6'd35: mq_qe = 16'h02A1;
      6'd36: mq_qe = 16'h0221;
      6'd37: mq_qe = 16'h0141;
      6'd38: mq_qe = 16'h0111;
      6'd39: mq_qe = 16'h0085;
      6'd40: mq_qe = 16'h0049;
      6'd41: mq_qe = 16'h0025;
      6'd42: mq_qe = 16'h0015;
      6'd43: mq_qe = 16'h0009;
      6'd44: mq_qe = 16'h0005;
      6'd45: mq_qe = 16'h0001;
      6'd46: mq_qe = 16'h5601;
      default: mq_qe = 16'h5601;
    endcase
  end
endfunction

// Next index after an MPS that renormalises
function automatic [QE_IDX_W-1:0] mq_nmps;
  input [QE_IDX_W-1:0] idx;
  begin
    case (idx)
      6'd5:  mq_nmps = 6'd38;
      6'd13: mq_nmps = 6'd29;
      6'd45: mq_nmps = 6'd45;
      6'd46: mq_nmps = 6'd46;
      default: begin
        if (idx < 6'd46) mq_nmps = idx + 6'd1;
        else mq_nmps = 6'd46;
      end
    endcase
  end
endfunction

// Next index after an LPS
function automatic [QE_IDX_W-1:0] mq_nlps;
  input [QE_IDX_W-1:0] idx;
  begin
    case (idx)
      6'd0:  mq_nlps = 6'd1;
      6'd1:  mq_nlps = 6'd6;
      6'd2:  mq_nlps = 6'd9;
      6'd3:  mq_nlps = 6'd12;
      6'd4:  mq_nlps = 6'd29;
      6'd5:  mq_nlps = 6'd33;
      6'd6:  mq_nlps = 6'd6;
      6'd7:  mq_nlps = 6'd14;
      6'd8:  mq_nlps = 6'd14;
      6'd9:  mq_nlps = 6'd14;
      6'd10: mq_nlps = 6'd17;
      6'd11: mq_nlps = 6'd18;
      6'd12: mq_nlps = 6'd20;
      6'd13: mq_nlps = 6'd21;
      6'd14: mq_nlps = 6'd14;
      6'd15: mq_nlps = 6'd14;
      6'd16: mq_nlps = 6'd15;
      6'd17: mq_nlps = 6'd16;
      6'd18: mq_nlps = 6'd17;
      6'd19: mq_nlps = 6'd18;
      6'd20: mq_nlps = 6'd19;
      6'd21: mq_nlps = 6'd19;
      6'd46: mq_nlps = 6'd46;
      default: begin
        // States 22 to 45 fall back two places
        if (idx <= 6'd45) mq_nlps = idx - 6'd2;
        else mq_nlps = 6'd46;
      end
    endcase
  end
endfunction

// The MPS sense flips on an LPS in these states
function automatic mq_switch;
  input [QE_IDX_W-1:0] idx;
  begin
    mq_switch = (idx == 6'd0) || (idx == 6'd6) || (idx == 6'd14);
  end
endfunction
