# Unit tests of the register block's way masks and per-function hit counters
SB_ROOT := $(abspath ../../..)
include $(SB_ROOT)/tools/sim.mk

CSR_BUILD ?= $(SB_ROOT)/build/csr_unit
CSR_FILES ?= $(SB_ROOT)/dv/unit/csr/csr.f

.PHONY: test

test:
	$(call sim_cocotb,$(CSR_BUILD)/sim,$(CSR_FILES),tb_csr,test_csr_unit,.,)
