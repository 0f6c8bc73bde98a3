# Protocol models, run outside CI: make model
RUMUR ?= rumur
CC = gcc
CFLAGS ?= -O2 -mcx16
TIME_LIMIT ?= 300
BUILD := build
MODELS := cache_msg cache_pipe

# fixes that the fault runs switch off one at a time, each must then fail
MSG_FIXES := FIX_LOCK_FIRST FIX_NEW_CHAIN_WAITS FIX_PEND_UNTIL_CLOSE FIX_REPLAY_OLDER \
             FIX_WAKE_OWN_ENTRY FIX_HEAD_PID FIX_WB_NOT_EVICTABLE FIX_OWNER_WALK \
             FIX_MAINT_EXEMPT FIX_WB_READ_SEES_OLD_CHAIN FIX_POISON_WAITERS_AT_B
PIPE_FIXES := FIX_S3_COMPARE FIX_RETRY_S4 FIX_REPLAY_OLDER FIX_DBE_HOLDS_S3 FIX_RETRY_LEAVES_AT_S4

.PHONY: model faults clean
model: $(MODELS:%=$(BUILD)/%.pass)

faults: $(MSG_FIXES:%=$(BUILD)/cache_msg-%.fail) $(PIPE_FIXES:%=$(BUILD)/cache_pipe-%.fail)

$(BUILD)/%.c: %.m | $(BUILD)
	$(RUMUR) --deadlock-detection stuck --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# the verifier exits non-zero on any error; a time-out fails too
$(BUILD)/%.pass: $(BUILD)/%
	@echo "model $*"
	@start=$$(date +%s); \
	if timeout $(TIME_LIMIT) ./$< > $(BUILD)/$*.log 2>&1 && grep -q "No error found" $(BUILD)/$*.log; then \
	  grep -A2 "State Space Explored" $(BUILD)/$*.log | tail -1; \
	  echo "$* passed in $$(( $$(date +%s) - start )) s"; touch $@; \
	else \
	  sh ./trace.sh $(BUILD)/$*.log; tail -3 $(BUILD)/$*.log; \
	  echo "$* FAILED (log in $(BUILD)/$*.log)"; exit 1; \
	fi

# one fix off: the model must report an error within the time limit
$(BUILD)/cache_msg-%.fail: cache_msg.m | $(BUILD)
	sed 's/^\(  $*\): true;/\1: false;/' $< > $(BUILD)/cache_msg-$*.m
	$(RUMUR) --deadlock-detection stuck --output $(BUILD)/cache_msg-$*.c $(BUILD)/cache_msg-$*.m
	$(CC) $(CFLAGS) -o $(BUILD)/cache_msg-$* $(BUILD)/cache_msg-$*.c -lpthread
	@if timeout $(TIME_LIMIT) ./$(BUILD)/cache_msg-$* > $(BUILD)/cache_msg-$*.log 2>&1; then \
	  echo "cache_msg without $* passed, so the fault is not reached"; exit 1; \
	elif grep -q "error(s) found" $(BUILD)/cache_msg-$*.log; then \
	  sh ./trace.sh $(BUILD)/cache_msg-$*.log > $@; head -1 $@; \
	else echo "cache_msg without $* timed out"; exit 1; fi

$(BUILD)/cache_pipe-%.fail: cache_pipe.m | $(BUILD)
	sed 's/^\(  $*\): true;/\1: false;/' $< > $(BUILD)/cache_pipe-$*.m
	$(RUMUR) --deadlock-detection stuck --output $(BUILD)/cache_pipe-$*.c $(BUILD)/cache_pipe-$*.m
	$(CC) $(CFLAGS) -o $(BUILD)/cache_pipe-$* $(BUILD)/cache_pipe-$*.c -lpthread
	@if timeout $(TIME_LIMIT) ./$(BUILD)/cache_pipe-$* > $(BUILD)/cache_pipe-$*.log 2>&1; then \
	  echo "cache_pipe without $* passed, so the fault is not reached"; exit 1; \
	elif grep -q "error(s) found" $(BUILD)/cache_pipe-$*.log; then \
	  sh ./trace.sh $(BUILD)/cache_pipe-$*.log > $@; head -1 $@; \
	else echo "cache_pipe without $* timed out"; exit 1; fi

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
