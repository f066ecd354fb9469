# timing, size and routing of a finished unit, one figure a line

set results $::env(RESULTS_DIR)
set report_path $::env(REPORTS_DIR)/7_signoff.rpt

# libraries at both corners
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}

read_db $results/6_final.odb
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

set report [open $report_path w]
puts $report "design $::env(DESIGN_NAME)"

# logic cells and their area, without fill, taps and decaps
set block [ord::get_db_block]
set dbu [$block getDefUnits]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[string match CORE_SPACER* $type] || [string match CORE_WELLTAP* $type] \
      || [string match ENDCAP* $type] || [$master isFiller]} {
    continue
  }
  if {[string match BLOCK* $type]} {
    incr macros
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $report "cells $cells"
puts $report "macros $macros"
puts $report [format "area %.1f" $area]

# slack by corner and side
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach side {max min} {
    set worst [sta::worst_slack_scene $scene $side]
    set total [sta::total_negative_slack_scene_cmd $scene $side]
    puts $report [format "slack %s %s worst %.1f total %.1f" $corner $side \
      [sta::time_sta_ui $worst] [sta::time_sta_ui $total]]
  }
}

# signal nets with two or more pins and no wire
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets $signal_nets"
puts $report "unrouted $unrouted"

# paths for the designers where slack is negative
foreach corner $::env(CORNERS) {
  foreach side {max min} {
    report_checks -path_delay $side -corner $corner -slack_max 0 -group_path_count 5 \
      -format end > $::env(REPORTS_DIR)/7_signoff_${corner}_${side}.rpt
  }
}

close $report
