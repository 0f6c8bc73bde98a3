# Unit tests of the SECDED codec at the tag and data widths
SB_ROOT := $(abspath ../../..)
include $(SB_ROOT)/tools/sim.mk

SECDED_BUILD ?= $(SB_ROOT)/build/secded
SECDED_FILES ?= $(SB_ROOT)/dv/unit/secded/secded.f

.PHONY: test test-64 test-15 test-11 test-17

test: test-64 test-15 test-11 test-17

test-64: export SECDED_BITS = 64
test-64:
	$(call sim_cocotb,$(SECDED_BUILD)/w64,$(SECDED_FILES),tb_secded,test_secded,.,-GDATA_BITS=64)

test-15: export SECDED_BITS = 15
test-15:
	$(call sim_cocotb,$(SECDED_BUILD)/w15,$(SECDED_FILES),tb_secded,test_secded,.,-GDATA_BITS=15)

test-11: export SECDED_BITS = 11
test-11:
	$(call sim_cocotb,$(SECDED_BUILD)/w11,$(SECDED_FILES),tb_secded,test_secded,.,-GDATA_BITS=11)

test-17: export SECDED_BITS = 17
test-17:
	$(call sim_cocotb,$(SECDED_BUILD)/w17,$(SECDED_FILES),tb_secded,test_secded,.,-GDATA_BITS=17)
