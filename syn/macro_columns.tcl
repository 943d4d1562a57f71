# -----------------------------------------------------------------------------
# macro_columns.tcl
# Register file macros in two columns at the core edges
# -----------------------------------------------------------------------------

# The register file macros have every signal pin on M4 along one side edge. In
# a channel between two macros these pins face a wall of obstruction and do not
# route, so the macros are stacked in a column at each side of the core with
# their pins toward the standard cells. The right column is R0 and the left one
# MY, which puts the pin edge on the right.

# -----------------------------------------------------------------------------
# Grid
# -----------------------------------------------------------------------------

set block [ord::get_db_block]
set dbu [$block getDefUnits]
set core [$block getCoreArea]

# y on a multiple of 2.16 um puts every pin on an M4 track (pitch 0.048 um) and
# the macro on a row boundary (0.270 um).
set y_grid [expr {round(2.160 * $dbu)}]
set gap [expr {round([lindex $::env(MACRO_COLUMN_GAP) 0] * $dbu)}]

# The pin edge is set in x against the M3 and M5 tracks (pitches 0.036 and
# 0.048 um, common period 0.144 um). On the left, an edge 8 nm past the period
# has the next M5 track 4 nm outside the macro and none across the 24 nm pin
# stubs. On the right, an edge 16 nm past the period keeps both grids off the
# stubs as well. An edge on the period, with an M3 and an M5 track across
# every stub, had most of the M4 spacing violations of the early passes.
set x_grid [expr {round(0.144 * $dbu)}]
set left_edge_offset [expr {round(0.008 * $dbu)}]
set right_edge_offset [expr {round(0.016 * $dbu)}]

proc grid_up {value grid {offset 0}} {
  expr {(($value - $offset + $grid - 1) / $grid) * $grid + $offset}
}

proc grid_down {value grid {offset 0}} {
  expr {(($value - $offset) / $grid) * $grid + $offset}
}

# -----------------------------------------------------------------------------
# Columns
# -----------------------------------------------------------------------------

# Macros in name order, so that the tiles of one RAM stay together
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -index 0 $macros]

set total 0
foreach entry $macros {
  incr total [expr {[[[lindex $entry 1] getMaster] getHeight] + $gap}]
}

# The left column takes macros up to half the total height
set left {}
set right {}
set height 0
foreach entry $macros {
  set inst [lindex $entry 1]
  if {$height < $total / 2} {
    lappend left $inst
    incr height [expr {[[$inst getMaster] getHeight] + $gap}]
  } else {
    lappend right $inst
  }
}

proc stack {macros side} {
  upvar core core y_grid y_grid x_grid x_grid gap gap
  upvar left_edge_offset left_edge_offset right_edge_offset right_edge_offset
  set y [grid_up [expr {[$core yMin] + $gap}] $y_grid]
  foreach inst $macros {
    set master [$inst getMaster]
    set width [$master getWidth]
    if {$side eq "left"} {
      set edge [grid_up [expr {[$core xMin] + $gap + $width}] $x_grid $left_edge_offset]
      set x [expr {$edge - $width}]
      set orient MY
    } else {
      set x [grid_down [expr {[$core xMax] - $gap - $width}] $x_grid $right_edge_offset]
      set orient R0
    }
    if {$y + [$master getHeight] > [$core yMax]} {
      error "macro column on the $side is taller than the core at [$inst getName]"
    }
    $inst setOrient $orient
    $inst setLocation $x $y
    $inst setPlacementStatus FIRM
    set y [grid_up [expr {$y + [$master getHeight] + $gap}] $y_grid]
  }
}

stack $left left
stack $right right
puts "macro columns: [llength $left] on the left, [llength $right] on the right"
