# ============================================================================
# constraint.sdc : core clock, port delays and exceptions
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
# 450 MHz, in ps as the ASAP7 libraries are. A unit with no register has
# no clk port, and its port delays refer to a virtual clock of the same
# period instead.
set clk_period 2222
set clk_port [get_ports -quiet clk]
if {[llength $clk_port] > 0} {
  create_clock -name core_clock -period $clk_period $clk_port
} else {
  create_clock -name core_clock -period $clk_period
}

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------
# The maximum delays leave the unit on the far side of each port 30% of
# the period, and the minimum delays one clock-to-Q and a short wire. No
# unit of lbp_top has a path from an input port to an output port, except
# from rst_n to a ready output of the block's own ports and through the
# reset synchronizer's clear pins, so every path between units crosses one
# port (syn/port_paths.tcl checks this).
set io_max_delay [expr {0.3 * $clk_period}]
set io_min_delay 40

set data_inputs [all_inputs -no_clocks]
set unit_run [expr {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) ne "lbp_top"}]

# A unit layout run with LBP_PORT_REFERENCE set (syn/config.mk gives the
# reason) times its port delays from the clock pin of one of its own
# registers instead of the clock port. After clock tree synthesis the
# neighbouring registers then launch and capture at the tree's insertion
# delay, as they do in the whole design. Before it the clock is ideal and
# nothing changes.
set port_reference {}
set clock_pins [all_registers -clock_pins -edge_triggered]
if {$unit_run && [llength $clock_pins] > 0 &&
    [info exists ::env(LBP_PORT_REFERENCE)] && $::env(LBP_PORT_REFERENCE)} {
  set port_reference [list -reference_pin [lindex $clock_pins 0]]
}

set_input_delay  -clock core_clock -max $io_max_delay {*}$port_reference $data_inputs
set_input_delay  -clock core_clock -min $io_min_delay {*}$port_reference $data_inputs
set_output_delay -clock core_clock -max $io_max_delay {*}$port_reference [all_outputs]
set_output_delay -clock core_clock -min $io_min_delay {*}$port_reference [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------
# rst_n is asynchronous to core_clock at the top level, which synchronizes
# it in lbp_rst_sync. A unit run takes it as the output of that
# synchronizer, so once resets are timed it keeps the input delays of a
# register-driven port there.
set time_resets [expr {[info exists ::env(LBP_TIME_RESETS)] && $::env(LBP_TIME_RESETS)}]
if {!$time_resets || !$unit_run} {
  set_false_path -from [get_ports rst_n]
}

# Before placement the synchronized reset (core_rst_n) is one unbuffered
# net to every flip-flop, so the delay of any path through it is
# meaningless. Its recovery and removal checks and the logic that reads it
# as data are not timed until the layout flow has buffered it. make pnr
# sets LBP_TIME_RESETS to 1 to time them in the layout runs.
if {!$time_resets} {
  set_false_path -to [all_registers -async_pins]
  set reset_net [get_nets -quiet core_rst_n]
  if {[llength $reset_net] > 0} {
    set_false_path -through $reset_net

    # The same net also enters the ready terms of the ports, where a gate
    # combines it with a valid. Its computed slew, about 19 ns at the fanout
    # of the whole large build, would pass through that gate to the data
    # path, so its driver gets the 50 ps slew of a buffered tree instead.
    # The slew is set in every scene, because a run with both corners
    # refuses it without one.
    set reset_driver [get_pins -quiet -of_objects $reset_net -filter "direction == output"]
    foreach scene [sta::scenes] {
      set_assigned_transition -scene $scene 50 $reset_driver
    }
  }
}
