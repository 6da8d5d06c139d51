# arbor_idwt design sources, paths relative to rtl/ (include path: rtl/arbor_idwt/
# and rtl/arbor_dwt/, whose configuration unit is reused by instantiation)
common/arbor_sram_sp.v
common/arbor_rf_1r1w.v
arbor_dwt/arbor_dwt_cfg.v
arbor_idwt/arbor_idwt_regs.v
arbor_idwt/arbor_idwt_load.v
arbor_idwt/arbor_idwt_lift.v
arbor_idwt/arbor_idwt_seq.v
arbor_idwt/arbor_idwt_vlift.v
arbor_idwt/arbor_idwt_out.v
arbor_idwt/arbor_idwt.v
