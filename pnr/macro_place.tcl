set block [ord::get_db_block]
set micron [expr {double([$block getDbUnitsPerMicron])}]

# GROUPS
# The macros stand in columns, listed from left to right in groups. The columns of a
# group are placed back to back, with every pin edge facing open core: R0 keeps the
# pins on the left edge and MY mirrors them to the right. Each column lists instance
# patterns from the bottom up. The small tiles stand in single columns at the core
# edges and the data macros with the tag slices in two spines, so the middle of the
# core is free of macros for the wires that cross it.
set groups {
  {
    {MY {u_data\.u_out\.g_fb\[0\]} {u_data\.u_out\.g_fb\[1\]} {u_data\.u_fill\.u_wt}
        {u_data\.u_wdb\..*g_col\[[0-6]\]\.}}
  }
  {
    {R0 {u_data\.g_bank\[0\]\..*g_way\[[0-3]\]} {u_req\.u_tags\.g_way\[0\]}}
    {MY {u_data\.g_bank\[1\]\..*g_way\[[0-3]\]} {u_req\.u_tags\.g_way\[1\]}}
  }
  {
    {R0 {u_data\.g_bank\[2\]\..*g_way\[[0-3]\]} {u_req\.u_tags\.g_way\[2\]}}
    {MY {u_data\.g_bank\[3\]\..*g_way\[[0-3]\]} {u_req\.u_tags\.g_way\[3\]}}
  }
  {
    {R0 {u_data\.u_out\.g_fb\[2\]} {u_data\.u_out\.g_fb\[3\]} {u_data\.u_wdb\..*g_col\[([7-9]|1[0-2])\]\.}
        {u_wb\.u_data_ram}}
  }
}

# Shares of the free core width left of, between and right of the groups. In the
# 480 um core the edge columns keep 16 um from the core edge for the wires of the
# ports behind them, and the channels that two pin edges face are 82 um wide.
set channel_shares {0.05 0.25 0.40 0.25 0.05}

# Gap between the backs of a spine and between macros of a column, in um. Both are
# below the row halo, so no cell row is cut into them.
set back_gap 0.5
set stack_gap 1.0

# MACROS BY COLUMN
set unplaced {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend unplaced [$inst getName]
  }
}
set unplaced [lsort -dictionary $unplaced]

proc take {pattern} {
  upvar unplaced unplaced
  set taken {}
  set kept {}
  foreach name $unplaced {
    # Names from the netlist keep the escapes of their brackets.
    if {[regexp "^$pattern" [string map {\\ {}} $name]]} {
      lappend taken $name
    } else {
      lappend kept $name
    }
  }
  if {[llength $taken] == 0} {
    error "macro_place: no macro matches $pattern"
  }
  set unplaced $kept
  return $taken
}

proc size_um {name} {
  upvar micron micron block block
  set master [[$block findInst $name] getMaster]
  return [list [expr {[$master getWidth] / $micron}] [expr {[$master getHeight] / $micron}]]
}

set placed_groups {}
foreach group $groups {
  set placed_columns {}
  foreach column $group {
    set names {}
    foreach pattern [lrange $column 1 end] {
      lappend names {*}[take $pattern]
    }
    set width 0.0
    set height 0.0
    foreach name $names {
      lassign [size_um $name] w h
      set width [expr {max($width, $w)}]
      set height [expr {$height + $h + $stack_gap}]
    }
    lappend placed_columns [list [lindex $column 0] $names $width [expr {$height - $stack_gap}]]
  }
  lappend placed_groups $placed_columns
}
if {[llength $unplaced] != 0} {
  error "macro_place: no column for [join $unplaced {, }]"
}
if {[llength $channel_shares] != [llength $groups] + 1} {
  error "macro_place: [llength $groups] groups need [expr {[llength $groups] + 1}] channel shares"
}

# PLACEMENT
# Each macro is snapped so that its pins lie on the routing tracks. Columns are
# centred on the core height, and a column of R0 macros aligns their right edges
# (their backs), a column of MY macros their left edges.
set core [$block getCoreArea]
set core_x [expr {[$core xMin] / $micron}]
set core_y [expr {[$core yMin] / $micron}]
set core_w [expr {[$core dx] / $micron}]
set core_h [expr {[$core dy] / $micron}]

set macro_width 0.0
foreach group $placed_groups {
  foreach column $group {
    set macro_width [expr {$macro_width + [lindex $column 2]}]
  }
  set macro_width [expr {$macro_width + $back_gap * ([llength $group] - 1)}]
}
set free_width [expr {$core_w - $macro_width}]

set x $core_x
foreach group $placed_groups share [lrange $channel_shares 0 end-1] {
  set x [expr {$x + $share * $free_width}]
  foreach column $group {
    lassign $column orientation names width height
    set y [expr {$core_y + ($core_h - $height) / 2}]
    foreach name $names {
      lassign [size_um $name] w h
      if {$orientation eq "R0"} {
        set left [expr {$x + $width - $w}]
      } else {
        set left $x
      }
      if {$y < $core_y || $y + $h > $core_y + $core_h} {
        error "macro_place: column of $name is taller than the core"
      }
      place_macro -macro_name $name -location [list $left $y] -orientation $orientation
      set y [expr {$y + $h + $stack_gap}]
    }
    set x [expr {$x + $width + $back_gap}]
  }
  set x [expr {$x - $back_gap}]
}
puts "macro_place: [llength $placed_groups] groups, channels of\
  [join [lmap share $channel_shares {format %.1f [expr {$share * $free_width}]}] { }] um"

foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    $inst setPlacementStatus FIRM
  }
}
