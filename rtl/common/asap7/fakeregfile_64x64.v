// Simulation model of the ASAP7 fakeregfile_64x64 macro, written from its
// Liberty and LEF views: 64 words of 64 bits, a read port clocked by rclk and
// a write port clocked by wclk with a per-bit write mask, enables active
// high. Read data is launched by the rclk edge of a read and is undefined (X)
// after any other rclk edge and in the bits a same-edge write overwrites.

module fakeregfile_64x64 (
    rdata_out,
    wdata_in,
    raddr_in,
    waddr_in,
    wmask_in,
    wen_in,
    ren_in,
    wclk,
    rclk
);
  // Literal widths and no parameters: the layout flow reads this module as a
  // black box with exactly the macro's pins (LEF pin order).
  output reg [63:0] rdata_out;
  input wire [63:0] wdata_in;
  input wire [5:0] raddr_in;
  input wire [5:0] waddr_in;
  input wire [63:0] wmask_in;
  input wire wen_in;
  input wire ren_in;
  input wire wclk;
  input wire rclk;

  reg [63:0] regfile_word[0:63];

  // Write port: a bit whose mask bit is 1 takes the write data, the others
  // keep their value (the Liberty memory_write group lists wmask_in beside
  // wdata_in on wclk).
  integer wr_bit;
  always @(posedge wclk) begin
    if (wen_in) begin
      for (wr_bit = 0; wr_bit < 64; wr_bit = wr_bit + 1) begin
        if (wmask_in[wr_bit]) begin
          regfile_word[waddr_in][wr_bit] <= wdata_in[wr_bit];
        end
      end
    end
  end

  // Read port. The views define no read-during-write result, so with both
  // clocks on one net a read of the word being written returns X in the bits
  // that write changes; the bits its mask keeps read their stored value. The
  // 0.218 ns clock-to-output delay of the Liberty view is not modelled.
  integer rd_bit;
  always @(posedge rclk) begin
    for (rd_bit = 0; rd_bit < 64; rd_bit = rd_bit + 1) begin
      if (!ren_in) begin
        rdata_out[rd_bit] <= 1'bx;
      end else if (wen_in && (waddr_in == raddr_in) && wmask_in[rd_bit]) begin
        rdata_out[rd_bit] <= 1'bx;
      end else begin
        rdata_out[rd_bit] <= regfile_word[raddr_in][rd_bit];
      end
    end
  end

endmodule
