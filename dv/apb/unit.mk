# APB completer and counter bank unit test, in the simulator and in Verilator.
APB_DIR := $(ROOT)/dv/apb
APB_SRCS := $(ROOT)/rtl/kt_pkg.sv $(ROOT)/rtl/kt_apb_completer.sv $(APB_DIR)/tb_apb_completer.sv
APB_OPTS := --timescale 1ns/100ps +incdir+$(ROOT)/rtl +incdir+$(ROOT)/dv/common

.PHONY: test-apb test-apb-vl
UNIT_TESTS += test-apb test-apb-vl

test-apb:
	mkdir -p $(BUILD)/apb
	cd $(BUILD)/apb && $(SIM) $(APB_OPTS) $(APB_SRCS) --top tb_apb_completer --seed $(SEED) \
	  +seed=$(SEED)

$(BUILD)/apb-vl/Vtb_apb_completer: $(APB_SRCS) $(ROOT)/rtl/kt_assert.svh \
  $(ROOT)/dv/common/apb_driver.svh
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 $(APB_OPTS) \
	  $(APB_SRCS) --top-module tb_apb_completer -Mdir $(BUILD)/apb-vl

test-apb-vl: $(BUILD)/apb-vl/Vtb_apb_completer
	$< +verilator+seed+$(SEED) +seed=$(SEED)
