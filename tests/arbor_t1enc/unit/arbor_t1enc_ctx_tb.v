// Unit bench wrapper of the context modeller: arbor_t1enc_ctx with its memories
// as the top connects them (four code-block banks, two state banks), the
// bench's write port standing in for the load in write slots.

module arbor_t1enc_ctx_tb (
    clk,
    rst_n,
    ld_blk_valid,
    ld_blk_buf,
    ld_blk_width,
    ld_blk_height,
    ld_blk_orient,
    ld_blk_style,
    ld_blk_fmt,
    ld_blk_seq,
    ld_blk_planes,
    ld_blk_discard,
    ld_blk_cause,
    ctx_blk_ready,
    ctx_buf_release,
    ctx_buf_release_id,
    ctx_active,
    ctx_plane,
    ctx_ptype,
    ctx_slot,
    ctx_cbm_ce,
    ctx_cbm_addr,
    ctx_stm_ce,
    ctx_stm_we,
    ctx_stm_addr,
    tb_cbm_ce,
    tb_cbm_addr,
    tb_cbm_wdata,
    ctx_mq_valid,
    mq_ctx_ready,
    ctx_mq_op,
    ctx_mq_cx,
    ctx_mq_bit,
    ctx_mq_info
);
  parameter integer MAG_W = 17;
  `include "arbor_t1enc_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire ld_blk_valid;
  input wire ld_blk_buf;
  input wire [SIDE_W-1:0] ld_blk_width;
  input wire [SIDE_W-1:0] ld_blk_height;
  input wire [ORIENT_W-1:0] ld_blk_orient;
  input wire [STYLE_W-1:0] ld_blk_style;
  input wire ld_blk_fmt;
  input wire [SEQ_W-1:0] ld_blk_seq;
  input wire [PLANE_W-1:0] ld_blk_planes;
  input wire ld_blk_discard;
  input wire [CAUSE_W-1:0] ld_blk_cause;
  output wire ctx_blk_ready;
  output wire ctx_buf_release;
  output wire ctx_buf_release_id;
  output wire ctx_active;
  output wire [PLANE_W-1:0] ctx_plane;
  output wire [PTYPE_W-1:0] ctx_ptype;
  output wire ctx_slot;
  output wire ctx_cbm_ce;
  output wire [CBM_ADDR_W-1:0] ctx_cbm_addr;
  output wire [STM_BANKS-1:0] ctx_stm_ce;
  output wire [STM_BANKS-1:0] ctx_stm_we;
  output wire [STM_BANKS*STM_ADDR_W-1:0] ctx_stm_addr;
  input wire [CBM_BANKS-1:0] tb_cbm_ce;
  input wire [CBM_BANKS*CBM_ADDR_W-1:0] tb_cbm_addr;
  input wire [CBM_BANKS*CBM_DATA_W-1:0] tb_cbm_wdata;
  output wire ctx_mq_valid;
  input wire mq_ctx_ready;
  output wire [OP_W-1:0] ctx_mq_op;
  output wire [CX_W-1:0] ctx_mq_cx;
  output wire ctx_mq_bit;
  output wire [INFO_W-1:0] ctx_mq_info;

  wire [CBM_BANKS*CBM_DATA_W-1:0] cbm_rdata;
  wire [STM_BANKS*STM_DATA_W-1:0] ctx_stm_wdata;
  wire [STM_BANKS*STM_DATA_W-1:0] stm_rdata;

  arbor_t1enc_ctx #(
      .MAG_W(MAG_W)
  ) u_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .ld_blk_valid(ld_blk_valid),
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
      .ctx_blk_ready(ctx_blk_ready),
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

  // Code-block banks: the modeller's read port in read slots, the bench's
  // write port in write slots, as the top's slot multiplexer connects them.
  genvar bank;
  generate
    for (bank = 0; bank < CBM_BANKS; bank = bank + 1) begin : g_cbm
      wire read_slot = (ctx_slot == SLOT_READ);
      arbor_sram_sp #(
          .ADDR_W(CBM_ADDR_W),
          .DATA_W(CBM_DATA_W)
      ) u_cbm (
          .clk(clk),
          .mem_ce(read_slot ? ctx_cbm_ce : tb_cbm_ce[bank]),
          .mem_we(~read_slot),
          .mem_addr(read_slot ? ctx_cbm_addr : tb_cbm_addr[bank*CBM_ADDR_W+:CBM_ADDR_W]),
          .mem_wdata(tb_cbm_wdata[bank*CBM_DATA_W+:CBM_DATA_W]),
          .mem_rdata(cbm_rdata[bank*CBM_DATA_W+:CBM_DATA_W])
      );
    end
    for (bank = 0; bank < STM_BANKS; bank = bank + 1) begin : g_stm
      arbor_sram_sp #(
          .ADDR_W(STM_ADDR_W),
          .DATA_W(STM_DATA_W)
      ) u_stm (
          .clk(clk),
          .mem_ce(ctx_stm_ce[bank]),
          .mem_we(ctx_stm_we[bank]),
          .mem_addr(ctx_stm_addr[bank*STM_ADDR_W+:STM_ADDR_W]),
          .mem_wdata(ctx_stm_wdata[bank*STM_DATA_W+:STM_DATA_W]),
          .mem_rdata(stm_rdata[bank*STM_DATA_W+:STM_DATA_W])
      );
    end
  endgenerate

endmodule
