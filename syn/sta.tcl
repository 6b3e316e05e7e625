# ============================================================================
# sta.tcl : slow-corner timing of a synthesized netlist
# ============================================================================

set results $::env(LBP_RESULTS_DIR)
set reports $::env(LBP_REPORTS_DIR)
set top     $::env(LBP_TOP)

# Worst paths to report, one per endpoint
set path_count 200

set start_time [clock seconds]
proc step_done { name } {
  puts "sta: $name done after [expr { [clock seconds] - $::start_time }] s"
}

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
foreach lib $::env(LBP_LIB_FILES) {
  read_liberty $lib
}
read_verilog $results/1_2_yosys.v
link_design $top
read_sdc $::env(LBP_SDC_FILE)
step_done "link"

# ----------------------------------------------------------------------------
# Endpoints
# ----------------------------------------------------------------------------
# Worst setup slack of every endpoint, for the per-unit figures
set timed {}
set table [open $reports/sta_endpoints.txt w]
foreach pin [sta::endpoints] {
  set slack [get_property $pin slack_max]
  if { $slack eq "INF" || $slack eq "inf" || abs($slack) > 1e20 } {
    continue
  }
  puts $table "[get_full_name $pin] $slack"
  lappend timed [list $slack $pin]
}
close $table
step_done "endpoint slacks"

report_clock_properties core_clock > $reports/sta_summary.txt
report_worst_slack -max -digits 1 >> $reports/sta_summary.txt
report_tns -max -digits 1 >> $reports/sta_summary.txt

# ----------------------------------------------------------------------------
# Worst paths
# ----------------------------------------------------------------------------
# One report_checks over the whole path group did not end within 10
# minutes on the large sweep unit, so the worst path of each of the worst
# endpoints is reported on its own. The list is the same, and no search
# runs across endpoints.
set paths [open $reports/sta_worst_paths.txt w]
close $paths
foreach entry [lrange [lsort -real -index 0 $timed] 0 [expr { $path_count - 1 }]] {
  report_checks -path_delay max -to [lindex $entry 1] \
      -fields {fanout cap slew input_pins} -digits 1 \
      >> $reports/sta_worst_paths.txt
}
step_done "worst paths"

# ----------------------------------------------------------------------------
# Posterior write-back path
# ----------------------------------------------------------------------------
# The worst path into the posterior entries starts at the UPDATE sweep, so
# the path from the WB entry and step registers is reported on its own
set wb_starts [get_cells -hierarchical -quiet {wb_entry_q* wb_step_q*}]
if { [llength $wb_starts] > 0 } {
  report_checks -path_delay max -from $wb_starts \
      -fields {fanout cap slew input_pins} -digits 1 \
      > $reports/sta_wb_path.txt
  step_done "write-back path"
}

check_setup -verbose > $reports/sta_check_setup.txt
step_done "setup checks"
