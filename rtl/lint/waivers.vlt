// ============================================================================
// waivers.vlt : Verilator lint waivers with reasons
// ============================================================================

`verilator_config

// The scheduler drives a control word for every stage; the PC, FN and WX
// words have no reader in this design
lint_off -rule PINCONNECTEMPTY -file "*rtl/lbp_top.v"
