# Policer and pacing engine: model self-test, rate accuracy and the C++ harness.

POL_DIR := $(ROOT)/dv/pol
POL_BUILD := $(BUILD)/pol
KP_MODEL_SOURCES = $(addprefix $(ROOT)/dv/model/,kp_model.cc kp_frames.cc kp_gcra_float.cc) $(MODEL_SOURCES)
KP_MODEL_HEADERS = $(wildcard $(ROOT)/dv/model/*.h)
KP_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -I$(ROOT)/dv/model

# HARNESS: kt_top chained to kt_pol_top, or kt_pol_top alone, from C++
POL_F := $(ROOT)/rtl/kt_pol_top.f
POL_TB_F := $(POL_BUILD)/chain.f
POL_RTL := $(wildcard $(ROOT)/rtl/*.sv $(ROOT)/rtl/*.svh) $(TOP_F) $(POL_F) $(POL_DIR)/kp_tb_chain.sv
POL_SOURCES = $(filter-out $(POL_DIR)/kp_rate_accuracy.cc,$(wildcard $(POL_DIR)/*.cc)) \
  $(ROOT)/dv/top/tb_pcap.cc $(ROOT)/dv/common/harness.cc $(KP_MODEL_SOURCES)
POL_HEADERS = $(wildcard $(POL_DIR)/*.h) $(KP_MODEL_HEADERS) $(ROOT)/dv/top/tb_pcap.h \
  $(ROOT)/dv/common/harness.h
POL_JOBS ?= 3
POL_TESTS ?= all

# Assertions on, random initial state, fixed seeds from the harness
POL_VERILATE_FLAGS = --cc --exe --build -j 0 --assert --x-initial unique --x-assign unique \
  --top-module kp_tb_chain $(VLT_WAIVERS) -f $(POL_TB_F) -o tb_pol \
  -CFLAGS "-O2 -std=c++17 -I$(POL_DIR) -I$(ROOT)/dv/model -I$(ROOT)/dv/top" $(POL_SOURCES)

POL_SIM_BIN := $(POL_BUILD)/sim/tb_pol
POL_RUN_FLAGS = --seed $(SEED) --jobs $(POL_JOBS)

.PHONY: test-kp-model pol-rate-accuracy test-pol pol-targets
UNIT_TESTS += test-kp-model pol-rate-accuracy test-pol

# MODEL
$(POL_BUILD)/kp_selftest: $(ROOT)/dv/model/kp_selftest.cc $(KP_MODEL_SOURCES) $(KP_MODEL_HEADERS)
	mkdir -p $(@D)
	$(MODEL_CXX) $(KP_CXXFLAGS) -o $@ $< $(KP_MODEL_SOURCES)

$(POL_BUILD)/kp_rate_accuracy: $(POL_DIR)/kp_rate_accuracy.cc $(KP_MODEL_SOURCES) $(KP_MODEL_HEADERS)
	mkdir -p $(@D)
	$(MODEL_CXX) $(KP_CXXFLAGS) -o $@ $< $(KP_MODEL_SOURCES)

test-kp-model: $(POL_BUILD)/kp_selftest
	$<

# BUILD: both file lists share the common units, so each file is read once
$(POL_TB_F): $(TOP_F) $(POL_F) $(POL_DIR)/unit.mk
	mkdir -p $(@D)
	cat $(TOP_F) $(POL_F) | awk '!seen[$$0]++' > $@
	echo '$(POL_DIR)/kp_tb_chain.sv' >> $@

$(POL_SIM_BIN): $(POL_TB_F) $(POL_RTL) $(POL_SOURCES) $(POL_HEADERS)
	mkdir -p $(@D)
	$(SIM_VERILATE) $(POL_VERILATE_FLAGS) -Mdir $(@D)

# RUNS
test-pol: $(POL_SIM_BIN)
	mkdir -p $(POL_BUILD)/run-sim
	$(POL_SIM_BIN) $(POL_RUN_FLAGS) --out-dir $(POL_BUILD)/run-sim $(POL_TESTS)

# Model, then the engine through the harness, against the floating-point GCRA
pol-rate-accuracy: $(POL_BUILD)/kp_rate_accuracy $(POL_SIM_BIN)
	$<
	mkdir -p $(POL_BUILD)/run-accuracy
	$(POL_SIM_BIN) $(POL_RUN_FLAGS) --out-dir $(POL_BUILD)/run-accuracy accuracy

# Line rate behind kt_top: input stalls and extended-verdict latency
pol-targets: $(POL_SIM_BIN)
	mkdir -p $(POL_BUILD)/run-targets
	$(POL_SIM_BIN) $(POL_RUN_FLAGS) --out-dir $(POL_BUILD)/run-targets targets

# The same harness built with Verilator, for coverage
POL_VL_BIN := $(POL_BUILD)/vl/tb_pol
POL_VL_FLAGS ?=

.PHONY: test-pol-vl

$(POL_VL_BIN): $(POL_TB_F) $(POL_RTL) $(POL_SOURCES) $(POL_HEADERS)
	mkdir -p $(@D)
	$(VERILATOR) $(POL_VERILATE_FLAGS) $(POL_VL_FLAGS) -Mdir $(@D)

test-pol-vl: $(POL_VL_BIN)
	mkdir -p $(POL_BUILD)/run-vl
	$(POL_VL_BIN) $(POL_RUN_FLAGS) --out-dir $(POL_BUILD)/run-vl $(POL_TESTS)
