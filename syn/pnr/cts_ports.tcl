# Port delays are budgeted at the registers, not at the clock port. Once the
# tree is built, each port delay is moved from the ideal clock edge to the
# clock arrival at one register of its clock, the median by insertion delay,
# so that inputs are not padded for the tree and outputs keep their budget.
# The reference pin is timed at every corner, unlike a fixed latency.
source [file join [file dirname [file dirname [file normalize [info script]]]] unit_ports.tcl]
set unit_in [all_inputs -no_clocks]
set unit_out [all_outputs]
foreach clock [all_clocks] {
  set sinks [all_registers -clock $clock -clock_pins]
  if {[llength $sinks] == 0 || [llength [get_property $clock sources]] == 0} {
    continue
  }

  # median register of the tree
  set arrivals {}
  foreach pin $sinks {
    lappend arrivals [list [get_property $pin arrival_max_rise] $pin]
  }
  set arrivals [lsort -real -index 0 $arrivals]
  lassign [lindex $arrivals [expr {[llength $arrivals] / 2}]] insertion reference
  puts [format "port reference %s %s insertion %.1f ps (%.1f to %.1f)" \
    [get_name $clock] [get_full_name $reference] $insertion \
    [lindex $arrivals 0 0] [lindex $arrivals end 0]]

  # same budgets as syn/unit.sdc, from the reference pin
  unset_input_delay -clock $clock $unit_in
  unset_output_delay -clock $clock $unit_out
  unit_port_delays $::env(DESIGN_NICKNAME) [get_name $clock] $reference
}

# setup and hold repair against the moved port delays
estimate_parasitics -placement
repair_timing_helper
detailed_placement
check_placement -verbose
