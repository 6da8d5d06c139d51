# arbor-dwt bound checkers (simulation and lint only), paths relative to rtl/
common/chk/arbor_hs_chk.sv
arbor_dwt/chk/arbor_dwt_apb_chk.sv
arbor_dwt/chk/arbor_dwt_cfg_chk.sv
arbor_dwt/chk/arbor_dwt_lift_chk.sv
arbor_dwt/chk/arbor_dwt_ingest_chk.sv
arbor_dwt/chk/arbor_dwt_seq_chk.sv
arbor_dwt/chk/arbor_dwt_out_chk.sv
arbor_dwt/chk/arbor_dwt_mem_chk.sv
