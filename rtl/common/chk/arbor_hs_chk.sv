// Valid/ready handshake checker shared by the arbor blocks: once valid is
// high it stays high, with the payload unchanged, until the transfer (valid
// and ready high on a rising edge). Generic, so this file has no bind of its
// own: the checkers of the stream owners instantiate it on their streams.

module arbor_hs_chk (
    clk,
    rst_n,
    valid,
    ready,
    payload
);
  parameter int PAYLOAD_W = 1;

  input logic clk;
  // disable iff samples the asynchronous reset on the clock, as a checker
  // should; Verilator reports that as mixed synchronous and async use.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic valid;
  input logic ready;
  input logic [PAYLOAD_W-1:0] payload;

  hs_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid)
  else $error("valid dropped before the transfer");

  hs_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(payload))
  else $error("payload changed while valid and not ready");

endmodule
