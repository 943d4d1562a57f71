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

.PHONY: lint test elab model synth pnr gatesim mutants formal coverage sweep clean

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

# The decision table is compared with the message model's before any simulation
test:
	python3 model/check_table.py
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

# Random top-level tests on SEEDS seeds of CYCLES cycles each, a quarter of the
# seeds also in the second simulator. SIM= runs one simulator.
SEEDS  ?= 20
CYCLES ?= 20000

sweep:
	LHN_SWEEP_SEEDS=$(SEEDS) LHN_SWEEP_CYCLES=$(CYCLES) LHN_TESTS="$(TESTS)" \
	  LHN_SIMS="$(SIMS)" LHN_SIM2_NAME="$(SIM2_NAME)" LHN_SIM2_RUN="$(SIM2_RUN)" dv/sweep.sh

synth:
	@if [[ ! -f $(SYNTH_RUN) ]]; then \
	  echo "synth: the synthesis script $(SYNTH_RUN) is not yet written"; exit 1; fi
	$(SYNTH_RUN)

pnr:
	@if [[ ! -f $(PNR_RUN) ]]; then \
	  echo "pnr: the layout script $(PNR_RUN) is not yet written"; exit 1; fi
	$(PNR_RUN)

# Top-level tests on the netlist of make synth (TOP=lhn_top), by default
# smoke_read and smoke_writeback
gatesim:
	@if [[ ! -f $(GATESIM_RUN) ]]; then \
	  echo "gatesim: the gate-level script $(GATESIM_RUN) is not yet written"; exit 1; fi
	TESTS="$(TESTS)" $(GATESIM_RUN)

# -----------------------------------------------------------------------------
# Formal and coverage
# -----------------------------------------------------------------------------

FORMAL_JOBS ?= $(sort $(wildcard dv/formal/*.sby))

# Jobs run at once, one per core
FORMAL_PARALLEL ?= $(shell nproc)

# A job passes only on PASS, so a failed, undecided or crashed proof fails
formal:
	@status=0; mkdir -p $(BUILD)/formal; \
	if [[ -z "$(strip $(FORMAL_JOBS))" ]]; then echo "formal: no jobs in dv/formal"; exit 1; fi; \
	printf '%s\n' $(FORMAL_JOBS) | xargs -P $(FORMAL_PARALLEL) -I {} \
	  bash -c 'name=$$(basename $$1 .sby); sby -f -d $(BUILD)/formal/$$name $$1 >$(BUILD)/formal/$$name.log 2>&1' _ {}; \
	for job in $(FORMAL_JOBS); do \
	  name=$$(basename $$job .sby); \
	  verdict=$$(cat $(BUILD)/formal/$$name/status 2>/dev/null | awk '{ print $$1 }'); \
	  printf '%-8s %-20s %s\n' "$${verdict:-ERROR}" $$name $(BUILD)/formal/$$name.log; \
	  [[ $$verdict == PASS ]] || status=1; \
	done; \
	if [[ $$status -ne 0 ]]; then echo "formal: FAILED"; else echo "formal: all proofs passed"; fi; \
	exit $$status

COVERAGE_DIR        := $(BUILD)/coverage
COVERAGE_LIMIT      := 90
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt

# Output of the test run whose data is checked. When it exists, as in CI after
# make test, no test is run, and otherwise the Verilator tests are run first.
# Further logs of later runs may follow it, and a test counts by its last run.
COVERAGE_TEST_LOG ?= $(COVERAGE_DIR)/test.log

# Test lists to run, every list under dv/ when empty
COVERAGE_LISTS ?=

# Counts rtl/ only. The bound checkers and their reference queue hold
# assertions rather than design, and the macro models stand in for the
# memories, so these are left out.
COVERAGE_KEEP := ^rtl/
COVERAGE_SKIP := _chk[.]sv$$|^rtl/common/lhn_ref_queue[.]sv$$|^rtl/common/models/

# Design files, each of which must carry points or be excluded whole
COVERAGE_SOURCES := rtl/**/*.sv

# Files whose cover points must all be hit
COVERAGE_COVERS := dv/cover/*.sv rtl/**/*_chk.sv

# Extra Verilator flags of the coverage builds, beside the line and branch
# coverage that the test script adds
COVERAGE_VERILATOR := --coverage-user

coverage:
	@set -o pipefail; status=0; mkdir -p $(COVERAGE_DIR); \
	if [[ -f $(firstword $(COVERAGE_TEST_LOG)) ]]; then \
	  echo "coverage: using the test runs of $(COVERAGE_TEST_LOG), remove them to run the tests again"; \
	else \
	  LHN_COVERAGE=1 LHN_VERILATOR_EXTRA="$(COVERAGE_VERILATOR)" LHN_SIMS=verilator LHN_TESTS="$(TESTS)" \
	    dv/run_tests.sh $(COVERAGE_LISTS) 2>&1 | tee $(firstword $(COVERAGE_TEST_LOG)).part; \
	  mv $(firstword $(COVERAGE_TEST_LOG)).part $(firstword $(COVERAGE_TEST_LOG)); \
	fi; \
	python3 dv/coverage/check_coverage.py --test-log $(COVERAGE_TEST_LOG) --exclusions $(COVERAGE_EXCLUSIONS) \
	  --limit $(COVERAGE_LIMIT) --keep '$(COVERAGE_KEEP)' --skip '$(COVERAGE_SKIP)' \
	  --covers $(foreach pattern,$(COVERAGE_COVERS),'$(pattern)') \
	  --sources $(foreach pattern,$(COVERAGE_SOURCES),'$(pattern)') --report $(COVERAGE_DIR)/report.txt || status=1; \
	if [[ $$status -ne 0 ]]; then \
	  echo "coverage: FAILED, the limit is $(COVERAGE_LIMIT)% with every test passing and every cover point hit"; \
	else echo "coverage: met"; fi; \
	exit $$status

clean:
	rm -rf $(BUILD)

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------

# Prints a variable, as in make print-TEAM_TOOLS
print-%:
	@echo $($*)
