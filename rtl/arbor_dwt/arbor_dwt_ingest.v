// arbor-dwt ingest: pixel handshake, DC level shift, reversible component
// transform, pixel count against the tile descriptor, tile_last check and
// the load writes that pair two samples into one tile-memory word per lane.
// Pipeline: s0 level shift, s1 first adders, s2 luma adder, then the port.

module arbor_dwt_ingest (
    clk,
    rst_n,
    pix_valid,
    pix_data,
    pix_last,
    pix_ready,
    seq_ing_start,
    seq_ing_abort,
    seq_desc_log2w,
    seq_desc_log2h,
    seq_desc_signed,
    seq_desc_rct,
    seq_desc_gray,
    ing_load_done,
    ing_short_err,
    ing_long_err,
    ing_abort_taken,
    ing_discard_done,
    ing_mem_ce,
    ing_mem_we,
    ing_mem_addr,
    ing_mem_wdata
);
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  `include "arbor_dwt_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire pix_valid;
  input wire [LANES*PIX_W-1:0] pix_data;
  input wire pix_last;
  output reg pix_ready;
  input wire seq_ing_start;
  input wire seq_ing_abort;
  input wire [LOG2W_W-1:0] seq_desc_log2w;
  input wire [LOG2W_W-1:0] seq_desc_log2h;
  input wire seq_desc_signed;
  input wire seq_desc_rct;
  input wire seq_desc_gray;
  output reg ing_load_done;
  output reg ing_short_err;
  output reg ing_long_err;
  output reg ing_abort_taken;
  output reg ing_discard_done;
  output reg ing_mem_ce;
  output reg ing_mem_we;
  output reg [MEM_ADDR_W-1:0] ing_mem_addr;
  output reg [LANES*WORD_W-1:0] ing_mem_wdata;

  // Ingest states. FLUSH: every pixel of the tile is in, the pipeline still
  // holds the last words. DISCARD: pixels are taken and dropped through the
  // next pix_last.
  localparam [1:0] ING_IDLE = 2'd0;
  localparam [1:0] ING_LOAD = 2'd1;
  localparam [1:0] ING_FLUSH = 2'd2;
  localparam [1:0] ING_DISCARD = 2'd3;

  localparam integer SUM_W = PIX_W + 2;  // R + 2G + B before the floor by 4
  localparam integer EXT_W = COEF_W - IN_W;  // sign extension into memory
  // Descriptor reset values: those of the reset active set (side MAX_TILE).
  // seq_ing_start reloads the descriptor before any pixel is taken.
  localparam integer RST_SIDE_MINUS_TWO = MAX_TILE - 2;
  localparam [ROW_W-1:0] RST_PEN = RST_SIDE_MINUS_TWO[ROW_W-1:0];

  // ---------------------------------------------------------------------------
  // Control state
  // ---------------------------------------------------------------------------
  reg [1:0] ing_state_q;
  reg [1:0] ing_state_d;
  reg ing_ready_d;
  reg ing_load_done_d;
  reg ing_short_err_d;
  reg ing_long_err_d;
  reg ing_abort_taken_d;
  reg ing_discard_done_d;
  reg ing_take;  // the pixel of this cycle enters the pipeline
  reg ing_kill;  // drop every load write still in the pipeline

  // Tile descriptor, frozen at seq_ing_start.
  reg ing_signed_q;
  reg ing_rct_q;
  reg ing_gray_q;
  reg [ROW_W-1:0] ing_col_pen_q;  // W - 2: the column before the last one
  reg [ROW_W-1:0] ing_row_pen_q;  // H - 2

  // Raster position of the next pixel. The end-of-row and end-of-tile flags
  // are computed one pixel ahead, so the compare never follows the counter
  // increment in the same cycle.
  reg [ROW_W-1:0] ing_col_q;
  reg [ROW_W-1:0] ing_row_q;
  reg ing_col_end_q;
  reg ing_row_end_q;
  reg ing_any_pix_q;  // a pixel of this tile has been accepted

  wire ing_fire = pix_valid & pix_ready;
  wire ing_final_pix = ing_col_end_q & ing_row_end_q;
  wire ing_abort_load = seq_ing_abort & ing_any_pix_q;

  // Pipeline control, travelling with the samples.
  reg ing_valid_s0;
  reg ing_valid_s1;
  reg ing_valid_s2;
  reg ing_odd_s0;
  reg ing_odd_s1;
  reg ing_odd_s2;
  reg ing_final_s0;
  reg ing_final_s1;
  reg ing_final_s2;
  reg [MEM_ADDR_W-1:0] ing_addr_s0;
  reg [MEM_ADDR_W-1:0] ing_addr_s1;
  reg [MEM_ADDR_W-1:0] ing_addr_s2;
  reg ing_port_final_q;  // the write on the port is the tile's last word

  // Thermometer decode of 2^n - 2 (bits 1 .. n-1 set): no adder needed.
  function [ROW_W-1:0] side_minus_two;
    input [LOG2W_W-1:0] log2_side;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < ROW_W; bit_index = bit_index + 1) begin
        side_minus_two[bit_index] = (bit_index >= 1) && (bit_index < log2_side);
      end
    end
  endfunction

  wire [ROW_W-1:0] ing_col_pen_d = side_minus_two(seq_desc_log2w);
  wire [ROW_W-1:0] ing_row_pen_d = side_minus_two(seq_desc_log2h);

  always @* begin
    ing_state_d = ing_state_q;
    ing_ready_d = pix_ready;
    ing_load_done_d = 1'b0;
    ing_short_err_d = 1'b0;
    ing_long_err_d = 1'b0;
    ing_abort_taken_d = 1'b0;
    ing_discard_done_d = 1'b0;
    ing_take = 1'b0;
    ing_kill = 1'b0;
    case (ing_state_q)
      ING_IDLE: begin
        if (seq_ing_start) begin
          ing_state_d = ING_LOAD;
          ing_ready_d = 1'b1;
        end
      end
      ING_LOAD: begin
        if (ing_abort_load) begin
          // The pixel of this cycle is taken too, and dropped.
          ing_kill = 1'b1;
          ing_abort_taken_d = 1'b1;
          if (ing_fire && pix_last) begin
            ing_discard_done_d = 1'b1;
            ing_state_d = ING_IDLE;
            ing_ready_d = 1'b0;
          end else begin
            ing_state_d = ING_DISCARD;
          end
        end else if (ing_fire) begin
          if (pix_last && !ing_final_pix) begin
            ing_kill = 1'b1;
            ing_short_err_d = 1'b1;
            ing_state_d = ING_IDLE;
            ing_ready_d = 1'b0;
          end else if (!pix_last && ing_final_pix) begin
            ing_kill = 1'b1;
            ing_long_err_d = 1'b1;
            ing_state_d = ING_DISCARD;
          end else begin
            ing_take = 1'b1;
            if (ing_final_pix) begin
              ing_state_d = ING_FLUSH;
              ing_ready_d = 1'b0;
            end
          end
        end
      end
      ING_FLUSH: begin
        if (seq_ing_abort) begin
          ing_kill = 1'b1;
          ing_abort_taken_d = 1'b1;
          ing_discard_done_d = 1'b1;
          ing_state_d = ING_IDLE;
        end else if (ing_port_final_q) begin
          ing_load_done_d = 1'b1;
          ing_state_d = ING_IDLE;
        end
      end
      default: begin  // ING_DISCARD
        if (ing_fire && pix_last) begin
          ing_discard_done_d = 1'b1;
          ing_state_d = ING_IDLE;
          ing_ready_d = 1'b0;
        end
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_state_q <= ING_IDLE;
      pix_ready <= 1'b0;
      ing_load_done <= 1'b0;
      ing_short_err <= 1'b0;
      ing_long_err <= 1'b0;
      ing_abort_taken <= 1'b0;
      ing_discard_done <= 1'b0;
    end else begin
      ing_state_q <= ing_state_d;
      pix_ready <= ing_ready_d;
      ing_load_done <= ing_load_done_d;
      ing_short_err <= ing_short_err_d;
      ing_long_err <= ing_long_err_d;
      ing_abort_taken <= ing_abort_taken_d;
      ing_discard_done <= ing_discard_done_d;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_signed_q <= RST_SIGNED;
      ing_rct_q <= RST_RCT;
      ing_gray_q <= RST_GRAY;
      ing_col_pen_q <= RST_PEN;
      ing_row_pen_q <= RST_PEN;
    end else if (ing_state_q == ING_IDLE && seq_ing_start) begin
      ing_signed_q <= seq_desc_signed;
      // GRAY wins over RCT: the set is illegal, but the lanes stay defined.
      ing_rct_q <= seq_desc_rct & ~seq_desc_gray;
      ing_gray_q <= seq_desc_gray;
      ing_col_pen_q <= ing_col_pen_d;
      ing_row_pen_q <= ing_row_pen_d;
    end
  end

  // Raster counter. The tile width is at least 2 (whole words per row).
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_col_q <= {ROW_W{1'b0}};
      ing_row_q <= {ROW_W{1'b0}};
      ing_col_end_q <= 1'b0;
      ing_row_end_q <= 1'b0;
      ing_any_pix_q <= 1'b0;
    end else if (ing_state_q == ING_IDLE && seq_ing_start) begin
      ing_col_q <= {ROW_W{1'b0}};
      ing_row_q <= {ROW_W{1'b0}};
      ing_col_end_q <= 1'b0;
      ing_row_end_q <= (seq_desc_log2h == {LOG2W_W{1'b0}});
      ing_any_pix_q <= 1'b0;
    end else if (ing_take) begin
      ing_any_pix_q <= 1'b1;
      if (ing_col_end_q) begin
        ing_col_q <= {ROW_W{1'b0}};
        ing_col_end_q <= 1'b0;
        ing_row_q <= ing_row_q + 1'b1;
        ing_row_end_q <= (ing_row_q == ing_row_pen_q);
      end else begin
        ing_col_q <= ing_col_q + 1'b1;
        ing_col_end_q <= (ing_col_q == ing_col_pen_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline control: valid, word parity, last word of the tile, address
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_valid_s0 <= 1'b0;
      ing_valid_s1 <= 1'b0;
      ing_valid_s2 <= 1'b0;
      ing_odd_s0   <= 1'b0;
      ing_odd_s1   <= 1'b0;
      ing_odd_s2   <= 1'b0;
      ing_final_s0 <= 1'b0;
      ing_final_s1 <= 1'b0;
      ing_final_s2 <= 1'b0;
      ing_addr_s0  <= {MEM_ADDR_W{1'b0}};
      ing_addr_s1  <= {MEM_ADDR_W{1'b0}};
      ing_addr_s2  <= {MEM_ADDR_W{1'b0}};
    end else begin
      ing_valid_s0 <= ing_take;
      ing_valid_s1 <= ing_valid_s0 & ~ing_kill;
      ing_valid_s2 <= ing_valid_s1 & ~ing_kill;
      ing_odd_s0   <= ing_col_q[0];
      ing_odd_s1   <= ing_odd_s0;
      ing_odd_s2   <= ing_odd_s1;
      ing_final_s0 <= ing_final_pix;
      ing_final_s1 <= ing_final_s0;
      ing_final_s2 <= ing_final_s1;
      // Word address {row, column / 2}: the physical tile-memory layout.
      ing_addr_s0  <= {ing_row_q, ing_col_q[ROW_W-1:1]};
      ing_addr_s1  <= ing_addr_s0;
      ing_addr_s2  <= ing_addr_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Data path: level shift (s0), RCT first adders (s1), luma adder (s2)
  // ---------------------------------------------------------------------------
  // Unsigned input: subtracting 2^(PIX_W-1) is an inversion of the MSB.
  wire [PIX_W-1:0] ing_shift_mask = {~ing_signed_q, {(PIX_W - 1) {1'b0}}};

  reg  [PIX_W-1:0] ing_red_s0;
  reg  [PIX_W-1:0] ing_green_s0;
  reg  [PIX_W-1:0] ing_blue_s0;

  always @(posedge clk) begin
    if (ing_take) begin
      ing_red_s0   <= pix_data[0*PIX_W+:PIX_W] ^ ing_shift_mask;
      ing_green_s0 <= pix_data[1*PIX_W+:PIX_W] ^ ing_shift_mask;
      ing_blue_s0  <= pix_data[2*PIX_W+:PIX_W] ^ ing_shift_mask;
    end
  end

  wire [ IN_W-1:0] ing_red_ext = {ing_red_s0[PIX_W-1], ing_red_s0};
  wire [ IN_W-1:0] ing_green_ext = {ing_green_s0[PIX_W-1], ing_green_s0};
  wire [ IN_W-1:0] ing_blue_ext = {ing_blue_s0[PIX_W-1], ing_blue_s0};

  // s1, RCT: lane 0 holds R + B (the luma partial sum), lanes 1 and 2 hold
  // the final chroma differences Cb = B - G and Cr = R - G.
  reg  [ IN_W-1:0] ing_lane0_s1;
  reg  [ IN_W-1:0] ing_lane1_s1;
  reg  [ IN_W-1:0] ing_lane2_s1;
  reg  [PIX_W-1:0] ing_green_s1;

  always @(posedge clk) begin
    ing_green_s1 <= ing_green_s0;
    if (ing_gray_q) begin
      // Lanes 1 and 2 are written as zero so their engines see defined data.
      ing_lane0_s1 <= ing_red_ext;
      ing_lane1_s1 <= {IN_W{1'b0}};
      ing_lane2_s1 <= {IN_W{1'b0}};
    end else if (ing_rct_q) begin
      ing_lane0_s1 <= ing_red_ext + ing_blue_ext;
      ing_lane1_s1 <= ing_blue_ext - ing_green_ext;
      ing_lane2_s1 <= ing_red_ext - ing_green_ext;
    end else begin
      ing_lane0_s1 <= ing_red_ext;
      ing_lane1_s1 <= ing_green_ext;
      ing_lane2_s1 <= ing_blue_ext;
    end
  end

  // s2, RCT: Y = floor((R + B + 2G) / 4), an arithmetic shift of the sum.
  /* verilator lint_off UNUSEDSIGNAL */
  // The two fraction bits of the sum are dropped by the floor division.
  wire [SUM_W-1:0] ing_luma_sum = {ing_lane0_s1[IN_W-1], ing_lane0_s1}
      + {ing_green_s1[PIX_W-1], ing_green_s1, 1'b0};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PIX_W-1:0] ing_luma = ing_luma_sum[SUM_W-1:2];

  reg [IN_W-1:0] ing_lane0_s2;
  reg [IN_W-1:0] ing_lane1_s2;
  reg [IN_W-1:0] ing_lane2_s2;

  always @(posedge clk) begin
    if (ing_rct_q) begin
      ing_lane0_s2 <= {ing_luma[PIX_W-1], ing_luma};
    end else begin
      ing_lane0_s2 <= ing_lane0_s1;
    end
    ing_lane1_s2 <= ing_lane1_s1;
    ing_lane2_s2 <= ing_lane2_s1;
  end

  // ---------------------------------------------------------------------------
  // Word pairing and the memory port
  // ---------------------------------------------------------------------------
  // The even pixel waits here; its odd neighbour completes the word.
  reg [IN_W-1:0] ing_even0_q;
  reg [IN_W-1:0] ing_even1_q;
  reg [IN_W-1:0] ing_even2_q;

  wire ing_write_d = ing_valid_s2 & ing_odd_s2 & ~ing_kill;

  always @(posedge clk) begin
    if (ing_valid_s2 && !ing_odd_s2) begin
      ing_even0_q <= ing_lane0_s2;
      ing_even1_q <= ing_lane1_s2;
      ing_even2_q <= ing_lane2_s2;
    end
  end

  always @(posedge clk) begin
    if (ing_write_d) begin
      ing_mem_wdata[0*WORD_W+:WORD_W] <= {
        {EXT_W{ing_lane0_s2[IN_W-1]}}, ing_lane0_s2, {EXT_W{ing_even0_q[IN_W-1]}}, ing_even0_q
      };
      ing_mem_wdata[1*WORD_W+:WORD_W] <= {
        {EXT_W{ing_lane1_s2[IN_W-1]}}, ing_lane1_s2, {EXT_W{ing_even1_q[IN_W-1]}}, ing_even1_q
      };
      ing_mem_wdata[2*WORD_W+:WORD_W] <= {
        {EXT_W{ing_lane2_s2[IN_W-1]}}, ing_lane2_s2, {EXT_W{ing_even2_q[IN_W-1]}}, ing_even2_q
      };
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_mem_ce <= 1'b0;
      ing_mem_we <= 1'b0;
      ing_mem_addr <= {MEM_ADDR_W{1'b0}};
      ing_port_final_q <= 1'b0;
    end else begin
      ing_mem_ce <= ing_write_d;
      ing_mem_we <= ing_write_d;
      ing_port_final_q <= ing_write_d & ing_final_s2;
      if (ing_write_d) begin
        ing_mem_addr <= ing_addr_s2;
      end
    end
  end

endmodule
