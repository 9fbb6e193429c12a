# Synthesis and timing with gatesyn

# Read the words as option pairs
array set option {
  top {}
  out {}
  sdc {}
  sources {}
  defines {}
  libs {}
  macro_libs {}
  dont_use {}
  reset {}
  threads 1
  paths 100
  stages {}
}
if {[llength $argv] % 2 != 0} {
  error "synth.tcl takes pairs of option and value, got: $argv"
}
foreach {name value} $argv {
  if {![info exists option($name)]} {
    error "synth.tcl: unknown option '$name'"
  }
  set option($name) $value
}
foreach name {top out sdc sources libs} {
  if {$option($name) eq {}} {
    error "synth.tcl: option '$name' is needed"
  }
}
file mkdir $option(out)

# Print a step with its time
proc progress {text} {
  puts "synth: [clock format [clock seconds] -format %H:%M:%S] $text"
  flush stdout
}

# Expand a file list into include folders, defines and sources
proc read_file_list {path} {
  set result {}
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    set line [string trim $line]
    if {$line eq {}} {
      continue
    }
    set words [regexp -all -inline {\S+} $line]
    for {set i 0} {$i < [llength $words]} {incr i} {
      set word [lindex $words $i]
      if {$word eq "-f" || $word eq "-F"} {
        incr i
        lappend result {*}[read_file_list [lindex $words $i]]
      } elseif {[string match "+incdir+*" $word]} {
        foreach folder [lrange [split $word +] 2 end] {
          if {$folder ne {}} {
            lappend result [list include $folder]
          }
        }
      } elseif {[string match "+define+*" $word]} {
        foreach name [lrange [split $word +] 2 end] {
          if {$name ne {}} {
            lappend result [list define $name]
          }
        }
      } else {
        if {![file exists $word]} {
          error "file list $path names a missing file: $word"
        }
        lappend result [list file $word]
      }
    }
  }
  return $result
}

# Read the libraries, standard cells first for their units
progress "reading [llength $option(libs)] cell libraries and [llength $option(macro_libs)] macro libraries"
foreach library [concat $option(libs) $option(macro_libs)] {
  read_liberty $library
}
if {$option(dont_use) ne {}} {
  set_dont_use $option(dont_use)
}
set_thread_count $option(threads)

# Name the sources
set includes {}
set defines $option(defines)
set files {}
foreach source $option(sources) {
  if {[string match *.f $source]} {
    set entries [read_file_list $source]
  } else {
    set entries [list [list file $source]]
  }
  foreach entry $entries {
    lassign $entry kind value
    switch $kind {
      include {lappend includes $value}
      define {lappend defines $value}
      file {
        if {[lsearch -exact $files $value] < 0} {
          lappend files $value
        }
      }
    }
  }
}
set read_words [list -top $option(top)]
foreach folder [lsort -unique $includes] {
  lappend read_words -include $folder
}
foreach name $defines {
  lappend read_words -define $name
}
# Allow arrays of up to 16 Kbit in registers, as the array table places them
set_memory_limit 16384

progress "reading [llength $files] source files for $option(top), defines: $defines"
read_rtl {*}$read_words $files
if {$option(reset) ne {}} {
  set_reset_inputs $option(reset)
}

# Keep stored values as written for the equivalence check
set_design_rules -same_polarity

# Keep the buffer trees in the netlist
# By default trees on wide selects are left to layout, and the static report
# then times them unbuffered. Building them here lets that report come close
# to the estimate of the layout.
set_layout_estimate -figures {hand_over 0 pin_trees 4}

# Constrain and build the netlist
read_sdc $option(sdc)
progress "synthesizing $option(top)"
if {$option(stages) ne {}} {
  file mkdir $option(stages)
  synthesize -stages $option(stages)
} else {
  synthesize
}

# Write the reports
progress "writing reports to $option(out)"
report_results > $option(out)/results.txt
report_design_area > $option(out)/area.txt
report_cell_usage -flat > $option(out)/cells.txt
report_memories > $option(out)/memories.txt
report_checks -path_count $option(paths) -format full > $option(out)/paths.txt
report_checks -slack_max 0 -path_count 1000000 -format end > $option(out)/failing.txt
report_checks -slack_max 200 -path_count 1000000 -format end > $option(out)/margin.txt
report_checks -to [all_registers -async_pins] -path_count 4 -format full > $option(out)/reset.txt
report_estimate -path_count 4 > $option(out)/estimate.txt
report_check_types > $option(out)/design_rules.txt
write_netlist $option(out)/$option(top).v

# Write the summary that the make files read
set figures {}
set channel [open $option(out)/results.txt r]
foreach line [split [read $channel] "\n"] {
  if {[regexp {^(cells|registers|area) +([0-9.]+)$} $line -> name value]} {
    dict set figures $name $value
  }
}
close $channel
foreach name {cells registers area} {
  if {![dict exists $figures $name]} {
    error "synth.tcl: no $name in the results of $option(top)"
  }
}

# Take the worst slack of the estimate from its latest paths
set estimate_slack {}
set channel [open $option(out)/estimate.txt r]
foreach line [split [read $channel] "\n"] {
  if {[regexp {^Path from .* slack (-?[0-9.]+)$} $line -> value]} {
    if {$estimate_slack eq {} || $value < $estimate_slack} {
      set estimate_slack $value
    }
  }
}
close $channel
if {$estimate_slack eq {}} {
  error "synth.tcl: the estimate of $option(top) lists no path"
}

# Count the endpoints that miss the clock
set failing 0
set channel [open $option(out)/failing.txt r]
foreach line [split [read $channel] "\n"] {
  if {[string match "Endpoint *" $line]} {
    incr failing
  }
}
close $channel

# Write the figures of the static timing
set worst [worst_slack -max]
set total [total_negative_slack -max]
if {$worst >= 1e29} {
  error "synth.tcl: no path of $option(top) is timed"
}
set channel [open $option(out)/summary.txt w]
puts $channel "top $option(top)"
puts $channel "cells [dict get $figures cells]"
puts $channel "registers [dict get $figures registers]"
puts $channel "area [dict get $figures area]"
puts $channel "worst_slack [format %.1f $worst]"
puts $channel "total_negative_slack [format %.1f $total]"
puts $channel "failing_endpoints $failing"
puts $channel "estimate_slack [format %.1f $estimate_slack]"
close $channel
progress "worst setup slack [format %.1f $worst] ps, total negative [format %.1f $total] ps"
