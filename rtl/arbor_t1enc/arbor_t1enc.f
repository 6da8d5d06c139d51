# arbor_t1enc design sources, paths relative to rtl/ (include path: rtl/arbor_t1enc/)
common/arbor_sram_sp.v
arbor_t1enc/arbor_t1enc_regs.v
arbor_t1enc/arbor_t1enc_load.v
arbor_t1enc/arbor_t1enc_ctx.v
arbor_t1enc/arbor_t1enc_mq.v
arbor_t1enc/arbor_t1enc_out.v
arbor_t1enc/arbor_t1enc.v
