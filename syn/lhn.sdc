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

# Fractions of the period taken outside the block, at every port but clk
#   input  max  0.30   logic of the sending block
#   input  min  0.05   clock-to-output and shortest wire of the sending block
#   output max  0.30   logic and setup of the receiving block
#   output min -0.02   hold of the receiving block
set input_max_share   0.30
set input_min_share   0.05
set output_max_share  0.30
set output_min_share -0.02

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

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

set_input_delay  -max [expr {$clock_period * $input_max_share}]  -clock clk {*}$reference_args $data_inputs
set_input_delay  -min [expr {$clock_period * $input_min_share}]  -clock clk {*}$reference_args $data_inputs
set_output_delay -max [expr {$clock_period * $output_max_share}] -clock clk {*}$reference_args $data_outputs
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
