# Prefix and range ACL: model self-test, key cross-check against tshark, and the C++ harness.

ACL_DIR := $(ROOT)/dv/acl
ACL_BUILD := $(BUILD)/acl
# The rule-set generators alone, for any tool that needs generated lists
KA_GEN_SOURCES = $(addprefix $(ROOT)/dv/model/,ka_key.cc ka_model.cc ka_rows.cc ka_rulegen.cc)
KA_MODEL_SOURCES = $(KA_GEN_SOURCES) $(addprefix $(ROOT)/dv/model/,ka_frames.cc ka_build.cc)
KA_MODEL_HEADERS = $(wildcard $(ROOT)/dv/model/ka_*.h)
KA_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -I$(ROOT)/dv/model -I$(ROOT)/sw

.PHONY: test-ka-model
UNIT_TESTS += test-ka-model

# MODEL
$(ACL_BUILD)/ka_selftest: $(ROOT)/dv/model/ka_selftest.cc $(KA_MODEL_SOURCES) $(KA_MODEL_HEADERS)
	mkdir -p $(@D)
	$(MODEL_CXX) $(KA_CXXFLAGS) -o $@ $< $(KA_MODEL_SOURCES)

test-ka-model: $(ACL_BUILD)/ka_selftest
	$<

# TRAFFIC: scapy writes the ACL's traces, the model adds its own frames, and
# tshark's decode of every frame is checked against the model's key
ACL_PCAPS := $(ACL_BUILD)/pcap
ACL_PYTHON := $(or $(TOP_PYTHON),$(BUILD)/top/venv/bin/python)
ACL_CASES := $(ROOT)/dv/tests/cases

.PHONY: acl-pcaps acl-pcap

$(ACL_BUILD)/ka_keys: $(ACL_DIR)/ka_keys.cc $(ROOT)/dv/top/tb_pcap.cc $(KA_MODEL_SOURCES) $(KA_MODEL_HEADERS)
	mkdir -p $(@D)
	$(MODEL_CXX) $(KA_CXXFLAGS) -I$(ROOT)/dv/top -o $@ $< $(ROOT)/dv/top/tb_pcap.cc $(KA_MODEL_SOURCES)

$(ACL_PCAPS)/.done: $(ACL_CASES)/gen_acl_pcaps.py $(ACL_CASES)/gen_pcaps.py $(ACL_BUILD)/ka_keys | $(ACL_PYTHON)
	mkdir -p $(@D)
	$(ACL_PYTHON) $(ACL_CASES)/gen_acl_pcaps.py --out $(ACL_PCAPS) --seed $(SEED)
	$(ACL_BUILD)/ka_keys --write-cases $(ACL_PCAPS)/acl_model_cases.pcap $(SEED)
	touch $@

acl-pcaps: $(ACL_PCAPS)/.done

acl-pcap: $(ACL_BUILD)/ka_keys $(ACL_PCAPS)/.done
	$(ACL_PYTHON) $(ACL_CASES)/check_acl_tshark.py --keys $(ACL_BUILD)/ka_keys --pcap-dir $(ACL_PCAPS)

# HARNESS: kt_acl_top alone, driven and checked from C++
ACL_F := $(ROOT)/rtl/kt_acl_top.f
ACL_RTL = $(wildcard $(ROOT)/rtl/*.sv $(ROOT)/rtl/*.svh) $(ACL_F)
# The harness programs the RTL through the driver as well as row by row
ACL_DRIVER_SOURCES := $(addprefix $(ROOT)/sw/,kt_acl_compile.cc kt_acl_alloc.cc kt_acl_driver.cc)
ACL_SOURCES = $(wildcard $(ACL_DIR)/tests_*.cc) $(addprefix $(ACL_DIR)/,ka_env.cc ka_util.cc ka_main.cc) \
  $(ROOT)/dv/top/tb_pcap.cc $(ROOT)/dv/common/harness.cc $(KA_MODEL_SOURCES) $(ACL_DRIVER_SOURCES)
ACL_HEADERS = $(wildcard $(ACL_DIR)/*.h) $(KA_MODEL_HEADERS) $(ROOT)/dv/top/tb_pcap.h $(ROOT)/dv/common/harness.h \
  $(wildcard $(ROOT)/sw/kt_acl_*.h)
ACL_JOBS ?= 2
ACL_TESTS ?= all

# Assertions on, random initial state, fixed seeds from the harness
ACL_VERILATE_FLAGS = --cc --exe --build -j 2 --assert --x-initial unique --x-assign unique --vpi \
  --top-module kt_acl_top $(VLT_WAIVERS) $(ACL_DIR)/ka_backdoor.vlt -f $(ACL_F) -o tb_acl \
  -CFLAGS "-O2 -std=c++17 -I$(ACL_DIR) -I$(ROOT)/dv/model -I$(ROOT)/dv/top -I$(ROOT)/sw" $(ACL_SOURCES)

ACL_SIM_BIN := $(ACL_BUILD)/sim/tb_acl
ACL_VL_BIN := $(ACL_BUILD)/vl/tb_acl
ACL_RUN_FLAGS = --seed $(SEED) --jobs $(ACL_JOBS) --pcap-dir $(ACL_PCAPS)

.PHONY: test-acl test-acl-vl acl-targets
UNIT_TESTS += test-acl

$(ACL_SIM_BIN): $(ACL_RTL) $(ACL_SOURCES) $(ACL_HEADERS) $(ACL_DIR)/unit.mk $(ACL_DIR)/ka_backdoor.vlt
	mkdir -p $(@D)
	$(SIM_VERILATE) $(ACL_VERILATE_FLAGS) -Mdir $(@D)

$(ACL_VL_BIN): $(ACL_RTL) $(ACL_SOURCES) $(ACL_HEADERS) $(ACL_DIR)/unit.mk $(ACL_DIR)/ka_backdoor.vlt
	mkdir -p $(@D)
	$(VERILATOR) $(ACL_VERILATE_FLAGS) -Mdir $(@D)

test-acl: $(ACL_SIM_BIN) $(ACL_PCAPS)/.done
	mkdir -p $(ACL_BUILD)/run-sim
	$(ACL_SIM_BIN) $(ACL_RUN_FLAGS) --out-dir $(ACL_BUILD)/run-sim $(ACL_TESTS)

test-acl-vl: $(ACL_VL_BIN) $(ACL_PCAPS)/.done
	mkdir -p $(ACL_BUILD)/run-vl
	$(ACL_VL_BIN) $(ACL_RUN_FLAGS) --out-dir $(ACL_BUILD)/run-vl $(ACL_TESTS)

# Line rate, latency and forced write slots
acl-targets: $(ACL_SIM_BIN) $(ACL_PCAPS)/.done
	mkdir -p $(ACL_BUILD)/run-targets
	$(ACL_SIM_BIN) $(ACL_RUN_FLAGS) --out-dir $(ACL_BUILD)/run-targets --figures targets

# CHAIN: kt_top, kt_pol_top and kt_acl_top on one clock. The wrapper keeps
# the engine wrapper's ports and class name, so the engine's harness drives
# it unchanged and the ACL's ports are added from dv/acl/ka_chain.cc. This
# file is read before the engine's, so its prerequisites name files directly.
ACL_CHAIN_F := $(ACL_BUILD)/chain.f
ACL_CHAIN_SOURCES = $(addprefix $(ACL_DIR)/,ka_chain.cc ka_chain_main.cc) \
  $(addprefix $(ROOT)/dv/pol/,kp_env.cc kp_util.cc) \
  $(ROOT)/dv/top/tb_pcap.cc $(ROOT)/dv/common/harness.cc $(KP_MODEL_SOURCES) $(KA_MODEL_SOURCES) \
  $(ACL_DRIVER_SOURCES)
ACL_CHAIN_DEPS := $(wildcard $(ACL_DIR)/ka_chain*.cc $(ACL_DIR)/ka_tb_chain.sv $(ROOT)/dv/pol/kp_env.* \
  $(ROOT)/dv/pol/kp_util.* $(ROOT)/dv/pol/kp_tb_chain.sv $(ROOT)/dv/model/*.cc $(ROOT)/dv/model/*.h \
  $(ROOT)/dv/common/harness.* $(ROOT)/dv/top/tb_pcap.* $(ROOT)/sw/kt_acl_*)
ACL_CHAIN_VERILATE_FLAGS = --cc --exe --build -j 2 --assert --x-initial unique --x-assign unique \
  --top-module ka_tb_chain --prefix Vkp_tb_chain $(VLT_WAIVERS) -f $(ACL_CHAIN_F) -o tb_acl_chain \
  -CFLAGS "-O2 -std=c++17 -I$(ROOT)/dv/pol -I$(ACL_DIR) -I$(ROOT)/dv/model -I$(ROOT)/dv/top -I$(ROOT)/sw" \
  $(ACL_CHAIN_SOURCES)
ACL_CHAIN_BIN := $(ACL_BUILD)/chain/tb_acl_chain

.PHONY: test-acl-chain
UNIT_TESTS += test-acl-chain

$(ACL_CHAIN_F): $(TOP_F) $(ROOT)/rtl/kt_pol_top.f $(ACL_F) $(ACL_DIR)/unit.mk
	mkdir -p $(@D)
	cat $(TOP_F) $(ROOT)/rtl/kt_pol_top.f $(ACL_F) | awk '!seen[$$0]++' > $@
	echo '$(ROOT)/dv/pol/kp_tb_chain.sv' >> $@
	echo '$(ACL_DIR)/ka_tb_chain.sv' >> $@

$(ACL_CHAIN_BIN): $(ACL_CHAIN_F) $(ACL_RTL) $(ACL_CHAIN_DEPS)
	mkdir -p $(@D)
	$(SIM_VERILATE) $(ACL_CHAIN_VERILATE_FLAGS) -Mdir $(@D)

test-acl-chain: $(ACL_CHAIN_BIN) $(ACL_PCAPS)/.done
	mkdir -p $(ACL_BUILD)/run-chain
	$(ACL_CHAIN_BIN) --seed $(SEED) --jobs $(ACL_JOBS) --pcap-dir $(ACL_PCAPS) --out-dir $(ACL_BUILD)/run-chain all
