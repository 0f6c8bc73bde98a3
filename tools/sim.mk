# Simulator commands for the cocotb suites (Poppy and Verilator)

SB_TOOLS_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SB_ROOT      ?= $(abspath $(SB_TOOLS_DIR)/..)
SB_BUILD     ?= $(SB_ROOT)/build

# Python with cocotb
SB_VENV   ?= $(SB_ROOT)/build/venv
SB_PYTHON ?= $(if $(wildcard $(SB_VENV)/bin/python),$(SB_VENV)/bin/python,python3)

# Run controls
SIM_SEED         ?= 1
SIM_RANDOM_START ?=
SIM_TIMEOUT      ?= 900
SIM_SKIP_LIST    ?=
SIM_ONLY         ?=
SIM_STATUS_LOG   ?=
SIM_STOP_AT_ERROR ?=
COVERAGE         ?= 0

_sim_empty :=
_sim_space := $(_sim_empty) $(_sim_empty)
_sim_comma := ,

SB_CHECK_RESULTS := $(SB_ROOT)/dv/scripts/check_results.py

POPPY     ?= poppy
VERILATOR ?= verilator

# Absolute file list
# The simulators run inside the build folder, so relative entries of the
# list (taken from the repository root) are rewritten to absolute paths.
define _sim_filelist
sed -E -e 's@^[[:space:]]+@@' \
  -e 's@^(\+incdir\+)([^/])@\1$(SB_ROOT)/\2@' \
  -e 's@^(-[fFvy][[:space:]]+)([^/])@\1$(SB_ROOT)/\2@' \
  -e 's@^([^-+/#][^[:space:]]*)$$@$(SB_ROOT)/\1@' \
  $(abspath $(1)) > $(2)
endef

# cocotb environment
# $(1) build dir, $(2) toplevel, $(3) test module, $(4) Python path dirs
define _sim_env
COCOTB_TEST_MODULES=$(3) \
COCOTB_TOPLEVEL=$(2) \
COCOTB_RESULTS_FILE=$(1)/results.xml \
COCOTB_RANDOM_SEED=$(SIM_SEED) \
PYGPI_PYTHON_BIN=$$($(SB_PYTHON) -c 'import sys; print(sys.executable)') \
GPI_USERS="$$($(SB_PYTHON) -m cocotb_tools.config --libpython);$$($(SB_PYTHON) -m cocotb_tools.config --pygpi-entry-point)" \
PYTHONPATH=$(subst $(_sim_space),:,$(strip $(foreach d,$(4),$(abspath $(d)))))$${PYTHONPATH:+:$$PYTHONPATH}
endef

# Outcome of a run
# Every run leaves one word in BUILD_DIR/sim.status: passed, failed,
# build_error, timeout or no_results. The mutant runner reads it.
_sim_outcome = { echo $(1) > $$build/sim.status; \
  $(if $(SIM_STATUS_LOG),echo "$$module $(1) $$build" >> $(abspath $(SIM_STATUS_LOG));) \
  echo "sim: $(2)"; exit $(if $(filter passed,$(1)),0,1); }

# Exit status and results
# Poppy exits 0 when a cocotb test fails, and 1 on a failed assertion or
# $error, so both the exit status and the results file are checked.
define _sim_check
if [ $$status -eq 124 ] || [ $$status -eq 137 ]; then \
  $(call _sim_outcome,timeout,wall-clock time-out after $(SIM_TIMEOUT) s$(_sim_comma) see $$build/sim.log); fi; \
if [ $$status -ne 0 ]; then tail -n 30 $$build/sim.log; \
  $(call _sim_outcome,failed,simulator exited with status $$status$(_sim_comma) see $$build/sim.log); fi; \
if grep -E '^(ERROR|FATAL)|ProcAssertFail|Assertion failed|%Error' $$build/sim.log > /dev/null; then \
  grep -E '^(ERROR|FATAL)|ProcAssertFail|Assertion failed|%Error' $$build/sim.log | head -n 20; \
  $(call _sim_outcome,failed,errors in $$build/sim.log); fi; \
$(SB_PYTHON) $(SB_CHECK_RESULTS) $(if $(SIM_SKIP_LIST),--skip-list $(abspath $(SIM_SKIP_LIST))) $$build/results.xml; \
case $$? in \
  0) $(call _sim_outcome,passed,$(1) passed) ;; \
  1) $(call _sim_outcome,failed,$(1) failed) ;; \
  *) $(call _sim_outcome,no_results,$(1) left no usable results) ;; \
esac
endef

# Fresh build folder
define _sim_prepare
build=$(abspath $(1)); module=$(3); mkdir -p $$build; rm -f $$build/results.xml $$build/sim.status; \
$(call _sim_filelist,$(2),$$build/files.f) || $(call _sim_outcome,build_error,cannot read file list $(2))
endef

# Poppy options
# Each simulation runs on one thread, because the suites already run
# several at once. With the default worker threads two random mixes took
# 16% more CPU time and no less wall time.
SIM_THREADS ?= 1
_sim_poppy_threads = --threads $(SIM_THREADS) --build-threads $(SIM_THREADS)
_sim_poppy_random = $(foreach m,$(SIM_RANDOM_START),--two-state=random:$(SIM_SEED) --two-state-module $(m))
_sim_poppy_stop = $(if $(filter 1,$(SIM_STOP_AT_ERROR)),--stop-after-errors 1)
_sim_poppy_args = --timescale 1ns/1ps $(_sim_poppy_threads) -f $$build/files.f --top $(1) $(2)

# Selection by SIM_ONLY, down to the named modules of a list
_sim_selected = $(if $(SIM_ONLY),$(filter $(subst $(_sim_comma),$(_sim_space),$(SIM_ONLY)),$(subst $(_sim_comma),$(_sim_space),$(1))),yes)
_sim_modules = $(if $(SIM_ONLY),$(subst $(_sim_space),$(_sim_comma),$(strip $(call _sim_selected,$(1)))),$(1))

# cocotb on Poppy
# $(call sim_cocotb,BUILD_DIR,FILELIST,TOPLEVEL,TEST_MODULE,PYTHONPATH_DIRS,EXTRA_ARGS)
sim_cocotb = $(if $(call _sim_selected,$(4)),$(call _sim_cocotb_poppy,$(1),$(2),$(3),$(call _sim_modules,$(4)),$(5),$(6)),@echo "sim: $(4) not selected")

define _sim_cocotb_poppy
@set -u; $(call _sim_prepare,$(1),$(2),$(4)); \
echo "sim: $(4) on $(3) with Poppy, seed $(SIM_SEED), in $$build"; \
$(POPPY) sim --lint-only $(call _sim_poppy_args,$(3),$(6)) > $$build/build.log 2>&1 || { \
  tail -n 30 $$build/build.log; $(call _sim_outcome,build_error,build failed$(_sim_comma) see $$build/build.log); }; \
cd $$build && env -u COVERAGE $(call _sim_env,$$build,$(3),$(4),$(5)) \
  timeout --foreground --kill-after=30 $(SIM_TIMEOUT) $(POPPY) sim $(call _sim_poppy_args,$(3),$(6)) \
  -vpi $$($(SB_PYTHON) -m cocotb_tools.config --lib-name-path vpi icarus) \
  --seed $(SIM_SEED) $(_sim_poppy_random) $(_sim_poppy_stop) > $$build/sim.log 2>&1; status=$$?; \
$(call _sim_check,$(4))
endef

# Verilator options
# A suite can name a configuration file (SIM_VLT_PUBLIC) that makes public
# only the signals its tests touch, which leaves the rest to the optimizer.
# Without one, every signal is public. SIM_VLT_MAKEFLAGS goes to the model's
# make one word at a time (OPT_FAST=-O1, say).
SIM_VLT_PUBLIC    ?=
SIM_VLT_MAKEFLAGS ?=
_sim_vlt_public = $(if $(SIM_VLT_PUBLIC),$(abspath $(SIM_VLT_PUBLIC)),--public-flat-rw)
_sim_vlt_make = $(foreach flag,$(SIM_VLT_MAKEFLAGS),-MAKEFLAGS $(flag))
_sim_vlt_cover = $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user)
_sim_vlt_random_build = $(if $(SIM_RANDOM_START),--x-assign unique --x-initial unique)
_sim_vlt_random_run = $(if $(SIM_RANDOM_START),+verilator+rand+reset+2 +verilator+seed+$(SIM_SEED))

# Verilator model
# $(call _sim_vlt_model,OBJ_DIR,TOPLEVEL,EXTRA_ARGS,LOG), run where $$build/files.f exists
define _sim_vlt_model
libdir=$$($(SB_PYTHON) -m cocotb_tools.config --lib-dir); \
share=$$($(SB_PYTHON) -m cocotb_tools.config --share); \
$(VERILATOR) -cc --exe --build -j $(SIM_BUILD_JOBS) -Mdir $(1) --top-module $(2) \
  --timescale 1ns/1ps --vpi $(_sim_vlt_public) --prefix Vtop -o Vtop $(_sim_vlt_make) \
  -LDFLAGS "-Wl,-rpath,$$libdir -L$$libdir -lcocotbvpi_verilator" \
  --assert -Wno-fatal $(_sim_vlt_cover) $(_sim_vlt_random_build) \
  -f $$build/files.f $(3) $$share/lib/verilator/verilator.cpp > $(4) 2>&1
endef

# Run of a built model
# $(call _sim_vlt_run,OBJ_DIR,TOPLEVEL,TEST_MODULE,PYTHONPATH_DIRS)
define _sim_vlt_run
cd $$build && env -u COVERAGE $(call _sim_env,$$build,$(2),$(3),$(4)) \
  timeout --foreground --kill-after=30 $(SIM_TIMEOUT) $(1)/Vtop $(_sim_vlt_random_run) \
  +verilator+coverage+file+$$build/coverage.dat > $$build/sim.log 2>&1; status=$$?; \
$(call _sim_check,$(3))
endef

# Compile jobs of one Verilator build
SIM_BUILD_JOBS ?= $(shell nproc 2> /dev/null || echo 2)

# cocotb on Verilator
# $(call sim_cocotb_verilator,BUILD_DIR,FILELIST,TOPLEVEL,TEST_MODULE,PYTHONPATH_DIRS,EXTRA_ARGS)
sim_cocotb_verilator = $(if $(call _sim_selected,$(4)),$(call _sim_cocotb_vlt,$(1),$(2),$(3),$(call _sim_modules,$(4)),$(5),$(6)),@echo "sim: $(4) not selected")

define _sim_cocotb_vlt
@set -u; $(call _sim_prepare,$(1),$(2),$(4)); \
echo "sim: $(4) on $(3) with Verilator, seed $(SIM_SEED), in $$build"; \
$(call _sim_vlt_model,$$build/obj,$(3),$(6),$$build/build.log) || { \
  tail -n 30 $$build/build.log; $(call _sim_outcome,build_error,Verilator build failed$(_sim_comma) see $$build/build.log); }; \
$(call _sim_vlt_run,$$build/obj,$(3),$(4),$(5))
endef

# One Verilator model for several runs
# $(call sim_verilator_model,MODEL_DIR,FILELIST,TOPLEVEL,EXTRA_ARGS) builds
# MODEL_DIR/obj/Vtop, and a failed build leaves no model.
define sim_verilator_model
@set -u; build=$(abspath $(1)); mkdir -p $$build; rm -rf $$build/obj/Vtop; \
$(call _sim_filelist,$(2),$$build/files.f) || { echo "sim: cannot read file list $(2)"; exit 1; }; \
echo "sim: Verilator model of $(3) in $$build"; \
$(call _sim_vlt_model,$$build/obj,$(3),$(4),$$build/build.log) || { \
  tail -n 30 $$build/build.log; echo "sim: Verilator build failed, see $$build/build.log"; exit 1; }
endef

# cocotb on a model that sim_verilator_model built
# $(call sim_cocotb_verilator_run,BUILD_DIR,MODEL_DIR,TOPLEVEL,TEST_MODULE,PYTHONPATH_DIRS)
sim_cocotb_verilator_run = $(if $(call _sim_selected,$(4)),$(call _sim_cocotb_vlt_run,$(1),$(2),$(3),$(call _sim_modules,$(4)),$(5)),@echo "sim: $(4) not selected")

define _sim_cocotb_vlt_run
@set -u; build=$(abspath $(1)); module=$(4); mkdir -p $$build; rm -f $$build/results.xml $$build/sim.status $$build/coverage.dat; \
test -x $(abspath $(2))/obj/Vtop || $(call _sim_outcome,build_error,no Verilator model in $(abspath $(2))); \
echo "sim: $(4) on $(3) with Verilator, seed $(SIM_SEED), in $$build"; \
$(call _sim_vlt_run,$(abspath $(2))/obj,$(3),$(4),$(5))
endef
