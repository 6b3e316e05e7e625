// ============================================================================
// waivers.vlt : Verilator lint waivers with reasons
// ============================================================================

`verilator_config

// The scheduler drives a control word for every stage and its segment
// address in PC, HZ, WX and WB. The PC, FN and WX words and the HZ and WB
// addresses have no reader in the design, only in the checkers.
lint_off -rule PINCONNECTEMPTY -file "*rtl/lbp_top.v"
