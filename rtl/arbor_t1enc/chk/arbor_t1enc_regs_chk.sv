// arbor_t1enc register checker: a reference copy of the descriptor queue
// built from the bus (a DESC write answered without PSLVERR is a push) and
// the load's pops. The count stays in 0..QUEUE_DEPTH and equals pushes minus
// pops; no pop when empty; a DESC write errs exactly when it is illegal or
// finds the queue full; the head is the oldest entry, stable between pops.
// Also: sticky bits move only by their event or a W1C write; irq follows.

module arbor_t1enc_regs_chk (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pslverr,
    regs_qcount_q,
    regs_desc_valid,
    regs_desc_width,
    regs_desc_height,
    regs_desc_orient,
    regs_desc_style,
    regs_desc_fmt,
    ld_desc_pop,
    regs_sticky_q,
    regs_irq_en_q,
    ld_short_err,
    ld_long_err,
    ld_range_err,
    out_block_done,
    out_marker_done,
    irq
);
  parameter MAG_W = 17;
  `include "arbor_t1enc_defs.vh"

  localparam int ENTRY_W = 2 * SIDE_W + ORIENT_W + STYLE_W + 1;

  input logic clk;
  // disable iff samples the asynchronous reset on the clock, as a checker
  // should; Verilator reports that as mixed synchronous and async use.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic apb_psel;
  input logic apb_penable;
  input logic apb_pwrite;
  input logic [APB_ADDR_W-1:0] apb_paddr;
  input logic [APB_DATA_W-1:0] apb_pwdata;
  input logic [APB_DATA_W/8-1:0] apb_pstrb;
  input logic apb_pslverr;
  input logic [QCOUNT_W-1:0] regs_qcount_q;
  input logic regs_desc_valid;
  input logic [SIDE_W-1:0] regs_desc_width;
  input logic [SIDE_W-1:0] regs_desc_height;
  input logic [ORIENT_W-1:0] regs_desc_orient;
  input logic [STYLE_W-1:0] regs_desc_style;
  input logic regs_desc_fmt;
  input logic ld_desc_pop;
  input logic [STICKY_W-1:0] regs_sticky_q;
  input logic [STICKY_W-1:0] regs_irq_en_q;
  input logic ld_short_err;
  input logic ld_long_err;
  input logic ld_range_err;
  input logic out_block_done;
  input logic out_marker_done;
  input logic irq;

  default clocking regs_cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A descriptor word's legality, from the DESC field table.
  function automatic bit desc_legal(input logic [APB_DATA_W-1:0] word,
                                    input logic [APB_DATA_W/8-1:0] strb);
    int width;
    int height;
    width = int'(word[DESC_WIDTH_LSB+:SIDE_W]);
    height = int'(word[DESC_HEIGHT_LSB+:SIDE_W]);
    desc_legal = (strb == '1) && (word & DESC_RESERVED_MASK) == '0
        && width >= 1 && width <= CB_SIDE_MAX && height >= 1 && height <= CB_SIDE_MAX
        && !word[DESC_STYLE_LSB+STYLE_PTERM_BIT];
  endfunction

  function automatic logic [ENTRY_W-1:0] desc_entry(input logic [APB_DATA_W-1:0] word);
    desc_entry = {
      word[DESC_FMT_BIT],
      word[DESC_STYLE_LSB+:STYLE_W],
      word[DESC_ORIENT_LSB+:ORIENT_W],
      word[DESC_HEIGHT_LSB+:SIDE_W],
      word[DESC_WIDTH_LSB+:SIDE_W]
    };
  endfunction

  wire chk_setup = apb_psel && !apb_penable;
  wire chk_access = apb_psel && apb_penable;
  wire chk_desc_setup = chk_setup && apb_pwrite && (apb_paddr == REG_DESC);
  wire chk_desc_access = chk_access && apb_pwrite && (apb_paddr == REG_DESC);
  wire chk_push = chk_desc_access && !apb_pslverr;
  wire [ENTRY_W-1:0] chk_head = {
    regs_desc_fmt, regs_desc_style, regs_desc_orient, regs_desc_height, regs_desc_width
  };

  // ---------------------------------------------------------------------------
  // Reference queue
  // ---------------------------------------------------------------------------
  logic [ENTRY_W-1:0] chk_model[$];
  int chk_model_count;
  assign chk_model_count = chk_model.size();

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_model.delete();
    end else begin
      if (ld_desc_pop && chk_model.size() > 0) begin
        void'(chk_model.pop_front());
      end
      if (chk_push) begin
        chk_model.push_back(desc_entry(apb_pwdata));
      end
    end
  end

  // The verdict expected at the access phase, judged at the setup edge: an
  // illegal word errs; a legal one errs when the queue is full after a pop
  // taken at that edge.
  logic chk_expect_err_q;
  logic chk_expect_full_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_expect_err_q  <= 1'b0;
      chk_expect_full_q <= 1'b0;
    end else if (chk_desc_setup) begin
      chk_expect_full_q <= desc_legal(
          apb_pwdata, apb_pstrb
      ) && (chk_model_count - int'(ld_desc_pop) >= QUEUE_DEPTH);
      chk_expect_err_q <= !desc_legal(
          apb_pwdata, apb_pstrb
      ) || (chk_model_count - int'(ld_desc_pop) >= QUEUE_DEPTH);
    end
  end

  p_desc_verdict :
  assert property (chk_desc_access |-> apb_pslverr == chk_expect_err_q)
  else
    $error(
        "regs: DESC write %h answered PSLVERR %b, expected %b (queue full %b)",
        apb_pwdata,
        apb_pslverr,
        chk_expect_err_q,
        chk_expect_full_q
    );

  p_count_in_range :
  assert property (int'(regs_qcount_q) <= QUEUE_DEPTH)
  else $error("regs: queue count %0d above %0d", regs_qcount_q, QUEUE_DEPTH);

  p_count_is_pushes_minus_pops :
  assert property (int'(regs_qcount_q) == chk_model_count)
  else $error("regs: queue count %0d, pushes - pops = %0d", regs_qcount_q, chk_model_count);

  p_never_pushed_full :
  assert property (chk_push |-> chk_model_count - int'(ld_desc_pop) < QUEUE_DEPTH)
  else $error("regs: descriptor pushed into a full queue");

  p_pop_only_valid :
  assert property (ld_desc_pop |-> regs_desc_valid && chk_model_count > 0)
  else $error("regs: pop from an empty queue");

  p_valid_is_not_empty :
  assert property (regs_desc_valid == (chk_model_count > 0))
  else $error("regs: regs_desc_valid %b with %0d queued", regs_desc_valid, chk_model_count);

  p_head_is_oldest :
  assert property (regs_desc_valid && chk_model_count > 0 |-> chk_head == chk_model[0])
  else $error("regs: head %h, oldest queued descriptor %h", chk_head, chk_model[0]);

  p_head_stable :
  assert property (regs_desc_valid && !ld_desc_pop |=> $stable(chk_head))
  else $error("regs: head changed without a pop");

  // ---------------------------------------------------------------------------
  // Sticky bits and the interrupt
  // ---------------------------------------------------------------------------
  logic [STICKY_W-1:0] chk_event;
  logic [STICKY_W-1:0] chk_clear;
  always_comb begin
    chk_event = '0;
    chk_event[STICKY_BLOCK_DONE] = out_block_done;
    chk_event[STICKY_MARKER_DONE] = out_marker_done;
    chk_event[STICKY_SHORT_ERR] = ld_short_err;
    chk_event[STICKY_LONG_ERR] = ld_long_err;
    chk_event[STICKY_RANGE_ERR] = ld_range_err;
    chk_event[STICKY_DESC_ERR] = chk_desc_access && apb_pslverr && !chk_expect_full_q;
    chk_event[STICKY_QFULL_ERR] = chk_desc_access && apb_pslverr && chk_expect_full_q;
    chk_clear = '0;
    if (chk_access && apb_pwrite && apb_paddr == REG_STICKY && apb_pstrb[0]) begin
      chk_clear = apb_pwdata[STICKY_W-1:0];
    end
  end

  // The expected STICKY, one edge on: an event beats a clear of its bit.
  logic [STICKY_W-1:0] chk_sticky_expect_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_sticky_expect_q <= '0;
    end else begin
      chk_sticky_expect_q <= chk_event | (regs_sticky_q & ~chk_clear);
    end
  end

  p_sticky_next :
  assert property (regs_sticky_q == chk_sticky_expect_q)
  else $error("regs: STICKY %h, its events and clears give %h", regs_sticky_q, chk_sticky_expect_q);

  p_irq_level :
  assert property (irq == |(regs_sticky_q & regs_irq_en_q))
  else $error("regs: irq %b with STICKY %h and IRQ_EN %h", irq, regs_sticky_q, regs_irq_en_q);

endmodule

bind arbor_t1enc_regs arbor_t1enc_regs_chk #(
    .MAG_W(MAG_W)
) u_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite(apb_pwrite),
    .apb_paddr(apb_paddr),
    .apb_pwdata(apb_pwdata),
    .apb_pstrb(apb_pstrb),
    .apb_pslverr(apb_pslverr),
    .regs_qcount_q(regs_qcount_q),
    .regs_desc_valid(regs_desc_valid),
    .regs_desc_width(regs_desc_width),
    .regs_desc_height(regs_desc_height),
    .regs_desc_orient(regs_desc_orient),
    .regs_desc_style(regs_desc_style),
    .regs_desc_fmt(regs_desc_fmt),
    .ld_desc_pop(ld_desc_pop),
    .regs_sticky_q(regs_sticky_q),
    .regs_irq_en_q(regs_irq_en_q),
    .ld_short_err(ld_short_err),
    .ld_long_err(ld_long_err),
    .ld_range_err(ld_range_err),
    .out_block_done(out_block_done),
    .out_marker_done(out_marker_done),
    .irq(irq)
);
