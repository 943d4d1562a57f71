# -----------------------------------------------------------------------------
# tools.mk
# Commands of the team simulator and synthesis tools
# -----------------------------------------------------------------------------

TOOLS_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

# -----------------------------------------------------------------------------
# Second simulator
# -----------------------------------------------------------------------------

# Name used in test reports and in SIM=, and the compile-and-run wrapper
SIM2_NAME := poppy
SIM2_RUN  := $(TOOLS_DIR)/poppy_run.sh

# -----------------------------------------------------------------------------
# Elaboration check, synthesis and layout
# -----------------------------------------------------------------------------

ELAB_RUN  := $(TOOLS_DIR)/gatesyn_elab.sh
SYNTH_RUN := $(TOOLS_DIR)/gatesyn_synth.sh
PNR_RUN   := $(TOOLS_DIR)/laypnr_flow.sh

# Top-level tests on the synthesized netlist
GATESIM_RUN := $(TOOLS_DIR)/poppy_gatesim.sh

# Commands whose presence CI checks
TEAM_TOOLS := poppy gatesyn
