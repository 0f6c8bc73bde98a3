# Design checks with the synthesis tool's reader (gatesyn lint)

GATESYN ?= gatesyn
ELAB_TIMEOUT ?= 600

# Modules kept as black boxes (clock gate cells)
ELAB_BLACKBOX ?=

# Whole-design check
# The chip rules refuse undriven signals, several drivers and logic loops, and
# --no-latches refuses every latch. Only exit status 0 passes.
# $(call elab_check,TOP,FILELIST,LOG)
define elab_check
@mkdir -p $(dir $(3)); \
echo "elab: $(1) from $(2)"; \
timeout $(ELAB_TIMEOUT) $(GATESYN) lint --top $(1) --rules chip --no-latches \
  $(foreach m,$(ELAB_BLACKBOX),--blackbox $(m)) -f $(2) > $(3) 2>&1; status=$$?; \
grep -E '^(ERROR|Warning)' $(3) | head -n 40; \
if [ $$status -eq 124 ]; then echo "elab: $(1) timed out after $(ELAB_TIMEOUT) s"; exit 1; fi; \
if [ $$status -ne 0 ]; then echo "elab: $(1) refused (status $$status), see $(3)"; exit 1; fi; \
if ! grep -q '^generated-by: gatesyn' $(3); then echo "elab: no report from the checker, see $(3)"; exit 1; fi; \
echo "elab: $(1) passed"
endef
