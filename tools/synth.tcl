lassign $argv top sdc out_dir
set file_lists [lrange $argv 3 end]
set start_ms [clock milliseconds]
file mkdir $out_dir
set prefix $out_dir/$top

# the layout unit whose port budgets syn/unit.sdc takes, the module unless set
if {![info exists ::env(DESIGN_NICKNAME)]} {
  set ::env(DESIGN_NICKNAME) $top
}

# asap7 slow corner, standard cells first so that the time unit is ps
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set macros {fakeram7_64x256 fakeregfile_32x46 fakeregfile_64x64}
foreach name {
    AO_RVT_SS_nldm_211120.lib.gz
    INVBUF_RVT_SS_nldm_220122.lib.gz
    OA_RVT_SS_nldm_211120.lib.gz
    SEQ_RVT_SS_nldm_220123.lib
    SIMPLE_RVT_SS_nldm_211120.lib.gz
} {
  read_liberty $lib_dir/asap7sc7p5t_$name
}
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# wire estimate
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef $platform/lef/$macro.lef
}
flow_source $platform/setRC.tcl

# sources; the macro models are left out so that the library cells stand
proc list_sources {path} {
  set sources {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line {} line
    set line [string trim $line]
    if {$line ne ""} {
      lappend sources $line
    }
  }
  close $channel
  return $sources
}

set sources {}
foreach path $file_lists {
  lappend sources {*}[list_sources $path]
}
# parameters of the top, such as MODULES=2 for the bonded build, as name=value words
set parameters {}
if {[info exists ::env(SYNTH_PARAMS)]} {
  foreach word $::env(SYNTH_PARAMS) {
    lappend parameters -parameter $word
  }
}
# modules left as black boxes, as names, for a unit too large to build whole
set boxes {}
if {[info exists ::env(SYNTH_BLACKBOXES)]} {
  foreach name $::env(SYNTH_BLACKBOXES) {
    lappend boxes -blackbox $name
  }
}
# modules kept with their ports, each built where it stands, as names
if {[info exists ::env(SYNTH_KEEP)]} {
  set_keep_hierarchy -in_place $::env(SYNTH_KEEP)
}
read_rtl -top $top -define RD2D_MACROS {*}$parameters {*}$boxes {*}$sources

set_design_rules -same_polarity

# Wide nets are buffered here rather than left to layout, so that the path
# reports below are not swamped by unbuffered fan-out.
set_layout_estimate -figures {hand_over 0 pin_trees 4}

set_thread_count 2
read_sdc $sdc

# inner stages guide the equivalence check of the layout
if {[info exists ::env(SYNTH_STAGES)]} {
  synthesize -stages $::env(SYNTH_STAGES)
} else {
  synthesize
}

# reports
report_results > $prefix.results.rpt
report_cell_usage > $prefix.cells.rpt
report_estimate -path_count 4 > $prefix.estimate.rpt
report_memories > $prefix.memories.rpt

proc read_text {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

proc group_key {name} {
  regsub -all {\[[0-9]+\]} $name {[*]} name
  regsub {(\$_[A-Z0-9_]+_)?(/[A-Z]+)?$} $name {} name
  return $name
}

# worst slack of each clock, every failing endpoint, and the worst path of
# each group of failing registers
set slacks {}
foreach clock_obj [all_clocks] {
  set name [get_name $clock_obj]
  report_checks -to $clock_obj -path_count 1 -format end > $prefix.$name.worst.rpt
  set worst -
  regexp {slack (-?[0-9.]+)} [read_text $prefix.$name.worst.rpt] -> worst
  if {$worst ne "-"} {
    set worst [format %.0f $worst]
  }
  lappend slacks "$name=$worst"

  report_checks -to $clock_obj -slack_max 0 -path_count 50000 -format end > $prefix.$name.ends.rpt
  set picks {}
  array unset seen
  foreach line [split [read_text $prefix.$name.ends.rpt] "\n"] {
    if {[regexp {^Endpoint (\S+), slack \S+, from (\S+)} $line -> end start]} {
      set key "[group_key $start] [group_key $end]"
      if {![info exists seen($key)]} {
        set seen($key) 1
        lappend picks $end
      }
    }
  }
  set paths $prefix.$name.paths.rpt
  close [open $paths w]
  foreach end [lrange $picks 0 29] {
    report_checks -to $end >> $paths
  }
}

# worst crossing of each pair of clocks, timed under the limits of the constraints;
# a pair that is cut or unbounded shows as -
set crossings {}
set crossing_report $prefix.crossings.rpt
close [open $crossing_report w]
foreach from_obj [all_clocks] {
  foreach to_obj [all_clocks] {
    set from_name [get_name $from_obj]
    set to_name [get_name $to_obj]
    if {$from_name eq $to_name} {
      continue
    }
    report_checks -from $from_obj -to $to_obj -path_count 1 > $prefix.crossing.tmp
    set text [read_text $prefix.crossing.tmp]
    set worst -
    regexp {slack (-?[0-9.]+)} $text -> worst
    if {$worst ne "-"} {
      set worst [format %.0f $worst]
    }
    lappend crossings "$from_name>$to_name=$worst"
    set channel [open $crossing_report a]
    puts $channel $text
    close $channel
  }
}
file delete $prefix.crossing.tmp

# one line for the summary
set text [read_text $prefix.results.rpt]
regexp {cells ([0-9]+)} $text -> cells
regexp {registers ([0-9]+)} $text -> registers
regexp {area ([0-9.]+)} $text -> area
set seconds [expr {([clock milliseconds] - $start_ms) / 1000}]
set summary [open $prefix.summary.txt w]
puts $summary [join [list $top $cells $registers $area [join $slacks ,] $seconds \
    [join $crossings ,]] "\t"]
close $summary

write_netlist $prefix.v
