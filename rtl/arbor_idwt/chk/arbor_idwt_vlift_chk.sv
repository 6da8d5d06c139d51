// arbor_idwt vertical unit checker: each adder result is the full-width value
// of its operands, or saturated with ivl_sat due; state-file enables, masks and
// read capture follow the unit's inputs; no read of a word whose write is
// pending, and each read returns the word last written; one pixel pair, and
// the marker, exactly VL_LAT after theirs.
module arbor_idwt_vlift_chk (
    clk,
    rst_n,
    iseq_vl_valid,
    iseq_vl_flush,
    iseq_vl_odd,
    iseq_pix_valid,
    iseq_pix_last,
    iseq_mark,
    ilift_even,
    ilift_odd,
    ilift_sat,
    ivl_second_q,
    ivl_valid_q,
    ivl_ctl_v1,
    ivl_ctl_v4,
    ivl_ctl_v6,
    ivl_addr_v3,
    ivl_rf_ren,
    ivl_rf_raddr,
    ivl_rf_wen,
    ivl_rf_waddr,
    ivl_rf_wdata,
    ivl_rf_wmask,
    ivl_state_v3,
    ivl_hleft_d,
    ivl_sample_v3,
    ivl_usum_d,
    ivl_uquarter_v4,
    ivl_lc_v4,
    ivl_xe_v4,
    ivl_xn_full_d,
    ivl_xn_d,
    ivl_xe_v5,
    ivl_xn_v5,
    ivl_psum_d,
    ivl_hp_v6,
    ivl_phalf_v6,
    ivl_xo_full_d,
    ivl_xo_d,
    ivl_pix_valid,
    ivl_pix_last,
    ivl_mark,
    ivl_sat
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  `include "arbor_idwt_defs.vh"

  // The unit's column-control fields, passed by the bind.
  parameter int CT_W = 6;
  parameter int CT_FLUSH = 0;
  parameter int CT_HROW = 1;
  parameter int CT_PIX = 3;
  parameter int STAGES = 6;

  localparam int WORDS = 1 << VL_RF_ADDR_W;
  localparam int FIELDS = 3;
  localparam int SAT_HI = COEF_MAX;
  localparam int SAT_LO = COEF_MIN;
  // State-file write masks by the field layout: an L row writes lc, an H row
  // xe and hp.
  localparam logic [VL_RF_DATA_W-1:0] FIELD_ONES = {
    {(VL_RF_DATA_W - COEF_W) {1'b0}}, {COEF_W{1'b1}}
  };
  localparam logic [VL_RF_DATA_W-1:0] MASK_L_ROW = FIELD_ONES << VL_LC_LSB;
  localparam logic [VL_RF_DATA_W-1:0] MASK_H_ROW = (FIELD_ONES << VL_XE_LSB)
      | (FIELD_ONES << VL_HP_LSB);
  // Stages of a column from its issue: the state-file read on the port, the
  // registered read word, the write on the port.
  localparam int READ_STAGE = 1;
  localparam int STATE_STAGE = 3;
  localparam int WRITE_STAGE = 5;

  if (VL_STATE_W > VL_RF_DATA_W) begin : g_state_too_wide
    $error(
        "arbor_idwt_vlift_chk: the column state (%0d bits) does not fit a state word (%0d)",
        VL_STATE_W,
        VL_RF_DATA_W
    );
  end

  input logic clk;
  // disable iff samples the asynchronous reset on the clock, as a checker
  // should; Verilator reports that as mixed synchronous and async use.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic iseq_vl_valid;
  input logic iseq_vl_flush;
  input logic iseq_vl_odd;
  input logic iseq_pix_valid;
  input logic iseq_pix_last;
  input logic iseq_mark;
  input logic [COEF_BUS_W-1:0] ilift_even;
  input logic [COEF_BUS_W-1:0] ilift_odd;
  input logic [LANES-1:0] ilift_sat;
  input logic ivl_second_q;
  input logic [STAGES:3] ivl_valid_q;  // the unit's column valid, v3 .. v6
  input logic [CT_W-1:0] ivl_ctl_v1;
  input logic [CT_W-1:0] ivl_ctl_v4;
  input logic [CT_W-1:0] ivl_ctl_v6;
  input logic [VL_RF_ADDR_W-1:0] ivl_addr_v3;
  input logic ivl_rf_ren;
  input logic [VL_RF_ADDR_W-1:0] ivl_rf_raddr;
  input logic ivl_rf_wen;
  input logic [VL_RF_ADDR_W-1:0] ivl_rf_waddr;
  input logic [LANES*VL_RF_DATA_W-1:0] ivl_rf_wdata;
  input logic [VL_RF_DATA_W-1:0] ivl_rf_wmask;
  input logic [LANES*VL_STATE_W-1:0] ivl_state_v3;
  input logic [COEF_BUS_W-1:0] ivl_hleft_d;
  input logic [COEF_BUS_W-1:0] ivl_sample_v3;
  input logic [LANES*(COEF_W+2)-1:0] ivl_usum_d;
  input logic [COEF_BUS_W-1:0] ivl_uquarter_v4;
  input logic [COEF_BUS_W-1:0] ivl_lc_v4;
  input logic [COEF_BUS_W-1:0] ivl_xe_v4;
  input logic [LANES*(COEF_W+1)-1:0] ivl_xn_full_d;
  input logic [COEF_BUS_W-1:0] ivl_xn_d;
  input logic [COEF_BUS_W-1:0] ivl_xe_v5;
  input logic [COEF_BUS_W-1:0] ivl_xn_v5;
  input logic [LANES*(COEF_W+1)-1:0] ivl_psum_d;
  input logic [COEF_BUS_W-1:0] ivl_hp_v6;
  input logic [COEF_BUS_W-1:0] ivl_phalf_v6;
  input logic [LANES*(COEF_W+1)-1:0] ivl_xo_full_d;
  input logic [COEF_BUS_W-1:0] ivl_xo_d;
  input logic ivl_pix_valid;
  input logic ivl_pix_last;
  input logic ivl_mark;
  input logic [LANES-1:0] ivl_sat;

  function automatic bit in_range(input int value);
    in_range = (value >= SAT_LO) && (value <= SAT_HI);
  endfunction

  function automatic int bound_of(input int value);
    bound_of = (value < 0) ? SAT_LO : SAT_HI;
  endfunction

  function automatic int lane_value(input logic [COEF_BUS_W-1:0] bus, input int lane);
    lane_value = int'($signed(bus[lane*COEF_W+:COEF_W]));
  endfunction

  // ---------------------------------------------------------------------------
  // The checker's own column stream, from the unit's inputs: a pair's even
  // column issues in the pair's cycle, its odd column in the next; each
  // column carries its row's kind and its sample (the lane's engine result,
  // even or held odd). Rows 0 and 1 of a tile are the pairs without pixels.
  // Element s describes the column issued s cycles ago, kept as far as the
  // checks below look.
  // ---------------------------------------------------------------------------
  logic chk_odd_due_q;  // a pair came in the cycle before: its odd column
  logic chk_odd_flush_q;
  logic chk_odd_hrow_q;
  logic chk_odd_top_q;
  logic [COEF_BUS_W-1:0] chk_odd_sample_q;
  wire chk_col_valid_v0 = iseq_vl_valid || chk_odd_due_q;
  wire chk_col_flush_v0 = iseq_vl_valid ? iseq_vl_flush : chk_odd_flush_q;
  wire chk_col_hrow_v0 = iseq_vl_valid ? iseq_vl_odd : chk_odd_hrow_q;
  wire chk_col_top_v0 = iseq_vl_valid ? !iseq_pix_valid : chk_odd_top_q;
  wire [COEF_BUS_W-1:0] chk_col_sample_v0 = iseq_vl_valid ? ilift_even : chk_odd_sample_q;
  logic [WRITE_STAGE:1] chk_col_valid_q;
  logic [WRITE_STAGE:1] chk_col_flush_q;
  logic [WRITE_STAGE:1] chk_col_hrow_q;
  logic [STATE_STAGE:1] chk_col_top_q;
  logic [COEF_BUS_W-1:0] chk_col_sample_q[1:STATE_STAGE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_odd_due_q   <= 1'b0;
      chk_col_valid_q <= '0;
    end else begin
      chk_odd_due_q   <= iseq_vl_valid;
      chk_col_valid_q <= {chk_col_valid_q[WRITE_STAGE-1:1], chk_col_valid_v0};
    end
  end

  always_ff @(posedge clk) begin
    if (iseq_vl_valid) begin
      chk_odd_flush_q  <= iseq_vl_flush;
      chk_odd_hrow_q   <= iseq_vl_odd;
      chk_odd_top_q    <= !iseq_pix_valid;
      chk_odd_sample_q <= ilift_odd;
    end
    chk_col_flush_q <= {chk_col_flush_q[WRITE_STAGE-1:1], chk_col_flush_v0};
    chk_col_hrow_q <= {chk_col_hrow_q[WRITE_STAGE-1:1], chk_col_hrow_v0};
    chk_col_top_q <= {chk_col_top_q[STATE_STAGE-1:1], chk_col_top_v0};
    chk_col_sample_q[1] <= chk_col_sample_v0;
    for (int stage = 2; stage <= STATE_STAGE; stage++) begin
      chk_col_sample_q[stage] <= chk_col_sample_q[stage-1];
    end
  end

  // A column in v3 whose step-1 operands the specification defines: a row
  // of samples (no token) other than L row 0, whose sum is discarded and
  // whose hp field this tile has not written yet.
  wire chk_v3_operands = chk_col_valid_q[STATE_STAGE] && !chk_col_flush_q[STATE_STAGE]
      && (chk_col_hrow_q[STATE_STAGE] || !chk_col_top_q[STATE_STAGE]);
  // H row 0: the left neighbour H[-1] is H[0], the column's own sample.
  wire chk_v3_hrow0 = chk_col_hrow_q[STATE_STAGE] && chk_col_top_q[STATE_STAGE];

  wire chk_v3 = ivl_valid_q[3];
  wire chk_v4 = ivl_valid_q[4];
  wire chk_v5 = ivl_valid_q[5];
  wire chk_v6 = ivl_valid_q[6];
  // The stages whose results are used (the unit's own gating is checked
  // through ivl_sat against these).
  wire chk_step1 = chk_v4 && ivl_ctl_v4[CT_HROW] && !ivl_ctl_v4[CT_FLUSH];
  wire chk_mirror = chk_v4 && ivl_ctl_v4[CT_FLUSH];
  wire chk_step2 = chk_v6 && ivl_ctl_v6[CT_HROW] && ivl_ctl_v6[CT_PIX];

  /* verilator lint_off SYNCASYNCNET */
  // ---------------------------------------------------------------------------
  // Input contract
  // ---------------------------------------------------------------------------
  vlift_pairs_apart :
  assert property (@(posedge clk) disable iff (!rst_n) iseq_vl_valid |-> !ivl_second_q)
  else $error("vlift: a pair or token in the cycle after another");

  vlift_pixel_tags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!iseq_pix_valid || iseq_vl_valid) && (!iseq_pix_last || iseq_pix_valid)
      && (!(iseq_vl_valid && iseq_vl_flush) || iseq_pix_valid))
  else $error("vlift: pixel or flush tag without its pair (or a token without a pixel pair)");

  // ---------------------------------------------------------------------------
  // Adder results against their full-width values, lane by lane
  // ---------------------------------------------------------------------------
  logic [LANES-1:0] chk_sat_due;
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      int usum_full;
      int xn_full;
      int psum_full;
      int xo_full;
      // Step 1: usum = hl + d + 2, hl = d in H row 0, else the hp field of
      // the registered state word. Where the specification leaves the
      // operands open (L row 0, tokens) only the adder is checked, on the
      // unit's own operands.
      int sample_spec;
      int hleft_spec;
      assign sample_spec = lane_value(chk_col_sample_q[STATE_STAGE], lane);
      assign hleft_spec = chk_v3_hrow0 ? sample_spec : int'($signed(
          ivl_state_v3[lane*VL_STATE_W+VL_HP_LSB+:COEF_W]
      ));
      assign usum_full = chk_v3_operands ? hleft_spec + sample_spec + 2 : lane_value(
          ivl_hleft_d, lane
      ) + lane_value(
          ivl_sample_v3, lane
      ) + 2;
      assign xn_full = lane_value(ivl_lc_v4, lane) - lane_value(ivl_uquarter_v4, lane);
      assign psum_full = lane_value(ivl_xe_v5, lane) + lane_value(ivl_xn_v5, lane);
      assign xo_full = int'($signed(
          ivl_hp_v6[lane*COEF_W+:COEF_W]
      )) + int'($signed(
          ivl_phalf_v6[lane*COEF_W+:COEF_W]
      ));
      // The sums of the cycle before, for the stages that take them.
      int usum_full_q;
      int psum_full_q;
      always_ff @(posedge clk) begin
        usum_full_q <= usum_full;
        psum_full_q <= psum_full;
      end
      assign chk_sat_due[lane] = (chk_step1 && !in_range(
          xn_full
      )) || (chk_step2 && !in_range(
          xo_full
      ));

      vlift_usum_exact :
      assert property (@(posedge clk) disable iff (!rst_n)
          chk_col_valid_q[STATE_STAGE] |-> int'($signed(
          ivl_usum_d[lane*(COEF_W+2)+:COEF_W+2]
      )) == usum_full)
      else $error("vlift: lane %0d step-1 sum, operands give %0d", lane, usum_full);

      vlift_uquarter_exact :
      assert property (@(posedge clk) disable iff (!rst_n) chk_v4 |-> lane_value(
          ivl_uquarter_v4, lane
      ) == (usum_full_q >>> 2))
      else
        $error(
            "vlift: lane %0d step-1 quarter %0d is not floor(%0d / 4)",
            lane,
            lane_value(
                ivl_uquarter_v4, lane
            ),
            usum_full_q
        );

      vlift_xn_wide :
      assert property (@(posedge clk) disable iff (!rst_n) chk_step1 |-> int'($signed(
          ivl_xn_full_d[lane*(COEF_W+1)+:COEF_W+1]
      )) == xn_full)
      else $error("vlift: lane %0d step-1 difference truncated (full %0d)", lane, xn_full);

      vlift_xn_exact_or_saturated :
      assert property (@(posedge clk) disable iff (!rst_n) chk_step1 |-> lane_value(
          ivl_xn_d, lane
      ) == (in_range(
          xn_full
      ) ? xn_full : bound_of(
          xn_full
      )))
      else
        $error(
            "vlift: lane %0d x[2n] %0d, full-width value %0d",
            lane,
            lane_value(
                ivl_xn_d, lane
            ),
            xn_full
        );

      vlift_mirror :
      assert property (@(posedge clk) disable iff (!rst_n) chk_mirror |-> lane_value(
          ivl_xn_d, lane
      ) == lane_value(
          ivl_xe_v4, lane
      ))
      else $error("vlift: lane %0d flush row without x[N] = x[N-2]", lane);

      vlift_psum_exact :
      assert property (@(posedge clk) disable iff (!rst_n) chk_v5 |-> int'($signed(
          ivl_psum_d[lane*(COEF_W+1)+:COEF_W+1]
      )) == psum_full)
      else $error("vlift: lane %0d step-2 sum, operands give %0d", lane, psum_full);

      vlift_phalf_exact :
      assert property (@(posedge clk) disable iff (!rst_n) chk_v6 |-> int'($signed(
          ivl_phalf_v6[lane*COEF_W+:COEF_W]
      )) == (psum_full_q >>> 1))
      else $error("vlift: lane %0d step-2 half is not floor(sum / 2)", lane);

      vlift_xo_wide :
      assert property (@(posedge clk) disable iff (!rst_n) chk_step2 |-> int'($signed(
          ivl_xo_full_d[lane*(COEF_W+1)+:COEF_W+1]
      )) == xo_full)
      else $error("vlift: lane %0d step-2 sum truncated (full %0d)", lane, xo_full);

      vlift_xo_exact_or_saturated :
      assert property (@(posedge clk) disable iff (!rst_n) chk_step2 |-> lane_value(
          ivl_xo_d, lane
      ) == (in_range(
          xo_full
      ) ? xo_full : bound_of(
          xo_full
      )))
      else
        $error(
            "vlift: lane %0d x[2n-1] %0d, full-width value %0d",
            lane,
            lane_value(
                ivl_xo_d, lane
            ),
            xo_full
        );
    end
  endgenerate

  // ivl_sat pulses in the cycle after a saturating used stage or an engine
  // pulse, and only then.
  vlift_sat_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) ivl_sat == $past(chk_sat_due | ilift_sat))
  else $error("vlift: ivl_sat %b disagrees with the saturations of the cycle before", ivl_sat);

  // ---------------------------------------------------------------------------
  // State files: port structure, hazards and contents
  // ---------------------------------------------------------------------------
  // The port enables against the checker's column stream: a read on the
  // port one cycle after each column issue (a pair's two columns: one and
  // two cycles after iseq_vl_valid), a write five cycles after each column
  // of an L or H row, and at no other time.
  vlift_read_per_column :
  assert property (@(posedge clk) disable iff (!rst_n) ivl_rf_ren == chk_col_valid_q[READ_STAGE])
  else
    $error(
        "vlift: state read enable %0b, a column issued the cycle before: %0b",
        ivl_rf_ren,
        chk_col_valid_q[READ_STAGE]
    );

  vlift_write_per_updating_column :
  assert property (@(posedge clk) disable iff (!rst_n)
      ivl_rf_wen == (chk_col_valid_q[WRITE_STAGE] && !chk_col_flush_q[WRITE_STAGE]))
  else
    $error(
        "vlift: state write enable %0b, an L or H row column issued five cycles before: %0b",
        ivl_rf_wen,
        chk_col_valid_q[WRITE_STAGE] && !chk_col_flush_q[WRITE_STAGE]
    );

  // The registered state word takes the file's read data only in the cycle
  // after a read (it changes two cycles after the read enable was on the
  // port, and at no other time).
  logic [LANES*VL_STATE_W-1:0] chk_state_before_q;
  logic [2:1] chk_ren_hist_q;  // element k: ivl_rf_ren k cycles ago
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_ren_hist_q <= '0;
    end else begin
      chk_ren_hist_q <= {chk_ren_hist_q[1], ivl_rf_ren};
    end
  end
  always_ff @(posedge clk) begin
    chk_state_before_q <= ivl_state_v3;
  end

  vlift_state_taken_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      ivl_state_v3 != chk_state_before_q |-> chk_ren_hist_q[2])
  else $error("vlift: registered state word changed without a read two cycles before");

  // Words read by an updating row whose write has not been performed.
  logic [WORDS-1:0] chk_pending_q;
  wire chk_updating_read = ivl_rf_ren && !ivl_ctl_v1[CT_FLUSH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_pending_q <= '0;
    end else begin
      if (ivl_rf_wen) chk_pending_q[ivl_rf_waddr] <= 1'b0;
      if (chk_updating_read) chk_pending_q[ivl_rf_raddr] <= 1'b1;
    end
  end

  vlift_no_read_of_pending_word :
  assert property (@(posedge clk) disable iff (!rst_n) ivl_rf_ren |-> !chk_pending_q[ivl_rf_raddr])
  else $error("vlift: state word %0d read while its last row's write is pending", ivl_rf_raddr);

  vlift_no_read_on_write_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
      ivl_rf_ren && ivl_rf_wen |-> ivl_rf_raddr != ivl_rf_waddr)
  else $error("vlift: state word %0d read and written on one edge", ivl_rf_raddr);

  vlift_write_once_per_read :
  assert property (@(posedge clk) disable iff (!rst_n) ivl_rf_wen |-> chk_pending_q[ivl_rf_waddr])
  else $error("vlift: state word %0d written without its row's read", ivl_rf_waddr);

  // Each write's mask is exactly its row's fields (nothing above the state):
  // lc for an L row, xe and hp for an H row, by the row of the column issued
  // five cycles before.
  wire [VL_RF_DATA_W-1:0] chk_mask_due = chk_col_hrow_q[WRITE_STAGE] ? MASK_H_ROW : MASK_L_ROW;

  vlift_write_mask_of_row :
  assert property (@(posedge clk) disable iff (!rst_n) ivl_rf_wen |-> ivl_rf_wmask == chk_mask_due)
  else $error("vlift: state write mask %h, the row's fields are %h", ivl_rf_wmask, chk_mask_due);

  // A shadow of the state words, field by field once written: every read
  // returns what the last write left (no word is written between its read
  // and v3, by the hazard rules above).
  logic [VL_STATE_W-1:0] chk_shadow_q[LANES][WORDS];
  logic [FIELDS-1:0] chk_known_q[WORDS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int word = 0; word < WORDS; word++) chk_known_q[word] <= '0;
    end else if (ivl_rf_wen) begin
      for (int field = 0; field < FIELDS; field++) begin
        if (ivl_rf_wmask[field*COEF_W]) chk_known_q[ivl_rf_waddr][field] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ivl_rf_wen) begin
      for (int lane_index = 0; lane_index < LANES; lane_index++) begin
        for (int bit_index = 0; bit_index < VL_STATE_W; bit_index++) begin
          if (ivl_rf_wmask[bit_index]) begin
            chk_shadow_q[lane_index][ivl_rf_waddr][bit_index]
                <= ivl_rf_wdata[lane_index*VL_RF_DATA_W+bit_index];
          end
        end
      end
    end
  end

  logic chk_state_match;
  always_comb begin
    chk_state_match = 1'b1;
    for (int lane_index = 0; lane_index < LANES; lane_index++) begin
      for (int field = 0; field < FIELDS; field++) begin
        if (chk_known_q[ivl_addr_v3][field]
            && ivl_state_v3[lane_index*VL_STATE_W+field*COEF_W+:COEF_W]
               != chk_shadow_q[lane_index][ivl_addr_v3][field*COEF_W+:COEF_W]) begin
          chk_state_match = 1'b0;
        end
      end
    end
  end

  vlift_state_read_back :
  assert property (@(posedge clk) disable iff (!rst_n) chk_v3 |-> chk_state_match)
  else $error("vlift: state word %0d read back other than written", ivl_addr_v3);

  // ---------------------------------------------------------------------------
  // Outputs: one pixel pair per pair or token that makes pixels, the final
  // flag and the marker, each VL_LAT later and at no other time (checked
  // once VL_LAT cycles of history lie after the reset)
  // ---------------------------------------------------------------------------
  // The inputs' flags over the last VL_LAT cycles, element VL_LAT - 1 the
  // oldest; valid once VL_LAT cycles lie after the reset.
  logic [VL_LAT-1:0] chk_pix_valid_hist_q;
  logic [VL_LAT-1:0] chk_pix_last_hist_q;
  logic [VL_LAT-1:0] chk_mark_hist_q;
  int chk_since_reset_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_since_reset_q <= 0;
    end else if (chk_since_reset_q < VL_LAT) begin
      chk_since_reset_q <= chk_since_reset_q + 1;
    end
  end
  always_ff @(posedge clk) begin
    chk_pix_valid_hist_q <= {chk_pix_valid_hist_q[VL_LAT-2:0], iseq_pix_valid};
    chk_pix_last_hist_q <= {chk_pix_last_hist_q[VL_LAT-2:0], iseq_pix_last};
    chk_mark_hist_q <= {chk_mark_hist_q[VL_LAT-2:0], iseq_mark};
  end
  wire chk_history = (chk_since_reset_q >= VL_LAT);
  wire chk_pix_valid_then = chk_pix_valid_hist_q[VL_LAT-1];
  wire chk_pix_last_then = chk_pix_last_hist_q[VL_LAT-1];
  wire chk_mark_then = chk_mark_hist_q[VL_LAT-1];

  vlift_pair_per_input :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_history |-> ivl_pix_valid == chk_pix_valid_then)
  else
    $error(
        "vlift: pixel pair valid %0b, VL_LAT after an input with %0b",
        ivl_pix_valid,
        chk_pix_valid_then
    );

  vlift_last_per_input :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_history |-> ivl_pix_last == chk_pix_last_then)
  else $error("vlift: final pair flag %0b off the VL_LAT schedule", ivl_pix_last);

  vlift_marker_delay :
  assert property (@(posedge clk) disable iff (!rst_n) chk_history |-> ivl_mark == chk_mark_then)
  else $error("vlift: marker %0b off the VL_LAT schedule", ivl_mark);

  vlift_marker_without_pair :
  assert property (@(posedge clk) disable iff (!rst_n) !(ivl_mark && ivl_pix_valid))
  else $error("vlift: marker in the cycle of a pixel pair");
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind arbor_idwt_vlift arbor_idwt_vlift_chk #(
    .PIX_W(PIX_W),
    .MAX_TILE(MAX_TILE),
    .LEVELS_MAX(LEVELS_MAX),
    .CT_W(CT_W),
    .CT_FLUSH(CT_FLUSH),
    .CT_HROW(CT_HROW),
    .CT_PIX(CT_PIX),
    .STAGES(STAGES)
) u_vlift_chk (
    .clk(clk),
    .rst_n(rst_n),
    .iseq_vl_valid(iseq_vl_valid),
    .iseq_vl_flush(iseq_vl_flush),
    .iseq_vl_odd(iseq_vl_odd),
    .iseq_pix_valid(iseq_pix_valid),
    .iseq_pix_last(iseq_pix_last),
    .iseq_mark(iseq_mark),
    .ilift_even(ilift_even),
    .ilift_odd(ilift_odd),
    .ilift_sat(ilift_sat),
    .ivl_second_q(ivl_second_q),
    .ivl_valid_q(ivl_valid_q[STAGES:3]),
    .ivl_ctl_v1(ivl_ctl_q[1]),
    .ivl_ctl_v4(ivl_ctl_q[4]),
    .ivl_ctl_v6(ivl_ctl_q[6]),
    .ivl_addr_v3(ivl_addr_v3),
    .ivl_rf_ren(ivl_rf_ren),
    .ivl_rf_raddr(ivl_rf_raddr),
    .ivl_rf_wen(ivl_rf_wen),
    .ivl_rf_waddr(ivl_rf_waddr),
    .ivl_rf_wdata(ivl_rf_wdata),
    .ivl_rf_wmask(ivl_rf_wmask),
    .ivl_state_v3(ivl_state_v3),
    .ivl_hleft_d(ivl_hleft_d),
    .ivl_sample_v3(ivl_sample_v3),
    .ivl_usum_d(ivl_usum_d),
    .ivl_uquarter_v4(ivl_uquarter_v4),
    .ivl_lc_v4(ivl_lc_v4),
    .ivl_xe_v4(ivl_xe_v4),
    .ivl_xn_full_d(ivl_xn_full_d),
    .ivl_xn_d(ivl_xn_d),
    .ivl_xe_v5(ivl_xe_v5),
    .ivl_xn_v5(ivl_xn_v5),
    .ivl_psum_d(ivl_psum_d),
    .ivl_hp_v6(ivl_hp_v6),
    .ivl_phalf_v6(ivl_phalf_v6),
    .ivl_xo_full_d(ivl_xo_full_d),
    .ivl_xo_d(ivl_xo_d),
    .ivl_pix_valid(ivl_pix_valid),
    .ivl_pix_last(ivl_pix_last),
    .ivl_mark(ivl_mark),
    .ivl_sat(ivl_sat)
);
