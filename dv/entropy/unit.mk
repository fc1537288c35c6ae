# Entropy estimator unit tests.
ENT_DIR := $(ROOT)/dv/entropy
ENT_RTL := $(ROOT)/rtl/kt_pkg.sv $(ROOT)/rtl/kt_entropy_table.sv $(ROOT)/rtl/kt_entropy.sv
ENT_TB := $(ENT_DIR)/tb_entropy.sv $(ENT_DIR)/ent_model.cpp
ENT_REQUESTS ?= 20000

.PHONY: test-entropy test-entropy-vl entropy-error
UNIT_TESTS += test-entropy test-entropy-vl

test-entropy:
	mkdir -p $(BUILD)/entropy
	cd $(BUILD)/entropy && $(SIM) -I$(ROOT)/rtl $(ENT_RTL) $(ENT_TB) --top tb --seed $(SEED) \
	  +requests=$(ENT_REQUESTS)

$(BUILD)/entropy-vl/Vtb: $(ENT_RTL) $(ENT_TB)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -I$(ROOT)/rtl \
	  $(ENT_RTL) $(ENT_TB) --top-module tb -Mdir $(BUILD)/entropy-vl -j 4

test-entropy-vl: $(BUILD)/entropy-vl/Vtb
	$< +verilator+seed+$(SEED) +requests=$(ENT_REQUESTS)

entropy-error:
	mkdir -p $(BUILD)/entropy
	cd $(BUILD)/entropy && $(SIM) -I$(ROOT)/rtl $(ENT_RTL) $(ENT_TB) --top tb --seed $(SEED) \
	  +requests=200000
