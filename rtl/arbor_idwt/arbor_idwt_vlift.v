// arbor_idwt vertical unit: the level-1 inverse column pass (JPEG 2000 Part 1,
// annex F, VER_SR) done line by line on the rows of the level-1 row pass as
// they come in raster order, with the per-column lifting state in one 1R1W
// register file per lane; the rebuilt rows leave two rows behind, as pixel
// pairs, with the marker and the tile's mode delayed alongside them.

module arbor_idwt_vlift (
    clk,
    rst_n,
    iseq_vl_valid,
    iseq_vl_flush,
    iseq_vl_odd,
    iseq_vl_pair,
    iseq_pix_valid,
    iseq_pix_last,
    iseq_mark,
    iseq_desc_signed,
    iseq_desc_rct,
    iseq_desc_gray,
    ilift_even,
    ilift_odd,
    ilift_sat,
    ivl_rf_ren,
    ivl_rf_raddr,
    vl_rf_rdata,
    ivl_rf_wen,
    ivl_rf_waddr,
    ivl_rf_wdata,
    ivl_rf_wmask,
    ivl_pix_valid,
    ivl_pix_last,
    ivl_even,
    ivl_odd,
    ivl_mark,
    ivl_desc_signed,
    ivl_desc_rct,
    ivl_desc_gray,
    ivl_sat
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  `include "arbor_idwt_defs.vh"
  `include "arbor_idwt_lifting.vh"

  // Column control, carried from issue (v0) to the output (v6).
  localparam integer CT_FLUSH = 0;  // a flush row: nothing written
  localparam integer CT_HROW = 1;  // an H row, or flush row B: output step 2
  localparam integer CT_TOP = 2;  // row 0 or 1 of the tile: H[-1] = H[0]
  localparam integer CT_PIX = 3;  // the column's output is a pixel
  localparam integer CT_LAST = 4;  // the tile's final pair
  localparam integer CT_SECOND = 5;  // the odd column 2q + 1 of its pair
  localparam integer CT_W = 6;
  localparam integer STAGES = 6;  // v1 .. v6

  // Bits of a state word above the state: at least one, as 64 is no
  // multiple of three.
  localparam integer PAD_W = VL_RF_DATA_W - VL_STATE_W;
  localparam [CT_W-1:0] CT_SECOND_BIT = 1 << CT_SECOND;
  // Write masks: an L row writes lc, an H row xe and hp.
  localparam [VL_RF_DATA_W-1:0] MASK_FIELD = {{(VL_RF_DATA_W - COEF_W) {1'b0}}, {COEF_W{1'b1}}};
  localparam [VL_RF_DATA_W-1:0] MASK_LROW = MASK_FIELD << VL_LC_LSB;
  localparam [VL_RF_DATA_W-1:0] MASK_HROW = (MASK_FIELD << VL_XE_LSB) | (MASK_FIELD << VL_HP_LSB);

  input wire clk;
  input wire rst_n;
  input wire iseq_vl_valid;
  input wire iseq_vl_flush;
  input wire iseq_vl_odd;
  input wire [POS_W-1:0] iseq_vl_pair;
  input wire iseq_pix_valid;
  input wire iseq_pix_last;
  input wire iseq_mark;
  input wire iseq_desc_signed;
  input wire iseq_desc_rct;
  input wire iseq_desc_gray;
  input wire [COEF_BUS_W-1:0] ilift_even;
  input wire [COEF_BUS_W-1:0] ilift_odd;
  input wire [LANES-1:0] ilift_sat;
  output reg ivl_rf_ren;
  output reg [VL_RF_ADDR_W-1:0] ivl_rf_raddr;
  input wire [LANES*VL_RF_DATA_W-1:0] vl_rf_rdata;
  output reg ivl_rf_wen;
  output reg [VL_RF_ADDR_W-1:0] ivl_rf_waddr;
  output reg [LANES*VL_RF_DATA_W-1:0] ivl_rf_wdata;
  output reg [VL_RF_DATA_W-1:0] ivl_rf_wmask;
  output reg ivl_pix_valid;
  output reg ivl_pix_last;
  output reg [COEF_BUS_W-1:0] ivl_even;
  output reg [COEF_BUS_W-1:0] ivl_odd;
  output wire ivl_mark;
  output wire ivl_desc_signed;
  output wire ivl_desc_rct;
  output wire ivl_desc_gray;
  output reg [LANES-1:0] ivl_sat;

  // ---------------------------------------------------------------------------
  // v0: column issue. A pair's even column issues in its cycle, the odd one
  // (held) in the next; pairs come at least two cycles apart.
  // ---------------------------------------------------------------------------
  reg ivl_second_q;  // the held odd column issues now
  reg [CT_W-1:0] ivl_held_ctl_q;
  reg [POS_W-1:0] ivl_held_pair_q;
  reg [COEF_BUS_W-1:0] ivl_held_odd_q;

  wire [CT_W-1:0] ivl_in_ctl;
  assign ivl_in_ctl[CT_FLUSH] = iseq_vl_flush;
  assign ivl_in_ctl[CT_HROW] = iseq_vl_odd;
  assign ivl_in_ctl[CT_TOP] = ~iseq_pix_valid & ~iseq_vl_flush;
  assign ivl_in_ctl[CT_PIX] = iseq_pix_valid;
  assign ivl_in_ctl[CT_LAST] = iseq_pix_last;
  assign ivl_in_ctl[CT_SECOND] = 1'b0;

  wire ivl_issue_v0 = iseq_vl_valid | ivl_second_q;
  wire [CT_W-1:0] ivl_ctl_v0 = iseq_vl_valid ? ivl_in_ctl : ivl_held_ctl_q;
  wire [POS_W-1:0] ivl_pair_v0 = iseq_vl_valid ? iseq_vl_pair : ivl_held_pair_q;
  wire [COEF_BUS_W-1:0] ivl_sample_v0 = iseq_vl_valid ? ilift_even : ivl_held_odd_q;
  // Tile column 2q or 2q + 1: the state word.
  wire [VL_RF_ADDR_W-1:0] ivl_addr_v0 = {ivl_pair_v0, ivl_ctl_v0[CT_SECOND]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ivl_second_q <= 1'b0;
    end else begin
      ivl_second_q <= iseq_vl_valid;
    end
  end

  always @(posedge clk) begin
    if (iseq_vl_valid) begin
      ivl_held_ctl_q  <= ivl_in_ctl | CT_SECOND_BIT;
      ivl_held_pair_q <= iseq_vl_pair;
      ivl_held_odd_q  <= ilift_odd;
    end
  end

  // ---------------------------------------------------------------------------
  // Column valid through v1 .. v6 (reset); the column's control and state
  // word address alongside it (payload, unreset).
  // ---------------------------------------------------------------------------
  reg [STAGES:1] ivl_valid_q;
  reg [CT_W-1:0] ivl_ctl_q[1:STAGES];
  reg [VL_RF_ADDR_W-1:0] ivl_addr_v1;
  reg [VL_RF_ADDR_W-1:0] ivl_addr_v2;
  reg [VL_RF_ADDR_W-1:0] ivl_addr_v3;
  reg [VL_RF_ADDR_W-1:0] ivl_addr_v4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ivl_valid_q <= {STAGES{1'b0}};
    end else begin
      ivl_valid_q <= {ivl_valid_q[STAGES-1:1], ivl_issue_v0};
    end
  end

  // The control is a column's payload like its sample: every use is
  // qualified by the stage's ivl_valid_q bit, so a value loaded in a cycle
  // without an issue (from the unreset held control, or at power-up) is
  // never acted on, and a reset would buy nothing.
  integer stage;
  always @(posedge clk) begin
    ivl_ctl_q[1] <= ivl_ctl_v0;
    for (stage = 2; stage <= STAGES; stage = stage + 1) begin
      ivl_ctl_q[stage] <= ivl_ctl_q[stage-1];
    end
    ivl_addr_v1 <= ivl_addr_v0;
    ivl_addr_v2 <= ivl_addr_v1;
    ivl_addr_v3 <= ivl_addr_v2;
    ivl_addr_v4 <= ivl_addr_v3;
  end

  wire [CT_W-1:0] ivl_ctl_v3 = ivl_ctl_q[3];
  wire [CT_W-1:0] ivl_ctl_v4 = ivl_ctl_q[4];
  wire [CT_W-1:0] ivl_ctl_v6 = ivl_ctl_q[6];
  wire ivl_valid_v2 = ivl_valid_q[2];
  wire ivl_valid_v4 = ivl_valid_q[4];
  wire ivl_valid_v6 = ivl_valid_q[6];
  // Results that are used: step 1 in every H row, step 2 in the rows with
  // an H-row output (H rows from 1 on, flush row B).
  wire ivl_step1_used = ivl_valid_v4 & ivl_ctl_v4[CT_HROW] & ~ivl_ctl_v4[CT_FLUSH];
  wire ivl_step2_used = ivl_valid_v6 & ivl_ctl_v6[CT_HROW] & ivl_ctl_v6[CT_PIX];

  // ---------------------------------------------------------------------------
  // State file ports, straight from flops: the read in v1, the write in v5.
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ivl_rf_ren <= 1'b0;
      ivl_rf_wen <= 1'b0;
    end else begin
      ivl_rf_ren <= ivl_issue_v0;
      ivl_rf_wen <= ivl_valid_v4 & ~ivl_ctl_v4[CT_FLUSH];
    end
  end

  // ---------------------------------------------------------------------------
  // Lane datapaths. Flat buses, lane l at slice l; per stage one
  // carry-propagate adder at most, saturation a mux after it.
  // ---------------------------------------------------------------------------
  reg [COEF_BUS_W-1:0] ivl_sample_v1;
  reg [COEF_BUS_W-1:0] ivl_sample_v2;
  reg [COEF_BUS_W-1:0] ivl_sample_v3;
  reg [COEF_BUS_W-1:0] ivl_sample_v4;
  reg [LANES*VL_STATE_W-1:0] ivl_state_v3;  // the column's state word, registered
  reg [COEF_BUS_W-1:0] ivl_uquarter_v4;  // floor((hl + d + 2) / 4)
  reg [COEF_BUS_W-1:0] ivl_lc_v4;
  reg [COEF_BUS_W-1:0] ivl_hp_v4;
  reg [COEF_BUS_W-1:0] ivl_xe_v4;
  reg [COEF_BUS_W-1:0] ivl_xn_v5;  // x[2n] (x[N-2] in flush row B)
  reg [COEF_BUS_W-1:0] ivl_xe_v5;
  reg [COEF_BUS_W-1:0] ivl_hp_v5;
  reg [COEF_BUS_W-1:0] ivl_phalf_v6;  // floor((xe + xn) / 2)
  reg [COEF_BUS_W-1:0] ivl_xe_v6;
  reg [COEF_BUS_W-1:0] ivl_hp_v6;
  reg [COEF_BUS_W-1:0] ivl_hold_even_q;  // column 2q's output, waiting for 2q + 1's

  wire [COEF_BUS_W-1:0] ivl_hleft_d;
  wire [LANES*(COEF_W+2)-1:0] ivl_usum_d;
  wire [LANES*(COEF_W+1)-1:0] ivl_xn_full_d;
  wire [COEF_BUS_W-1:0] ivl_xn_d;
  wire [LANES-1:0] ivl_xn_sat_d;
  wire [LANES*(COEF_W+1)-1:0] ivl_psum_d;
  wire [LANES*(COEF_W+1)-1:0] ivl_xo_full_d;
  wire [COEF_BUS_W-1:0] ivl_xo_d;
  wire [LANES-1:0] ivl_xo_sat_d;
  wire [COEF_BUS_W-1:0] ivl_result_d;
  wire [LANES*VL_RF_DATA_W-1:0] ivl_wdata_d;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      // v3: usum = hl + d + 2, hl = d in row pair 0 (H[-1] = H[0]), else hp.
      wire [COEF_W-1:0] ivl_lane_sample_v3 = ivl_sample_v3[lane*COEF_W+:COEF_W];
      wire [COEF_W-1:0] ivl_lane_hp_v3 = ivl_state_v3[lane*VL_STATE_W+VL_HP_LSB+:COEF_W];
      wire [COEF_W-1:0] ivl_lane_hleft_v3 = ivl_ctl_v3[CT_TOP]
          ? ivl_lane_sample_v3 : ivl_lane_hp_v3;
      assign ivl_hleft_d[lane*COEF_W+:COEF_W] = ivl_lane_hleft_v3;
      assign ivl_usum_d[lane*(COEF_W+2)+:COEF_W+2] = {
        {2{ivl_lane_hleft_v3[COEF_W-1]}}, ivl_lane_hleft_v3
      } + {{2{ivl_lane_sample_v3[COEF_W-1]}}, ivl_lane_sample_v3} + STEP1_ROUND;

      // v4: xn = sat(lc - (usum >>> 2)); flush row B mirrors x[N] = x[N-2].
      wire [COEF_W-1:0] ivl_lane_lc_v4 = ivl_lc_v4[lane*COEF_W+:COEF_W];
      wire [COEF_W-1:0] ivl_lane_uquarter_v4 = ivl_uquarter_v4[lane*COEF_W+:COEF_W];
      wire [  COEF_W:0] ivl_xn_full = {ivl_lane_lc_v4[COEF_W-1], ivl_lane_lc_v4}
          - {ivl_lane_uquarter_v4[COEF_W-1], ivl_lane_uquarter_v4};
      assign ivl_xn_full_d[lane*(COEF_W+1)+:COEF_W+1] = ivl_xn_full;
      assign ivl_xn_d[lane*COEF_W+:COEF_W] = ivl_ctl_v4[CT_FLUSH]
          ? ivl_xe_v4[lane*COEF_W+:COEF_W] : saturate(
          ivl_xn_full
      );
      assign ivl_xn_sat_d[lane] = ivl_step1_used & (ivl_xn_full[COEF_W] != ivl_xn_full[COEF_W-1]);
      // The state word the row leaves: lc = d (L row) or xe = xn, hp = d
      // (H row), by the write mask.
      wire [COEF_W-1:0] ivl_lane_sample_v4 = ivl_sample_v4[lane*COEF_W+:COEF_W];
      assign ivl_wdata_d[lane*VL_RF_DATA_W+:VL_RF_DATA_W] = {
        {PAD_W{1'b0}}, ivl_lane_sample_v4, ivl_lane_sample_v4, ivl_xn_d[lane*COEF_W+:COEF_W]
      };

      // v5: psum = xe + xn.
      wire [COEF_W-1:0] ivl_lane_xe_v5 = ivl_xe_v5[lane*COEF_W+:COEF_W];
      wire [COEF_W-1:0] ivl_lane_xn_v5 = ivl_xn_v5[lane*COEF_W+:COEF_W];
      assign ivl_psum_d[lane*(COEF_W+1)+:COEF_W+1] = {ivl_lane_xe_v5[COEF_W-1], ivl_lane_xe_v5}
          + {ivl_lane_xn_v5[COEF_W-1], ivl_lane_xn_v5};

      // v6: xo = sat(hp + (psum >>> 1)); the column's output is xo after an
      // H row or flush row B, else xe (an L row, flush row A).
      wire [COEF_W-1:0] ivl_lane_hp_v6 = ivl_hp_v6[lane*COEF_W+:COEF_W];
      wire [COEF_W-1:0] ivl_lane_phalf_v6 = ivl_phalf_v6[lane*COEF_W+:COEF_W];
      wire [  COEF_W:0] ivl_xo_full = {ivl_lane_hp_v6[COEF_W-1], ivl_lane_hp_v6}
          + {ivl_lane_phalf_v6[COEF_W-1], ivl_lane_phalf_v6};
      assign ivl_xo_full_d[lane*(COEF_W+1)+:COEF_W+1] = ivl_xo_full;
      assign ivl_xo_d[lane*COEF_W+:COEF_W] = saturate(ivl_xo_full);
      assign ivl_xo_sat_d[lane] = ivl_step2_used & (ivl_xo_full[COEF_W] != ivl_xo_full[COEF_W-1]);
      assign ivl_result_d[lane*COEF_W+:COEF_W] = ivl_ctl_v6[CT_HROW]
          ? ivl_xo_d[lane*COEF_W+:COEF_W] : ivl_xe_v6[lane*COEF_W+:COEF_W];
    end
  endgenerate

  // Payload registers, unreset: seen only under the column's valid. The
  // state file's read data is registered before any logic, in the cycle
  // after its read.
  integer lane_index;
  always @(posedge clk) begin
    ivl_sample_v1 <= ivl_sample_v0;
    ivl_sample_v2 <= ivl_sample_v1;
    ivl_sample_v3 <= ivl_sample_v2;
    ivl_sample_v4 <= ivl_sample_v3;
    if (ivl_valid_v2) begin
      for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
        ivl_state_v3[lane_index*VL_STATE_W+:VL_STATE_W] <=
            vl_rf_rdata[lane_index*VL_RF_DATA_W+:VL_STATE_W];
      end
    end
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      ivl_uquarter_v4[lane_index*COEF_W+:COEF_W] <= ivl_usum_d[lane_index*(COEF_W+2)+2+:COEF_W];
      ivl_lc_v4[lane_index*COEF_W+:COEF_W] <= ivl_state_v3[lane_index*VL_STATE_W+VL_LC_LSB+:COEF_W];
      ivl_hp_v4[lane_index*COEF_W+:COEF_W] <= ivl_state_v3[lane_index*VL_STATE_W+VL_HP_LSB+:COEF_W];
      ivl_xe_v4[lane_index*COEF_W+:COEF_W] <= ivl_state_v3[lane_index*VL_STATE_W+VL_XE_LSB+:COEF_W];
      ivl_phalf_v6[lane_index*COEF_W+:COEF_W] <= ivl_psum_d[lane_index*(COEF_W+1)+1+:COEF_W];
    end
    ivl_xn_v5 <= ivl_xn_d;
    ivl_xe_v5 <= ivl_xe_v4;
    ivl_hp_v5 <= ivl_hp_v4;
    ivl_xe_v6 <= ivl_xe_v5;
    ivl_hp_v6 <= ivl_hp_v5;
  end

  // State-file port payload: the read address with its enable, the write
  // of v4's word with its enable.
  always @(posedge clk) begin
    if (ivl_issue_v0) begin
      ivl_rf_raddr <= ivl_addr_v0;
    end
    if (ivl_valid_v4) begin
      ivl_rf_waddr <= ivl_addr_v4;
      ivl_rf_wdata <= ivl_wdata_d;
      ivl_rf_wmask <= ivl_ctl_v4[CT_HROW] ? MASK_HROW : MASK_LROW;
    end
  end

  // ---------------------------------------------------------------------------
  // Output: the two columns of a pair regrouped into one pixel pair.
  // ---------------------------------------------------------------------------
  wire ivl_out_pair = ivl_valid_v6 & ivl_ctl_v6[CT_SECOND];

  always @(posedge clk) begin
    if (ivl_valid_v6 && !ivl_ctl_v6[CT_SECOND]) begin
      ivl_hold_even_q <= ivl_result_d;
    end
    if (ivl_out_pair) begin
      ivl_even <= ivl_hold_even_q;
      ivl_odd  <= ivl_result_d;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ivl_pix_valid <= 1'b0;
      ivl_pix_last  <= 1'b0;
      ivl_sat       <= {LANES{1'b0}};
    end else begin
      ivl_pix_valid <= ivl_out_pair & ivl_ctl_v6[CT_PIX];
      ivl_pix_last  <= ivl_out_pair & ivl_ctl_v6[CT_PIX] & ivl_ctl_v6[CT_LAST];
      // One pulse per lane and cycle in which a used result saturated, here
      // or in the lane's engine.
      ivl_sat       <= ilift_sat | ivl_xn_sat_d | ivl_xo_sat_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Marker and mode, delayed as the pixel pairs are: the marker stays behind
  // every pair handed over before it, and each pair keeps its tile's mode.
  // ---------------------------------------------------------------------------
  reg [VL_LAT-1:0] ivl_mark_q;
  reg [VL_LAT-1:0] ivl_signed_q;
  reg [VL_LAT-1:0] ivl_rct_q;
  reg [VL_LAT-1:0] ivl_gray_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ivl_mark_q   <= {VL_LAT{1'b0}};
      ivl_signed_q <= {VL_LAT{RST_SIGNED}};
      ivl_rct_q    <= {VL_LAT{RST_RCT}};
      ivl_gray_q   <= {VL_LAT{RST_GRAY}};
    end else begin
      ivl_mark_q   <= {ivl_mark_q[VL_LAT-2:0], iseq_mark};
      ivl_signed_q <= {ivl_signed_q[VL_LAT-2:0], iseq_desc_signed};
      ivl_rct_q    <= {ivl_rct_q[VL_LAT-2:0], iseq_desc_rct};
      ivl_gray_q   <= {ivl_gray_q[VL_LAT-2:0], iseq_desc_gray};
    end
  end

  assign ivl_mark = ivl_mark_q[VL_LAT-1];
  assign ivl_desc_signed = ivl_signed_q[VL_LAT-1];
  assign ivl_desc_rct = ivl_rct_q[VL_LAT-1];
  assign ivl_desc_gray = ivl_gray_q[VL_LAT-1];

endmodule
