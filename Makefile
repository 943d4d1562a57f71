# -----------------------------------------------------------------------------
# Makefile
# Lint, test, elaboration and flow targets
# -----------------------------------------------------------------------------

SHELL := /bin/bash

include tools/tools.mk

BUILD := build

# -----------------------------------------------------------------------------
# Builds to check
# -----------------------------------------------------------------------------

# An entry is top:list.f, with further lists joined by +. The shipped build is
# lhn_top. The clock gate is not used by it and is linted on its own.
LINT_TOPS ?= lhn_top:rtl/lhn_top.f+rtl/lhn_top_chk.f lhn_clk_gate:rtl/common/common.f

ELAB_TOPS ?= lhn_top:rtl/lhn_top.f

# -----------------------------------------------------------------------------
# Options
# -----------------------------------------------------------------------------

VERILATOR_LINT_FLAGS := --lint-only --quiet -Wall --timing rtl/lint/lhn.vlt
SLANG_FLAGS          := -q -Wextra -Werror

# SIM=verilator or SIM=$(SIM2_NAME) runs one simulator, TESTS="a b" runs named tests
SIM   ?=
TESTS ?=
SIMS  := $(if $(SIM),$(SIM),verilator $(SIM2_NAME))

# Splits an entry into its top and its file lists, checking that each list exists
define split_entry
top=$${entry%%:*}; lists=$${entry#*:}; lists=$${lists//+/ }; list_args=(); \
for list in $$lists; do \
  if [[ ! -f $$list ]]; then echo "$@: missing file list $$list for $$top"; status=1; continue 2; fi; \
  list_args+=(-f $$list); \
done
endef

.PHONY: lint test elab model synth pnr mutants clean

# -----------------------------------------------------------------------------
# CI targets
# -----------------------------------------------------------------------------

lint:
	@status=0; \
	if [[ -z "$(strip $(LINT_TOPS))" ]]; then echo "lint: LINT_TOPS is empty"; exit 1; fi; \
	for entry in $(LINT_TOPS); do \
	  $(split_entry); \
	  echo "lint $$top: verilator"; \
	  verilator $(VERILATOR_LINT_FLAGS) "$${list_args[@]}" --top-module $$top || status=1; \
	  echo "lint $$top: slang"; \
	  slang $(SLANG_FLAGS) --top $$top "$${list_args[@]}" || status=1; \
	done; \
	if [[ $$status -ne 0 ]]; then echo "lint: FAILED"; else echo "lint: clean"; fi; \
	exit $$status

test:
	LHN_SIMS="$(SIMS)" LHN_TESTS="$(TESTS)" LHN_SIM2_NAME="$(SIM2_NAME)" LHN_SIM2_RUN="$(SIM2_RUN)" \
	  dv/run_tests.sh

elab:
	@status=0; mkdir -p $(BUILD)/elab; \
	if [[ -z "$(strip $(ELAB_TOPS))" ]]; then echo "elab: ELAB_TOPS is empty"; exit 1; fi; \
	for entry in $(ELAB_TOPS); do \
	  $(split_entry); \
	  echo "elab $$top"; \
	  if ! $(ELAB_RUN) $$top $$lists >$(BUILD)/elab/$$top.log 2>&1; then \
	    cat $(BUILD)/elab/$$top.log; status=1; \
	  fi; \
	done; \
	if [[ $$status -ne 0 ]]; then echo "elab: FAILED"; else echo "elab: clean"; fi; \
	exit $$status

mutants:
	LHN_SIM2_NAME="$(SIM2_NAME)" LHN_SIM2_RUN="$(SIM2_RUN)" dv/mutants/run.sh

# -----------------------------------------------------------------------------
# Outside CI
# -----------------------------------------------------------------------------

model:
	$(MAKE) -C model

synth:
	@if [[ ! -f $(SYNTH_RUN) ]]; then \
	  echo "synth: the synthesis script $(SYNTH_RUN) is not yet written"; exit 1; fi
	$(SYNTH_RUN)

pnr:
	@if [[ ! -f $(PNR_RUN) ]]; then \
	  echo "pnr: the layout script $(PNR_RUN) is not yet written"; exit 1; fi
	$(PNR_RUN)

clean:
	rm -rf $(BUILD)

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------

# Prints a variable, as in make print-TEAM_TOOLS
print-%:
	@echo $($*)
