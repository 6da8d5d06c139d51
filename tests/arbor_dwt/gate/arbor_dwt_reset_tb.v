// Gate-level reset check of arbor-dwt: the netlist starts from X, rst_n is
// held low with the inputs idle, then released; every control output must
// be known (0 or 1) in every cycle after the release and through two APB
// reads, of ID and of VERSION, which must read the specification's values.

`timescale 1ns / 1ps

module arbor_dwt_reset_tb;
  parameter PIX_W = 8;
  parameter MAX_TILE = 64;
  parameter LEVELS_MAX = 3;
  // Cycles with rst_n low, then cycles checked after its release.
  parameter RESET_CYCLES = 4;
  parameter RUN_CYCLES = 200;
  `include "arbor_dwt_defs.vh"

  localparam real HALF_PERIOD_NS = 1.25;
  localparam integer CONTROL_OUTPUTS = 7;
  localparam integer REPORTED_FAULTS = 10;
  // The specification's register map, typed here so that the netlist is
  // checked against it and not against the design's include file: ID reads
  // "ADWT", VERSION release 2.0.
  localparam [APB_ADDR_W-1:0] SPEC_REG_ID = 8'h00;
  localparam [APB_ADDR_W-1:0] SPEC_REG_VERSION = 8'h30;
  localparam [APB_DATA_W-1:0] SPEC_ID = 32'h4144_5754;
  localparam [APB_DATA_W-1:0] SPEC_VERSION = 32'h0000_0200;

  reg clk;
  reg rst_n;
  reg apb_psel;
  reg apb_penable;
  reg apb_pwrite;
  reg [APB_ADDR_W-1:0] apb_paddr;
  reg [APB_DATA_W-1:0] apb_pwdata;
  reg [APB_DATA_W/8-1:0] apb_pstrb;
  reg pix_valid;
  reg [LANES*PIX_W-1:0] pix_data;
  reg pix_last;
  reg coef_ready;
  wire [APB_DATA_W-1:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;
  wire irq;
  wire pix_ready;
  wire coef_valid;
  wire [LANES*COEF_W-1:0] coef_data;
  wire [LANES-1:0] coef_lanes;
  wire [LEVEL_W-1:0] coef_level;
  wire [1:0] coef_band;
  wire [POS_W-1:0] coef_row;
  wire [POS_W-1:0] coef_col;
  wire coef_last;
  wire coef_abort;

  // The netlist has no parameters: its port widths are those of the
  // parameter set it was synthesized at, which this bench must be given.
  arbor_dwt u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq(irq),
      .pix_valid(pix_valid),
      .pix_ready(pix_ready),
      .pix_data(pix_data),
      .pix_last(pix_last),
      .coef_valid(coef_valid),
      .coef_ready(coef_ready),
      .coef_data(coef_data),
      .coef_lanes(coef_lanes),
      .coef_level(coef_level),
      .coef_band(coef_band),
      .coef_row(coef_row),
      .coef_col(coef_col),
      .coef_last(coef_last),
      .coef_abort(coef_abort)
  );

  wire [CONTROL_OUTPUTS-1:0] control_outputs = {
    pix_ready, coef_valid, coef_last, coef_abort, irq, apb_pready, apb_pslverr
  };

  integer faults;
  integer checked_cycles;
  integer cycle_index;
  reg x_before_reset;
  // Per control output (bit order of control_outputs): ever unknown after
  // the release of reset.
  reg [CONTROL_OUTPUTS-1:0] ever_unknown;
  integer bit_index;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD_NS) clk = ~clk;
  end

  // 1 when any bit of the value is X or Z.
  function automatic control_unknown;
    input [CONTROL_OUTPUTS-1:0] value;
    begin
      control_unknown = ^value === 1'bx;
    end
  endfunction

  task automatic report_control;
    input [8*24-1:0] when;
    begin
      $display(
          "gate reset: %0s: pix_ready=%b coef_valid=%b coef_last=%b coef_abort=%b irq=%b apb_pready=%b apb_pslverr=%b",
          when, pix_ready, coef_valid, coef_last, coef_abort, irq, apb_pready, apb_pslverr);
    end
  endtask

  task automatic check_control;
    input [8*24-1:0] when;
    begin
      checked_cycles = checked_cycles + 1;
      for (bit_index = 0; bit_index < CONTROL_OUTPUTS; bit_index = bit_index + 1) begin
        if (control_outputs[bit_index] !== 1'b0 && control_outputs[bit_index] !== 1'b1) begin
          ever_unknown[bit_index] = 1'b1;
        end
      end
      if (control_unknown(control_outputs)) begin
        faults = faults + 1;
        if (faults <= REPORTED_FAULTS) begin
          $display("gate reset: FAULT at %0t (%0s): control output unknown", $realtime, when);
          report_control(when);
        end
      end
    end
  endtask

  task automatic report_data;
    input [8*24-1:0] when;
    begin
      $display("gate reset: %0s: data outputs %0s%0s%0s%0s%0s%0s%0s", when,
               (^apb_prdata === 1'bx) ? "apb_prdata=X " : "apb_prdata known ",
               (^coef_data === 1'bx) ? "coef_data=X " : "coef_data known ",
               (^coef_lanes === 1'bx) ? "coef_lanes=X " : "coef_lanes known ",
               (^coef_level === 1'bx) ? "coef_level=X " : "coef_level known ",
               (^coef_band === 1'bx) ? "coef_band=X " : "coef_band known ",
               (^coef_row === 1'bx) ? "coef_row=X " : "coef_row known ",
               (^coef_col === 1'bx) ? "coef_col=X" : "coef_col known");
    end
  endtask

  // One APB read: setup phase, then access phase, driven just after rising
  // edges and checked at the falling edge of each cycle; the read data must
  // be the expected word. The labels name the register in fault reports.
  task automatic apb_read_check;
    input [APB_ADDR_W-1:0] address;
    input [APB_DATA_W-1:0] expected;
    input [8*24-1:0] name;
    input [8*24-1:0] setup_label;
    input [8*24-1:0] access_label;
    begin
      @(posedge clk);
      #0.1;
      apb_psel  = 1'b1;
      apb_paddr = address;
      @(negedge clk);
      check_control(setup_label);
      @(posedge clk);
      #0.1;
      apb_penable = 1'b1;
      @(negedge clk);
      check_control(access_label);
      report_control(access_label);
      if (apb_pready !== 1'b1) begin
        faults = faults + 1;
        $display("gate reset: FAULT: apb_pready is %b in the access phase of %0s", apb_pready,
                 name);
      end
      if (apb_pslverr !== 1'b0) begin
        faults = faults + 1;
        $display("gate reset: FAULT: apb_pslverr is %b on the read of %0s", apb_pslverr, name);
      end
      if (apb_prdata !== expected) begin
        faults = faults + 1;
        $display("gate reset: FAULT: %0s reads %h, expected %h", name, apb_prdata, expected);
      end else begin
        $display("gate reset: %0s reads %h", name, apb_prdata);
      end
      @(posedge clk);
      #0.1;
      inputs_idle();
    end
  endtask

  task automatic inputs_idle;
    begin
      apb_psel = 1'b0;
      apb_penable = 1'b0;
      apb_pwrite = 1'b0;
      apb_paddr = {APB_ADDR_W{1'b0}};
      apb_pwdata = {APB_DATA_W{1'b0}};
      apb_pstrb = {(APB_DATA_W / 8) {1'b0}};
      pix_valid = 1'b0;
      pix_data = {(LANES * PIX_W) {1'b0}};
      pix_last = 1'b0;
      // A DMA sink with room: a beat, if one appeared, would transfer.
      coef_ready = 1'b1;
    end
  endtask

  initial begin
    $timeformat(-9, 2, " ns", 0);
    faults = 0;
    ever_unknown = {CONTROL_OUTPUTS{1'b0}};
    checked_cycles = 0;
    // Power-up: the inputs are unknown too until the SoC drives reset.
    rst_n = 1'bx;
    apb_psel = 1'bx;
    apb_penable = 1'bx;
    apb_pwrite = 1'bx;
    apb_paddr = {APB_ADDR_W{1'bx}};
    apb_pwdata = {APB_DATA_W{1'bx}};
    apb_pstrb = {(APB_DATA_W / 8) {1'bx}};
    pix_valid = 1'bx;
    pix_data = {(LANES * PIX_W) {1'bx}};
    pix_last = 1'bx;
    coef_ready = 1'bx;
    #0.5;
    report_control("before reset");
    x_before_reset = control_unknown(control_outputs);
    // Reset asserted between edges with the inputs idle.
    rst_n = 1'b0;
    inputs_idle();
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    report_control("last cycle of reset");
    rst_n = 1'b1;
    for (cycle_index = 0; cycle_index < RUN_CYCLES; cycle_index = cycle_index + 1) begin
      @(negedge clk);
      check_control("idle after reset");
    end
    report_control("idle after reset");
    report_data("idle after reset");
    apb_read_check(SPEC_REG_ID, SPEC_ID, "ID", "ID setup phase", "ID access phase");
    apb_read_check(SPEC_REG_VERSION, SPEC_VERSION, "VERSION", "VERSION setup phase",
                   "VERSION access phase");
    for (cycle_index = 0; cycle_index < 20; cycle_index = cycle_index + 1) begin
      @(negedge clk);
      check_control("after the APB reads");
    end
    report_data("after the APB reads");
    if (!x_before_reset) begin
      faults = faults + 1;
      $display(
          "gate reset: FAULT: no control output was X before reset (bench did not start from X)");
    end
    if (faults == 0) begin
      $display("gate reset: PASS: control outputs known in all %0d cycles checked %0s",
               checked_cycles, "after reset, ID and VERSION as specified");
    end else begin
      $display("gate reset: FAIL: %0d faults in %0d cycles checked; %0s%0s%0s%0s%0s%0s%0s%0s",
               faults, checked_cycles, "see the FAULT lines; control outputs unknown after reset:",
               ever_unknown[6] ? " pix_ready" : "", ever_unknown[5] ? " coef_valid" : "",
               ever_unknown[4] ? " coef_last" : "", ever_unknown[3] ? " coef_abort" : "",
               ever_unknown[2] ? " irq" : "", ever_unknown[1] ? " apb_pready" : "",
               ever_unknown[0] ? " apb_pslverr" : "");
    end
    $finish;
  end

endmodule
