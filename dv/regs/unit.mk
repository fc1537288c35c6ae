# Register file unit test, in the simulator and in Verilator.
REGS_DIR := $(ROOT)/dv/regs
REGS_SRCS := $(ROOT)/rtl/kt_pkg.sv $(ROOT)/rtl/kt_apb_completer.sv $(ROOT)/rtl/kt_regs.sv \
  $(REGS_DIR)/tb_regs.sv
REGS_OPTS := --timescale 1ns/100ps +incdir+$(ROOT)/rtl +incdir+$(ROOT)/dv/common

.PHONY: test-regs test-regs-vl
UNIT_TESTS += test-regs test-regs-vl

test-regs:
	mkdir -p $(BUILD)/regs
	cd $(BUILD)/regs && $(SIM) $(REGS_OPTS) $(REGS_SRCS) --top tb --seed $(SEED) +seed=$(SEED)

$(BUILD)/regs-vl/Vtb: $(REGS_SRCS) $(ROOT)/rtl/kt_assert.svh $(ROOT)/dv/common/apb_driver.svh
	$(VERILATOR) --binary --timing --assert -j 4 $(REGS_OPTS) $(REGS_SRCS) --top-module tb \
	  -Mdir $(BUILD)/regs-vl

test-regs-vl: $(BUILD)/regs-vl/Vtb
	$< +verilator+seed+$(SEED) +seed=$(SEED)
