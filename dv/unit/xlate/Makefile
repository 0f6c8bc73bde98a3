# Unit tests of the translation unit against a behavioural MPT and MTT
SB_ROOT := $(abspath ../../..)
include $(SB_ROOT)/tools/sim.mk

XLATE_BUILD ?= $(SB_ROOT)/build/xlate_unit
XLATE_FILES ?= $(SB_ROOT)/dv/unit/xlate/xlate.f

.PHONY: test coverage

test:
	$(call sim_cocotb,$(XLATE_BUILD)/sim,$(XLATE_FILES),tb_xlate,test_xlate_unit,.,)

coverage:
	$(call sim_cocotb_verilator,$(XLATE_BUILD)/coverage,$(XLATE_FILES),tb_xlate,test_xlate_unit,.,)
