# Times the synthesized top, with the layout units kept as modules, and writes
# the latest arrival and earliest required time at each unit port bit, with the
# shortest period of the clocks that reach it, as
#   port UNIT INSTANCE MODULE PORT in|out SOURCE ARRIVAL REQUIRED PERIOD
# where SOURCE is the leaf pin that drives the port bit's net, or chip where
# that is a chip input or, for an output, where only chip outputs load it
# and, for each module, each output bit that an input group reaches without a
# register, with the input bits that reach it, as
#   bits MODULE INPUT OUTPUT OUTPUT_BIT : INPUT_BITS..
# and the places of the units where the top times such a path, as
#   through INSTANCE INPUT OUTPUT

set netlist $::env(SPLIT_NETLIST)
set sdc $::env(SPLIT_SDC)
set out_path $::env(SPLIT_OUT)

# layout unit of each kept module, as module=unit words; others keep the module name
set unit_of [dict create]
foreach word [split [string trim [expr {[info exists ::env(SPLIT_UNITS)] ? $::env(SPLIT_UNITS) : ""}]]] {
  if {$word ne ""} {
    lassign [split $word =] module unit
    dict set unit_of $module $unit
  }
}

# slow corner, as in synthesis
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach name {
    AO_RVT_SS_nldm_211120.lib.gz
    INVBUF_RVT_SS_nldm_220122.lib.gz
    OA_RVT_SS_nldm_211120.lib.gz
    SEQ_RVT_SS_nldm_220123.lib
    SIMPLE_RVT_SS_nldm_211120.lib.gz
} {
  read_liberty $lib_dir/asap7sc7p5t_$name
}
foreach macro {fakeram7_64x256 fakeregfile_32x46 fakeregfile_64x64} {
  read_liberty $lib_dir/$macro.lib
}

read_verilog $netlist
link_design -hier rd2d_top
read_sdc $sdc

set clock_ports {i_clk i_link_clk i_fab_clk i_sb_clk}
set variants [dict create]
set instances [dict create]
foreach cell [get_cells -filter "is_hierarchical == 1" *] {
  dict set instances [get_full_name $cell] [get_property $cell ref_name]
}

# Layout puts a buffer at each unit port and hold padding behind inputs, which
# the synthesized top does not have. Each wire that enters or leaves a unit is
# given this much delay for each unit port that it passes, so that every path
# is charged for every boundary on it.
set allowance 100.0

proc unit_side {pin} {
  global instances
  if {[get_property $pin is_port]} {
    return 0
  }
  return [dict exists $instances [lindex [split [get_full_name $pin] /] 0]]
}

proc net_leaves {pin} {
  set drivers {}
  set loads {}
  foreach leaf [get_fanin -to $pin -pin_levels 1] {
    if {![get_property $leaf is_hierarchical]
        && [get_property $leaf is_port] == ([get_property $leaf direction] eq "input")} {
      lappend drivers $leaf
    }
  }
  foreach leaf [get_fanout -from $pin -pin_levels 1] {
    if {![get_property $leaf is_hierarchical]
        && [get_property $leaf is_port] != ([get_property $leaf direction] eq "input")} {
      lappend loads $leaf
    }
  }
  return [list $drivers $loads]
}

set assigned [dict create]
foreach instance [dict keys $instances] {
  set place [string map {[ \\[ ] \\]} $instance]
  foreach pin [get_pins $place/*] {
    lassign [net_leaves $pin] drivers loads
    foreach driver $drivers {
      set driver_name [get_full_name $driver]
      set driver_owner [expr {[unit_side $driver] ? [lindex [split $driver_name /] 0] : ""}]
      foreach load $loads {
        set load_name [get_full_name $load]
        set load_owner [expr {[unit_side $load] ? [lindex [split $load_name /] 0] : ""}]
        if {$driver_owner eq $load_owner || [dict exists $assigned "$driver_name $load_name"]} {
          continue
        }
        set crossings [expr {($driver_owner ne "") + ($load_owner ne "")}]
        set_assigned_delay -net -max -from $driver -to $load [expr {$allowance * $crossings}]
        dict set assigned "$driver_name $load_name" 1
      }
    }
  }
}
puts "port split: [dict size $assigned] wires between units given $allowance ps a port"

set out [open $out_path w]
set untimed 0
set written 0
foreach cell [get_cells -filter "is_hierarchical == 1" *] {
  # variants of one module are written as name__hash, name$v1 or name$1
  set variant [get_property $cell ref_name]
  regsub {(__[0-9a-f]+)?(\$v?[0-9]+)?$} $variant {} module
  set unit [expr {[dict exists $unit_of $module] ? [dict get $unit_of $module] : $module}]
  set instance [get_full_name $cell]
  dict set variants $variant 1

  foreach pin [get_pins -of_objects $cell] {
    set port [get_property $pin name]
    regsub {\[[0-9]+\]$} $port {} group
    if {$group in $clock_ports} {
      continue
    }
    set direction [expr {[get_property $pin direction] eq "input" ? "in" : "out"}]

    # A hierarchical pin shows the times of one leaf pin of its net, so they
    # are taken from the drivers and loads of the net instead, each at the
    # middle of the allowance of its own unit port.
    lassign [net_leaves $pin] drivers loads
    set arrival {}
    set required {}
    set period {}
    foreach leaf $drivers {
      set port_share [expr {[unit_side $leaf] ? $allowance : 0.0}]
      foreach edge {rise fall} {
        set time [get_property $leaf arrival_max_$edge]
        if {[string is double -strict $time] && abs($time) < 1e20} {
          lappend arrival [expr {$time + $port_share}]
        }
      }
    }
    foreach leaf $loads {
      set port_share [expr {[unit_side $leaf] ? $allowance : 0.0}]
      foreach edge {rise fall} {
        set time [get_property $leaf required_max_$edge]
        if {[string is double -strict $time] && abs($time) < 1e20} {
          lappend required [expr {$time - $port_share}]
        }
      }
    }
    foreach leaf [concat $drivers $loads] {
      foreach clock [get_property $leaf clock_domains] {
        lappend period [get_property $clock period]
      }
    }
    if {[llength $arrival] == 0 || [llength $required] == 0 || [llength $period] == 0} {
      incr untimed
      continue
    }
    # what drives an input, and whether an output leaves the chip alone
    if {$direction eq "in"} {
      set source [expr {[llength $drivers] == 1 ? [get_full_name [lindex $drivers 0]] : "-"}]
      if {[llength $drivers] == 1 && [get_property [lindex $drivers 0] is_port]} {
        set source chip
      }
    } else {
      set source [get_full_name [lindex $drivers 0]]
      set chip 1
      foreach leaf $loads {
        set chip [expr {$chip && [get_property $leaf is_port]}]
      }
      if {$chip} {
        set source chip
      }
    }
    puts $out [format "port %s %s %s %s %s %s %.1f %.1f %.1f" $unit $instance $variant $port $direction $source \
      [tcl::mathfunc::max {*}$arrival] [tcl::mathfunc::min {*}$required] [tcl::mathfunc::min {*}$period]]
    incr written
  }
}
puts "port split: $written unit port bits timed, $untimed not timed"

# paths from inputs to outputs of each module, alone
set pairs [dict create]
foreach variant [dict keys $variants] {
  link_design $variant
  set groups [dict create]
  foreach port [all_inputs -no_clocks] {
    set group [regsub {\[[0-9]+\]$} [get_name $port] {}]
    if {$group ni $clock_ports} {
      dict lappend groups $group $port
    }
  }
  set found {}
  dict for {group ports} $groups {
    set reached [dict create]
    foreach end [get_fanout -from $ports -endpoints_only] {
      if {[get_property $end is_port]} {
        dict lappend reached [regsub {\[[0-9]+\]$} [get_name $end] {}] $end
      }
    }
    dict for {output ends} $reached {
      foreach end $ends {
        set sources {}
        foreach start [get_fanin -to $end -startpoints_only] {
          if {[get_property $start is_port] && [regsub {\[[0-9]+\]$} [get_name $start] {}] eq $group} {
            lappend sources [get_name $start]
          }
        }
        puts $out "bits $variant $group $output [get_name $end] : [join $sources]"
      }
      lappend found [list $group $output]
    }
  }
  dict set pairs $variant $found
}

# those of them that the top times at each place
link_design -hier rd2d_top
read_sdc $sdc
set joined 0
dict for {instance variant} $instances {
  foreach pair [dict get $pairs $variant] {
    lassign $pair source sink
    set place [string map {[ \\[ ] \\]} $instance]
    set from [get_pins -quiet [list $place/$source $place/$source\\\[*\\\]]]
    set to [get_pins -quiet [list $place/$sink $place/$sink\\\[*\\\]]]
    if {[llength $from] == 0 || [llength $to] == 0} {
      continue
    }
    if {[llength [find_timing_paths -path_delay max -through $from -through $to]] > 0} {
      puts $out "through $instance $source $sink"
      incr joined
    }
  }
}
close $out
puts "port split: $joined input and output groups joined without a register"
