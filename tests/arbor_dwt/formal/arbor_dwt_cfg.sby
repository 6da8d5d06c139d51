# Configuration unit: request-to-done timing, validation and the active set,
# proved unbounded by k-induction at the defaults and at both ends of the
# parameter range, since the validation rules depend on MAX_TILE and
# LEVELS_MAX.
[tasks]
prove_tile64 tile64 prove
prove_tile256 tile256 prove
prove_tile8 tile8 prove
cover_tile64 tile64 cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 10
timeout 300

[engines]
smtbmc yices

[script]
tile64: read_slang -I . --top arbor_dwt_cfg_formal -G MAX_TILE=64 -G LEVELS_MAX=3 arbor_dwt_cfg.v arbor_dwt_cfg_formal.sv
tile256: read_slang -I . --top arbor_dwt_cfg_formal -G MAX_TILE=256 -G LEVELS_MAX=6 arbor_dwt_cfg.v arbor_dwt_cfg_formal.sv
tile8: read_slang -I . --top arbor_dwt_cfg_formal -G MAX_TILE=8 -G LEVELS_MAX=1 arbor_dwt_cfg.v arbor_dwt_cfg_formal.sv
prep -top arbor_dwt_cfg_formal

[files]
../../../rtl/arbor_dwt/arbor_dwt_defs.vh
../../../rtl/arbor_dwt/arbor_dwt_cfg.v
arbor_dwt_cfg_formal.sv
