# -----------------------------------------------------------------------------
# route_again.tcl
# Detailed routing resumed while violations remain
# -----------------------------------------------------------------------------

# The router can end with violations in a crowded spot, 244 of them in the
# tracker, that a second run from the routed state clears in a few passes.
# So detailed routing is run again from its own result, at most three times,
# while its report lists a violation. Each run takes the arguments of the
# flow's own detailed routing, which that step leaves in all_args.

if {![info exists ::all_args]} {
  error "route again: no detailed routing arguments from the flow"
}

set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt

proc violation_count {report} {
  if {![file exists $report]} {
    error "route again: no report $report"
  }
  set channel [open $report r]
  set text [read $channel]
  close $channel
  return [regexp -all -line {^violation type:} $text]
}

set attempt 0
while {[set violations [violation_count $drc_report]] > 0 && $attempt < 3} {
  incr attempt
  puts "route again: $violations violations, run $attempt"
  detailed_route {*}$::all_args
}
puts "route again: [violation_count $drc_report] violations after $attempt more runs"
