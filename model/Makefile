# -----------------------------------------------------------------------------
# Makefile
# Model checks of the protocol and the slice pipeline
# -----------------------------------------------------------------------------

BUILD   ?= ../build/model
RUMUR   ?= rumur
CC      ?= cc
CFLAGS  ?= -O2 -mcx16
THREADS ?= 2
TIMEOUT ?= 300

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------

# The message model runs in five configurations set by its constants
MSG_RUNS := cores classes io atomics maint

cores_CONST   := NUM_CORES=3 IO_PORT=false ATOMICS=false MAINTENANCE=false TWO_CLASSES=false GEN_ENTRIES=1
classes_CONST := NUM_CORES=2 IO_PORT=false ATOMICS=false MAINTENANCE=false TWO_CLASSES=true
io_CONST      := NUM_CORES=2 IO_PORT=true  ATOMICS=false MAINTENANCE=false TWO_CLASSES=false
atomics_CONST := NUM_CORES=2 IO_PORT=true  ATOMICS=true  MAINTENANCE=false TWO_CLASSES=false
maint_CONST   := NUM_CORES=2 IO_PORT=false ATOMICS=false MAINTENANCE=true  TWO_CLASSES=false GEN_ENTRIES=1

# The pipeline model runs with two ways per set, and with one way per set
# so that the starvation rule and SLC bypass are reached
PIPE_RUNS := ways2 ways1 slc1

ways2_CONST := SF_WAYS=2 SLC_WAYS=2
ways1_CONST := SF_WAYS=1 SLC_WAYS=2
slc1_CONST  := SF_WAYS=2 SLC_WAYS=1

RUNS := $(addprefix lhn_msg_,$(MSG_RUNS)) $(addprefix lhn_pipe_,$(PIPE_RUNS))
LOGS := $(addprefix $(BUILD)/,$(addsuffix .log,$(RUNS)))

# Each verifier takes THREADS cores, so the runs go one after another
.NOTPARALLEL:
.SECONDARY:
.PHONY: all table clean

all: table $(LOGS)
	@echo "model results:"
	@cat $(addsuffix .result,$(basename $(LOGS)))

# The RTL's decision and completion tables must match the message model's
table:
	python3 check_table.py

# -----------------------------------------------------------------------------
# Sources of each run
# -----------------------------------------------------------------------------

constant_edits = $(foreach kv,$(1),-e 's/^\(  $(word 1,$(subst =, ,$(kv))) *:\).*/\1 $(word 2,$(subst =, ,$(kv)));/')
constant_check = $(foreach kv,$(1),grep -q '^  $(word 1,$(subst =, ,$(kv))) *: $(word 2,$(subst =, ,$(kv)));' $(2) &&) true

$(BUILD):
	mkdir -p $@

$(BUILD)/lhn_msg_%.m: lhn_msg.m Makefile | $(BUILD)
	sed $(call constant_edits,$($*_CONST)) $< > $@
	@$(call constant_check,$($*_CONST),$@) || { echo "$@: constants not set"; rm -f $@; exit 1; }

$(BUILD)/lhn_pipe_%.m: lhn_pipe.m Makefile | $(BUILD)
	sed $(call constant_edits,$($*_CONST)) $< > $@
	@$(call constant_check,$($*_CONST),$@) || { echo "$@: constants not set"; rm -f $@; exit 1; }

# -----------------------------------------------------------------------------
# Verifier build and run
# -----------------------------------------------------------------------------

$(BUILD)/%.c: $(BUILD)/%.m
	$(RUMUR) --threads $(THREADS) --output $@ $<

$(BUILD)/%.bin: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# A run passes only if it finishes in time and reports no error, so a
# failed invariant, a deadlock, a liveness failure or a scenario never
# reached fails the target.  The log keeps the counterexample.
$(BUILD)/%.log: $(BUILD)/%.bin
	@echo "running $*"
	@start=$$(date +%s); \
	timeout $(TIMEOUT) $< > $@.run 2>&1; status=$$?; \
	wall=$$(( $$(date +%s) - start )); \
	states=$$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, .*/\1/p' $@.run | tail -n 1); \
	if [ $$status -eq 124 ]; then \
	  echo "$*: did not finish within $(TIMEOUT) s" | tee $(BUILD)/$*.result; exit 1; \
	fi; \
	if [ $$status -ne 0 ] || ! grep -q "No error found" $@.run; then \
	  echo "$*: FAILED after $${states:-?} states, $$wall s (see $@.run)" | tee $(BUILD)/$*.result; exit 1; \
	fi; \
	mv $@.run $@; \
	echo "$*: passed, $$states states, $$wall s" | tee $(BUILD)/$*.result

clean:
	rm -rf $(BUILD)
