# -----------------------------------------------------------------------------
# port_reference.tcl
# Port budgets counted from the registers' clock after CTS
# -----------------------------------------------------------------------------

# Run as the flow's hook after clock tree synthesis, with the flow's own timing
# repair of that step skipped (SKIP_CTS_REPAIR_TIMING). A unit laid out alone
# would otherwise be charged its own clock insertion delay at every output and
# need hold buffers at every input, as its port delays count from the edge at
# the clock port. The full top pays that delay on both sides of a port.

# The flow drops SDC_FILE before this step
set sdc_file [file join [file dirname [file normalize [info script]]] lhn.sdc]

# -----------------------------------------------------------------------------
# Clock arrival at the registers
# -----------------------------------------------------------------------------

set_propagated_clock [all_clocks]
estimate_parasitics -placement
report_clock_latency

set clock_pins [all_registers -clock_pins]
if {[llength $clock_pins] == 0} {
  error "port reference: the unit has no register clock pin"
}

set arrival_sum 0.0
set arrivals {}
foreach pin $clock_pins {
  set arrival [get_property $pin arrival_max_rise]
  lappend arrivals [list $pin $arrival]
  set arrival_sum [expr {$arrival_sum + $arrival}]
}
set arrival_mean [expr {$arrival_sum / [llength $arrivals]}]

# Register whose clock arrives nearest the mean at the slow corner
set reference_pin ""
set reference_gap ""
foreach entry $arrivals {
  lassign $entry pin arrival
  set gap [expr {abs($arrival - $arrival_mean)}]
  if {$reference_gap eq "" || $gap < $reference_gap} {
    set reference_pin $pin
    set reference_gap $gap
  }
}
set ::port_reference_pin [get_full_name $reference_pin]
puts [format "port reference %s, clock arrival %.1f ps, mean %.1f ps over %d registers" \
  $::port_reference_pin [get_property $reference_pin arrival_max_rise] $arrival_mean \
  [llength $arrivals]]

# -----------------------------------------------------------------------------
# Budgets and repair
# -----------------------------------------------------------------------------

# The constraints are read again whole, so that each budget stays in lhn.sdc
# alone. Reading them redefines the clock, which must be propagated again.
read_sdc $sdc_file
set_propagated_clock [all_clocks]
estimate_parasitics -placement

repair_timing -verbose
detailed_placement
check_placement -verbose

report_worst_slack -max
report_worst_slack -min
