# Top-level tests of sb_top

SB_ROOT := $(abspath ../..)
SHELL   := /bin/bash
include $(SB_ROOT)/tools/sim.mk

_upper = $(shell echo $(1) | tr a-z A-Z)

.PHONY: test model-check $(foreach part,a b c d e,suite-$(part) cover-$(part)) suite-x suite-syn known-issues figures coverage cover-model targets clean

DV_BUILD  := $(SB_BUILD)/dv
FILELIST  := $(SB_ROOT)/rtl/sb_top.f
TOPLEVEL  := sb_top
PY_DIRS   := . ../tb

# Every run starts from random register and memory contents
SIM_RANDOM_START := sb_top

# Five runs share the suite, as many at once as there are cores (up to six,
# with the X run). A part can take only some tests of a module, by a filter
# of lookaheads on module.test. The two forced-unlock mixes of test_random
# each take about as long as a part, so they run in parts of their own.
SUITE_A := test_basic,test_hazards,test_reset,test_host_port,test_protocol_cases,test_locks
SUITE_B := test_random,test_counters,test_xlate,test_coverage_gaps,test_prefetch,test_lock_design,test_ecc_tags,test_tag_lock_errors,test_s4_races,test_bank_decisions,test_review_cases,test_ecc_design,test_formal_cases,test_checkers,test_isolation,test_partition,test_partition_review
SUITE_B_TESTS := (?!test_random\.test_random_mix_forced_unlocks)
SUITE_C := test_ecc,test_scrub_busy,test_random
SUITE_C_TESTS := (?!test_random\.(?!test_random_mix_forced_unlocks\Z))
SUITE_D := test_targets,test_maint,test_capacity
SUITE_E := test_random
SUITE_E_TESTS := (?!test_random\.(?!test_random_mix_forced_unlocks_errors\Z))
SUITE_PARTS := a b c d e
SUITE_ALL := test_basic,test_hazards,test_reset,test_host_port,test_protocol_cases,test_locks,test_random,test_counters,test_xlate,test_coverage_gaps,test_prefetch,test_lock_design,test_ecc_tags,test_tag_lock_errors,test_s4_races,test_bank_decisions,test_review_cases,test_ecc_design,test_formal_cases,test_checkers,test_isolation,test_partition,test_partition_review,test_ecc,test_scrub_busy,test_targets,test_maint,test_capacity
SUITE_JOBS ?= $(shell n=$$(nproc 2> /dev/null || echo 2); [ $$n -gt 6 ] && n=6; echo $$n)

# Coverage runs the same parts on one Verilator model. verilator_read.vlt
# lets the tests read every signal but write only the ports and the RAM
# words, because Verilator settles again, after every input change, all the
# logic that reads a writable signal. Loops of more than four passes are
# kept as loops, since unrolled they tripled the model's C++.
COVER_MODEL := $(DV_BUILD)/cover_model
COVER_VLT_ARGS := --unroll-count 4
COVER_JOBS ?= $(shell n=$$(nproc 2> /dev/null || echo 2); [ $$n -gt 5 ] && n=5; echo $$n)

# A whole run takes minutes, more on a loaded machine
SIM_TIMEOUT := 3600

# A third run starts from X instead, to see every output known out of reset
SUITE_X := test_x_start

# One more run takes sb_top with the RAM wrappers of synthesis (syn/ram/),
# which tile the arrays onto macros, and our simulation models of those
# macros. Tests that deposit into the arrays of the simulation wrappers (the
# error injection) cannot run on it. test_ram_wrappers, aimed at the address
# mapping of every array, runs only here.
SYN_RAM_FILELIST := $(DV_BUILD)/syn_ram/sb_top.f
SYN_RAM_MODELS   := dv/gate/sb_macro_models.sv
SUITE_SYN        := test_basic,test_ram_wrappers

# The targets at full length take about 25 minutes and run before a release, not in CI
SUITE_T := test_targets_long
TARGETS_TIMEOUT := 14400

# Tests that fail for a known reason run on their own and do not fail the suite
KNOWN_LIST  := known_issues.txt
KNOWN_TESTS := $(shell sed -n 's/^\([A-Za-z0-9_.]*\):.*/\1/p' $(KNOWN_LIST) 2> /dev/null)
_empty :=
_space := $(_empty) $(_empty)
KNOWN_REGEX := $(subst $(_space),|,$(strip $(KNOWN_TESTS)))

# Test filter of a part: no known issue, the caller's filter if one is given
# (the mutant runner names one test), and the part's own
_known_filter = $(if $(KNOWN_REGEX),(?!($(KNOWN_REGEX))$$))
_caller_filter = $(if $(filter environment,$(origin COCOTB_TEST_FILTER)),(?=$(value COCOTB_TEST_FILTER)))
_part_filter = $(if $(_known_filter)$(_caller_filter)$(1),^$(_known_filter)$(_caller_filter)$(1))

$(foreach part,$(SUITE_PARTS),$(eval suite-$(part) cover-$(part): export COCOTB_TEST_FILTER := $(subst $$,$$$$,$(call _part_filter,$(SUITE_$(call _upper,$(part))_TESTS)))))
ifneq ($(KNOWN_REGEX),)
suite-x suite-syn: export COCOTB_TEST_FILTER := $(call _part_filter,)
known-issues: export COCOTB_TEST_FILTER := ^(?=$(if $(_caller_filter),$(value COCOTB_TEST_FILTER),.))($(KNOWN_REGEX))$$
endif

test: model-check
	@$(MAKE) --no-print-directory -k -j$(SUITE_JOBS) $(addprefix suite-,$(SUITE_PARTS)) suite-x suite-syn; status=$$?; \
	$(MAKE) --no-print-directory known-issues SIM_STATUS_LOG=; \
	$(MAKE) --no-print-directory figures; \
	exit $$status

model-check:
	@mkdir -p $(DV_BUILD)
	@echo "model: unit checks of the reference model and host memory"
	@$(SB_PYTHON) -m unittest test_model_unit 2>&1 | tee $(DV_BUILD)/model_unit.log | tail -n 3; \
	  test $${PIPESTATUS[0]} -eq 0

define suite_part
suite-$(1):
	@rm -f $(DV_BUILD)/suite_$(1)/figures.jsonl $(DV_BUILD)/suite_$(1)/coverage.yml
	$$(call sim_cocotb,$(DV_BUILD)/suite_$(1),$(FILELIST),$(TOPLEVEL),$$(SUITE_$(call _upper,$(1))),$(PY_DIRS),)

cover-$(1):
	@rm -f $(DV_BUILD)/cover_$(1)/figures.jsonl $(DV_BUILD)/cover_$(1)/coverage.yml
	$$(call sim_cocotb_verilator_run,$(DV_BUILD)/cover_$(1),$(COVER_MODEL),$(TOPLEVEL),$$(SUITE_$(call _upper,$(1))),$(PY_DIRS))
endef
$(foreach part,$(SUITE_PARTS),$(eval $(call suite_part,$(part))))

suite-x: SIM_RANDOM_START :=
suite-x:
	@rm -f $(DV_BUILD)/suite_x/figures.jsonl $(DV_BUILD)/suite_x/coverage.yml
	$(call sim_cocotb,$(DV_BUILD)/suite_x,$(FILELIST),$(TOPLEVEL),$(SUITE_X),$(PY_DIRS),)

# The file list of sb_top with each RAM wrapper swapped for its synthesis
# version, and the macro models at its end. A list in which either swap did
# not happen fails.
suite-syn: SIM_RANDOM_START := sb_top
suite-syn:
	@mkdir -p $(dir $(SYN_RAM_FILELIST)); \
	sed -e 's@^rtl/common/sb_ram_1rw\.sv$$@syn/ram/sb_ram_1rw.sv@' \
	    -e 's@^rtl/common/sb_ram_1r1w\.sv$$@syn/ram/sb_ram_1r1w.sv@' $(FILELIST) > $(SYN_RAM_FILELIST); \
	echo $(SYN_RAM_MODELS) >> $(SYN_RAM_FILELIST); \
	for ram in sb_ram_1rw sb_ram_1r1w; do \
	  grep -qx "syn/ram/$$ram.sv" $(SYN_RAM_FILELIST) || { echo "suite-syn: $(FILELIST) does not list rtl/common/$$ram.sv"; exit 1; }; \
	done
	@rm -f $(DV_BUILD)/suite_syn/figures.jsonl $(DV_BUILD)/suite_syn/coverage.yml
	$(call sim_cocotb,$(DV_BUILD)/suite_syn,$(SYN_RAM_FILELIST),$(TOPLEVEL),$(SUITE_SYN),$(PY_DIRS),)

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

# Line and branch coverage on Verilator, outside the test target. The model
# takes many minutes to build, so it is built once and the parts run on it.
coverage: cover-model
	@$(MAKE) --no-print-directory -k -j$(COVER_JOBS) $(addprefix cover-,$(SUITE_PARTS))

# The model's C++ is compiled at -O1, and its slow code at -O0, which
# builds in less than half the CPU time of Verilator's default -Os and runs
# as fast.
cover-model: SIM_VLT_MAKEFLAGS := OPT_FAST=-O1 OPT_SLOW=-O0
cover-model: SIM_VLT_PUBLIC := $(SB_ROOT)/dv/tests/verilator_read.vlt
cover-model:
	$(call sim_verilator_model,$(COVER_MODEL),$(FILELIST),$(TOPLEVEL),$(COVER_VLT_ARGS))

clean:
	rm -rf $(foreach part,$(SUITE_PARTS),$(DV_BUILD)/suite_$(part) $(DV_BUILD)/cover_$(part)) $(DV_BUILD)/long $(DV_BUILD)/suite_x $(DV_BUILD)/suite_syn $(DV_BUILD)/syn_ram $(DV_BUILD)/known $(DV_BUILD)/coverage $(COVER_MODEL)
