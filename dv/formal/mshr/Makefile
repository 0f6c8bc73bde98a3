# SymbiYosys runs of the outstanding manager and lock table harnesses

ROOT  := $(abspath ../../..)
WORK  := $(ROOT)/build/formal_mshr
SBY   := sby
TASKS := chain_ind chain_cover qpc_ind qpc_cover lock_ind lock_pdr lock_cover
# Second engine on the chain proofs without locks, about 10 minutes
CROSS := chain_pdr
# Wall-clock limit per task, seconds; a task that hits it is undecided
TIMEOUT := 900

.PHONY: all cross $(TASKS) $(CROSS) clean

# Every task must pass: a failed, undecided or timed-out task fails the run
all: $(TASKS)
	@cd $(WORK) && for t in $(TASKS); do printf '%-10s %s\n' $$t "$$(cat mshr_$$t/status 2>/dev/null || echo 'no status')"; done

cross: $(CROSS)

$(TASKS) $(CROSS):
	@mkdir -p $(WORK)
	@start=$$(date +%s); \
	  timeout $(TIMEOUT) $(SBY) -f -d $(WORK)/mshr_$@ mshr.sby $@ > $(WORK)/mshr_$@.log 2>&1; \
	  status=$$(cat $(WORK)/mshr_$@/status 2>/dev/null || echo 'no status (timeout)'); \
	  echo "formal: $@ $$status in $$(( $$(date +%s) - start )) s"; \
	  case "$$status" in PASS*) ;; *) exit 1 ;; esac

clean:
	rm -rf $(WORK)
