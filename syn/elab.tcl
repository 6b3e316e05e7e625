# ============================================================================
# elab.tcl : whole-design elaboration checks in Yosys
# ============================================================================

set build $::env(BUILD)

yosys read_slang -f rtl/lbp_${build}.f --top lbp_top
yosys hierarchy -check -top lbp_top
yosys proc
yosys flatten
yosys opt_clean

# Latches: none intended anywhere in the design
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# Combinational loops, undriven and multiply driven nets
yosys check -assert
