// arbor_t1enc top level: JPEG 2000 tier-1 block encoder (annex D context
// modelling and the annex C MQ coder) behind an APB register file, with a
// sample input stream and a 32-bit codeword and record output stream.
// Wiring, the six memory instances and the code-block memory slot multiplexer.

module arbor_t1enc (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq,
    cb_valid,
    cb_ready,
    cb_data,
    cb_last,
    cw_valid,
    cw_ready,
    cw_data,
    cw_rec,
    cw_bytes,
    cw_last
);
  parameter MAG_W = 17;
  `include "arbor_t1enc_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [APB_ADDR_W-1:0] apb_paddr;
  input wire [APB_DATA_W-1:0] apb_pwdata;
  input wire [APB_DATA_W/8-1:0] apb_pstrb;
  output wire [APB_DATA_W-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;
  output wire irq;
  input wire cb_valid;
  output wire cb_ready;
  input wire [SMP_W-1:0] cb_data;
  input wire cb_last;
  output wire cw_valid;
  input wire cw_ready;
  output wire [CW_W-1:0] cw_data;
  output wire cw_rec;
  output wire [CW_BYTES_W-1:0] cw_bytes;
  output wire cw_last;

  // ---------------------------------------------------------------------------
  // Unit outputs, named after the driving unit's ports
  // ---------------------------------------------------------------------------
  // Registers
  wire regs_desc_valid;
  wire [SIDE_W-1:0] regs_desc_width;
  wire [SIDE_W-1:0] regs_desc_height;
  wire [ORIENT_W-1:0] regs_desc_orient;
  wire [STYLE_W-1:0] regs_desc_style;
  wire regs_desc_fmt;
  // Load
  wire ld_desc_pop;
  wire ld_active;
  wire ld_short_err;
  wire ld_long_err;
  wire ld_range_err;
  wire [CBM_BANKS-1:0] ld_cbm_ce;
  wire [CBM_BANKS*CBM_ADDR_W-1:0] ld_cbm_addr;
  wire [CBM_BANKS*CBM_DATA_W-1:0] ld_cbm_wdata;
  wire ld_blk_valid;
  wire ld_blk_buf;
  wire [SIDE_W-1:0] ld_blk_width;
  wire [SIDE_W-1:0] ld_blk_height;
  wire [ORIENT_W-1:0] ld_blk_orient;
  wire [STYLE_W-1:0] ld_blk_style;
  wire ld_blk_fmt;
  wire [SEQ_W-1:0] ld_blk_seq;
  wire [PLANE_W-1:0] ld_blk_planes;
  wire ld_blk_discard;
  wire [CAUSE_W-1:0] ld_blk_cause;
  // Context modeller
  wire ctx_blk_ready;
  wire ctx_buf_release;
  wire ctx_buf_release_id;
  wire ctx_active;
  wire [PLANE_W-1:0] ctx_plane;
  wire [PTYPE_W-1:0] ctx_ptype;
  wire ctx_slot;
  wire ctx_cbm_ce;
  wire [CBM_ADDR_W-1:0] ctx_cbm_addr;
  wire [STM_BANKS-1:0] ctx_stm_ce;
  wire [STM_BANKS-1:0] ctx_stm_we;
  wire [STM_BANKS*STM_ADDR_W-1:0] ctx_stm_addr;
  wire [STM_BANKS*STM_DATA_W-1:0] ctx_stm_wdata;
  wire ctx_mq_valid;
  wire [OP_W-1:0] ctx_mq_op;
  wire [CX_W-1:0] ctx_mq_cx;
  wire ctx_mq_bit;
  wire [INFO_W-1:0] ctx_mq_info;
  // MQ coder
  wire mq_ctx_ready;
  wire mq_out_valid;
  wire [KIND_W-1:0] mq_out_kind;
  wire [7:0] mq_out_byte;
  wire [INFO_W-1:0] mq_out_info;
  // Packer and output
  wire out_mq_ready;
  wire out_active;
  wire out_block_done;
  wire out_marker_done;
  // Memory read data, unregistered, bank j at [j*DATA_W +: DATA_W]
  wire [CBM_BANKS*CBM_DATA_W-1:0] cbm_rdata;
  wire [STM_BANKS*STM_DATA_W-1:0] stm_rdata;

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------
  arbor_t1enc_regs #(
      .MAG_W(MAG_W)
  ) u_regs (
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
      .regs_desc_valid(regs_desc_valid),
      .regs_desc_width(regs_desc_width),
      .regs_desc_height(regs_desc_height),
      .regs_desc_orient(regs_desc_orient),
      .regs_desc_style(regs_desc_style),
      .regs_desc_fmt(regs_desc_fmt),
      .ld_desc_pop(ld_desc_pop),
      .ld_active(ld_active),
      .ctx_active(ctx_active),
      .ctx_plane(ctx_plane),
      .ctx_ptype(ctx_ptype),
      .out_active(out_active),
      .ld_short_err(ld_short_err),
      .ld_long_err(ld_long_err),
      .ld_range_err(ld_range_err),
      .out_block_done(out_block_done),
      .out_marker_done(out_marker_done),
      .irq(irq)
  );

  arbor_t1enc_load #(
      .MAG_W(MAG_W)
  ) u_load (
      .clk(clk),
      .rst_n(rst_n),
      .cb_valid(cb_valid),
      .cb_data(cb_data),
      .cb_last(cb_last),
      .cb_ready(cb_ready),
      .regs_desc_valid(regs_desc_valid),
      .regs_desc_width(regs_desc_width),
      .regs_desc_height(regs_desc_height),
      .regs_desc_orient(regs_desc_orient),
      .regs_desc_style(regs_desc_style),
      .regs_desc_fmt(regs_desc_fmt),
      .ld_desc_pop(ld_desc_pop),
      .ld_active(ld_active),
      .ld_short_err(ld_short_err),
      .ld_long_err(ld_long_err),
      .ld_range_err(ld_range_err),
      .ctx_slot(ctx_slot),
      .ld_cbm_ce(ld_cbm_ce),
      .ld_cbm_addr(ld_cbm_addr),
      .ld_cbm_wdata(ld_cbm_wdata),
      .ld_blk_valid(ld_blk_valid),
      .ctx_blk_ready(ctx_blk_ready),
      .ld_blk_buf(ld_blk_buf),
      .ld_blk_width(ld_blk_width),
      .ld_blk_height(ld_blk_height),
      .ld_blk_orient(ld_blk_orient),
      .ld_blk_style(ld_blk_style),
      .ld_blk_fmt(ld_blk_fmt),
      .ld_blk_seq(ld_blk_seq),
      .ld_blk_planes(ld_blk_planes),
      .ld_blk_discard(ld_blk_discard),
      .ld_blk_cause(ld_blk_cause),
      .ctx_buf_release(ctx_buf_release),
      .ctx_buf_release_id(ctx_buf_release_id)
  );

  arbor_t1enc_ctx #(
      .MAG_W(MAG_W)
  ) u_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .ld_blk_valid(ld_blk_valid),
      .ctx_blk_ready(ctx_blk_ready),
      .ld_blk_buf(ld_blk_buf),
      .ld_blk_width(ld_blk_width),
      .ld_blk_height(ld_blk_height),
      .ld_blk_orient(ld_blk_orient),
      .ld_blk_style(ld_blk_style),
      .ld_blk_fmt(ld_blk_fmt),
      .ld_blk_seq(ld_blk_seq),
      .ld_blk_planes(ld_blk_planes),
      .ld_blk_discard(ld_blk_discard),
      .ld_blk_cause(ld_blk_cause),
      .ctx_buf_release(ctx_buf_release),
      .ctx_buf_release_id(ctx_buf_release_id),
      .ctx_active(ctx_active),
      .ctx_plane(ctx_plane),
      .ctx_ptype(ctx_ptype),
      .ctx_slot(ctx_slot),
      .ctx_cbm_ce(ctx_cbm_ce),
      .ctx_cbm_addr(ctx_cbm_addr),
      .cbm_rdata(cbm_rdata),
      .ctx_stm_ce(ctx_stm_ce),
      .ctx_stm_we(ctx_stm_we),
      .ctx_stm_addr(ctx_stm_addr),
      .ctx_stm_wdata(ctx_stm_wdata),
      .stm_rdata(stm_rdata),
      .ctx_mq_valid(ctx_mq_valid),
      .mq_ctx_ready(mq_ctx_ready),
      .ctx_mq_op(ctx_mq_op),
      .ctx_mq_cx(ctx_mq_cx),
      .ctx_mq_bit(ctx_mq_bit),
      .ctx_mq_info(ctx_mq_info)
  );

  arbor_t1enc_mq #(
      .MAG_W(MAG_W)
  ) u_mq (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_mq_valid(ctx_mq_valid),
      .mq_ctx_ready(mq_ctx_ready),
      .ctx_mq_op(ctx_mq_op),
      .ctx_mq_cx(ctx_mq_cx),
      .ctx_mq_bit(ctx_mq_bit),
      .ctx_mq_info(ctx_mq_info),
      .mq_out_valid(mq_out_valid),
      .out_mq_ready(out_mq_ready),
      .mq_out_kind(mq_out_kind),
      .mq_out_byte(mq_out_byte),
      .mq_out_info(mq_out_info)
  );

  arbor_t1enc_out #(
      .MAG_W(MAG_W)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .mq_out_valid(mq_out_valid),
      .out_mq_ready(out_mq_ready),
      .mq_out_kind(mq_out_kind),
      .mq_out_byte(mq_out_byte),
      .mq_out_info(mq_out_info),
      .cw_valid(cw_valid),
      .cw_ready(cw_ready),
      .cw_data(cw_data),
      .cw_rec(cw_rec),
      .cw_bytes(cw_bytes),
      .cw_last(cw_last),
      .out_active(out_active),
      .out_block_done(out_block_done),
      .out_marker_done(out_marker_done)
  );

  // ---------------------------------------------------------------------------
  // Code-block memory: four row banks, one port each, shared in time. In read
  // slots the modeller's flops drive all four banks with one address; in
  // write slots each bank takes the load's own port flops. ctx_slot is a
  // flop, so every macro input still comes from a flop through one mux.
  // ---------------------------------------------------------------------------
  wire cbm_read_slot = (ctx_slot == SLOT_READ);
  wire cbm_we = ~cbm_read_slot;
  wire [CBM_BANKS-1:0] cbm_ce;
  wire [CBM_BANKS*CBM_ADDR_W-1:0] cbm_addr;

  genvar bank;
  generate
    for (bank = 0; bank < CBM_BANKS; bank = bank + 1) begin : g_cbm
      assign cbm_ce[bank] = cbm_read_slot ? ctx_cbm_ce : ld_cbm_ce[bank];
      assign cbm_addr[bank*CBM_ADDR_W+:CBM_ADDR_W] =
          cbm_read_slot ? ctx_cbm_addr : ld_cbm_addr[bank*CBM_ADDR_W+:CBM_ADDR_W];

      arbor_sram_sp #(
          .ADDR_W(CBM_ADDR_W),
          .DATA_W(CBM_DATA_W)
      ) u_cbm (
          .clk(clk),
          .mem_ce(cbm_ce[bank]),
          .mem_we(cbm_we),
          .mem_addr(cbm_addr[bank*CBM_ADDR_W+:CBM_ADDR_W]),
          .mem_wdata(ld_cbm_wdata[bank*CBM_DATA_W+:CBM_DATA_W]),
          .mem_rdata(cbm_rdata[bank*CBM_DATA_W+:CBM_DATA_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // State memory: two banks split by stripe parity, the modeller's alone
  // ---------------------------------------------------------------------------
  arbor_sram_sp #(
      .ADDR_W(STM_ADDR_W),
      .DATA_W(STM_DATA_W)
  ) u_stm0 (
      .clk(clk),
      .mem_ce(ctx_stm_ce[0]),
      .mem_we(ctx_stm_we[0]),
      .mem_addr(ctx_stm_addr[0*STM_ADDR_W+:STM_ADDR_W]),
      .mem_wdata(ctx_stm_wdata[0*STM_DATA_W+:STM_DATA_W]),
      .mem_rdata(stm_rdata[0*STM_DATA_W+:STM_DATA_W])
  );

  arbor_sram_sp #(
      .ADDR_W(STM_ADDR_W),
      .DATA_W(STM_DATA_W)
  ) u_stm1 (
      .clk(clk),
      .mem_ce(ctx_stm_ce[1]),
      .mem_we(ctx_stm_we[1]),
      .mem_addr(ctx_stm_addr[1*STM_ADDR_W+:STM_ADDR_W]),
      .mem_wdata(ctx_stm_wdata[1*STM_DATA_W+:STM_DATA_W]),
      .mem_rdata(stm_rdata[1*STM_DATA_W+:STM_DATA_W])
  );

endmodule
