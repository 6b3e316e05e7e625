# ============================================================================
# lbp_ingest.sby : syndrome ring, reader order and ring data proofs
# ============================================================================

# The cover run needs 64 pushes before the ring is full, so it checks its
# cover points only from step 65, the first step that can reach them
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 68
cover: skip 65

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -I . lbp_ram_2p.v lbp_ingest_window.v lbp_ingest.v lbp_ingest_formal.sv --top lbp_ingest_formal
cover: read_slang -I . -D RING_COVER lbp_ram_2p.v lbp_ingest_window.v lbp_ingest.v lbp_ingest_formal.sv --top lbp_ingest_formal
prep -top lbp_ingest_formal

[files]
../../rtl/include/lbp_defs.vh
../../rtl/include/small/lbp_build.vh
../../rtl/common/lbp_ram_2p.v
../../rtl/core/lbp_ingest_window.v
../../rtl/core/lbp_ingest.v
lbp_ingest_formal.sv
