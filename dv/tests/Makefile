# Top-level tests of sb_top

SB_ROOT := $(abspath ../..)
SHELL   := /bin/bash
include $(SB_ROOT)/tools/sim.mk

.PHONY: test model-check suite-a suite-b suite-c suite-d suite-x known-issues figures coverage targets clean

DV_BUILD  := $(SB_BUILD)/dv
FILELIST  := $(SB_ROOT)/rtl/sb_top.f
TOPLEVEL  := sb_top
PY_DIRS   := . ../tb

# Every run starts from random register and memory contents
SIM_RANDOM_START := sb_top

# Four runs share the suite, as many at once as there are cores (up to
# five, with the X run)
SUITE_A := test_basic,test_hazards,test_reset,test_checkers,test_protocol_cases,test_isolation
SUITE_B := test_host_port,test_random
SUITE_C := test_locks,test_lock_design,test_ecc,test_ecc_design,test_counters,test_s4_races,test_ecc_tags,test_tag_lock_errors,test_scrub_busy
SUITE_D := test_targets,test_xlate,test_prefetch,test_maint,test_formal_cases,test_coverage_gaps,test_capacity
SUITE_ALL := $(SUITE_A),$(SUITE_B),$(SUITE_C),$(SUITE_D)
SUITE_JOBS ?= $(shell n=$$(nproc 2> /dev/null || echo 2); [ $$n -gt 5 ] && n=5; echo $$n)

# A whole run takes minutes, more on a loaded machine
SIM_TIMEOUT := 3600

# A third run starts from X instead, to see every output known out of reset
SUITE_X := test_x_start

# The targets at full length take about 25 minutes and run before a release, not in CI
SUITE_T := test_targets_long
TARGETS_TIMEOUT := 14400

# Tests that fail for a known reason run on their own and do not fail the suite
KNOWN_LIST  := known_issues.txt
KNOWN_TESTS := $(shell sed -n 's/^\([A-Za-z0-9_.]*\):.*/\1/p' $(KNOWN_LIST) 2> /dev/null)
_empty :=
_space := $(_empty) $(_empty)
KNOWN_REGEX := $(subst $(_space),|,$(strip $(KNOWN_TESTS)))

ifneq ($(KNOWN_REGEX),)
suite-a suite-b suite-c suite-d suite-x coverage: export COCOTB_TEST_FILTER := ^(?!($(KNOWN_REGEX))$$)
known-issues: export COCOTB_TEST_FILTER := ^($(KNOWN_REGEX))$$
endif

test: model-check
	@$(MAKE) --no-print-directory -k -j$(SUITE_JOBS) suite-a suite-b suite-c suite-d suite-x; status=$$?; \
	$(MAKE) --no-print-directory known-issues SIM_STATUS_LOG=; \
	$(MAKE) --no-print-directory figures; \
	exit $$status

model-check:
	@mkdir -p $(DV_BUILD)
	@echo "model: unit checks of the reference model and host memory"
	@$(SB_PYTHON) -m unittest test_model_unit 2>&1 | tee $(DV_BUILD)/model_unit.log | tail -n 3; \
	  test $${PIPESTATUS[0]} -eq 0

suite-a:
	@rm -f $(DV_BUILD)/suite_a/figures.jsonl $(DV_BUILD)/suite_a/coverage.yml
	$(call sim_cocotb,$(DV_BUILD)/suite_a,$(FILELIST),$(TOPLEVEL),$(SUITE_A),$(PY_DIRS),)

suite-b:
	@rm -f $(DV_BUILD)/suite_b/figures.jsonl $(DV_BUILD)/suite_b/coverage.yml
	$(call sim_cocotb,$(DV_BUILD)/suite_b,$(FILELIST),$(TOPLEVEL),$(SUITE_B),$(PY_DIRS),)

suite-c:
	@rm -f $(DV_BUILD)/suite_c/figures.jsonl $(DV_BUILD)/suite_c/coverage.yml
	$(call sim_cocotb,$(DV_BUILD)/suite_c,$(FILELIST),$(TOPLEVEL),$(SUITE_C),$(PY_DIRS),)

suite-d:
	@rm -f $(DV_BUILD)/suite_d/figures.jsonl $(DV_BUILD)/suite_d/coverage.yml
	$(call sim_cocotb,$(DV_BUILD)/suite_d,$(FILELIST),$(TOPLEVEL),$(SUITE_D),$(PY_DIRS),)

suite-x: SIM_RANDOM_START :=
suite-x:
	@rm -f $(DV_BUILD)/suite_x/figures.jsonl $(DV_BUILD)/suite_x/coverage.yml
	$(call sim_cocotb,$(DV_BUILD)/suite_x,$(FILELIST),$(TOPLEVEL),$(SUITE_X),$(PY_DIRS),)

# Known issues: run, report each outcome, never fail the suite
known-issues:
ifeq ($(KNOWN_REGEX),)
	@echo "known issues: none listed"
else
	@rm -f $(DV_BUILD)/known/figures.jsonl $(DV_BUILD)/known/coverage.yml
	-$(call sim_cocotb,$(DV_BUILD)/known,$(FILELIST),$(TOPLEVEL),$(SUITE_ALL),$(PY_DIRS),)
	@$(SB_PYTHON) report.py known $(KNOWN_LIST) $(DV_BUILD)/known/results.xml $(DV_BUILD)/known/sim.status
endif

# Target figures and cover points of the last run
figures:
	@$(SB_PYTHON) report.py figures $(DV_BUILD)/targets.rst $(wildcard $(DV_BUILD)/suite_*/figures.jsonl $(DV_BUILD)/known/figures.jsonl)
	@$(SB_PYTHON) report.py cover $(DV_BUILD)/cover_points.txt $(wildcard $(DV_BUILD)/suite_*/coverage.yml $(DV_BUILD)/known/coverage.yml)

# Targets at length, with their own figures table
targets: SIM_TIMEOUT := $(TARGETS_TIMEOUT)
targets:
	@rm -f $(DV_BUILD)/long/figures.jsonl $(DV_BUILD)/long/coverage.yml
	-$(call sim_cocotb,$(DV_BUILD)/long,$(FILELIST),$(TOPLEVEL),$(SUITE_T),$(PY_DIRS),)
	@$(SB_PYTHON) report.py figures $(DV_BUILD)/targets_long.rst $(DV_BUILD)/long/figures.jsonl \
	  --target "make targets" --tests test_targets_long
	@test "$$(cat $(DV_BUILD)/long/sim.status 2> /dev/null)" = passed

# Line and branch coverage on Verilator, outside the test target (its build takes minutes)
coverage:
	$(call sim_cocotb_verilator,$(DV_BUILD)/coverage,$(FILELIST),$(TOPLEVEL),$(SUITE_ALL),$(PY_DIRS),)

clean:
	rm -rf $(DV_BUILD)/suite_a $(DV_BUILD)/suite_b $(DV_BUILD)/suite_c $(DV_BUILD)/suite_d $(DV_BUILD)/long $(DV_BUILD)/suite_x $(DV_BUILD)/known $(DV_BUILD)/coverage
