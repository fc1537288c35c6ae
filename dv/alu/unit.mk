ALU_DIR := $(ROOT)/dv/alu
ALU_RTL := $(ROOT)/rtl/kt_pkg.sv $(ROOT)/rtl/kt_recip.sv $(ROOT)/rtl/kt_mul.sv \
  $(ROOT)/rtl/kt_feature_alu.sv
ALU_MODEL := $(ALU_DIR)/alu_model.cc $(ALU_DIR)/alu_model.h
ALU_TB := $(ALU_DIR)/tb_alu.sv $(ALU_DIR)/alu_model.cc $(ALU_DIR)/alu_dpi.cc
ALU_CXX ?= g++
ALU_CXXFLAGS ?= -O2 -std=c++17 -Wall

.PHONY: test-alu test-alu-vl accuracy
UNIT_TESTS += test-alu test-alu-vl

test-alu: accuracy
	mkdir -p $(BUILD)/alu
	cd $(BUILD)/alu && $(SIM) -I$(ROOT)/rtl -I$(ALU_DIR) $(ALU_RTL) $(ALU_TB) --top tb_alu \
	  --seed $(SEED) +seed=$(SEED)

$(BUILD)/alu-vl/Vtb_alu: $(ALU_RTL) $(ALU_TB) $(ALU_MODEL)
	mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -I$(ROOT)/rtl \
	  -CFLAGS "-std=c++17 -I$(ALU_DIR)" $(ALU_RTL) $(ALU_TB) --top-module tb_alu \
	  -Mdir $(BUILD)/alu-vl -j 4

test-alu-vl: $(BUILD)/alu-vl/Vtb_alu
	$< +seed=$(SEED)

$(BUILD)/alu/accuracy: $(ALU_DIR)/accuracy.cc $(ALU_MODEL)
	mkdir -p $(BUILD)/alu
	$(ALU_CXX) $(ALU_CXXFLAGS) -o $@ $(ALU_DIR)/accuracy.cc $(ALU_DIR)/alu_model.cc

accuracy: $(BUILD)/alu/accuracy
	$<
