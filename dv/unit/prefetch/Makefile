# Unit tests of the prefetcher
SB_ROOT := $(abspath ../../..)
include $(SB_ROOT)/tools/sim.mk

PREFETCH_BUILD ?= $(SB_ROOT)/build/prefetch
PREFETCH_FILES ?= $(SB_ROOT)/dv/unit/prefetch/prefetch.f

.PHONY: test coverage

test:
	$(call sim_cocotb,$(PREFETCH_BUILD)/unit,$(PREFETCH_FILES),tb_prefetch,test_prefetch_unit,.,)

coverage:
	$(call sim_cocotb_verilator,$(PREFETCH_BUILD)/coverage,$(PREFETCH_FILES),tb_prefetch,test_prefetch_unit,.,)
