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

# Crossings are bounded rather than cut. Each register path from one clock to
# another is held to one period of the capturing clock, without clock latency,
# so that layout cannot stretch a synchronizer input into its settling time or
# let a FIFO row or bundle word reach its reader after the pointer or request
# that releases it. Hold is not checked between the clocks.
foreach from_clock $unit_clocks {
  foreach to_clock $unit_clocks {
    if {$from_clock ne $to_clock} {
      set to_period [get_property [get_clocks $to_clock] period]
      set_max_delay $to_period -ignore_clock_latency \
          -from [get_clocks $from_clock] -to [get_clocks $to_clock]
      set_false_path -hold -from [get_clocks $from_clock] -to [get_clocks $to_clock]
    }
  }
}

# A Gray pointer moves one bit per source cycle. Its bits must land within one
# cycle of either clock, or the reader can sample two steps at once, so pointer
# paths are held to the shorter period. Pointers cross only between the link
# and fabric clocks.
set gray_bits [get_cells -hierarchical -quiet {*gray_r*}]
set gray_sync [get_cells -hierarchical -quiet {*u_sync.stage_r*}]
if {[llength $gray_bits] > 0 && "link_clk" in $unit_clocks && "fab_clk" in $unit_clocks} {
  set gray_limit [expr {min([get_property [get_clocks link_clk] period],
                            [get_property [get_clocks fab_clk] period])}]
  set_max_delay $gray_limit -ignore_clock_latency -from $gray_bits -to $gray_sync
}

# A bundle word is held from its request until the acknowledge returns, and the
# reader takes it two capture cycles after the request. One capture period keeps
# the word ahead of that sample.
set bundle_words [get_cells -hierarchical -quiet {*src_data_r*}]
if {[llength $bundle_words] > 0} {
  foreach to_clock $unit_clocks {
    set to_period [get_property [get_clocks $to_clock] period]
    set_max_delay $to_period -ignore_clock_latency -from $bundle_words -to [get_clocks $to_clock]
  }
}

# port budgets; the layout flow reads a copy of this file, so the budget
# script is looked up beside SDC_FILE where that is set
set sdc_dir [file dirname [expr {[info exists ::env(SDC_FILE)] ? $::env(SDC_FILE) : [info script]}]]
source [file join $sdc_dir unit_ports.tcl]
set unit_name [expr {[info exists ::env(DESIGN_NICKNAME)] ? $::env(DESIGN_NICKNAME) : ""}]
set unit_in [all_inputs -no_clocks]
set unit_out [all_outputs]
set unit_ports [concat $unit_in $unit_out]

# A port of a unit with several clocks is given a delay on each of them. The
# false paths after this cut every pairing but the one with the clock of the
# registers behind the port, which leaves each port timed against its own domain.
foreach name $unit_clocks {
  unit_port_delays $unit_name $name
}
foreach from_clock $unit_clocks {
  foreach to_clock $unit_clocks {
    if {$from_clock ne $to_clock} {
      set_false_path -from [get_clocks $from_clock] -through $unit_ports -to [get_clocks $to_clock]
    }
  }
}

# Paths from an input straight to an output are timed on a virtual clock of
# each period, and on nothing else.
set through_clocks {}
foreach name $unit_clocks {
  set through ${name}_through
  create_clock -name $through -period [get_property [get_clocks $name] period]
  unit_through_delays $unit_name $through
  set_false_path -from [get_clocks $name] -through $unit_in -to $unit_out
  lappend through_clocks $through
}
foreach through $through_clocks {
  foreach name [concat $unit_clocks $through_clocks] {
    if {$name ne $through} {
      set_false_path -from [get_clocks $through] -to [get_clocks $name]
      set_false_path -from [get_clocks $name] -to [get_clocks $through]
    }
  }
}

# The partner's serial sideband wires are asynchronous and enter synchronizers.
set serial_in [get_ports -quiet {i_sb_rx_clk i_sb_rx_data}]
if {[llength $serial_in] > 0} {
  set_false_path -from $serial_in
}

# drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $unit_in
set_load 2 $unit_out
