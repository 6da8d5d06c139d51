# Output unit: FIFO depth under a credit-respecting writer and the coefficient
# handshake, proved unbounded by k-induction. The FIFO depth (32) does not
# depend on the parameters; MAX_TILE 8 and LEVELS_MAX 1 only narrow the
# payload, and the defaults are proved too.
[tasks]
prove_tile8 tile8 prove
prove_tile64 tile64 prove
cover_tile8 tile8 cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 30
timeout 300

[engines]
smtbmc yices

[script]
tile8: read_slang -I . --top arbor_dwt_out_formal -G MAX_TILE=8 -G LEVELS_MAX=1 arbor_dwt_out.v arbor_dwt_out_formal.sv
tile64: read_slang -I . --top arbor_dwt_out_formal -G MAX_TILE=64 -G LEVELS_MAX=3 arbor_dwt_out.v arbor_dwt_out_formal.sv
prep -top arbor_dwt_out_formal

[files]
../../../rtl/arbor_dwt/arbor_dwt_defs.vh
../../../rtl/arbor_dwt/arbor_dwt_out.v
arbor_dwt_out_formal.sv
