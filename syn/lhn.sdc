# -----------------------------------------------------------------------------
# lhn.sdc
# Clock, port delays and port environment
# -----------------------------------------------------------------------------

# Times are in ps and loads in fF, the units of the ASAP7 cell library.

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

set clock_period 2083.0

create_clock -name clk -period $clock_period [get_ports clk]

# Jitter and skew margin, left in place after the clock tree is built
set_clock_uncertainty -setup 40.0 [get_clocks clk]
set_clock_uncertainty -hold  10.0 [get_clocks clk]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------

# Hold between units composes when the receiver assumes no change before the
# sender has held its outputs, so the minimum shares are equal and opposite
set input_min_share   0.02
set output_min_share -0.02

# Maximum delays split one period between sender and receiver at each
# signal's arrival share (port_shares.tcl). An input is due at its share of
# the period, and an output leaves the rest to its receiver. The setup
# uncertainty charged on both sides is the margin for the wire between.
# The flow reads a copy of this file, so the layout settings name the folder.
if {[info exists ::env(LHN_SYN_DIR)]} {
  set syn_dir $::env(LHN_SYN_DIR)
} else {
  set syn_dir [file dirname [info script]]
}
source [file join $syn_dir port_shares.tcl]
if {![info exists ::env(DESIGN_NAME)]} {
  error "lhn.sdc: DESIGN_NAME names no unit, so no port share can be chosen"
}
set unit $::env(DESIGN_NAME)

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# Ports grouped by share
set input_groups [dict create]
foreach port $data_inputs {
  dict lappend input_groups [port_share $unit [get_full_name $port]] $port
}
set output_groups [dict create]
foreach port $data_outputs {
  dict lappend output_groups [port_share $unit [get_full_name $port]] $port
}

# In the full top the sender and the receiver of a port hang on the same clock
# tree, so a budget counts from the clock edge at the unit's registers, not at
# its clock port. Before the clock tree is built the two are the same. After
# it, port_reference.tcl names a register clock pin of mean insertion delay in
# ::port_reference_pin and reads this file again, and every port delay then
# refers to that pin. The pin follows the tree at both corners, which a fixed
# source latency on a virtual clock would not.
set reference_args {}
if {[info exists ::port_reference_pin]} {
  set reference_args [list -reference_pin [get_pins $::port_reference_pin]]
}

dict for {share ports} $input_groups {
  set_input_delay -max [expr {$clock_period * $share}] -clock clk {*}$reference_args $ports
}
set_input_delay -min [expr {$clock_period * $input_min_share}] -clock clk {*}$reference_args $data_inputs
dict for {share ports} $output_groups {
  set_output_delay -max [expr {$clock_period * (1.0 - $share)}] -clock clk {*}$reference_args $ports
}
set_output_delay -min [expr {$clock_period * $output_min_share}] -clock clk {*}$reference_args $data_outputs

# rst_n is asserted asynchronously. At a unit top it stands for the output of
# the reset synchronizer and is released on a clock edge, so its recovery and
# removal are timed as an input. At lhn_top it reaches only the synchronizer,
# whose two stages take an asynchronous release, and the same budget is met
# there with room. Neither case needs a timing exception.

# -----------------------------------------------------------------------------
# Port environment
# -----------------------------------------------------------------------------

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 $data_outputs
