source $::env(SCRIPTS_DIR)/load.tcl
set sdc 6_final.sdc
if {![file exists $::env(RESULTS_DIR)/$sdc]} {
  set sdc 6_1_fill.sdc
}
load_design 6_final.odb $sdc
set_propagated_clock [all_clocks]

set block [ord::get_db_block]
set report [open $::env(REPORTS_DIR)/signoff.rpt w]

# PARASITICS
# Extraction refuses a layout with shorts. Its timing is then reported from placement
# estimates and marked as such, so that the check fails on it.
puts $report "section parasitics"
if {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
  puts $report "parasitics extracted"
} elseif {[catch {
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
} message]} {
  puts "signoff: extraction failed: $message"
  estimate_parasitics -placement
  puts $report "parasitics estimated"
} else {
  puts $report "parasitics extracted"
}

# CELLS AND AREA
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
set micron [expr {double([$block getDbUnitsPerMicron])}]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  set area [expr {[$master getWidth] / $micron * [$master getHeight] / $micron}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set die [$block getDieArea]
puts $report "section cells"
puts $report "standard_cells $cells"
puts $report "macros $macros"
puts $report [format "cell_area_um2 %.1f" $cell_area]
puts $report [format "macro_area_um2 %.1f" $macro_area]
puts $report [format "die_um %.2f %.2f" [expr {[$die dx] / $micron}] [expr {[$die dy] / $micron}]]

# SLACK PER CORNER
# The worst slack over every path group, in ps. A corner without a timed path prints
# no line, which the check reads as a missing figure.
puts $report "section slack"
foreach corner [sta::corners] {
  set name [$corner name]
  foreach {check min_max} {setup max hold min} {
    with_output_to_variable text {
      report_checks -path_delay $min_max -corner $name -group_path_count 1 -format slack_only
    }
    set worst ""
    foreach line [split $text "\n"] {
      if {[regexp {^\S+\s+(-?[0-9.]+)$} [string trim $line] -> slack]} {
        if {$worst eq "" || $slack < $worst} {
          set worst $slack
        }
      }
    }
    if {$worst ne ""} {
      puts $report "slack $name $check $worst"
    }
  }
}

# PORT TIMING PER CORNER
# The smallest and largest insertion at register and macro clock pins (rising edge),
# the worst hold slack of the paths from inputs, and the earliest output change after
# the clock edge, which is the hold slack of the outputs against their minimum of 0.
puts $report "section ports"
foreach corner [sta::corners] {
  set name [$corner name]
  with_output_to_variable text {
    report_clock_latency -corner $name -digits 1
  }
  foreach line [split $text "\n"] {
    if {[regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency$} $line -> early late]} {
      puts $report "insertion $name $early $late"
      break
    }
  }
  foreach {figure objects} [list input_hold [list -from [all_inputs -no_clocks]] \
                                 output_earliest [list -to [all_outputs]]] {
    with_output_to_variable text {
      report_checks -path_delay min {*}$objects -corner $name -group_path_count 1 -format slack_only
    }
    foreach line [split $text "\n"] {
      if {[regexp {^\S+\s+(-?[0-9.]+)$} [string trim $line] -> slack]} {
        puts $report "$figure $name $slack"
      }
    }
  }
}

# ROUTING
# A signal net with two or more pins and no wire is counted as unrouted.
puts $report "section routing"
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "signal_nets $nets"
puts $report "unrouted_nets $unrouted"
puts $report "section end"
close $report
