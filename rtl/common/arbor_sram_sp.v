// Single-port RAM wrapper shared by the arbor blocks, one access per clock, no
// write mask. Behavioral model by default; with ARBOR_ASAP7 defined, a
// 2048-word memory of at most 39 bits maps to the ASAP7 fakeram7_2048x39
// macro, data zero-padded to the macro width, and any other shape is a build
// error.

module arbor_sram_sp (
    clk,
    mem_ce,
    mem_we,
    mem_addr,
    mem_wdata,
    mem_rdata
);
  parameter ADDR_W = 11;
  parameter DATA_W = 28;

  input wire clk;
  input wire mem_ce;
  input wire mem_we;
  input wire [ADDR_W-1:0] mem_addr;
  input wire [DATA_W-1:0] mem_wdata;
  output wire [DATA_W-1:0] mem_rdata;

  localparam integer DEPTH = 1 << ADDR_W;
  localparam integer MACRO_ADDR_W = 11;
  localparam integer MACRO_DATA_W = 39;
  localparam SHAPE_FITS_MACRO = (ADDR_W == MACRO_ADDR_W) && (DATA_W <= MACRO_DATA_W);
`ifdef ARBOR_ASAP7
  localparam MAP_TO_MACRO = 1;
`else
  localparam MAP_TO_MACRO = 0;
`endif

  generate
    if (MAP_TO_MACRO && SHAPE_FITS_MACRO) begin : g_macro
      wire [MACRO_DATA_W-1:0] sram_macro_wdata;
      // The padding bits read back as written (zero) and are not used.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [MACRO_DATA_W-1:0] sram_macro_rdata;
      /* verilator lint_on UNUSEDSIGNAL */

      assign sram_macro_wdata[DATA_W-1:0] = mem_wdata;
      if (DATA_W < MACRO_DATA_W) begin : g_pad
        assign sram_macro_wdata[MACRO_DATA_W-1:DATA_W] = {(MACRO_DATA_W - DATA_W) {1'b0}};
      end

      fakeram7_2048x39 u_macro (
          .clk(clk),
          .ce_in(mem_ce),
          .we_in(mem_we),
          .addr_in(mem_addr),
          .wd_in(sram_macro_wdata),
          .rd_out(sram_macro_rdata)
      );

      assign mem_rdata = sram_macro_rdata[DATA_W-1:0];
    end else if (MAP_TO_MACRO) begin : g_no_macro
      // The layout build has no macro of this depth and width, and a
      // behavioral array here would be synthesized as DEPTH x DATA_W flops
      // without a warning. Elaboration stops instead: this module is
      // deliberately not defined anywhere.
      arbor_sram_sp_no_macro_for_this_shape u_no_macro (.clk(clk));
    end else begin : g_model
      reg [DATA_W-1:0] sram_array[0:DEPTH-1];
      reg [DATA_W-1:0] sram_rdata_q;

      // This model changes read data only on a read. The macro also changes
      // rd_out on a write and leaves it undefined after a cycle with chip
      // enable low, so the design uses mem_rdata only in the cycle after a
      // read.
      always @(posedge clk) begin
        if (mem_ce) begin
          if (mem_we) begin
            sram_array[mem_addr] <= mem_wdata;
          end else begin
            sram_rdata_q <= sram_array[mem_addr];
          end
        end
      end

      assign mem_rdata = sram_rdata_q;
    end
  endgenerate

endmodule
