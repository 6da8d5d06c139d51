// Register-file wrapper shared by the arbor blocks: one read and one write
// port on one clock, a per-bit write mask, read data one cycle after a read.
// Behavioural model by default; with ARBOR_ASAP7 defined a file of 64 words
// of 64 bits maps to the ASAP7 fakeregfile_64x64 macro, and any other shape
// is a build error.

module arbor_rf_1r1w (
    clk,
    rf_ren,
    rf_raddr,
    rf_rdata,
    rf_wen,
    rf_waddr,
    rf_wdata,
    rf_wmask
);
  parameter ADDR_W = 6;
  parameter DATA_W = 64;

  input wire clk;
  input wire rf_ren;
  input wire [ADDR_W-1:0] rf_raddr;
  output wire [DATA_W-1:0] rf_rdata;
  input wire rf_wen;
  input wire [ADDR_W-1:0] rf_waddr;
  input wire [DATA_W-1:0] rf_wdata;
  input wire [DATA_W-1:0] rf_wmask;

  localparam integer WORDS = 1 << ADDR_W;
  // Shape of the platform's only register-file macro.
  localparam integer RF_MACRO_ADDR_W = 6;
  localparam integer RF_MACRO_DATA_W = 64;
  localparam IS_MACRO_SHAPE = (ADDR_W == RF_MACRO_ADDR_W) && (DATA_W == RF_MACRO_DATA_W);
`ifdef ARBOR_ASAP7
  localparam USE_ASAP7 = 1;
`else
  localparam USE_ASAP7 = 0;
`endif

  generate
    if (!USE_ASAP7) begin : g_behavioural
      reg [DATA_W-1:0] rf_word[0:WORDS-1];
      reg [DATA_W-1:0] rf_rdata_q;

      // The read samples the word before this edge's write, so a read and a
      // write of one word on one edge return the old word. The macro leaves
      // the written bits undefined there instead; the design never uses them.
      always @(posedge clk) begin
        if (rf_ren) begin
          rf_rdata_q <= rf_word[rf_raddr];
        end
        if (rf_wen) begin
          rf_word[rf_waddr] <= (rf_word[rf_waddr] & ~rf_wmask) | (rf_wdata & rf_wmask);
        end
      end

      assign rf_rdata = rf_rdata_q;
    end else if (IS_MACRO_SHAPE) begin : g_asap7
      // Both macro clocks on the block clock; enables active high.
      fakeregfile_64x64 u_macro (
          .rdata_out(rf_rdata),
          .wdata_in(rf_wdata),
          .raddr_in(rf_raddr),
          .waddr_in(rf_waddr),
          .wmask_in(rf_wmask),
          .wen_in(rf_wen),
          .ren_in(rf_ren),
          .wclk(clk),
          .rclk(clk)
      );
    end else begin : g_unmapped
      // A behavioural array here would become WORDS x DATA_W flops in the
      // layout build without a word of warning, so elaboration stops: this
      // module exists nowhere.
      arbor_rf_1r1w_no_asap7_macro_of_this_shape u_unmapped (.clk(clk));
    end
  endgenerate

endmodule
