# Tree classifier unit tests.
TREE_DIR := $(ROOT)/dv/tree
TREE_RTL := $(ROOT)/rtl/kt_pkg.sv $(ROOT)/rtl/kt_tree_stage.sv $(ROOT)/rtl/kt_tree.sv
TREE_TB := $(TREE_DIR)/tb_tree.sv
TREE_CYCLES ?= 20000

.PHONY: test-tree test-tree-vl
UNIT_TESTS += test-tree test-tree-vl

test-tree:
	mkdir -p $(BUILD)/tree
	cd $(BUILD)/tree && $(SIM) -I$(ROOT)/rtl $(TREE_RTL) $(TREE_TB) --top tb --seed $(SEED) \
	  +cycles=$(TREE_CYCLES)

$(BUILD)/tree-vl/Vtb: $(TREE_RTL) $(TREE_TB)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -I$(ROOT)/rtl \
	  $(TREE_RTL) $(TREE_TB) --top-module tb -Mdir $(BUILD)/tree-vl -j 4

test-tree-vl: $(BUILD)/tree-vl/Vtb
	$< +verilator+seed+$(SEED) +cycles=$(TREE_CYCLES)
