# Port delays are budgeted at the registers, not at the clock port. Once the
# tree is built, each port delay is moved from the ideal clock edge to the
# clock arrival at one register of its clock, the median by insertion delay,
# so that inputs are not padded for the tree and outputs keep their budget.
# The reference pin is timed at every corner, unlike a fixed latency.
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

  # same budget as syn/unit.sdc, from the reference pin
  set period [get_property $clock period]
  unset_input_delay -clock $clock $unit_in
  unset_output_delay -clock $clock $unit_out
  set_input_delay -clock $clock -reference_pin $reference -add_delay -max [expr {0.25 * $period}] $unit_in
  set_input_delay -clock $clock -reference_pin $reference -add_delay -min 25 $unit_in
  set_output_delay -clock $clock -reference_pin $reference -add_delay -max [expr {0.25 * $period}] $unit_out
  set_output_delay -clock $clock -reference_pin $reference -add_delay -min -20 $unit_out
}

# setup and hold repair against the moved port delays
estimate_parasitics -placement
repair_timing_helper
detailed_placement
check_placement -verbose
