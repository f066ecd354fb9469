# asap7 libraries time in ps and load in fF
set_units -time ps -capacitance fF

# clocks present on this unit
set unit_clocks {}
foreach {port name period} {
    i_clk link_clk 1875
    i_link_clk link_clk 1875
    i_fab_clk fab_clk 1875
    i_sb_clk sb_clk 7500
} {
  if {[llength [get_ports -quiet $port]] > 0} {
    create_clock -name $name -period $period [get_ports $port]
    lappend unit_clocks $name
  }
}

if {[llength $unit_clocks] > 1} {
  set groups {}
  foreach name $unit_clocks {
    lappend groups -group $name
  }
  set_clock_groups -asynchronous {*}$groups
}

# A port of a unit with several clocks is given a delay on each of them. The
# clock groups cut every pairing but the one with the clock of the registers
# behind the port, which leaves each port timed against its own domain.
set unit_in [all_inputs -no_clocks]
set unit_out [all_outputs]
foreach name $unit_clocks {
  set period [get_property [get_clocks $name] period]
  set_input_delay -clock $name -add_delay -max [expr {0.25 * $period}] $unit_in
  set_input_delay -clock $name -add_delay -min 25 $unit_in
  set_output_delay -clock $name -add_delay -max [expr {0.25 * $period}] $unit_out
  set_output_delay -clock $name -add_delay -min -20 $unit_out
}

# The partner's serial sideband wires are asynchronous and enter synchronizers.
set serial_in [get_ports -quiet {i_sb_rx_clk i_sb_rx_data}]
if {[llength $serial_in] > 0} {
  set_false_path -from $serial_in
}

# drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $unit_in
set_load 2 $unit_out
