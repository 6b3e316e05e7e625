# ============================================================================
# port_paths.tcl : paths from input ports to output ports of a unit
# ============================================================================

set results $::env(LBP_RESULTS_DIR)
set reports $::env(LBP_REPORTS_DIR)
set top     $::env(LBP_TOP)
set netlist $::env(LBP_NETLIST)
set sdc     $::env(LBP_SDC_FILE)

# LBP_PORT_PATHS is "unit" for a module that lbp_top instantiates, whose
# input-to-output paths are listed and must be permitted, and "submodule"
# for a part of lbp_vpu laid out alone, whose ports are budgets only
set mode $::env(LBP_PORT_PATHS)

# The AXI ready outputs of the block may take the synchronized reset
set block_readys {s_axil_awready s_axil_wready s_axil_arready m_axi_rready s_syn_tready}

# ----------------------------------------------------------------------------
# Design and constraints
# ----------------------------------------------------------------------------
foreach lib $::env(LBP_LIB_FILES) {
  read_liberty $lib
}
read_verilog $results/$netlist
link_design $top
if {[catch {read_sdc $sdc} message]} {
  puts "port_paths: $top: the SDC did not read: $message"
  exit 1
}
if {[llength [get_ports -quiet rst_n]] > 0 &&
    !([info exists ::env(LBP_TIME_RESETS)] && $::env(LBP_TIME_RESETS) &&
      [info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) eq $top)} {
  puts "port_paths: $top: rst_n is a false path unless DESIGN_NAME is the unit and LBP_TIME_RESETS is 1"
  exit 1
}
if {[llength [all_clocks]] != 1} {
  puts "port_paths: $top: expected one clock, found [llength [all_clocks]]"
  exit 1
}

file delete -force $reports/port_paths_failed.txt
set report [open $reports/port_paths.txt w]
puts $report "unit $top, constraints read, clock [get_full_name [all_clocks]]"
if {$mode eq "submodule"} {
  puts $report "paths from inputs to outputs not checked: a submodule of lbp_vpu"
  close $report
  puts "port_paths: $top: constraints read, submodule not checked"
  exit 0
}

# ----------------------------------------------------------------------------
# Input to output paths
# ----------------------------------------------------------------------------
# One search from every input but rst_n to every output, and one from
# rst_n, each giving the worst path to every output it reaches. The names
# are taken before the next search, which frees the paths of this one. A
# path from rst_n to a ready of the block's ports is permitted, any other
# fails.
proc path_ends { from } {
  set ends {}
  foreach path [find_timing_paths -from $from -to [all_outputs] -path_delay max \
                    -group_path_count 100000 -endpoint_path_count 1] {
    lappend ends [list [get_full_name [get_property $path startpoint]] \
                      [get_full_name [get_property $path endpoint]]]
  }
  return $ends
}

set inputs {}
foreach port [get_ports [all_inputs -no_clocks]] {
  if {[get_full_name $port] ne "rst_n"} {
    lappend inputs [get_full_name $port]
  }
}
set ends {}
if {[llength $inputs] > 0} {
  set ends [path_ends [get_ports $inputs]]
}
if {[llength [get_ports -quiet rst_n]] > 0} {
  set ends [concat $ends [path_ends [get_ports rst_n]]]
}

set found 0
set failed 0
foreach pair $ends {
  lassign $pair start end
  set base [regsub {\[.*$} $end {}]
  incr found
  if {$start eq "rst_n" && [lsearch -exact $block_readys $base] >= 0} {
    puts $report "permitted $start -> $end"
  } else {
    incr failed
    puts $report "failed    $start -> $end"
    report_checks -from [get_ports $start] -to [get_ports $end] -path_delay max \
        -digits 1 >> $reports/port_paths_failed.txt
  }
}
puts $report "paths $found, failed $failed"
close $report

puts "port_paths: $top: $found input-to-output paths, $failed not permitted"
exit [expr {$failed > 0}]
