# Top level: ownership of the tile-memory port, proved unbounded by abc pdr
# at MAX_TILE 8 with LEVELS_MAX 1 and at the defaults, PIX_W 8. The cover
# task runs a legal 8 x 8 tile from APB writes to the first pass access.
[tasks]
prove_tile8 tile8 prove
prove_tile64 tile64 prove
cover_tile8 tile8 cover

[options]
prove: mode prove
cover: mode cover
cover: depth 90
timeout 300

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
tile8: read_slang -I . --top arbor_dwt_top_formal -G MAX_TILE=8 -G LEVELS_MAX=1 arbor_sram_sp.v arbor_dwt_lift.v arbor_dwt_cfg.v arbor_dwt_regs.v arbor_dwt_ingest.v arbor_dwt_seq.v arbor_dwt_out.v arbor_dwt.v arbor_dwt_top_formal.sv
tile64: read_slang -I . --top arbor_dwt_top_formal -G MAX_TILE=64 -G LEVELS_MAX=3 arbor_sram_sp.v arbor_dwt_lift.v arbor_dwt_cfg.v arbor_dwt_regs.v arbor_dwt_ingest.v arbor_dwt_seq.v arbor_dwt_out.v arbor_dwt.v arbor_dwt_top_formal.sv
prep -top arbor_dwt_top_formal

[files]
../../../rtl/arbor_dwt/arbor_dwt_defs.vh
../../../rtl/common/arbor_sram_sp.v
../../../rtl/arbor_dwt/arbor_dwt_lift.v
../../../rtl/arbor_dwt/arbor_dwt_cfg.v
../../../rtl/arbor_dwt/arbor_dwt_regs.v
../../../rtl/arbor_dwt/arbor_dwt_ingest.v
../../../rtl/arbor_dwt/arbor_dwt_seq.v
../../../rtl/arbor_dwt/arbor_dwt_out.v
../../../rtl/arbor_dwt/arbor_dwt.v
arbor_dwt_top_formal.sv
