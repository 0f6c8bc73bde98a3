# Shadbush-CC build and checks

SB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SHELL   := /bin/bash

include $(SB_ROOT)/tools/sim.mk
include $(SB_ROOT)/tools/elab.mk
include $(SB_ROOT)/tools/synth.mk
include $(SB_ROOT)/tools/coverage.mk
include $(SB_ROOT)/tools/pnr.mk

.DEFAULT_GOAL := ci
.PHONY: ci lint test targets elab model mutants coverage formal clean

# Shipped builds
TOP_FILELIST   := rtl/sb_top.f
TOP_MODULE     := sb_top
CACHE_FILELIST := rtl/sb_cache.f
CACHE_MODULE   := sb_cache

# Test suites
TOP_SUITE   := dv/tests
UNIT_SUITES := $(patsubst %/,%,$(sort $(dir $(wildcard dv/unit/*/))))

# Parallel jobs of each step, one per core
JOBS ?= $(shell nproc 2> /dev/null || echo 2)

# Units whose mutants run in CI (see dv/mutants/README.rst)
MUTANT_UNITS := frontend wb_buffer rsp_router csr replace axi_master ctx_adapter tag_pipe mshr lock_table retry_queue xlate prefetch maint scrubber secded syn_ram
MUTANT_JOBS  := $(JOBS)

# Coverage: the top-level suite and these unit suites
COVERAGE_UNITS      := dv/unit/mshr dv/unit/prefetch dv/unit/xlate
COVERAGE_LINES      := 90
COVERAGE_BRANCHES   := 90
COVERAGE_TIMEOUT    := 3600
COVERAGE_EXCLUSIONS := dv/coverage/rtl_exclusions.txt
COVER_EXCLUSIONS    := dv/coverage/cover_exclusions.txt
TEST_PLAN           := doc/test_plan.rst

LINT_DIR    := $(SB_BUILD)/lint
ELAB_DIR    := $(SB_BUILD)/elab
TEST_DIR    := $(SB_BUILD)/test
MUTANT_DIR  := $(SB_BUILD)/mutants
COVER_DIR   := $(SB_BUILD)/coverage
TEST_STATUS := $(TEST_DIR)/status.txt

LINT_TIMEOUT := 600

VERILATOR_WAIVERS := rtl/lint/verilator.vlt
SLANG_WAIVERS     := rtl/lint/slang.f

# Fail unless a file exists
need = @test -f $(1) || { echo "$@: $(1) is missing, $(2)"; exit 1; }

# CI steps. Coverage spends most of its time in simulations on a Verilator
# model of its own, so it runs beside the other steps. Lint and elab
# take one core each and no input from the rest, so they run one after the
# other in a second lane beside them, and only test, formal and mutants run
# in order. Every step runs to its end whatever the others gave, and the run
# then prints the wall and CPU time of each step and each failure again.
CI_STEPS  := test formal mutants
CI_BESIDE := coverage
CI_CHECKS := lint elab
CI_DIR    := $(SB_BUILD)/ci

ci:
	@test -x /usr/bin/time || { echo "ci: /usr/bin/time is not installed"; exit 1; }
	@mkdir -p $(CI_DIR); rm -f $(CI_DIR)/*.time $(CI_DIR)/*.status $(CI_DIR)/*.log $(CI_DIR)/times.txt; started=$$(date +%s); \
	step() { /usr/bin/time -f "%e %U %S" -o $(CI_DIR)/$$1.time $(MAKE) --no-print-directory $$1 > $(CI_DIR)/$$1.log 2>&1; \
	  echo $$? > $(CI_DIR)/$$1.status; }; \
	for beside in $(CI_BESIDE); do echo "ci: $$beside, beside the other steps"; step $$beside & done; \
	echo "ci: $(CI_CHECKS), one after the other beside the other steps"; \
	( for check in $(CI_CHECKS); do step $$check; done ) & \
	for name in $(CI_STEPS); do echo "ci: $$name"; step $$name; cat $(CI_DIR)/$$name.log; done; \
	wait; \
	for beside in $(CI_CHECKS) $(CI_BESIDE); do echo "ci: $$beside"; cat $(CI_DIR)/$$beside.log; done; \
	$(SB_PYTHON) dv/scripts/ci_times.py $(CI_DIR) $(CI_CHECKS) $(CI_STEPS) $(CI_BESIDE) --wall $$(( $$(date +%s) - started ))

# Lint
# Every waiver line needs a comment line right above it that gives the reason.
define lint_waivers
@awk -v file=$(1) '/^[[:space:]]*\/\// { reason = 1; next } \
  /^[[:space:]]*$$/ { reason = 0; next } \
  $$0 ~ /$(2)/ && !reason { print file ":" NR ": waiver without a reason"; bad = 1 } \
  { reason = 0 } END { exit bad }' $(1)
endef

# The engine takes its configuration as a struct parameter, which neither
# linter can set from the command line. It is linted alone at its default
# (QPC), and all five configurations are linted inside sb_top.
# $(call lint_build,NAME,FILELIST,TOP,OPTIONS)
define lint_build
@echo "lint: $(1) with Verilator"
@timeout $(LINT_TIMEOUT) verilator --lint-only -Wall --top-module $(3) $(4) $(VERILATOR_WAIVERS) -f $(2) \
  > $(LINT_DIR)/$(1).verilator.log 2>&1 || { cat $(LINT_DIR)/$(1).verilator.log; echo "lint: $(1) failed Verilator"; exit 1; }
@echo "lint: $(1) with slang"
@timeout $(LINT_TIMEOUT) slang --top $(3) $(4) -Wextra -Werror --error-limit 0 -f $(SLANG_WAIVERS) -f $(2) \
  > $(LINT_DIR)/$(1).slang.log 2>&1 || { cat $(LINT_DIR)/$(1).slang.log; echo "lint: $(1) failed slang"; exit 1; }
endef

lint:
	$(call need,$(VERILATOR_WAIVERS),the Verilator waiver file is needed)
	$(call need,$(SLANG_WAIVERS),the slang waiver file is needed)
	$(call lint_waivers,$(VERILATOR_WAIVERS),lint_off)
	$(call lint_waivers,$(SLANG_WAIVERS),^[[:space:]]*-W)
	$(call need,$(TOP_FILELIST),the top-level file list has not landed)
	$(call need,$(CACHE_FILELIST),the engine file list has not landed)
	@mkdir -p $(LINT_DIR)
	$(call lint_build,$(TOP_MODULE),$(TOP_FILELIST),$(TOP_MODULE),)
	$(call lint_build,$(CACHE_MODULE),$(CACHE_FILELIST),$(CACHE_MODULE),)
	@echo "lint: passed"

# Tests
# Every suite has a 'test' target. A missing suite fails the run, and so does
# a run in which no simulation took place.
test:
	@test -f $(TOP_SUITE)/Makefile || { echo "test: $(TOP_SUITE)/Makefile is missing, the top-level suite has not landed"; exit 1; }
	@for suite in $(UNIT_SUITES); do test -f $$suite/Makefile || { echo "test: $$suite has no Makefile"; exit 1; }; done
	@$(SB_PYTHON) -c 'import cocotb' 2> /dev/null || { echo "test: cocotb is not installed for $(SB_PYTHON), run .ci/run or see README.rst"; exit 1; }
	@mkdir -p $(TEST_DIR); rm -f $(TEST_STATUS); failed=""; \
	for suite in $(TOP_SUITE) $(UNIT_SUITES); do \
	  echo "test: $$suite"; \
	  $(MAKE) --no-print-directory -C $$suite test SIM_STATUS_LOG=$(TEST_STATUS) || failed="$$failed $$suite"; \
	done; \
	test -s $(TEST_STATUS) || { echo "test: no simulation ran"; exit 1; }; \
	$(SB_PYTHON) $(SB_CHECK_RESULTS) $(if $(SIM_SKIP_LIST),--skip-list $(abspath $(SIM_SKIP_LIST))) \
	  $$(awk '{ print $$3 "/results.xml" }' $(TEST_STATUS)) > $(TEST_DIR)/summary.txt; \
	grep -v ' passed, ' $(TEST_DIR)/summary.txt; \
	awk '$$2 != "passed" { print "test: " $$1 " " $$2 " in " $$3 }' $(TEST_STATUS); \
	if [ -n "$$failed" ]; then echo "test: failed in$$failed"; fi; \
	echo "total: $$(grep -o '[0-9]* passed, [0-9]* failed.*' $(TEST_DIR)/summary.txt)"; \
	test -z "$$failed"

# The specification's targets at full length, before a release (outside CI)
targets:
	$(MAKE) --no-print-directory -C $(TOP_SUITE) targets

# Whole-design checks with the synthesis reader
elab:
	$(call need,$(TOP_FILELIST),the top-level file list has not landed)
	$(call elab_check,$(TOP_MODULE),$(TOP_FILELIST),$(ELAB_DIR)/$(TOP_MODULE).log)

# Protocol models, outside CI
model:
	$(call need,dv/murphi/Makefile,the protocol models have no Makefile yet)
	$(MAKE) -C dv/murphi

# Line, branch and cover point coverage
# Each suite's coverage target runs with COVERAGE=1 and logs its runs to a
# status file of its own. Every run must pass and leave fresh data, or the
# target fails before any figure is computed. The unit suites build small
# models of their own and take a few minutes in all, so they run one after
# the other beside the top-level suite, whose build and parts set the length.
coverage:
	$(call need,$(COVERAGE_EXCLUSIONS),the RTL coverage exclusions are needed)
	$(call need,$(COVER_EXCLUSIONS),the cover point exclusions are needed)
	$(call need,$(TEST_PLAN),the test plan names the cover points)
	@$(cov_need_reader)
	@$(SB_PYTHON) -c 'import cocotb, cocotb_coverage, yaml' 2> /dev/null || { echo "coverage: cocotb or cocotb-coverage is not installed for $(SB_PYTHON), run .ci/run or see README.md"; exit 1; }
	@rm -rf $(COVER_DIR); mkdir -p $(COVER_DIR); touch $(COVER_DIR)/start; failed=""; \
	for suite in $(TOP_SUITE) $(COVERAGE_UNITS); do \
	  grep -q '^coverage:' $$suite/Makefile 2> /dev/null || { echo "coverage: $$suite has no coverage target"; exit 1; }; \
	done; \
	suite_coverage() { echo "coverage: $$1"; started=$$(date +%s); status=0; \
	  $(MAKE) --no-print-directory -C $$1 coverage COVERAGE=1 SIM_TIMEOUT=$(COVERAGE_TIMEOUT) \
	    SIM_STATUS_LOG=$(COVER_DIR)/$$(basename $$1).status || status=1; \
	  echo "coverage: $$1 took $$(( $$(date +%s) - started )) s" | tee -a $(COVER_DIR)/times.txt; \
	  return $$status; }; \
	suite_coverage $(TOP_SUITE) & top=$$!; \
	for suite in $(COVERAGE_UNITS); do suite_coverage $$suite || failed="$$failed $$suite"; done; \
	wait $$top || failed="$$failed $(TOP_SUITE)"; \
	if [ -n "$$failed" ]; then echo "coverage: a simulation failed in$$failed"; exit 1; fi; \
	data=""; \
	for suite in $(TOP_SUITE) $(COVERAGE_UNITS); do \
	  status=$(COVER_DIR)/$$(basename $$suite).status; \
	  test -s $$status || { echo "coverage: $$suite ran no simulation"; exit 1; }; \
	  while read -r module outcome build; do \
	    test "$$outcome" = passed || { echo "coverage: $$module $$outcome in $$build"; exit 1; }; \
	    test -n "$$(find $(call cov_data,$$build) -newer $(COVER_DIR)/start 2> /dev/null)" || \
	      { echo "coverage: $$module left no fresh coverage data in $$build"; exit 1; }; \
	    data="$$data $(call cov_data,$$build)"; \
	  done < $$status; \
	done; \
	$(call cov_merge_info,$(COVER_DIR)/rtl.info,$$data,$(COVER_DIR)/merge.log); \
	status=0; \
	$(SB_PYTHON) dv/scripts/coverage_gate.py rtl --info $(COVER_DIR)/rtl.info --root $(SB_ROOT) \
	  --exclusions $(COVERAGE_EXCLUSIONS) --lines $(COVERAGE_LINES) --branches $(COVERAGE_BRANCHES) \
	  --report $(COVER_DIR)/rtl.txt || status=1; \
	cover=""; \
	while read -r module outcome build; do \
	  test -n "$$(find $$build/coverage.yml -newer $(COVER_DIR)/start 2> /dev/null)" || \
	    { echo "coverage: $$module wrote no fresh cover points in $$build"; exit 1; }; \
	  cover="$$cover $$build/coverage.yml"; \
	done < $(COVER_DIR)/$$(basename $(TOP_SUITE)).status; \
	$(SB_PYTHON) dv/scripts/coverage_gate.py cover --plan $(TEST_PLAN) --exclusions $(COVER_EXCLUSIONS) \
	  --report $(COVER_DIR)/cover_points.txt $$cover || status=1; \
	exit $$status

# Formal proofs of the outstanding manager and the lock table
formal:
	$(MAKE) --no-print-directory -j$(JOBS) -C dv/formal/mshr

# Planted faults
mutants:
	$(call need,dv/mutants/mutants.csv,the mutant table has not been drawn)
	$(call need,dv/mutants/run.py,the mutant runner is missing)
	@if [ -z "$(strip $(MUTANT_UNITS))" ]; then \
	  echo "mutants: no unit is enabled yet, no mutant runs"; \
	else \
	  $(SB_PYTHON) dv/mutants/run.py --table dv/mutants/mutants.csv --work $(MUTANT_DIR) \
	    --units "$(MUTANT_UNITS)" --venv $(SB_VENV) --jobs $(MUTANT_JOBS); \
	fi

clean:
	@for suite in $(TOP_SUITE) $(UNIT_SUITES); do \
	  if grep -q '^clean:' $$suite/Makefile 2> /dev/null; then $(MAKE) --no-print-directory -C $$suite clean || exit 1; fi; \
	done
	rm -rf $(LINT_DIR) $(ELAB_DIR) $(TEST_DIR) $(MUTANT_DIR) $(COVER_DIR) $(SB_BUILD)/sim
