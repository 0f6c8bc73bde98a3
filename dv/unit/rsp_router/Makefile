# Unit tests of the response router with the QPC requester split
SB_ROOT := $(abspath ../../..)
include $(SB_ROOT)/tools/sim.mk

ROUTER_BUILD ?= $(SB_ROOT)/build/rsp_router
ROUTER_FILES ?= $(SB_ROOT)/dv/unit/rsp_router/rsp_router.f

.PHONY: test

test:
	$(call sim_cocotb,$(ROUTER_BUILD),$(ROUTER_FILES),tb_rsp_router,test_rsp_router,.,)
