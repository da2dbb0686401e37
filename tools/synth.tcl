proc setting {name {default ""}} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  if {$default eq ""} {
    error "synth.tcl: $name is not set"
  }
  return $default
}

# Expand a file list with -f and -F lines, as the simulators read it.
proc list_files {list_file relative} {
  set files {}
  set channel [open $list_file r]
  set text [read $channel]
  close $channel
  set base [file dirname $list_file]
  foreach line [split $text "\n"] {
    regsub {//.*$|#.*$} $line {} line
    set words [regexp -all -inline {\S+} $line]
    if {[llength $words] == 0} {
      continue
    }
    set first [lindex $words 0]
    if {$first eq "-F"} {
      lappend files {*}[list_files [file join $base [lindex $words 1]] 1]
    } elseif {$first eq "-f"} {
      lappend files {*}[list_files [lindex $words 1] 0]
    } elseif {$relative} {
      lappend files [file join $base $first]
    } else {
      lappend files $first
    }
  }
  return $files
}

set top      [setting SYNTH_TOP]
set filelist [setting SYNTH_FILELIST]
set libs     [setting SYNTH_LIBS]
set lefs     [setting SYNTH_LEFS]
set sdc      [setting SYNTH_SDC]
set dont_use [setting SYNTH_DONT_USE]
set reset    [setting SYNTH_RESET]
set units    [setting SYNTH_UNITS]
set threads  [setting SYNTH_THREADS 4]
set out      [setting SYNTH_OUT]
set stages   [setting SYNTH_STAGES none]
set derate   [setting SYNTH_DERATE 0]

file mkdir $out
set_thread_count $threads

# LIBRARIES
# The first Liberty file sets the time unit, so the standard cells come before the macros.
read_liberty {*}$libs
set_dont_use $dont_use
read_lef {*}$lefs

# The layout flow keeps and repairs the synthesized buffers, so the netlist gets its own
# buffer trees and its timing reports see them. A derate above 0 makes gatesyn build
# for paths that much longer than its estimate, because it otherwise stops where the
# estimate just meets and leaves the unrepaired netlist short. The reports stay at the
# SDC's clock.
set_layout_estimate -figures [list hand_over 0 pin_trees 4 derate $derate]

# DESIGN
read_rtl -top $top {*}[list_files $filelist 0]
set_design_rules -same_polarity
set_reset_inputs $reset
read_sdc $sdc

# The inner stages guide the equivalence check of the layout and leave the netlist as it is.
if {$stages eq "none"} {
  synthesize
} else {
  synthesize -stages $stages
}
write_netlist $out/$top.v

# REPORTS
report_results > $out/results.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_cell_usage > $out/cells.rpt
report_memories > $out/memories.rpt
report_check_types > $out/design_rules.rpt
report_checks -path_count 5 -format full > $out/paths.rpt
report_checks -path_count 100 -format end > $out/endpoints.rpt

# Paths from an input port to an output port with no register between them
set data_inputs [all_inputs -no_clocks]
report_checks -from $data_inputs -to [all_outputs] -path_count 1000 -format end > $out/through.rpt
report_checks -from $data_inputs -to [all_outputs] -path_count 10 -format full > $out/through_paths.rpt

# WORST SLACK PER UNIT
# Each endpoint (register data pin, macro input or output port) counts for the unit
# that captures it, so a path between two units is charged to the receiving one.
set endpoints [all_registers -data_pins]
foreach cell [get_cells -filter "is_macro == true"] {
  foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
    lappend endpoints $pin
  }
}

foreach group [concat $units ports other] {
  set worst($group) 1e30
  set negative($group) 0
  set total($group) 0.0
  set count($group) 0
  set where($group) -
}

proc charge {group name slack} {
  upvar worst worst negative negative total total count count where where
  upvar register_worst register_worst register_count register_count register_where register_where
  incr count($group)
  if {$slack < 0} {
    incr negative($group)
    set total($group) [expr {$total($group) + $slack}]

    # Failing bits are also counted by register, without bit indexes or cell tags.
    regsub {\$.*$} $name {} register
    regsub -all {\[[0-9]+\]} $register {} register
    if {![info exists register_worst($register)] || $slack < $register_worst($register)} {
      set register_worst($register) $slack
      set register_where($register) $name
    }
    incr register_count($register)
  }
  if {$slack < $worst($group)} {
    set worst($group) $slack
    set where($group) $name
  }
}

foreach pin $endpoints {
  set name [get_full_name $pin]
  set slack [get_property $pin slack_max]
  if {$slack >= 1e29} {
    continue
  }
  set group other
  foreach unit $units {
    if {[string match "$unit.*" $name]} {
      set group $unit
      break
    }
  }
  charge $group $name $slack
}
foreach port [all_outputs] {
  set slack [get_property $port slack_max]
  if {$slack < 1e29} {
    charge ports [get_full_name $port] $slack
  }
}

set report [open $out/units.rpt w]
puts $report [format "%-10s %10s %10s %9s %9s  %s" unit worst_ps tns_ps failing endpoints worst_endpoint]
foreach group [concat $units ports other] {
  if {$count($group) == 0} {
    puts $report [format "%-10s %10s %10s %9d %9d  %s" $group - - 0 0 -]
    continue
  }
  puts $report [format "%-10s %10.1f %10.1f %9d %9d  %s" $group $worst($group) \
    $total($group) $negative($group) $count($group) $where($group)]
}
close $report

foreach group [concat $units ports] {
  if {$count($group) > 0} {
    report_checks -to $where($group) -format full > $out/unit_$group.rpt
  }
}

# FAILING REGISTERS
set rows {}
foreach register [array names register_worst] {
  lappend rows [list $register $register_worst($register) $register_count($register) \
    $register_where($register)]
}
set rows [lsort -real -index 1 $rows]

set report [open $out/failing.rpt w]
puts $report [format "%-48s %10s %6s  %s" register worst_ps bits worst_bit]
foreach row $rows {
  puts $report [format "%-48s %10.1f %6d  %s" {*}$row]
}
close $report

file delete $out/failing_paths.rpt
foreach row $rows {
  report_checks -to [lindex $row 3] -format full >> $out/failing_paths.rpt
}
