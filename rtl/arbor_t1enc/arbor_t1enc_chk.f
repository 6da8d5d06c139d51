# arbor_t1enc bound checkers (simulation and lint only), paths relative to rtl/
common/chk/arbor_hs_chk.sv
arbor_t1enc/chk/arbor_t1enc_apb_chk.sv
arbor_t1enc/chk/arbor_t1enc_regs_chk.sv
arbor_t1enc/chk/arbor_t1enc_load_chk.sv
arbor_t1enc/chk/arbor_t1enc_ctx_chk.sv
arbor_t1enc/chk/arbor_t1enc_mq_chk.sv
arbor_t1enc/chk/arbor_t1enc_out_chk.sv
arbor_t1enc/chk/arbor_t1enc_mem_chk.sv
