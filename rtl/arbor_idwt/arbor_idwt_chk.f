# arbor_idwt bound checkers (simulation and lint only), paths relative to rtl/
# The test-plan cover points (arbor_idwt/chk/arbor_idwt_cover.sv) are compiled
# into coverage builds and lint only, as arbor-dwt's are.
common/chk/arbor_hs_chk.sv
arbor_dwt/chk/arbor_dwt_cfg_chk.sv
arbor_idwt/chk/arbor_idwt_regs_chk.sv
arbor_idwt/chk/arbor_idwt_load_chk.sv
arbor_idwt/chk/arbor_idwt_lift_chk.sv
arbor_idwt/chk/arbor_idwt_seq_chk.sv
arbor_idwt/chk/arbor_idwt_vlift_chk.sv
arbor_idwt/chk/arbor_idwt_out_chk.sv
arbor_idwt/chk/arbor_idwt_mem_chk.sv
