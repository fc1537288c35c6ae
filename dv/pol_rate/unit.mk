# Policer rate unit test, in the simulator and in Verilator.
POL_RATE_DIR := $(ROOT)/dv/pol_rate
POL_RATE_SRCS := $(ROOT)/rtl/kt_pkg.sv $(ROOT)/rtl/kt_pol_pkg.sv $(ROOT)/rtl/kt_mul.sv \
  $(ROOT)/rtl/kt_pol_rate.sv \
  $(POL_RATE_DIR)/tb_pol_rate.sv
POL_RATE_OPTS := --timescale 1ns/100ps +incdir+$(ROOT)/rtl

.PHONY: test-pol-rate test-pol-rate-vl
UNIT_TESTS += test-pol-rate test-pol-rate-vl

test-pol-rate:
	mkdir -p $(BUILD)/pol_rate
	cd $(BUILD)/pol_rate && $(SIM) $(POL_RATE_OPTS) $(POL_RATE_SRCS) --top tb_pol_rate \
	  --seed $(SEED) +seed=$(SEED)

$(BUILD)/pol_rate-vl/Vtb_pol_rate: $(POL_RATE_SRCS) $(ROOT)/rtl/kt_assert.svh
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 3 $(POL_RATE_OPTS) \
	  $(POL_RATE_SRCS) --top-module tb_pol_rate -Mdir $(BUILD)/pol_rate-vl

test-pol-rate-vl: $(BUILD)/pol_rate-vl/Vtb_pol_rate
	$< +verilator+seed+$(SEED) +seed=$(SEED)
