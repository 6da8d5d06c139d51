# Sequencer control properties, proved unbounded by k-induction at MAX_TILE 8
# with LEVELS_MAX 2 (a row-pass read reserves 1 or 2 beats on an even row
# below the last level and 2 or 4 otherwise, so every credit size occurs) and
# at the defaults; the cover task shows the properties' cases are reachable.
[tasks]
prove_tile8 tile8 prove
prove_tile64 tile64 prove
cover_tile8 tile8 cover

[options]
prove: mode prove
prove: depth 16
cover: mode cover
cover: depth 40
timeout 300

[engines]
smtbmc yices

[script]
tile8: read_slang -I . --top arbor_dwt_seq_formal -G MAX_TILE=8 -G LEVELS_MAX=2 arbor_dwt_seq.v arbor_dwt_seq_formal.sv
tile64: read_slang -I . --top arbor_dwt_seq_formal -G MAX_TILE=64 -G LEVELS_MAX=3 arbor_dwt_seq.v arbor_dwt_seq_formal.sv
prep -top arbor_dwt_seq_formal

[files]
../../../rtl/arbor_dwt/arbor_dwt_defs.vh
../../../rtl/arbor_dwt/arbor_dwt_seq.v
arbor_dwt_seq_formal.sv
