# Pixel ingest: pix_ready, end events and memory writes against the tile and
# discard state, proved unbounded by abc pdr at MAX_TILE 8 and at the
# defaults: the properties do not depend on the tile size, only the raster
# counters change.
[tasks]
prove_tile8 tile8 prove
prove_tile64 tile64 prove
cover_tile8 tile8 cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20
timeout 300

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
tile8: read_slang -I . --top arbor_dwt_ingest_formal -G MAX_TILE=8 -G LEVELS_MAX=2 arbor_dwt_ingest.v arbor_dwt_ingest_formal.sv
tile64: read_slang -I . --top arbor_dwt_ingest_formal -G MAX_TILE=64 -G LEVELS_MAX=3 arbor_dwt_ingest.v arbor_dwt_ingest_formal.sv
prep -top arbor_dwt_ingest_formal

[files]
../../../rtl/arbor_dwt/arbor_dwt_defs.vh
../../../rtl/arbor_dwt/arbor_dwt_ingest.v
arbor_dwt_ingest_formal.sv
