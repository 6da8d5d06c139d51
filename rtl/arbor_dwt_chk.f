# arbor-dwt bound checkers (simulation and lint only), paths relative to rtl/
chk/arbor_dwt_hs_chk.sv
chk/arbor_dwt_apb_chk.sv
chk/arbor_dwt_cfg_chk.sv
chk/arbor_dwt_lift_chk.sv
chk/arbor_dwt_ingest_chk.sv
chk/arbor_dwt_seq_chk.sv
chk/arbor_dwt_out_chk.sv
chk/arbor_dwt_mem_chk.sv
