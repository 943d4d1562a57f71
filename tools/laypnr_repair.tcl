# -----------------------------------------------------------------------------
# laypnr_repair.tcl
# Timing repair settings for macro-filled units
# -----------------------------------------------------------------------------

# Where one end misses by far, laypnr ends its setup repair early and leaves
# the ends within reach behind. Cell area counts for little in a core that
# SRAM macros fill, so the repair is told to go on and to pay more area per
# percent of period. The settings are kept in the design, and are set before
# the clock tree and global routing steps, whose repairs they steer.
set_opt_config -close_reachable 1 -area_per_period 10
