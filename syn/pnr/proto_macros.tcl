# The macro placer spread the macros of each send queue RAM over the whole die,
# so the pop reached their read addresses through long repeater chains and
# their data reached the outputs late. Each queue's two RAMs are placed here as
# one block on the bottom or top edge, beside the queue's ports
# (proto_pins.tcl). The macro placer could not fit the receive buffers around
# those blocks, so they are placed here as well, in bands between
# the edges, and the macro placer finds every macro fixed.

set block [ord::get_db_block]
set dbu [$block getDefUnits]
set core [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]

# macro and block geometry in microns
set macro_w 6.08
set macro_h 16.8
# The two macros of a pair face each other across a channel, which holds the
# address and output buffers. The channels run to the die edge, because over
# the macros only M6 is left for wires that cross them sideways.
set channel 16.0
set pair_w [expr {2 * $macro_w + $channel}]
# pairs stand back to back, where neither has pins
set back_gap 1.0
# room for the port buffers between the core edge and the block
set edge_gap 20.0
# four rows keep every macro within 87 um of the edge
set rows 4

# a send queue macro's stack, queue, port and column, from its name with the
# brackets unescaped
proc proto_txq_macro {name} {
  if {[regexp {g_stack\[(\d+)\]\.u_stack\.u_txq\.u_txq_([a-z]+)\.g_banked\.g_port\[(\d+)\]\.u_ram\.g_macro\.g_row\[0\]\.g_col\[(\d+)\]} \
      [string map {\\ {}} $name] -> stack queue port column]} {
    return [list $stack $queue $port $column]
  }
  return {}
}

set rams {}
set stacks 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set key [proto_txq_macro [$inst getName]]
  if {$key eq {}} {
    continue
  }
  lassign $key stack queue port column
  dict set rams $stack $queue $port $column $inst
  set stacks [expr {max($stacks, $stack + 1)}]
}

# Queue blocks in order along each edge, evenly spaced. The single stack has
# its W queue on the bottom edge and its S and R queues on the top edge; with
# two stacks, each stack has an edge of its own, the second turned by half a
# turn about the die centre.
if {$stacks == 1} {
  set plan {
    bottom {{0 w}}
    top {{0 s} {0 r}}
  }
} else {
  set plan {
    bottom {{0 w} {0 s} {0 r}}
    top {{1 r} {1 s} {1 w}}
  }
}

proc snap {value grid} {
  return [expr {round($value / $grid) * $grid}]
}

# Macro pins sit on M4 tracks when the macro's y is a multiple of the 48 nm
# pitch, and x is kept on the 54 nm site grid.
proc proto_place {inst x y orient} {
  place_macro -macro_name [$inst getName] -location [list [snap $x 0.054] [snap $y 0.048]] \
    -orientation $orient -exact
  $inst setPlacementStatus FIRM
}

proc block_width {count} {
  upvar rows rows pair_w pair_w back_gap back_gap
  set pairs_across [expr {($count + $rows - 1) / $rows}]
  return [expr {$pairs_across * $pair_w + ($pairs_across - 1) * $back_gap}]
}

dict for {edge entries} $plan {
  set used 0.0
  foreach entry $entries {
    lassign $entry stack queue
    set used [expr {$used + [block_width [dict size [dict get $rams $stack $queue 0]]]}]
  }
  set gap [expr {($core_ux - $core_lx - $used) / ([llength $entries] + 1)}]
  set x0 [expr {$core_lx + $gap}]

  foreach entry $entries {
    lassign $entry stack queue
    set columns [lsort -integer [dict keys [dict get $rams $stack $queue 0]]]
    set pairs_across [expr {([llength $columns] + $rows - 1) / $rows}]
    set width [block_width [llength $columns]]
    set height [expr {$rows * $macro_h}]
    if {$edge eq "bottom"} {
      set y0 [expr {$core_ly + $edge_gap}]
    } else {
      set y0 [expr {$core_uy - $edge_gap - $height}]
    }
    puts [format "send queue %s of stack %d: %d rows of %d pairs at (%.1f, %.1f), %.1f by %.1f um" \
      $queue $stack $rows $pairs_across $x0 $y0 $width $height]

    # port 0 on the left of each pair, port 1 on the right, pins inward, and
    # the first row next to the edge
    set slot 0
    foreach column $columns {
      set pair [expr {$slot % $pairs_across}]
      set row [expr {$slot / $pairs_across}]
      set x [expr {$x0 + $pair * ($pair_w + $back_gap)}]
      if {$edge eq "bottom"} {
        set y [expr {$y0 + $row * $macro_h}]
      } else {
        set y [expr {$y0 + $height - ($row + 1) * $macro_h}]
      }
      proto_place [dict get $rams $stack $queue 0 $column] $x $y MY
      proto_place [dict get $rams $stack $queue 1 $column] [expr {$x + $macro_w + $channel}] $y R0
      incr slot
    }
    set x0 [expr {$x0 + $width + $gap}]
  }
}

# Receive buffer macros by stack, channel, bank and column. The banks of a
# channel face each other across a channel of cells as the queue ports do.
set rxb_w 8.36
set rxb_h 28.0
# Rows stacked at the next whole M4 track, 32 nm apart, left 50 M4 spacing
# faults between the macros' shapes, so the rows are 0.8 um apart.
set rxb_pitch 28.8
set rxb_pair_w [expr {2 * $rxb_w + $channel}]
set buffers {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  if {[regexp {g_stack\[(\d+)\]\.u_stack\.u_rxb_([a-z]+)\.g_banked\.g_bank\[(\d+)\]\.u_ram\.g_macro\.g_row\[0\]\.g_col\[(\d+)\]} \
      [string map {\\ {}} [$inst getName]] -> stack buffer bank column]} {
    dict set buffers $stack $buffer $bank $column $inst
  }
}

# Bands from the bottom up, each stack's nearest its own edge. With three rows
# to a band, the two-stack unit failed global routing over the channels of
# the middle row, so every band has two rows.
set rxb_rows 2
if {$stacks == 1} {
  set bands {
    {{0 w}}
    {{0 s}}
    {{0 r}}
  }
} else {
  set bands {
    {{0 w}}
    {{0 s}}
    {{0 r}}
    {{1 r}}
    {{1 s}}
    {{1 w}}
  }
}

proc rxb_width {count} {
  upvar rxb_rows rows rxb_pair_w pair_w back_gap back_gap
  set pairs_across [expr {($count + $rows - 1) / $rows}]
  return [expr {$pairs_across * $pair_w + ($pairs_across - 1) * $back_gap}]
}

# between the queue blocks of the two edges, with even gaps
set low [expr {$core_ly + $edge_gap + $rows * $macro_h}]
set high [expr {$core_uy - $edge_gap - $rows * $macro_h}]
set band_h [expr {$rxb_rows * $rxb_pitch}]
set corridor [expr {($high - $low - [llength $bands] * $band_h) / ([llength $bands] + 1)}]
set y0 [expr {$low + $corridor}]
foreach band $bands {
  set used 0.0
  foreach entry $band {
    lassign $entry stack buffer
    set count [llength [lsort -unique [concat [dict keys [dict get $buffers $stack $buffer 0]] \
      [dict keys [dict get $buffers $stack $buffer 1]]]]]
    set used [expr {$used + [rxb_width $count]}]
  }
  set gap [expr {($core_ux - $core_lx - $used) / ([llength $band] + 1)}]
  set x0 [expr {$core_lx + $gap}]
  foreach entry $band {
    lassign $entry stack buffer
    set columns [lsort -integer -unique [concat [dict keys [dict get $buffers $stack $buffer 0]] \
      [dict keys [dict get $buffers $stack $buffer 1]]]]
    set pairs_across [expr {([llength $columns] + $rxb_rows - 1) / $rxb_rows}]
    set width [rxb_width [llength $columns]]
    puts [format "receive buffer %s of stack %d: %d rows of %d pairs at (%.1f, %.1f), %.1f by %.1f um" \
      $buffer $stack $rxb_rows $pairs_across $x0 $y0 $width $band_h]
    set slot 0
    foreach column $columns {
      set x [expr {$x0 + ($slot % $pairs_across) * ($rxb_pair_w + $back_gap)}]
      set y [expr {$y0 + ($slot / $pairs_across) * $rxb_pitch}]
      if {[dict exists $buffers $stack $buffer 0 $column]} {
        proto_place [dict get $buffers $stack $buffer 0 $column] $x $y MY
      }
      if {[dict exists $buffers $stack $buffer 1 $column]} {
        proto_place [dict get $buffers $stack $buffer 1 $column] [expr {$x + $rxb_w + $channel}] $y R0
      }
      incr slot
    }
    set x0 [expr {$x0 + $width + $gap}]
  }
  set y0 [expr {$y0 + $band_h + $corridor}]
}
