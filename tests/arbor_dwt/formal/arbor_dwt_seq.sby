# Sequencer control properties, proved unbounded by k-induction at MAX_TILE 8
# with LEVELS_MAX 2 (a row-pass read reserves 1 or 2 beats on an even row
# below the last level and 2 or 4 otherwise, so every credit size occurs) and
# at the defaults, with legal active sets only. The cover task reaches every
# cover of the harness with legal tiles: a marker, a port write, row-pass reads
# of 1, 2 and 4 credits, a beat with a credit returned. The row pass of the
# smallest tile starts about 86 cycles after reset (LOAD and the whole COL(1)
# first), so its covers lie at steps 91 to 101; the search skips the cover
# checks of the first 91 steps (no cover is missed: each is reached in the
# window) and takes about ten minutes, hence its own time-out.
[tasks]
prove_tile8 tile8 prove
prove_tile64 tile64 prove
cover_tile8 tile8 cover

[options]
prove: mode prove
prove: depth 16
cover: mode cover
cover: skip 91
cover: depth 104
prove: timeout 300
cover: timeout 2400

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
