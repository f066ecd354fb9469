# The data ports of each send queue macro go on the die edge straight below or
# above the macro's pair (proto_macros.tcl), and the queue's pop and valid
# ports to the middle of the queue's block, so that the data and the read
# address stay short. With one region for all data ports of a queue, the pin
# placer put o_txq_s[4169] of the two-stack unit 117 um from its macro.

set block [ord::get_db_block]
set dbu [$block getDefUnits]
set die [$block getDieArea]
set die_lx [expr {[$die xMin] / double($dbu)}]
set die_ly [expr {[$die yMin] / double($dbu)}]
set die_ux [expr {[$die xMax] / double($dbu)}]
set die_uy [expr {[$die yMax] / double($dbu)}]
# reach of a pair's region past its macros, shared with the next pair
set overhang 4.0
# half the stretch for the pop and valid ports
set middle 10.0

proc widen {box lx ly ux uy} {
  if {$box eq {}} {
    return [list $lx $ly $ux $uy]
  }
  lassign $box lx0 ly0 ux0 uy0
  return [list [expr {min($lx, $lx0)}] [expr {min($ly, $ly0)}] [expr {max($ux, $ux0)}] [expr {max($uy, $uy0)}]]
}

# extent of each queue's block and of each pair of macros, and the data
# ports that each pair drives
set extent {}
set pairs {}
set stacks 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [string map {\\ {}} [$inst getName]]
  if {![regexp {g_stack\[(\d+)\]\.u_stack\.u_txq\.u_txq_([a-z]+)\.g_banked\.g_port\[\d+\]\.u_ram\.g_macro\.g_row\[0\]\.g_col\[(\d+)\]} \
      $name -> stack queue column]} {
    continue
  }
  set box [$inst getBBox]
  set lx [expr {[$box xMin] / double($dbu)}]
  set ly [expr {[$box yMin] / double($dbu)}]
  set ux [expr {[$box xMax] / double($dbu)}]
  set uy [expr {[$box yMax] / double($dbu)}]
  set old {}
  if {[dict exists $extent $stack $queue]} {
    set old [dict get $extent $stack $queue]
  }
  dict set extent $stack $queue [widen $old $lx $ly $ux $uy]

  set key [list $stack $queue $column]
  set old {}
  set ports {}
  if {[dict exists $pairs $key]} {
    lassign [dict get $pairs $key] old ports
  }
  foreach iterm [$inst getITerms] {
    set net [$iterm getNet]
    if {$net eq "NULL" || ![string match rdata_out* [[$iterm getMTerm] getName]]} {
      continue
    }
    foreach term [$net getBTerms] {
      lappend ports [$term getName]
    }
  }
  dict set pairs $key [list [widen $old $lx $ly $ux $uy] $ports]
  set stacks [expr {max($stacks, $stack + 1)}]
}

# the blocks stand on the bottom and top edges
proc block_edge {box} {
  upvar die_ly die_ly die_uy die_uy
  lassign $box lx ly ux uy
  if {$ly - $die_ly < $die_uy - $uy} {
    return bottom
  }
  return top
}

# data ports beside their pair
dict for {key entry} $pairs {
  lassign $entry box ports
  lassign $box lx ly ux uy
  set from [expr {max($die_lx, $lx - $overhang)}]
  set to [expr {min($die_ux, $ux + $overhang)}]
  set_io_pin_constraint -pin_names $ports -region [format "%s:%.2f-%.2f" [block_edge $box] $from $to]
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

# pop and valid ports in the middle of the block
dict for {stack queues} $extent {
  dict for {queue box} $queues {
    lassign $box lx ly ux uy
    set control {}
    foreach bus [list o_txq_${queue}_valid i_txq_${queue}_pop] {
      lappend control {*}[stack_share $bits $bus $stack $stacks]
    }
    set centre [expr {($lx + $ux) / 2}]
    set region [format "%s:%.2f-%.2f" [block_edge $box] [expr {$centre - $middle}] [expr {$centre + $middle}]]
    puts "send queue $queue of stack $stack: [llength $control] pop and valid ports on $region"
    set_io_pin_constraint -pin_names $control -region $region
  }
}

# With its clock port in a corner of the two-stack unit, the link clock
# reached the first stack's queues on the far edge 80 to 90 ps after the
# reference register once routed, so the clock ports go to the middle of the
# left edge, halfway between the two stacks.
if {$stacks > 1} {
  set centre [expr {($die_ly + $die_uy) / 2}]
  set_io_pin_constraint -pin_names {i_link_clk i_fab_clk} \
    -region [format "left:%.2f-%.2f" [expr {$centre - $middle}] [expr {$centre + $middle}]]
}
