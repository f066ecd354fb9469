# Until cts_ports.tcl moves them to the reference register, the port delays
# count from the ideal clock edge, where every output looks late by the tree's
# insertion delay. They are taken off while the tree is built, so that the tree
# builder does not reach the sinks behind the outputs early to make up for it.
set unit_in [all_inputs -no_clocks]
set unit_out [all_outputs]
foreach clock [all_clocks] {
  set sinks [all_registers -clock $clock -clock_pins]
  if {[llength $sinks] == 0 || [llength [get_property $clock sources]] == 0} {
    continue
  }
  unset_input_delay -clock $clock $unit_in
  unset_output_delay -clock $clock $unit_out
}
