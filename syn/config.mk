# -----------------------------------------------------------------------------
# config.mk
# Layout settings of one unit on ASAP7
# -----------------------------------------------------------------------------

repo_root := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# -----------------------------------------------------------------------------
# Units
# -----------------------------------------------------------------------------

# Laid out by make pnr TOP=all, smallest first
LHN_UNITS = lhn_atomic lhn_snoop lhn_req_port lhn_cfg_ras lhn_maint_walk \
            lhn_io_port lhn_slc_data lhn_mem_if lhn_pipe lhn_tracker lhn_fabric

# File lists of a unit whose own list lacks a module it instantiates
LHN_LIST_lhn_io_port = rtl/port/port.f+rtl/io/io.f

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

export PLATFORM            = asap7
export DESIGN_NAME        ?= lhn_age_arb
export DESIGN_NICKNAME     = $(DESIGN_NAME)

export SYNTH_NETLIST_FILES = $(repo_root)/build/synth/$(DESIGN_NAME)/$(DESIGN_NAME).v
export VERILOG_FILES       = $(SYNTH_NETLIST_FILES)
export SDC_FILE            = $(repo_root)/syn/lhn.sdc
# The flow reads a copy of the SDC, which finds its port shares here
export LHN_SYN_DIR         = $(repo_root)/syn

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

# Setup is repaired at the slow corner and hold at both
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Clock tree
# -----------------------------------------------------------------------------

# Port budgets count from a register's clock pin once the tree is built, and
# timing is repaired after that in port_reference.tcl instead of in the step
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL        = $(repo_root)/syn/port_reference.tcl

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------

export POST_DETAIL_ROUTE_TCL = $(repo_root)/syn/route_again.tcl

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------

# The SRAM macros that the netlist instantiates. Their Liberty has one
# corner only, so both corners read the same file.
macro_names               := $(sort $(shell grep -ho 'fake\(ram7\|regfile\)_[0-9]*x[0-9]*' \
                               $(SYNTH_NETLIST_FILES) 2>/dev/null))
export ADDITIONAL_LEFS     = $(foreach name,$(macro_names),$(PLATFORM_DIR)/lef/$(name).lef)
export ADDITIONAL_LIBS     = $(foreach name,$(macro_names),$(PLATFORM_DIR)/lib/NLDM/$(name).lib)
export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------

# The tracker's register files stand in a column at each side of a tall core,
# with their pin edges toward the logic
ifeq ($(DESIGN_NAME),lhn_tracker)
export MACRO_PLACEMENT_TCL = $(repo_root)/syn/macro_columns.tcl
export MACRO_COLUMN_GAP    = 2
export CORE_UTILIZATION    = 40
export CORE_ASPECT_RATIO   = 2
endif

# The register block has more ports than every second track of its edge holds
ifeq ($(DESIGN_NAME),lhn_cfg_ras)
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks
endif

# Every unit's feedthroughs are checked against the port shares
export POST_FLOORPLAN_TCL  = $(repo_root)/syn/share_check.tcl

# The data array's reset net spans its macro banks and is buffered as a tree.
# Its macros take fixed positions, as the macro placer's arrangement changes
# from run to run and the paths between the banks and the ports with it.
ifeq ($(DESIGN_NAME),lhn_slc_data)
export PRE_FLOORPLAN_TCL   = $(repo_root)/syn/fanout_limit.tcl
export MACRO_PLACEMENT_TCL = $(repo_root)/syn/data_macros.tcl
# Hold is repaired to 20 ps, because routing took up to 16 ps from the
# repaired slack at the macros' write data pins at BC
export HOLD_SLACK_MARGIN   = 20
endif

# The fabric's 22,050 ports outnumber the 10,220 places of every second track
# of M4 and M5 on its edge, so they take every track of M4 and M6 at the sides
# and of M5 and M7 at the top and bottom. The core is set at 30 % to lengthen
# the edge and leave room for the wires from the pins, as the routing of a
# core at 40 % had not finished.
ifeq ($(DESIGN_NAME),lhn_fabric)
export IO_PLACER_H         = M4 M6
export IO_PLACER_V         = M5 M7
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks
export CORE_UTILIZATION    = 30
endif

export CORE_UTILIZATION   ?= 45
export CORE_ASPECT_RATIO  ?= 1
export CORE_MARGIN         = 2
export PLACE_DENSITY      ?= 0.60

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------

# The machine is shared, so each step takes three threads
export NUM_CORES           = 3
