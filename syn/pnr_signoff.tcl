# ============================================================================
# pnr_signoff.tcl : corner timing and counts of a routed run
# ============================================================================

# Runs at the end of the flow's final report, after extraction, so the
# timing below uses the extracted parasitics of every corner.
set signoff [open $::env(REPORTS_DIR)/6_lbp_signoff.txt w]
set block [ord::get_db_block]
set dbu [$block getDefUnits]

# ----------------------------------------------------------------------------
# Timing per corner
# ----------------------------------------------------------------------------
foreach clock [all_clocks] {
  puts $signoff "clock [get_name $clock] period [sta::format_time [$clock period] 3]"
}

foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set worst [sta::format_time [sta::worst_slack_scene $scene $min_max] 1]
    set total [sta::format_time [sta::total_negative_slack_scene_cmd $scene $min_max] 1]
    puts $signoff "timing $corner $check worst $worst total $total"
  }
}

# An endpoint that no path reaches, a register without a clock and a port
# without a delay have no slack above, so they are counted here. The flags
# are those of check_setup in order (-no_input_delay, -no_output_delay,
# -multiple_clock, -no_clock, -unconstrained_endpoints, -loops,
# -generated_clocks).
set unconstrained 0
foreach error [sta::check_timing_cmd 1 1 0 1 1 0 0] {
  puts "pnr_signoff: [lindex $error 0]"
  incr unconstrained [expr { [llength $error] - 1 }]
}
puts $signoff "unconstrained $unconstrained"

# ----------------------------------------------------------------------------
# Routed nets
# ----------------------------------------------------------------------------
# A signal net with two or more pins must carry a wire
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted_nets
  }
}
puts $signoff "nets signal $signal_nets unrouted $unrouted_nets"

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------
# Fill, tap and other physical-only cells are left out of the cell count
# but not out of the utilization, which the flow reports the same way.
set cells 0
set flops 0
set macros 0
set cell_area 0.0
set physical_only [find_physical_only_masters]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr { double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
  if { [$master isBlock] } {
    incr macros
    set cell_area [expr { $cell_area + $area }]
    continue
  }
  if { [lsearch -exact $physical_only $master] >= 0 || [$master isFiller] } {
    continue
  }
  incr cells
  set cell_area [expr { $cell_area + $area }]
  if { [$master isSequential] } {
    incr flops
  }
}
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / $dbu / $dbu }]
puts $signoff "cells $cells flops $flops macros $macros"
puts $signoff [format "area core %.1f cells %.1f utilization %.1f" \
  $core_area $cell_area [expr { 100.0 * $cell_area / $core_area }]]
close $signoff
