# -----------------------------------------------------------------------------
# fanout_limit.tcl
# Fanout limit for the buffering of a unit
# -----------------------------------------------------------------------------

# rst_n reaches every flop of the data array, spread over its macro banks.
# Without a limit, its recovery arrival at the bank FIFO pointers was 2,995 ps
# after layout. With one, the buffering splits each net of more loads into a
# tree of nearby groups. Set before the floorplan, the limit is kept in the
# constraints of every later step.
set_max_fanout 24 [current_design]
