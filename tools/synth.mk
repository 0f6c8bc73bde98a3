# Synthesis and timing at the ASAP7 slow corner with gatesyn
#
#   make synth                     whole design, top sb_top
#   make synth-engine ENGINE=mtt   one engine alone (qpc, cqc, srqc, mpt, mtt)
#   make synth-engines             the five engines one after another
#   make synth-xlate               the translation unit alone, top sb_xlate
#   make synth-prefetch            the prefetcher alone, top sb_prefetch
#
# Each run takes the sources of SYNTH_REV (a commit, HEAD by default) from git
# into its own folder, so the figures belong to one commit. SYNTH_REV= (empty)
# takes the working tree instead.

GATESYN       ?= gatesyn
SYNTH_DIR     ?= $(SB_BUILD)/synth
SYNTH_REV     ?= HEAD
SYNTH_THREADS ?= 2

# Largest array that synthesis may build from flops. The RAM wrappers keep
# to 4096 bits. A larger array elsewhere stops the run, unless this is raised
# to look at timing while the RTL is being fixed.
SYNTH_MEMORY_LIMIT ?= 4096

# Signals that reach at least this many data pins of registers and macros
# get buffer trees in the netlist of make synth and make synth-engine, as the
# layout would build them. The unit runs for layout (pnr-synth) build none.
SYNTH_PIN_TREES ?= 8

# Tracing: modules kept as blocks, and pins (instance path/port) whose worst
# path is reported in through_N.rpt. A run with SYNTH_KEEP is not comparable
# with the flat runs, and its summary says so.
SYNTH_KEEP    ?=
SYNTH_THROUGH ?=
SYNTH_SDC     := syn/constraints.sdc
SYNTH_ENGINES := qpc cqc srqc mpt mtt
ENGINE        ?= mpt

.PHONY: synth synth-engine synth-engines synth-xlate synth-prefetch

# $(call synth_run,NAME,TOP,FILELIST,EXTRA_SOURCES)
# The file list is the shipped one with the two RAM models swapped for the
# macro wrappers in syn/ram/. A list in which either swap did not happen fails.
define synth_run
@test -n "$$FLOW_HOME" || { echo "synth: FLOW_HOME is not set"; exit 1; }
@run=$(SYNTH_DIR)/$(1); rm -rf $$run; mkdir -p $$run/src; \
if [ -n "$(SYNTH_REV)" ]; then \
  git -C $(SB_ROOT) archive $(SYNTH_REV) rtl syn | tar -x -C $$run/src || exit 1; \
  echo "$$(git -C $(SB_ROOT) rev-parse $(SYNTH_REV))" > $$run/commit; \
else \
  cp -r $(SB_ROOT)/rtl $(SB_ROOT)/syn $$run/src; \
  echo "$$(git -C $(SB_ROOT) rev-parse HEAD) with local changes" > $$run/commit; \
fi; \
sed -e 's@^rtl/common/sb_ram_1rw\.sv$$@syn/ram/sb_ram_1rw.sv@' \
    -e 's@^rtl/common/sb_ram_1r1w\.sv$$@syn/ram/sb_ram_1r1w.sv@' $$run/src/$(3) > $$run/files.f; \
for extra in $(4); do echo $$extra >> $$run/files.f; done; \
for ram in sb_ram_1rw sb_ram_1r1w; do \
  grep -qx "syn/ram/$$ram.sv" $$run/files.f || { echo "synth: $(3) does not list rtl/common/$$ram.sv"; exit 1; }; \
done; \
echo "synth: $(2) from $$(cat $$run/commit), memory limit $(SYNTH_MEMORY_LIMIT) bits"; \
echo "$(SYNTH_MEMORY_LIMIT)" > $$run/memory_limit; \
echo "$(SYNTH_PIN_TREES)" > $$run/pin_trees; \
if [ -n "$(strip $(SYNTH_KEEP))" ]; then echo "synth: tracing run, kept as blocks: $(SYNTH_KEEP)"; fi; \
start=$$(date +%s); \
( cd $$run/src && SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_MEMORY_LIMIT=$(SYNTH_MEMORY_LIMIT) SYNTH_PIN_TREES=$(SYNTH_PIN_TREES) \
    SYNTH_KEEP='$(SYNTH_KEEP)' SYNTH_THROUGH='$(SYNTH_THROUGH)' $(GATESYN) $(SB_ROOT)/tools/synth.tcl \
    $(2) ../files.f $(SYNTH_SDC) .. ) > $$run/synth.log 2>&1; status=$$?; \
echo "$$(( $$(date +%s) - start ))" > $$run/seconds; \
if [ $$status -ne 0 ]; then tail -n 20 $$run/synth.log; echo "synth: $(2) failed (status $$status), see $$run/synth.log"; exit 1; fi; \
python3 $(SB_ROOT)/tools/synth_summary.py $$run $(2) > $$run/summary.rpt || { echo "synth: no summary for $(2)"; exit 1; }; \
if [ -n "$(strip $(SYNTH_KEEP))" ]; then echo "Tracing run     kept as blocks: $(SYNTH_KEEP)" >> $$run/summary.rpt; fi; \
cat $$run/summary.rpt
endef

synth:
	$(call synth_run,sb_top,sb_top,rtl/sb_top.f,)

synth-engine:
	@case " $(SYNTH_ENGINES) " in *" $(ENGINE) "*) ;; *) echo "synth: ENGINE must be one of $(SYNTH_ENGINES)"; exit 1;; esac
	$(call synth_run,$(ENGINE),sb_cache_$(ENGINE),rtl/sb_cache.f,rtl/top/sb_cache_$(ENGINE).sv)

synth-engines:
	@for engine in $(SYNTH_ENGINES); do $(MAKE) --no-print-directory synth-engine ENGINE=$$engine || exit 1; done

# The translation unit has no struct parameter, so it is its own top, read
# from the shipped list
synth-xlate:
	$(call synth_run,xlate,sb_xlate,rtl/sb_top.f,)

# The prefetcher is its own top as well
synth-prefetch:
	$(call synth_run,prefetch,sb_prefetch,rtl/sb_top.f,)
