# ============================================================================
# lbp_fifo.sby : FIFO order and handshake proofs
# ============================================================================

[tasks]
flops
ram

[options]
mode prove

[engines]
abc pdr

[script]
flops: read_slang -G USE_RAM=0 lbp_fifo.v lbp_ram_2p.v lbp_fifo_formal.sv --top lbp_fifo_formal
ram: read_slang -G USE_RAM=1 lbp_fifo.v lbp_ram_2p.v lbp_fifo_formal.sv --top lbp_fifo_formal
prep -top lbp_fifo_formal

[files]
../../rtl/common/lbp_fifo.v
../../rtl/common/lbp_ram_2p.v
lbp_fifo_formal.sv
