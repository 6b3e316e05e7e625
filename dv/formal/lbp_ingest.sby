# ============================================================================
# lbp_ingest.sby : syndrome ring and stream port proofs
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . lbp_ram_2p.v lbp_ingest_window.v lbp_ingest.v lbp_ingest_formal.sv --top lbp_ingest_formal
prep -top lbp_ingest_formal

[files]
../../rtl/include/lbp_defs.vh
../../rtl/include/small/lbp_build.vh
../../rtl/common/lbp_ram_2p.v
../../rtl/core/lbp_ingest_window.v
../../rtl/core/lbp_ingest.v
lbp_ingest_formal.sv
