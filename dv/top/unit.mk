# Top-level tests: the C++ harness drives kt_top and checks it against the model.

TOP_DIR := $(ROOT)/dv/top
TOP_CASES := $(ROOT)/dv/tests/cases
TOP_BUILD := $(BUILD)/top
TOP_PCAPS := $(TOP_BUILD)/pcap
TOP_PYTHON := $(TOP_BUILD)/venv/bin/python
TOP_JOBS ?= $(shell nproc)
TOP_TESTS ?= all
TOP_VL_FLAGS ?=

TOP_RTL := $(wildcard $(ROOT)/rtl/*.sv $(ROOT)/rtl/*.svh) $(TOP_F)
TOP_SOURCES := $(wildcard $(TOP_DIR)/*.cc) $(wildcard $(ROOT)/dv/model/kt_*.cc) $(ROOT)/dv/common/harness.cc
TOP_HEADERS := $(wildcard $(TOP_DIR)/*.h) $(wildcard $(ROOT)/dv/model/*.h) $(ROOT)/dv/common/harness.h

# Assertions on, random initial state, fixed seeds from the harness
TOP_VERILATE_FLAGS := --cc --exe --build -j 0 --assert --x-initial unique --x-assign unique \
  --top-module kt_top $(VLT_WAIVERS) -f $(TOP_F) -o tb_top \
  -CFLAGS "-O2 -std=c++17 -I$(TOP_DIR) -I$(ROOT)/dv/model" $(TOP_SOURCES)

TOP_SIM_BIN := $(TOP_BUILD)/sim/tb_top
TOP_VL_BIN := $(TOP_BUILD)/vl/tb_top

TOP_RUN_FLAGS = --seed $(SEED) --pcap-dir $(TOP_PCAPS) --jobs $(TOP_JOBS)

.PHONY: test-top test-top-vl test-targets test-pcap top-pcaps
UNIT_TESTS += test-top

# BUILD
$(TOP_SIM_BIN): $(TOP_RTL) $(TOP_SOURCES) $(TOP_HEADERS) $(TOP_DIR)/unit.mk
	mkdir -p $(@D)
	$(SIM_VERILATE) $(TOP_VERILATE_FLAGS) -Mdir $(@D)

$(TOP_VL_BIN): $(TOP_RTL) $(TOP_SOURCES) $(TOP_HEADERS) $(TOP_DIR)/unit.mk
	mkdir -p $(@D)
	$(VERILATOR) $(TOP_VERILATE_FLAGS) $(TOP_VL_FLAGS) -Mdir $(@D)

# TRAFFIC: scapy writes the traces at test time
$(TOP_PYTHON):
	python3 -m venv --system-site-packages $(TOP_BUILD)/venv
	$(TOP_PYTHON) -c 'import scapy' 2>/dev/null || $(TOP_PYTHON) -m pip install --quiet scapy

$(TOP_PCAPS)/.done: $(TOP_CASES)/gen_pcaps.py $(TOP_CASES)/kt_keys.py | $(TOP_PYTHON)
	$(TOP_PYTHON) $(TOP_CASES)/gen_pcaps.py --out $(TOP_PCAPS) --seed $(SEED)
	touch $@

top-pcaps: $(TOP_PCAPS)/.done

# RUNS
test-top: $(TOP_SIM_BIN) $(TOP_PCAPS)/.done
	mkdir -p $(TOP_BUILD)/run-sim
	$(TOP_SIM_BIN) $(TOP_RUN_FLAGS) --out-dir $(TOP_BUILD)/run-sim $(TOP_TESTS)

test-top-vl: $(TOP_VL_BIN) $(TOP_PCAPS)/.done
	mkdir -p $(TOP_BUILD)/run-vl
	$(TOP_VL_BIN) $(TOP_RUN_FLAGS) --out-dir $(TOP_BUILD)/run-vl $(TOP_TESTS)

test-targets: $(TOP_SIM_BIN) $(TOP_PCAPS)/.done
	mkdir -p $(TOP_BUILD)/run-targets
	$(TOP_SIM_BIN) $(TOP_RUN_FLAGS) --out-dir $(TOP_BUILD)/run-targets --figures targets

# 5-tuples against tshark, exported statistics against NumPy
test-pcap: $(TOP_SIM_BIN) $(TOP_PCAPS)/.done
	mkdir -p $(TOP_BUILD)/run-pcap
	$(TOP_SIM_BIN) $(TOP_RUN_FLAGS) --out-dir $(TOP_BUILD)/run-pcap accuracy_flush
	$(TOP_PYTHON) $(TOP_CASES)/check_tshark.py --harness $(TOP_SIM_BIN) --pcap-dir $(TOP_PCAPS)
	$(TOP_PYTHON) $(TOP_CASES)/check_stats.py --pcap $(TOP_PCAPS)/accuracy.pcap \
	  --exports $(TOP_BUILD)/run-pcap/accuracy_exports.txt
