# -----------------------------------------------------------------------------
# signoff_timing.tcl
# Corner timing and wiring check of a final layout
# -----------------------------------------------------------------------------

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

set corners {WC BC}
define_corners {*}$corners
foreach corner $corners {
  foreach lib_file $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib_file
  }
}

read_db $::env(RESULTS_DIR)/6_final.odb
read_sdc $::env(RESULTS_DIR)/6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# -----------------------------------------------------------------------------
# Slack by corner
# -----------------------------------------------------------------------------

foreach corner $corners {
  puts [format "signoff %s setup_wns %.1f" $corner [worst_slack -max -corner $corner]]
  puts [format "signoff %s setup_tns %.1f" $corner [total_negative_slack -max -corner $corner]]
  puts [format "signoff %s hold_wns %.1f" $corner [worst_slack -min -corner $corner]]
  puts [format "signoff %s hold_tns %.1f" $corner [total_negative_slack -min -corner $corner]]
}

foreach corner $corners {
  report_checks -path_delay max -corner $corner -format full_clock_expanded
  report_checks -path_delay min -corner $corner -format full_clock_expanded
}

# -----------------------------------------------------------------------------
# Wiring
# -----------------------------------------------------------------------------

# A signal net with two pins or more and no wire is unrouted
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pin_count [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pin_count >= 2 && [$net getWire] eq "NULL"} {
    puts "unrouted net [$net getName]"
    incr unrouted
  }
}
puts "signoff unrouted $unrouted"

# Logic cells and macros, without fill, tap and decap cells
set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  set physical [expr {[$master isFiller] || [string match CORE_WELLTAP [$master getType]]}]
  if {!$physical && ![regexp {^(TAPCELL|DECAP|FILLER)} [$master getName]]} {
    incr cells
  }
}
puts "signoff cells $cells"
