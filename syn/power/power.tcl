# Power of one activity run

# Inputs come from the environment, which the make include sets
foreach name {POWER_LIBS POWER_NETLIST POWER_TOP POWER_SDC POWER_ACTIVITY POWER_SCOPE
              POWER_CYCLES POWER_PERIOD_NS POWER_OUT} {
  if {![info exists ::env($name)] || $::env($name) eq {}} {
    puts "power: $name is not set"
    exit 1
  }
}
set out $::env(POWER_OUT)
set activity $::env(POWER_ACTIVITY)
set cycles $::env(POWER_CYCLES)
file mkdir [file dirname $out]

proc progress {text} {
  puts "power: [clock format [clock seconds] -format %H:%M:%S] $text"
  flush stdout
}

proc fail {text} {
  puts "power: $text"
  exit 1
}

# Check that the activity covers exactly the window
# The densities are counted over the duration in the file, so a window of
# the wrong length would scale every figure.
set channel [open $activity r]
set header [read $channel 4096]
close $channel
if {![regexp {\(TIMESCALE\s+([0-9.]+)\s*(fs|ps|ns|us|ms|s)\)} $header -> scale unit]} {
  fail "no TIMESCALE in $activity"
}
if {![regexp {\(DURATION\s+([0-9.eE+]+)\)} $header -> duration]} {
  fail "no DURATION in $activity"
}
set unit_ns [dict get {fs 1e-6 ps 1e-3 ns 1.0 us 1e3 ms 1e6 s 1e9} $unit]
set window_ns [expr {$duration * $scale * $unit_ns}]
set expected_ns [expr {$cycles * $::env(POWER_PERIOD_NS)}]
if {abs($window_ns - $expected_ns) > 0.001 * $expected_ns} {
  fail "$activity covers $window_ns ns, expected $expected_ns ns"
}
progress "activity of $window_ns ns in $activity"

# Read the libraries, the netlist and the constraints
progress "reading [llength $::env(POWER_LIBS)] libraries"
foreach library $::env(POWER_LIBS) {
  read_liberty $library
}
progress "reading $::env(POWER_NETLIST)"
read_verilog $::env(POWER_NETLIST)
link_design $::env(POWER_TOP)
read_sdc $::env(POWER_SDC)

# Make the clock virtual, with the same period
# Every pin reached by a real clock is given that clock's full toggle rate,
# whatever its activity, so a gated unit would be counted as running. Without
# a clock source each clock pin takes the toggles seen in simulation.
set clocks [all_clocks]
if {[llength $clocks] != 1} {
  fail "expected one clock in $::env(POWER_SDC), found [llength $clocks]"
}
set clock_name [get_name $clocks]
set period [get_property $clocks period]
delete_clock $clocks
create_clock -name $clock_name -period $period

# Collect the nets of the design scope from the activity file
# The simulator writes the toggles of every net of the netlist but none of
# the cell pins, so each net's toggles are given to every pin on it. Nets
# with the same toggles are annotated together to keep the number of
# commands small.
set scope [split $::env(POWER_SCOPE) /]
set net_path [concat [list SAIFILE] [lmap name $scope {list INSTANCE $name}] [list NET]]
set stack {}
set groups [dict create]
set nets_read 0
set channel [open $activity r]
progress "reading the nets below $::env(POWER_SCOPE)"
while {[gets $channel line] >= 0} {
  set line [string trim $line]
  if {$line eq ")"} {
    set stack [lrange $stack 0 end-1]
  } elseif {[regexp {^\((\S+) \(T0 (\d+)\) \(T1 (\d+)\) \(TX (\d+)\) \(TC (\d+)\)} $line -> \
                 name high_0 high_1 unknown toggles]} {
    if {$stack eq $net_path} {
      regsub -all {\\(.)} $name {\1} name
      dict lappend groups [list $toggles $high_0 $high_1] $name
      incr nets_read
    }
  } elseif {[regexp {^\((SAIFILE|NET)$} $line -> kind]} {
    lappend stack $kind
  } elseif {[regexp {^\(INSTANCE (\S+)$} $line -> name]} {
    regsub -all {\\(.)} $name {\1} name
    lappend stack [list INSTANCE $name]
  } elseif {[regexp {^\([A-Z_]+ .*\)$} $line]} {
    continue
  } else {
    fail "unexpected line in $activity: $line"
  }
}
close $channel
if {$nets_read == 0} {
  fail "no nets below $::env(POWER_SCOPE) in $activity"
}

# Annotate every pin and input port with the toggles per clock cycle
# A net that was unknown for the whole window did not toggle and is given a
# duty of one half. Names go to the timer in batches, because its commands
# slow down more than linearly with the length of a list.
progress "annotating $nets_read nets in [dict size $groups] groups"
set batch 1000
set input_ports [dict create]
foreach port [all_inputs] {
  dict set input_ports [get_full_name $port] 1
}
set missing {}
set nets_found 0
dict for {key names} $groups {
  lassign $key toggles high_0 high_1
  set known [expr {$high_0 + $high_1}]
  set duty [expr {$known > 0 ? double($high_1) / $known : 0.5}]
  set toggle_rate [expr {double($toggles) / $cycles}]
  for {set first 0} {$first < [llength $names]} {incr first $batch} {
    set part [lrange $names $first [expr {$first + $batch - 1}]]
    set nets [get_nets -quiet $part]
    incr nets_found [llength $nets]
    if {[llength $nets] != [llength $part]} {
      foreach name $part {
        if {[llength [get_nets -quiet $name]] == 0} {
          lappend missing $name
        }
      }
    }
    set pins [get_pins -quiet -of_objects $nets]
    if {[llength $pins] > 0} {
      set_power_activity -pins $pins -activity $toggle_rate -duty $duty
    }
    set inputs [lmap name $part {
      if {![dict exists $input_ports $name]} {
        continue
      }
      set name
    }]
    if {[llength $inputs] > 0} {
      set_power_activity -input_ports [get_ports $inputs] -activity $toggle_rate -duty $duty
    }
  }
}
if {[llength $missing] > 0} {
  fail "[llength $missing] nets of $activity are not in the netlist, first [lindex $missing 0]"
}
report_activity_annotation > $out.annotation
report_activity_annotation -report_unannotated > $out.unannotated
progress "annotated $nets_found nets"

# Report the totals and every instance
progress "computing power"
report_power -digits 6 > $out
report_power -instances [get_cells *] -digits 6 > $out.instances
progress "power report in $out"

# Add up the instances of each unit by the first part of their names
# Synthesis names combinational cells by number only, so those are counted
# apart from the registers and macros that keep the unit in their names.
set units [dict create]
set channel [open $out.instances r]
while {[gets $channel line] >= 0} {
  set words [regexp -all -inline {\S+} $line]
  if {[llength $words] != 5 || ![string is double -strict [lindex $words 0]]} {
    continue
  }
  set name [string map {\\ {}} [lindex $words 4]]
  if {[regexp {^_[0-9]+_$} $name]} {
    set unit unnamed
  } else {
    set unit [lindex [split $name .] 0]
  }
  if {![dict exists $units $unit]} {
    dict set units $unit {0.0 0.0 0.0 0.0 0}
  }
  lassign [dict get $units $unit] internal switching leakage total count
  lassign [lrange $words 0 3] add_internal add_switching add_leakage add_total
  dict set units $unit [list [expr {$internal + $add_internal}] \
    [expr {$switching + $add_switching}] [expr {$leakage + $add_leakage}] \
    [expr {$total + $add_total}] [incr count]]
}
close $channel
set channel [open $out.units w]
puts $channel [format "%-20s %8s %14s %14s %14s %14s" unit cells internal switching leakage total]
foreach unit [lsort [dict keys $units]] {
  lassign [dict get $units $unit] internal switching leakage total count
  puts $channel [format "%-20s %8d %14.6e %14.6e %14.6e %14.6e" \
    $unit $count $internal $switching $leakage $total]
}
close $channel

# Pick the groups and the total out of the report
set channel [open $out r]
set text [read $channel]
close $channel
set found {}
foreach line [split $text "\n"] {
  set words [regexp -all -inline {\S+} $line]
  if {[llength $words] >= 5 &&
      [lsearch -exact {Sequential Combinational Clock Macro Pad Total} [lindex $words 0]] >= 0} {
    set values [lrange $words 1 4]
    if {[llength [lsearch -all -not [lmap value $values {string is double -strict $value}] 1]] == 0} {
      dict set found [lindex $words 0] $values
    }
  }
}
if {![dict exists $found Total]} {
  fail "no Total line in $out"
}

# Write internal, switching, leakage and total power in watts per group
set channel [open $out.summary w]
puts $channel "window_ns $window_ns"
dict for {group values} $found {
  puts $channel "[string tolower $group] [join $values { }]"
}
close $channel
lassign [dict get $found Total] internal switching leakage total
progress [format "total %.6g W: internal %.6g, switching %.6g, leakage %.6g" \
  $total $internal $switching $leakage]
