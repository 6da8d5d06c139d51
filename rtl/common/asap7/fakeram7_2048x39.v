// Simulation model of the ASAP7 fakeram7_2048x39 macro, written from its
// Liberty and LEF views: one port, 2048 x 39 bits, no write mask, read data
// launched by the clock edge of the read. Read data after a write or after a
// cycle with chip enable low is undefined (X).

module fakeram7_2048x39 (
    rd_out,
    addr_in,
    we_in,
    wd_in,
    clk,
    ce_in
);
  // Literal widths: the layout flow reads this module as a black box, which
  // must carry no parameters beyond the macro's own pins.
  output reg [38:0] rd_out;
  input wire [10:0] addr_in;
  input wire we_in;
  input wire [38:0] wd_in;
  input wire clk;
  input wire ce_in;

  reg [38:0] macro_array[0:2047];
  integer word_index;

  // An unknown (X or Z) chip enable, or an unknown write enable or address
  // in an access, may have written any word: every word becomes X, so the
  // fault shows in a 4-state simulator instead of passing as a skipped
  // write. Verilator has no X or Z here, and takes the plain write.
  always @(posedge clk) begin
    if ((^ce_in === 1'bx) || (ce_in && (^{we_in, addr_in} === 1'bx))) begin
      for (word_index = 0; word_index < 2048; word_index = word_index + 1) begin
        macro_array[word_index] <= {39{1'bx}};
      end
    end else if (ce_in && we_in) begin
      macro_array[addr_in] <= wd_in;
    end
  end

  // Only a read cycle defines rd_out; a design that uses it after a write or
  // an idle cycle reads X (random values under Verilator's --x-assign).
  always @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= macro_array[addr_in];
    end else begin
      rd_out <= {39{1'bx}};
    end
  end

endmodule
