# Place and route of one unit with laypnr under OpenROAD-flow-scripts
#
#   make pnr-synth UNIT=csr     synthesis of one unit for the layout (gatesyn)
#   make pnr-layout UNIT=csr    the stock ASAP7 flow on that netlist (laypnr)
#   make pnr-equiv UNIT=csr     routed netlist against the RTL (eqcheck)
#   make pnr-unit UNIT=csr      the three in turn, then the summary
#   make pnr                    every unit of PNR_UNITS and every gate-level test
#   make pnr-gate-engine ENGINE=mtt   gate-level test with one engine netlist in sb_top
#
# The engines are laid out whole at the reduced sizes of syn/pnr/tops, the
# other units whole at full size, and the QPC engine and MTT's outstanding
# manager also by their units at release size. The settings of the flow are in
# syn/pnr/config.mk and the constraints in syn/pnr/constraints.sdc.

LAYPNR       ?= /usr/local/bin/laypnr
EQCHECK      ?= eqcheck
PNR_DIR      ?= $(SB_BUILD)/pnr
PNR_CORES    ?= 3
PNR_JOBS     ?= 2
PNR_CONFIG   := syn/pnr/config.mk
PNR_SDC      := syn/pnr/constraints.sdc
PNR_ENGINES  := qpc cqc srqc mpt mtt
PNR_QPC_UNITS := qpc_front qpc_tag qpc_mshr qpc_router qpc_wb qpc_dwq qpc_retry qpc_lock
PNR_PART_UNITS := $(PNR_QPC_UNITS) mtt_mshr
PNR_WHOLE_UNITS := csr prefetch maint axi xlate
PNR_UNITS    ?= $(PNR_WHOLE_UNITS) $(PNR_ENGINES) $(PNR_PART_UNITS)
PNR_EQ_WALL  ?= 3600
PNR_GATE_UNITS   := $(PNR_WHOLE_UNITS)
PNR_GATE_ENGINES := cqc mtt srqc mpt qpc
UNIT         ?= csr

.PHONY: pnr pnr-unit pnr-synth pnr-sdc-check pnr-layout pnr-equiv pnr-summary

# Every unit and every gate-level test, PNR_JOBS at a time, the largest
# layouts first. Each job's output goes to its log in build/pnr/runs. A job
# that misses does not stop the others, and the target fails at the end if
# any job failed or left no status.
PNR_GATE_JOBS ?= gate-units $(addprefix gate-,$(PNR_GATE_ENGINES))
PNR_JOB_ORDER := qpc qpc_tag qpc_router qpc_mshr qpc_dwq cqc srqc mpt mtt mtt_mshr qpc_front qpc_retry \
                 qpc_wb qpc_lock $(PNR_WHOLE_UNITS)
PNR_JOBS_ALL  := $(filter $(PNR_UNITS),$(PNR_JOB_ORDER)) $(filter-out $(PNR_JOB_ORDER),$(PNR_UNITS)) $(PNR_GATE_JOBS)
PNR_RUNS_DIR   = $(PNR_DIR)/runs

.PHONY: pnr-jobs $(addprefix pnr-job-,$(PNR_JOBS_ALL))

# The gate-level jobs run cocotb, so a missing environment stops the target
# at once rather than after the layouts.
pnr:
	@test -n "$$FLOW_HOME" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@if [ -n "$(strip $(PNR_GATE_JOBS))" ] && ! $(SB_PYTHON) -c 'import cocotb' 2> /dev/null; then \
	  echo "pnr: the gate-level jobs need cocotb in $(SB_VENV), which .ci/run installs (README.md, Building and testing)"; exit 1; fi
	@rm -rf $(PNR_RUNS_DIR); mkdir -p $(PNR_RUNS_DIR); start=$$(date +%s); \
	echo "pnr: $(words $(PNR_JOBS_ALL)) jobs, $(PNR_JOBS) at a time, logs in $(PNR_RUNS_DIR)"; \
	$(MAKE) --no-print-directory -j$(PNR_JOBS) pnr-jobs; \
	failed=""; \
	for unit in $(PNR_UNITS); do test -f $(PNR_DIR)/$$unit.rpt && { cat $(PNR_DIR)/$$unit.rpt; echo; }; done; \
	for job in $(PNR_JOBS_ALL); do \
	  status=$$(cat $(PNR_RUNS_DIR)/$$job.status 2> /dev/null); \
	  if [ -n "$$status" ]; then echo "pnr: $$job status $$status"; else echo "pnr: $$job left no status"; fi; \
	  [ "$$status" = 0 ] || failed="$$failed $$job"; \
	done; \
	echo "pnr: $$(( ($$(date +%s) - start) / 60 )) minutes"; \
	if [ -n "$$failed" ]; then echo "pnr: missed in$$failed"; exit 1; fi; \
	echo "pnr: every unit and every gate-level test passed"

pnr-jobs: $(addprefix pnr-job-,$(PNR_JOBS_ALL))

# The five units' netlists come from their own layout jobs
pnr-job-gate-units: | $(addprefix pnr-job-,$(filter $(PNR_GATE_UNITS),$(PNR_UNITS)))

pnr_job_command = $(if $(filter gate-units,$(1)),pnr-gate-units,$(if $(filter gate-%,$(1)),pnr-gate-engine-run ENGINE=$(1:gate-%=%),pnr-unit UNIT=$(1)))

# Each job runs serially in itself (-j1): the flow's Makefile, given slots of
# the parallel make above it, stopped at once with no rule for its floorplan
# constraints.
$(addprefix pnr-job-,$(PNR_JOBS_ALL)): pnr-job-%:
	@echo "pnr: $* started at $$(date +%H:%M)"; start=$$(date +%s); \
	$(MAKE) -j1 --no-print-directory $(call pnr_job_command,$*) > $(PNR_RUNS_DIR)/$*.log 2>&1; status=$$?; \
	echo $$status > $(PNR_RUNS_DIR)/$*.status; \
	echo "pnr: $* ended with status $$status after $$(( ($$(date +%s) - start) / 60 )) minutes"

# One unit: synthesis, layout, equivalence and the summary. The equivalence
# check runs even when the layout misses timing, and the summary says which
# checks missed.
pnr-unit:
	$(pnr_check_unit)
	@rm -rf $(PNR_DIR)/eqcheck/$(UNIT) $(PNR_DIR)/$(UNIT).rpt
	$(MAKE) --no-print-directory pnr-synth UNIT=$(UNIT)
	$(MAKE) --no-print-directory pnr-layout UNIT=$(UNIT) PNR_FLOW_TARGET=finish
	-$(MAKE) --no-print-directory pnr-equiv UNIT=$(UNIT)
	$(MAKE) --no-print-directory pnr-summary UNIT=$(UNIT)

pnr-summary:
	$(pnr_check_unit)
	@python3 $(SB_ROOT)/tools/pnr_summary.py $(UNIT) $(PNR_DIR) > $(PNR_DIR)/$(UNIT).rpt; status=$$?; \
	cat $(PNR_DIR)/$(UNIT).rpt; exit $$status

# Unit name to top and file list
pnr_top = $(or $(if $(filter csr,$(1)),sb_csr),$(if $(filter prefetch,$(1)),sb_prefetch),$(if $(filter maint,$(1)),sb_maint),$(if $(filter axi,$(1)),sb_axi_master),$(if $(filter xlate,$(1)),sb_xlate),$(if $(filter $(PNR_ENGINES) $(PNR_PART_UNITS),$(1)),sb_pnr_$(1)))
pnr_list = $(if $(filter $(PNR_ENGINES) $(PNR_PART_UNITS),$(1)),rtl/sb_cache.f,rtl/sb_top.f)
pnr_extra = $(if $(filter $(PNR_ENGINES),$(1)),syn/pnr/tops/sb_pnr_pkg.sv syn/pnr/tops/sb_pnr_$(1).sv,$(if $(filter $(PNR_PART_UNITS),$(1)),syn/pnr/tops/sb_pnr_$(1).sv))
pnr_check_unit = @test -n "$(call pnr_top,$(UNIT))" || { echo "pnr: UNIT must be one of $(PNR_UNITS)"; exit 1; }

# Synthesis against the layout constraints, in build/pnr/synth/UNIT
pnr-synth: SYNTH_DIR := $(PNR_DIR)/synth
pnr-synth: SYNTH_SDC := $(PNR_SDC)
pnr-synth: SYNTH_PIN_TREES :=
pnr-synth:
	$(pnr_check_unit)
	$(call synth_run,$(UNIT),$(call pnr_top,$(UNIT)),$(call pnr_list,$(UNIT)),$(call pnr_extra,$(UNIT)))
	$(MAKE) --no-print-directory pnr-sdc-check UNIT=$(UNIT)

# Every line of the constraints must run in both tools. gatesyn only warns
# (SDC-002) on a line it cannot run, and laypnr's read_sdc warns on a name that
# matches nothing, so both logs are searched and any such warning fails. The
# one SDC-002 let through is gatesyn's note that it reads -reference_pin as the
# clock at that pin, which is what the option means.
PNR_SDC_ACCEPTED := -reference_pin is read as the clock at that pin$$

pnr-sdc-check:
	$(pnr_check_unit)
	@run=$$(realpath $(PNR_DIR)/synth/$(UNIT)); top=$(call pnr_top,$(UNIT)); \
	test -f $$run/synth.log || { echo "pnr: no synthesis log in $$run"; exit 1; }; \
	if grep -E '^(Warning|Error): \[SDC-' $$run/synth.log | grep -v -E -- '^Warning: \[SDC-002\] [^ ]+: set_(in|out)put_delay: $(PNR_SDC_ACCEPTED)'; then \
	  echo "pnr: synthesis did not take every line of $(PNR_SDC)"; exit 1; fi; \
	( cd $$run && PNR_CHECK_NETLIST=$$run/$$top.v PNR_CHECK_TOP=$$top PNR_CHECK_SDC=$$run/src/$(PNR_SDC) \
	    $(LAYPNR) -no_init -exit $(SB_ROOT)/tools/sdc_check.tcl ) > $$run/sdc_check.log 2>&1 || \
	  { tail -n 20 $$run/sdc_check.log; echo "pnr: laypnr could not read $(PNR_SDC)"; exit 1; }; \
	sed -n '/^sdc_check: begin$$/,/^sdc_check: end$$/p' $$run/sdc_check.log > $$run/sdc_check.txt; \
	grep -qx 'sdc_check: end' $$run/sdc_check.txt || { echo "pnr: the constraints check of laypnr did not finish"; exit 1; }; \
	if grep -E '^\[(WARNING|ERROR)|^sdc_check: ERROR' $$run/sdc_check.txt; then echo "pnr: laypnr did not take every line of $(PNR_SDC)"; exit 1; fi; \
	echo "pnr: both tools took every line of $(PNR_SDC)"

# The stock flow on the synthesis netlist, with laypnr in place of openroad.
# The settings, constraints and sign-off script are read from the sources of
# the synthesis run, so a layout belongs to the same commit as its netlist.
# PNR_FLOW_TARGET stops the flow at an earlier target of its Makefile, such
# as floorplan, 2_2_floorplan_macro or 3_3_place_gp, to look at a floorplan.
# Such a run has no routed netlist, and pnr-unit always runs to the end.
PNR_FLOW_TARGET ?= finish

pnr-layout:
	$(pnr_check_unit)
	@test -n "$$FLOW_HOME" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@src=$(PNR_DIR)/synth/$(UNIT)/src; netlist=$(PNR_DIR)/synth/$(UNIT)/$(call pnr_top,$(UNIT)).v; \
	test -f $$netlist || { echo "pnr: no netlist $$netlist, run make pnr-synth UNIT=$(UNIT) first"; exit 1; }; \
	work=$(PNR_DIR)/layout/$(UNIT); rm -rf $$work; mkdir -p $$work; \
	echo "pnr: laying out $(UNIT) on $(PNR_CORES) cores, log in $$work/flow.log"; \
	start=$$(date +%s); \
	( cd $$work && $(MAKE) --no-print-directory -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$$src/$(PNR_CONFIG) \
	    WORK_HOME=$$work PNR_UNIT=$(UNIT) PNR_TOP=$(call pnr_top,$(UNIT)) PNR_NETLIST=$$netlist PNR_ROOT=$$src \
	    OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) $(PNR_FLOW_TARGET) ) > $$work/flow.log 2>&1; status=$$?; \
	echo "$$(( $$(date +%s) - start ))" > $$work/seconds; \
	cp $(PNR_DIR)/synth/$(UNIT)/commit $$work/commit; \
	if [ $$status -ne 0 ]; then tail -n 30 $$work/flow.log; echo "pnr: the flow failed for $(UNIT) (status $$status)"; exit 1; fi; \
	if [ "$(PNR_FLOW_TARGET)" != finish ]; then echo "pnr: $(UNIT) ran to $(PNR_FLOW_TARGET) in $$(cat $$work/seconds) s"; exit 0; fi; \
	echo "pnr: $(UNIT) laid out in $$(cat $$work/seconds) s"

# Routed netlist against the RTL of the same commit. eqcheck refuses inputs
# in its working folder and paths through links, so the inputs go one folder
# below the real run folder.
PNR_LIB_DIR    = $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_CELL_LIBS  = asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                 asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                 asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
PNR_MACRO_LIBS = fakeram7_256x256 fakeram7_64x256 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

# The retry queue reads six vectors of 40 entries by 6-bit slot pointers,
# and gatesyn ref gives x for a pointer past the end, as simulation does.
# Under golden_x: free its checks ended with exit 2, and a paired run found
# outputs apart only with a pointer at 40 or more. dont_care lets that x
# take any value, as the RTL does.
PNR_EQ_GOLDEN_X_qpc_retry := dont_care

pnr-equiv:
	$(pnr_check_unit)
	@run=$(PNR_DIR)/synth/$(UNIT); top=$(call pnr_top,$(UNIT)); \
	routed=$(PNR_DIR)/layout/$(UNIT)/results/asap7/$(UNIT)/base/6_final.v; \
	test -f $$routed || { echo "pnr: no routed netlist $$routed"; exit 1; }; \
	work=$$(realpath -m $(PNR_DIR)/eqcheck/$(UNIT)); rm -rf $$work; mkdir -p $$work/in; \
	cp $$routed $$work/in/net.v; cp -r $$run/stages $$work/in/stages; \
	libs=""; for lib in $(PNR_CELL_LIBS); do libs="$$libs $(PNR_LIB_DIR)/$$lib"; done; \
	for macro in $(PNR_MACRO_LIBS); do libs="$$libs $(PNR_LIB_DIR)/$$macro.lib"; done; \
	boxes=""; for macro in $(PNR_MACRO_LIBS); do boxes="$$boxes --lib $(PNR_LIB_DIR)/$$macro.lib"; done; \
	( cd $$run/src && $(GATESYN) ref --top $$top $$boxes -o $$work/in/ref.v --findings $$work/findings.txt \
	    $$(grep -v -e '^\s*$$' -e '^+incdir+' ../files.f) ) > $$work/ref.log 2>&1 || { tail -n 20 $$work/ref.log; echo "pnr: no reference for $(UNIT)"; exit 1; }; \
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$$top'"; \
	  echo "verilog_design2_top: '$$top'"; \
	  echo "liberty_files: [$$(echo $$libs | sed 's/ /, /g')]"; \
	  echo "mode: replace"; \
	  echo "golden_x: $(or $(PNR_EQ_GOLDEN_X_$(UNIT)),free)"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk_i']"; \
	  echo "hints: ['in/stages']"; \
	  echo "report_json: 'report.json'"; \
	  echo "budget_wall_s: $(PNR_EQ_WALL)"; } > $$work/job.yaml; \
	start=$$(date +%s); \
	( cd $$work && $(EQCHECK) --config job.yaml ) > $$work/eqcheck.log 2>&1; status=$$?; \
	echo "$$(( $$(date +%s) - start ))" > $$work/seconds; echo $$status > $$work/status; \
	tail -n 5 $$work/eqcheck.log; \
	if [ $$status -ne 0 ]; then echo "pnr: $(UNIT) is not proved equal to its RTL (eqcheck status $$status)"; exit 1; fi; \
	echo "pnr: $(UNIT) routed netlist proved equal to its RTL in $$(cat $$work/seconds) s"

# Gate-level tests on Poppy, from X, with the RVT cell models of the
# platform. Timing checks are off (-nospecify), since the netlists carry no
# delays.
#
# pnr-gate-units runs sb_top with the five units laid out at full size taken
# from their synthesis netlists of pnr-synth, and the engines in RTL.
# pnr-gate runs the synthesized netlist of the whole sb_top, with our models
# of the RAM macros. pnr-gate-rtl runs the same test on the RTL, as the
# control.
PNR_GATE_NETLIST ?= $(PNR_DIR)/gatesynth/sb_top/sb_top.v
PNR_GATE_DIR     := $(PNR_DIR)/gate
PNR_CELL_MODELS   = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                    $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
PNR_UNIT_SOURCES := rtl/top/sb_csr.sv rtl/top/sb_prefetch.sv rtl/top/sb_maint.sv rtl/top/sb_axi_master.sv \
                    rtl/xlate/sb_xlate.sv rtl/xlate/sb_xlate_check.sv rtl/xlate/sb_xlate_hold.sv rtl/xlate/sb_xlate_leaf.sv

.PHONY: pnr-gate pnr-gate-units pnr-gate-rtl pnr-gate-synth

pnr-gate-units: SIM_RANDOM_START :=
pnr-gate-units: SIM_TIMEOUT := 7200
pnr-gate-units:
	@mkdir -p $(PNR_GATE_DIR); \
	grep -v -x -F $(foreach source,$(PNR_UNIT_SOURCES),-e $(source)) rtl/sb_top.f > $(PNR_GATE_DIR)/units.f; \
	test $$(wc -l < rtl/sb_top.f) -eq $$(( $$(wc -l < $(PNR_GATE_DIR)/units.f) + $(words $(PNR_UNIT_SOURCES)) )) || \
	  { echo "pnr: rtl/sb_top.f does not list the sources of the five units as expected"; exit 1; }; \
	for netlist in $(foreach unit,$(PNR_GATE_UNITS),$(PNR_DIR)/synth/$(unit)/$(call pnr_top,$(unit)).v); do \
	  test -f $$netlist || { echo "pnr: no netlist $$netlist, run make pnr-synth for its unit first"; exit 1; }; \
	  echo $$netlist >> $(PNR_GATE_DIR)/units.f; \
	done; \
	printf '%s\n' $(PNR_CELL_MODELS) >> $(PNR_GATE_DIR)/units.f
	$(call sim_cocotb,$(PNR_GATE_DIR)/units,$(PNR_GATE_DIR)/units.f,sb_top,test_gate,$(SB_ROOT)/dv/gate $(SB_ROOT)/dv/tb,-nospecify)

pnr-gate-synth:
	$(MAKE) --no-print-directory synth SYNTH_DIR=$(PNR_DIR)/gatesynth

pnr-gate: SIM_RANDOM_START :=
pnr-gate: SIM_TIMEOUT := 14400
pnr-gate:
	@test -f $(PNR_GATE_NETLIST) || { echo "pnr: no netlist $(PNR_GATE_NETLIST), run make pnr-gate-synth first"; exit 1; }
	@mkdir -p $(PNR_GATE_DIR); printf '%s\n' $(PNR_CELL_MODELS) $(SB_ROOT)/dv/gate/sb_macro_models.sv \
	  $(PNR_GATE_NETLIST) > $(PNR_GATE_DIR)/netlist.f
	$(call sim_cocotb,$(PNR_GATE_DIR)/netlist,$(PNR_GATE_DIR)/netlist.f,sb_top,test_gate,$(SB_ROOT)/dv/gate $(SB_ROOT)/dv/tb,-nospecify)

pnr-gate-rtl: SIM_RANDOM_START :=
pnr-gate-rtl:
	$(call sim_cocotb,$(PNR_GATE_DIR)/rtl,rtl/sb_top.f,sb_top,test_gate,$(SB_ROOT)/dv/gate $(SB_ROOT)/dv/tb,)

# pnr-gate-engine runs the same test with one engine (ENGINE) as its netlist
# from make synth-engine, inside the RTL of the rest of sb_top, with our
# models of the RAM macros. The run is timed by /usr/bin/time -v, whose
# report is left in time.txt. pnr-gate-engines synthesizes and runs each
# engine in turn, the smaller ones first, and fails at the end if any failed.
PNR_GATE_ENGINE_DIR  = $(PNR_GATE_DIR)/$(ENGINE)

.PHONY: pnr-gate-engine pnr-gate-engine-sim pnr-gate-engine-run pnr-gate-engines

pnr-gate-engine:
	@case " $(PNR_GATE_ENGINES) " in *" $(ENGINE) "*) ;; *) echo "pnr: ENGINE must be one of $(PNR_GATE_ENGINES)"; exit 1;; esac
	@test -x /usr/bin/time || { echo "pnr: /usr/bin/time is not installed"; exit 1; }
	@netlist=$(SYNTH_DIR)/$(ENGINE)/sb_cache_$(ENGINE).v; \
	test -f $$netlist || { echo "pnr: no netlist $$netlist, run make synth-engine ENGINE=$(ENGINE) first"; exit 1; }; \
	mkdir -p $(PNR_GATE_ENGINE_DIR); \
	grep -v -x -F -e rtl/top/sb_cache_$(ENGINE).sv rtl/sb_top.f > $(PNR_GATE_ENGINE_DIR)/engine.f; \
	test $$(wc -l < rtl/sb_top.f) -eq $$(( $$(wc -l < $(PNR_GATE_ENGINE_DIR)/engine.f) + 1 )) || \
	  { echo "pnr: rtl/sb_top.f does not list rtl/top/sb_cache_$(ENGINE).sv once"; exit 1; }; \
	printf '%s\n' $(PNR_CELL_MODELS) $(SB_ROOT)/dv/gate/sb_macro_models.sv $$(realpath $$netlist) >> $(PNR_GATE_ENGINE_DIR)/engine.f; \
	cp $(SYNTH_DIR)/$(ENGINE)/commit $(PNR_GATE_ENGINE_DIR)/commit; \
	echo "pnr: $(ENGINE) netlist of $$(cat $(PNR_GATE_ENGINE_DIR)/commit) inside sb_top"; \
	/usr/bin/time -v -o $(PNR_GATE_ENGINE_DIR)/time.txt $(MAKE) --no-print-directory pnr-gate-engine-sim ENGINE=$(ENGINE); status=$$?; \
	grep -E 'Elapsed|User time|System time|Maximum resident' $(PNR_GATE_ENGINE_DIR)/time.txt; exit $$status

pnr-gate-engine-sim: SIM_RANDOM_START :=
pnr-gate-engine-sim: SIM_TIMEOUT := 14400
pnr-gate-engine-sim:
	$(call sim_cocotb,$(PNR_GATE_ENGINE_DIR)/sim,$(PNR_GATE_ENGINE_DIR)/engine.f,sb_top,test_gate,$(SB_ROOT)/dv/gate $(SB_ROOT)/dv/tb,-nospecify)

pnr-gate-engine-run:
	$(MAKE) --no-print-directory synth-engine ENGINE=$(ENGINE)
	$(MAKE) --no-print-directory pnr-gate-engine ENGINE=$(ENGINE)

pnr-gate-engines:
	@failed=""; \
	for engine in $(PNR_GATE_ENGINES); do \
	  $(MAKE) --no-print-directory pnr-gate-engine-run ENGINE=$$engine || failed="$$failed $$engine"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: gate-level test failed for$$failed"; exit 1; fi; \
	echo "pnr: gate-level test passed for every engine"
