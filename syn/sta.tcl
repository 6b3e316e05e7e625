# ============================================================================
# sta.tcl : slow-corner timing of a synthesized netlist
# ============================================================================

set results $::env(LBP_RESULTS_DIR)
set reports $::env(LBP_REPORTS_DIR)
set top     $::env(LBP_TOP)

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
foreach lib $::env(LBP_LIB_FILES) {
  read_liberty $lib
}
read_verilog $results/1_2_yosys.v
link_design $top
read_sdc $::env(LBP_SDC_FILE)

# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
report_checks -path_delay max -group_path_count 200 -endpoint_path_count 1 \
    -fields {fanout cap slew input_pins} -digits 1 \
    > $reports/sta_worst_paths.txt

report_clock_properties core_clock > $reports/sta_summary.txt
report_worst_slack -max -digits 1 >> $reports/sta_summary.txt
report_tns -max -digits 1 >> $reports/sta_summary.txt

# Worst setup slack of every endpoint, for the per-unit figures
set table [open $reports/sta_endpoints.txt w]
foreach pin [sta::endpoints] {
  set slack [get_property $pin slack_max]
  if {$slack eq "INF" || $slack eq "inf" || abs($slack) > 1e20} {
    continue
  }
  puts $table "[get_full_name $pin] $slack"
}
close $table

check_setup -verbose > $reports/sta_check_setup.txt
