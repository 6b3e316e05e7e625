# ============================================================================
# elab.tcl : whole-design elaboration checks in Yosys
# ============================================================================

set build $::env(BUILD)

# UNPLACED_TOP names a post-processor block that lbp_top does not hold yet,
# read with the post-processor files alone
if {[info exists ::env(UNPLACED_TOP)]} {
  set top $::env(UNPLACED_TOP)
  yosys read_slang -I rtl/include -I rtl/include/${build} \
      {*}[lsort [glob rtl/core/lbp_osd*.v]] rtl/core/lbp_stall.v --top $top
} else {
  set top lbp_top
  yosys read_slang -f rtl/lbp_${build}.f --top lbp_top
}
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean

# Latches: none intended anywhere in the design
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# Combinational loops, undriven and multiply driven nets
yosys check -assert
