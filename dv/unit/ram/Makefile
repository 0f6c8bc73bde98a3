# Unit tests of the RAM wrappers, simulation and synthesis versions, at every shape of sb_top and a few more
SB_ROOT := $(abspath ../../..)
include $(SB_ROOT)/tools/sim.mk

RAM_BUILD  ?= $(SB_ROOT)/build/ram
SHAPES_DIR := $(RAM_BUILD)/shapes
SLANG      ?= slang

.PHONY: test test-rtl test-syn shapes clean

test: test-rtl test-syn

# Shapes of the elaborated sb_top
# The AST takes about 250 MB, so it is removed once the shapes are read.
# With instance caching, slang writes the body of an instance only once for
# each set of parameters, which leaves out repeats but no shape. Turning it
# off gave the same shapes and took twice as long.
shapes:
	@mkdir -p $(SHAPES_DIR); rm -f $(SHAPES_DIR)/ram_shapes.svh $(SHAPES_DIR)/shapes.json
	@echo "shapes: elaborating sb_top"
	@cd $(SB_ROOT) && $(SLANG) --quiet --top sb_top -f rtl/sb_top.f --ast-json $(SHAPES_DIR)/sb_top.json \
	  > $(SHAPES_DIR)/elab.log 2>&1 || { cat $(SHAPES_DIR)/elab.log; echo "shapes: sb_top did not elaborate"; exit 1; }
	@$(SB_PYTHON) ram_shapes.py $(SHAPES_DIR)/sb_top.json --header $(SHAPES_DIR)/ram_shapes.svh \
	  --list $(SHAPES_DIR)/shapes.json; status=$$?; rm -f $(SHAPES_DIR)/sb_top.json; exit $$status

test-rtl test-syn: shapes
test-rtl test-syn: export RAM_SHAPES = $(SHAPES_DIR)/shapes.json

test-rtl:
	$(call sim_cocotb,$(RAM_BUILD)/rtl,$(SB_ROOT)/dv/unit/ram/ram_rtl.f,tb_ram,test_ram,.,+incdir+$(SHAPES_DIR))

test-syn:
	$(call sim_cocotb,$(RAM_BUILD)/syn,$(SB_ROOT)/dv/unit/ram/ram_syn.f,tb_ram,test_ram,.,+incdir+$(SHAPES_DIR))

clean:
	rm -rf $(RAM_BUILD)
