# Protocol models, run outside CI: make model
RUMUR ?= rumur
CC = gcc
CFLAGS ?= -O2 -mcx16
RUMURFLAGS := --deadlock-detection stuttering --pack-state off
TIME_LIMIT ?= 300
BUILD := build

# the message model runs in several configurations to stay under the time limit
off = $(foreach budget,$(1),-e 's/^  $(budget)_BUDGET: 1;/  $(budget)_BUDGET: 0;/')
noprefetch := -e 's/^  PREFETCH: true;/  PREFETCH: false;/'
CONFIG_msg_cap := $(call off,RERR BERR DIE DBE)
CONFIG_msg_die := $(call off,RERR BERR FOREIGN DBE) $(noprefetch)
CONFIG_msg_rerr := $(call off,BERR FOREIGN DIE DBE) $(noprefetch)
CONFIG_msg_berr := $(call off,RERR FOREIGN DIE DBE) $(noprefetch)
CONFIG_msg_ecc := -e 's/^  REQ_BUDGET: 3;/  REQ_BUDGET: 2;/' $(call off,RERR BERR DIE) $(noprefetch)
CONFIG_msg_maint := -e 's/^  REQ_BUDGET: 3;/  REQ_BUDGET: 2;/' -e 's/^  DRV_BUDGET: 1;/  DRV_BUDGET: 2;/' \
                    $(call off,RERR BERR FOREIGN DIE DBE) $(noprefetch)
CONFIG_msg_own := -e 's/^  NPID: 3;/  NPID: 1;/' -e 's/^  NTAG: 2;/  NTAG: 3;/' -e 's/^  NRETRY: 1;/  NRETRY: 2;/' \
                  $(call off,RERR BERR FOREIGN DIE DBE)
CONFIG_msg_poison := -e 's/^  NPID: 3;/  NPID: 1;/' -e 's/^  NWB: 2;/  NWB: 1;/' \
                     -e 's/^  SERIAL_MAINT: false;/  SERIAL_MAINT: true;/' \
                     $(call off,RERR DIE DBE) $(noprefetch)
CONFIG_msg_poison_ecc := -e 's/^  NPID: 3;/  NPID: 1;/' -e 's/^  NWB: 2;/  NWB: 1;/' \
                         -e 's/^  SERIAL_MAINT: false;/  SERIAL_MAINT: true;/' \
                         $(call off,RERR BERR DIE) $(noprefetch)
SOURCE_msg_cap := cache_msg.m
SOURCE_msg_die := cache_msg.m
SOURCE_msg_rerr := cache_msg.m
SOURCE_msg_berr := cache_msg.m
SOURCE_msg_ecc := cache_msg.m
SOURCE_msg_maint := cache_msg.m
SOURCE_msg_own := cache_msg.m
SOURCE_msg_poison := cache_msg.m
SOURCE_msg_poison_ecc := cache_msg.m
CONFIG_pipe_r1 := -e 's/^  NPID: 2;/  NPID: 1;/' -e 's/^  NRETRY: 2;/  NRETRY: 1;/'
CONFIG_pipe_warm := -e 's/^  WARM: false;/  WARM: true;/' -e 's/^  NRETRY: 2;/  NRETRY: 3;/' -e 's/^  REQ_BUDGET: 4;/  REQ_BUDGET: 3;/'
SOURCE_pipe := cache_pipe.m
SOURCE_pipe_r1 := cache_pipe.m
SOURCE_pipe_warm := cache_pipe.m
RUNS := msg_cap msg_die msg_rerr msg_berr msg_ecc msg_maint msg_own msg_poison msg_poison_ecc pipe pipe_r1 pipe_warm

# each fix off must make its run fail: run-FIX, or run-FIX-FIX for a pair
# that guards one case twice
FAULTS := msg_cap-FIX_LOCK_FIRST msg_cap-FIX_NEW_CHAIN_WAITS msg_cap-FIX_PEND_UNTIL_CLOSE \
          msg_cap-FIX_WAKE_OWN_ENTRY msg_cap-FIX_HEAD_PID \
          msg_cap-FIX_WB_NOT_EVICTABLE msg_cap-FIX_OWNER_WALK msg_die-FIX_MAINT_EXEMPT \
          msg_cap-FIX_WB_READ_SEES_OLD_CHAIN \
          msg_berr-FIX_POISON_WAITERS_AT_B pipe-FIX_S3_COMPARE pipe_r1-FIX_RETRY_S5 \
          pipe-FIX_REPLAY_OLDER pipe-FIX_REPLAY_RESOLVES_AT_S5 pipe-FIX_REFETCH_BEHIND \
          pipe_warm-FIX_LATE_PUSH_SLOT pipe-FIX_DROP_USABLE pipe-FIX_YOUNG_WAY pipe_warm-FIX_YOUNG_VICTIM \
          pipe-FIX_PICK_SEES_INSTALL pipe-FIX_PROBE_AFTER_EDGE pipe-FIX_DRAIN_HOLD \
          msg_own-FIX_OWN_LEAVES_FIRST msg_own-FIX_OWNER_JOINS \
          msg_own-FIX_UNLOCK_WAITS_OWN \
          msg_own-FIX_UNLOCK_HOLDS_PORT msg_berr-FIX_POISON_FIRST \
          msg_berr-FIX_POISON_PASSES_LOCK msg_berr-FIX_B_SPARES_LOCK_WAITERS \
          msg_berr-FIX_LOCK_WAITERS_POISONED \
          msg_maint-FIX_INV_WAITS_B \
          msg_ecc-FIX_DBE_CLEAN_REFETCH msg_ecc-FIX_DBE_DIRTY_POISONS \
          msg_ecc-FIX_DBE_LOCK_REFUSED msg_ecc-FIX_POISON_LINE_KEPT \
          msg_poison-FIX_MAINT_SKIPS_POISONED msg_poison-FIX_POISON_MARKS_WAITERS \
          msg_poison_ecc-FIX_ECC_DROP_MARKS_WAITERS

.PHONY: model faults clean
.SECONDARY:

model: $(RUNS:%=$(BUILD)/%.pass)

faults: $(FAULTS:%=$(BUILD)/%.fail)

$(BUILD):
	mkdir -p $@

# build/RUN.m, or build/RUN-FIX.m with that fix switched off
.SECONDEXPANSION:
# a switch that is not in the source fails the build, so no run checks the unchanged model
$(BUILD)/%.m: $$(SOURCE_$$(firstword $$(subst -, ,$$*))) | $(BUILD)
	sed -e '' $(CONFIG_$(firstword $(subst -, ,$*))) \
	    $(foreach fix,$(wordlist 2,9,$(subst -, ,$*)),-e 's/^  $(fix): true;/  $(fix): false;/') \
	    $< > $@.tmp
	$(foreach fix,$(wordlist 2,9,$(subst -, ,$*)),grep -q '^  $(fix): false;' $@.tmp &&) mv $@.tmp $@

$(BUILD)/%.c: $(BUILD)/%.m
	$(RUMUR) $(RUMURFLAGS) --output $@ $<

$(BUILD)/%.bin: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# the verifier exits non-zero on any error, and a time-out fails too
$(BUILD)/%.pass: $(BUILD)/%.bin
	@echo "model $*"
	@start=$$(date +%s); \
	if timeout $(TIME_LIMIT) $< > $(BUILD)/$*.log 2>&1 && grep -q "No error found" $(BUILD)/$*.log; then \
	  grep -A2 "State Space Explored" $(BUILD)/$*.log | tail -1; \
	  echo "$* passed in $$(( $$(date +%s) - start )) s"; touch $@; \
	else \
	  sh ./trace.sh $(BUILD)/$*.log; tail -3 $(BUILD)/$*.log; \
	  echo "$* FAILED or timed out (log in $(BUILD)/$*.log)"; exit 1; \
	fi

$(BUILD)/%.fail: $(BUILD)/%.bin
	@timeout $(TIME_LIMIT) $< > $(BUILD)/$*.log 2>&1; rc=$$?; \
	if [ $$rc = 0 ]; then \
	  echo "$* passed, so the fault is not reached"; exit 1; \
	elif grep -q "error(s) found" $(BUILD)/$*.log; then \
	  sh ./trace.sh $(BUILD)/$*.log > $@; echo "$*: $$(head -1 $@)"; \
	elif [ $$rc = 124 ]; then echo "$* timed out"; exit 1; \
	else echo "$* did not run (exit $$rc)"; exit 1; fi

clean:
	rm -rf $(BUILD)
