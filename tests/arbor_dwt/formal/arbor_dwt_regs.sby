# Register file: error response, START forwarding and sticky bits, proved
# unbounded by k-induction at the default parameters (the register map does
# not depend on them).
[tasks]
prove_tile64 tile64 prove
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
read_slang -I . --top arbor_dwt_regs_formal -G MAX_TILE=64 -G LEVELS_MAX=3 arbor_dwt_regs.v arbor_dwt_regs_formal.sv
prep -top arbor_dwt_regs_formal

[files]
../../../rtl/arbor_dwt/arbor_dwt_defs.vh
../../../rtl/arbor_dwt/arbor_dwt_regs.v
arbor_dwt_regs_formal.sv
