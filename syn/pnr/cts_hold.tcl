# Input ports are timed against the ideal clock while their registers sit
# behind the clock tree, so a wide input bus needs more hold buffers than the
# default limit of repair_timing allows. Repair hold again with a higher limit.
# A repair that still stops at the limit leaves the layout to the later steps,
# and the sign-off report then shows the remaining hold slack.
if {[catch {repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose} message]} {
  puts "hold repair stopped: $message"
}
detailed_placement
check_placement -verbose
