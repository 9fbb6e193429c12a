# Finish the hold repair of the clock tree step

# The flow's repair after the clock tree stops adding hold buffers at a cap
# of a fifth of the design. In a unit with thousands of port bits, the ports
# alone can need more: their virtual clock takes the tree's arrival at the
# fast corner as its earliest latency and at the slow corner as its latest,
# so every port path is padded for the difference. Here the repair goes on,
# at the same hold margin, up to the cap that the settings give.
set hold_margin $::env(HOLD_SLACK_MARGIN)
set buffer_percent $::env(LAYOUT_HOLD_BUFFER_PERCENT)
estimate_parasitics -placement
set worst_hold [worst_slack -min]
puts "layout: worst hold slack [format %.1f $worst_hold] after the repair of the clock tree step"
if {$worst_hold < $hold_margin} {
  puts "layout: repairing hold on, up to $buffer_percent% of the design in buffers"
  repair_timing -hold -hold_margin $hold_margin -max_buffer_percent $buffer_percent -verbose
  detailed_placement
  check_placement -verbose
  estimate_parasitics -placement
  puts "layout: worst hold slack [format %.1f [worst_slack -min]] after the further repair"
}
