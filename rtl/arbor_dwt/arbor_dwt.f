# arbor-dwt design sources, paths relative to rtl/ (include path: rtl/arbor_dwt/)
common/arbor_sram_sp.v
arbor_dwt/arbor_dwt_lift.v
arbor_dwt/arbor_dwt_cfg.v
arbor_dwt/arbor_dwt_regs.v
arbor_dwt/arbor_dwt_ingest.v
arbor_dwt/arbor_dwt_seq.v
arbor_dwt/arbor_dwt_out.v
arbor_dwt/arbor_dwt.v
