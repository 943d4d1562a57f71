# -----------------------------------------------------------------------------
# data_macros.tcl
# Fixed SRAM macro positions of the data array
# -----------------------------------------------------------------------------

# The macro placer arranges the 128 macros of the data array anew in every
# run, and the length of the paths between the banks, the ports and the output
# FIFO changes with the arrangement by up to a sixth of the period. The
# positions below were written by the flow's macro placement step
# (write_macro_placement) in one layout of the unit and are kept, so that
# layouts under other budgets start from the same floorplan. Each position is
# the lower left corner in um, as place_macro takes it.

# -----------------------------------------------------------------------------
# Positions
# -----------------------------------------------------------------------------

# bank lane row column  x        y        orientation
set macro_positions {
  0    0    0   0       788.638  489.776  MX
  0    0    0   1       946.950  489.776  MX
  0    0    1   0       817.366  489.776  MX
  0    0    1   1       924.485  489.776  MX
  0    0    2   0       764.308  489.776  R180
  0    0    2   1       969.415  489.776  MX
  0    0    3   0       720.952  489.776  R180
  0    0    3   1       888.925  489.776  MX
  0    1    0   0       835.321  322.880  MX
  0    1    0   1       902.716  322.880  MX
  0    1    1   0       742.707  322.880  R180
  0    1    1   1       925.181  322.880  MX
  0    1    2   0       767.037  322.880  MX
  0    1    2   1       970.111  322.880  MX
  0    1    3   0       720.242  322.880  R180
  0    1    3   1       947.646  322.880  MX
  0    2    0   0       649.413  322.880  MX
  0    2    0   1       524.752  489.792  MY
  0    2    1   0       694.713  322.880  MX
  0    2    1   1       570.619  322.880  R180
  0    2    2   0       671.878  322.880  MX
  0    2    2   1       595.839  322.880  MX
  0    2    3   0       624.219  322.880  MX
  0    2    3   1       547.339  322.880  R180
  0    3    0   0       609.982  489.776  MX
  0    3    0   1       677.887  489.776  MX
  0    3    1   0       563.697  489.776  MX
  0    3    1   1       655.422  489.776  MX
  0    3    2   0       587.517  489.776  MX
  0    3    2   1       700.352  489.776  MX
  0    3    3   0       540.722  656.672  R180
  0    3    3   1       632.447  489.776  MX
  1    0    0   0       818.914  823.584  MY
  1    0    0   1       888.925  823.584  R0
  1    0    1   0       796.449  823.584  MY
  1    0    1   1       914.119  823.584  R0
  1    0    2   0       866.460  823.584  R0
  1    0    2   1       936.584  823.584  R0
  1    0    3   0       843.244  823.584  R0
  1    0    3   1       969.415  823.584  R0
  1    1    0   0       866.460  656.688  R0
  1    1    0   1       946.950  656.688  R0
  1    1    1   0       817.366  656.688  MY
  1    1    1   1       969.415  656.688  R0
  1    1    2   0       843.244  656.688  R0
  1    1    2   1       888.925  656.688  R0
  1    1    3   0       788.347  656.688  MY
  1    1    3   1       914.119  656.688  R0
  1    2    0   0       677.863  823.584  R0
  1    2    0   1       631.418  823.584  R0
  1    2    1   0       767.053  823.584  R0
  1    2    1   1       655.398  823.584  R0
  1    2    2   0       735.581  823.584  R0
  1    2    2   1       608.953  823.584  R0
  1    2    3   0       713.116  823.584  R0
  1    2    3   1       584.623  823.584  MY
  1    3    0   0       565.052  656.688  R0
  1    3    0   1       520.122  823.584  R0
  1    3    1   0       610.468  656.688  R0
  1    3    1   1       473.327  823.584  MY
  1    3    2   0       588.003  656.688  R0
  1    3    2   1       542.587  823.584  R0
  1    3    3   0       632.933  656.688  R0
  1    3    3   1       450.862  823.584  MY
  2    0    0   0       811.967  155.984  MX
  2    0    0   1       694.183  155.984  R180
  2    0    1   0       861.512  155.984  MX
  2    0    1   1       716.648  155.984  R180
  2    0    2   0       839.047  155.984  MX
  2    0    2   1       739.114  155.984  R180
  2    0    3   0       786.773  155.984  R180
  2    0    3   1       764.308  155.984  MX
  2    1    0   0       880.251  322.880  MX
  2    1    0   1       902.716  155.984  MX
  2    1    1   0       857.786  322.880  MX
  2    1    1   1       947.646  155.984  MX
  2    1    2   0       788.526  322.880  R180
  2    1    2   1       970.111  155.984  MX
  2    1    3   0       810.991  322.880  R180
  2    1    3   1       925.181  155.984  MX
  2    2    0   0       544.610  155.984  R180
  2    2    0   1       591.405  155.984  R180
  2    2    1   0       568.940  155.984  MX
  2    2    1   1       671.710  155.984  MX
  2    2    2   0       500.463  322.896  MY
  2    2    2   1       639.846  155.984  MX
  2    2    3   0       522.145  155.984  R180
  2    2    3   1       616.599  155.984  MX
  2    3    0   0       479.863  322.880  MX
  2    3    0   1       315.316  489.776  R180
  2    3    1   0       410.237  322.880  R180
  2    3    1   1       338.751  489.776  R180
  2    3    2   0       433.068  322.880  R180
  2    3    2   1       362.366  489.776  R180
  2    3    3   0       455.533  322.880  R180
  2    3    3   1       384.831  489.776  R180
  3    0    0   0       653.557  656.688  MY
  3    0    0   1       338.537  823.584  MY
  3    0    1   0       676.022  656.688  MY
  3    0    1   1       383.467  823.584  MY
  3    0    2   0       743.288  656.688  R0
  3    0    2   1       361.002  823.584  MY
  3    0    3   0       698.487  656.688  MY
  3    0    3   1       405.932  823.584  MY
  3    1    0   0       410.603  656.688  MY
  3    1    0   1       315.316  656.688  MY
  3    1    1   0       362.366  656.688  MY
  3    1    1   1       292.716  656.688  MY
  3    1    2   0       385.190  656.688  MY
  3    1    2   1       245.888  656.688  MY
  3    1    3   0       338.751  656.688  MY
  3    1    3   1       269.295  656.688  MY
  3    2    0   0       433.068  489.792  MY
  3    2    0   1       154.348  823.584  MY
  3    2    1   0       520.116  656.688  R0
  3    2    1   1       223.399  656.688  MY
  3    2    2   0       478.486  489.792  MY
  3    2    2   1       177.433  823.584  MY
  3    2    3   0       455.533  489.792  MY
  3    2    3   1       200.337  823.584  MY
  3    3    0   0       476.134  656.688  R0
  3    3    0   1       245.888  823.584  MY
  3    3    1   0       497.657  823.584  R0
  3    3    1   1       269.295  823.584  MY
  3    3    2   0       428.397  823.584  MY
  3    3    2   1       315.468  823.584  MY
  3    3    3   0       450.940  656.688  MY
  3    3    3   1       292.193  823.584  MY
}

# -----------------------------------------------------------------------------
# Placement
# -----------------------------------------------------------------------------

set block [ord::get_db_block]
set placed 0
foreach {bank lane row column x y orientation} $macro_positions {
  set name "g_bank\[$bank\].u_ram.g_macro.g_lane\[$lane\].u_tiles.g_row\[$row\].g_column\[$column\].g_2048x39.u_macro"
  set inst [$block findInst $name]
  if {$inst eq "NULL"} {
    error "data macros: no macro $name"
  }
  # place_macro takes a pattern, in which brackets are escaped
  place_macro -macro_name [string map {[ \\[ ] \\]} $name] -location [list $x $y] \
    -orientation $orientation
  $inst setPlacementStatus FIRM
  incr placed

  # Cells keep 2 um off the pin edge, which R0 and MX leave on the left, and
  # one row's half height off the other edges
  set box [$inst getBBox]
  set pin_side [ord::microns_to_dbu 2.0]
  set other_side [ord::microns_to_dbu 0.135]
  if {$orientation in {R0 MX}} {
    set left $pin_side
    set right $other_side
  } else {
    set left $other_side
    set right $pin_side
  }
  set blockage [odb::dbBlockage_create $block [expr {[$box xMin] - $left}] \
    [expr {[$box yMin] - $other_side}] [expr {[$box xMax] + $right}] \
    [expr {[$box yMax] + $other_side}] $inst]
  $blockage setSoft
}

# Every macro of the netlist must have a position
set macros 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    incr macros
  }
}
if {$macros != $placed} {
  error "data macros: $placed positions for $macros macros"
}
puts "data macros: $placed placed"
