# The data ports of each send queue go on the die edge beside the queue's block
# of macros (proto_macros.tcl), and its pop and valid ports to the middle of
# that stretch, so that the data and the read address stay short.

set block [ord::get_db_block]
set dbu [$block getDefUnits]
set die [$block getDieArea]
set die_lx [expr {[$die xMin] / double($dbu)}]
set die_ly [expr {[$die yMin] / double($dbu)}]
set die_ux [expr {[$die xMax] / double($dbu)}]
set die_uy [expr {[$die yMax] / double($dbu)}]
set overhang 10.0
# half the stretch for the pop and valid ports
set middle 10.0

# extent of each queue's block
set extent {}
set stacks 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [string map {\\ {}} [$inst getName]]
  if {![regexp {g_stack\[(\d+)\]\.u_stack\.u_txq\.u_txq_([a-z]+)\.g_banked} $name -> stack queue]} {
    continue
  }
  set box [$inst getBBox]
  set lx [expr {[$box xMin] / double($dbu)}]
  set ly [expr {[$box yMin] / double($dbu)}]
  set ux [expr {[$box xMax] / double($dbu)}]
  set uy [expr {[$box yMax] / double($dbu)}]
  if {[dict exists $extent $stack $queue]} {
    lassign [dict get $extent $stack $queue] lx0 ly0 ux0 uy0
    set lx [expr {min($lx, $lx0)}]
    set ly [expr {min($ly, $ly0)}]
    set ux [expr {max($ux, $ux0)}]
    set uy [expr {max($uy, $uy0)}]
  }
  dict set extent $stack $queue [list $lx $ly $ux $uy]
  set stacks [expr {max($stacks, $stack + 1)}]
}

# bits of each bus port
set bits {}
foreach term [$block getBTerms] {
  if {[regexp {^(.+)\[(\d+)\]$} [$term getName] -> bus bit]} {
    dict lappend bits $bus [list $bit [$term getName]]
  }
}

proc stack_share {bits bus stack stacks} {
  set names {}
  set all [lsort -integer -index 0 [dict get $bits $bus]]
  set width [expr {[llength $all] / $stacks}]
  foreach entry [lrange $all [expr {$stack * $width}] [expr {($stack + 1) * $width - 1}]] {
    lappend names [lindex $entry 1]
  }
  return $names
}

dict for {stack queues} $extent {
  dict for {queue box} $queues {
    lassign $box lx ly ux uy

    # the blocks stand on the bottom and top edges
    if {$ly - $die_ly < $die_uy - $uy} {
      set edge bottom
    } else {
      set edge top
    }
    set from [expr {max($die_lx, $lx - $overhang)}]
    set to [expr {min($die_ux, $ux + $overhang)}]

    set data [stack_share $bits o_txq_$queue $stack $stacks]
    set region [format "%s:%.2f-%.2f" $edge $from $to]
    puts "send queue $queue of stack $stack: [llength $data] data ports on $region"
    set_io_pin_constraint -pin_names $data -region $region

    set control {}
    foreach bus [list o_txq_${queue}_valid i_txq_${queue}_pop] {
      lappend control {*}[stack_share $bits $bus $stack $stacks]
    }
    set centre [expr {($from + $to) / 2}]
    set region [format "%s:%.2f-%.2f" $edge [expr {$centre - $middle}] [expr {$centre + $middle}]]
    puts "send queue $queue of stack $stack: [llength $control] pop and valid ports on $region"
    set_io_pin_constraint -pin_names $control -region $region
  }
}
