# Unit tests of the outstanding manager (QPC and MTT sizes) and the retry queue
SB_ROOT := $(abspath ../../..)
include $(SB_ROOT)/tools/sim.mk

MSHR_BUILD ?= $(SB_ROOT)/build/mshr
MSHR_FILES ?= $(SB_ROOT)/dv/unit/mshr/mshr.f
RETRY_FILES ?= $(SB_ROOT)/dv/unit/mshr/retry.f

.PHONY: test test-qpc test-mtt test-retry coverage

test: test-qpc test-mtt test-retry

test-qpc: export MSHR_CFG_SEL = 0
test-qpc:
	$(call sim_cocotb,$(MSHR_BUILD)/qpc,$(MSHR_FILES),tb_mshr,test_mshr,.,-GCFG_SEL=0)

test-mtt: export MSHR_CFG_SEL = 4
test-mtt:
	$(call sim_cocotb,$(MSHR_BUILD)/mtt,$(MSHR_FILES),tb_mshr,test_mshr,.,-GCFG_SEL=4)

test-retry: export MSHR_CFG_SEL = 0
test-retry:
	$(call sim_cocotb,$(MSHR_BUILD)/retry,$(RETRY_FILES),sb_retry_queue,test_retry$(_sim_comma)test_retry_pass,.,)

coverage: export MSHR_CFG_SEL = 0
coverage:
	$(call sim_cocotb_verilator,$(MSHR_BUILD)/coverage,$(MSHR_FILES),tb_mshr,test_mshr,.,-GCFG_SEL=0)
