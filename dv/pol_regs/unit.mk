# Policer register file unit test, in the simulator and in Verilator.
POL_REGS_DIR := $(ROOT)/dv/pol_regs
POL_REGS_SRCS := $(ROOT)/rtl/kt_pkg.sv $(ROOT)/rtl/kt_pol_pkg.sv $(ROOT)/rtl/kt_apb_completer.sv \
  $(ROOT)/rtl/kt_pol_regs.sv $(POL_REGS_DIR)/tb_pol_regs.sv
POL_REGS_OPTS := --timescale 1ns/100ps +incdir+$(ROOT)/rtl +incdir+$(ROOT)/dv/common

.PHONY: test-pol-regs test-pol-regs-vl
UNIT_TESTS += test-pol-regs test-pol-regs-vl

test-pol-regs:
	mkdir -p $(BUILD)/pol_regs
	cd $(BUILD)/pol_regs && $(SIM) $(POL_REGS_OPTS) $(POL_REGS_SRCS) --top tb_pol_regs \
	  --seed $(SEED) +seed=$(SEED)

$(BUILD)/pol_regs-vl/Vtb_pol_regs: $(POL_REGS_SRCS) $(ROOT)/rtl/kt_assert.svh \
  $(ROOT)/dv/common/apb_driver.svh
	mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 3 $(POL_REGS_OPTS) $(POL_REGS_SRCS) \
	  --top-module tb_pol_regs -Mdir $(BUILD)/pol_regs-vl

test-pol-regs-vl: $(BUILD)/pol_regs-vl/Vtb_pol_regs
	$< +verilator+seed+$(SEED) +seed=$(SEED)

# The software header against the map and the range rule
.PHONY: test-pol-regs-header
UNIT_TESTS += test-pol-regs-header

$(BUILD)/pol_regs/header_check: $(POL_REGS_DIR)/header_check.c $(ROOT)/sw/kt_pol_regs.h
	mkdir -p $(BUILD)/pol_regs
	$(CC) -O2 -std=c99 -Wall -Wextra -Werror -I$(ROOT)/sw $< -o $@

test-pol-regs-header: $(BUILD)/pol_regs/header_check
	$<
