# -----------------------------------------------------------------------------
# share_check.tcl
# Feedthroughs of a unit against the port shares
# -----------------------------------------------------------------------------

# Run after the floorplan. A combinational path from input p to output q is
# budgeted only if q has a higher share than p, so that a chain of units
# stays within one period. The unit fails here otherwise.

source [file join [file dirname [file normalize [info script]]] port_shares.tcl]
set unit $::env(DESIGN_NAME)

set inputs [dict create]
foreach input [all_inputs -no_clocks] {
  dict set inputs [get_full_name $input] 1
}

set pairs 0
set faults {}
foreach output [all_outputs] {
  set output_name [get_full_name $output]
  set output_share [port_share $unit $output_name]
  foreach start [get_fanin -to $output -startpoints_only -flat] {
    set input_name [get_full_name $start]
    if {![dict exists $inputs $input_name] || $input_name eq "rst_n"} {
      continue
    }
    incr pairs
    set input_share [port_share $unit $input_name]
    if {$output_share <= $input_share} {
      lappend faults "$input_name ($input_share) -> $output_name ($output_share)"
    }
  }
}

puts "share check $unit: $pairs feedthrough bit pairs, [llength $faults] without a higher output share"
foreach fault [lrange $faults 0 49] {
  puts "share check: $fault"
}
if {[llength $faults] > 0} {
  error "share check: $unit has feedthroughs whose output share is not above the input's"
}
