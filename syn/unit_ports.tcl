# Each port group of a layout unit has a split point in syn/unit_split.tcl.
# An input is due at its split point and an output must leave by its own, so
# the units along a path between registers share one period. Ports that the
# table lacks split the period at its middle.
#
# The clocks of two units reach their port reference registers up to
# port_window apart, which the top's clock distribution must hold at each
# corner, so each side of a boundary gives up half of it for setup and for hold.
set ::port_window 50
source [file join [file dirname [file normalize [info script]]] unit_split.tcl]

proc unit_port_split {unit port period} {
  set group [regsub {\[[0-9]+\]$} [get_name $port] {}]
  if {[dict exists $::port_split $unit $group]} {
    return [dict get $::port_split $unit $group]
  }
  return [expr {$period / 2.0}]
}

# delays of one clock, from a reference pin once the clock tree is built
proc unit_port_delays {unit clock_name {reference ""}} {
  set clock [get_clocks $clock_name]
  set period [get_property $clock period]
  set margin [expr {$::port_window / 2.0}]
  set anchor [expr {$reference eq "" ? {} : [list -reference_pin $reference]}]

  set in_groups [dict create]
  set unit_in [all_inputs -no_clocks]
  foreach port $unit_in {
    set delay [expr {[unit_port_split $unit $port $period] + $margin}]
    dict lappend in_groups [format %.1f $delay] $port
  }
  set out_groups [dict create]
  set unit_out [all_outputs]
  foreach port $unit_out {
    set delay [expr {$period - [unit_port_split $unit $port $period] + $margin}]
    dict lappend out_groups [format %.1f $delay] $port
  }

  dict for {delay ports} $in_groups {
    set_input_delay -clock $clock {*}$anchor -add_delay -max $delay $ports
  }
  set_input_delay -clock $clock {*}$anchor -add_delay -min [expr {-$margin}] $unit_in
  dict for {delay ports} $out_groups {
    set_output_delay -clock $clock {*}$anchor -add_delay -max $delay $ports
  }
  set_output_delay -clock $clock {*}$anchor -add_delay -min [expr {-$margin}] $unit_out
}

# A path from an input straight to an output passes no register of the unit,
# so it is timed on a virtual clock with no window and no clock tree. Its
# limit is the time between its two splits, and a period where the top has no
# such path.
proc unit_through_delays {unit clock_name} {
  set unit_in [all_inputs -no_clocks]
  set unit_out [all_outputs]
  set_input_delay -clock $clock_name -add_delay 0 $unit_in
  set_output_delay -clock $clock_name -add_delay 0 $unit_out

  if {![dict exists $::port_through $unit]} {
    return
  }
  set groups [dict create]
  foreach port [concat $unit_in $unit_out] {
    dict lappend groups [regsub {\[[0-9]+\]$} [get_name $port] {}] $port
  }
  foreach path [dict get $::port_through $unit] {
    lassign $path source sink limit
    if {[dict exists $groups $source] && [dict exists $groups $sink]} {
      set_max_delay $limit -from [dict get $groups $source] -to [dict get $groups $sink]
    }
  }
}
