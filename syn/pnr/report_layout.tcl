# Write the figures of the routed design

set figures_file $::env(REPORTS_DIR)/layout_figures.txt
set channel [open $figures_file w]

# Slack at each corner
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $channel "setup_worst_$corner [format %.1f $setup]"
  puts $channel "hold_worst_$corner [format %.1f $hold]"
  puts $channel "setup_total_$corner [format %.1f [total_negative_slack -max -corner $corner]]"
  puts $channel "hold_total_$corner [format %.1f [total_negative_slack -min -corner $corner]]"
  report_checks -corner $corner -path_delay max -format full_clock_expanded \
    > $::env(REPORTS_DIR)/paths_${corner}_setup.txt
  report_checks -corner $corner -path_delay min -format full_clock_expanded \
    > $::env(REPORTS_DIR)/paths_${corner}_hold.txt
}

# Count signal nets that join two or more pins and carry no wire
set block [ord::get_db_block]
set signal_nets 0
set unrouted 0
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
    if {$unrouted <= 20} {
      puts "layout: unrouted net [$net getName]"
    }
  }
}
puts $channel "signal_nets $signal_nets"
puts $channel "unrouted_nets $unrouted"

# Size of the design
set cells 0
set macros 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $channel "cells $cells"
puts $channel "macros $macros"
puts $channel "area [format %.1f $area]"
set die [$block getDieArea]
puts $channel "die_area [format %.1f [expr {double([$die dx]) * [$die dy] / $dbu / $dbu}]]"
close $channel
puts "layout: figures written to $figures_file"
