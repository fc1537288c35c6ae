# Prefix and range ACL: model self-test, key cross-check against tshark, and the C++ harness.

ACL_DIR := $(ROOT)/dv/acl
ACL_BUILD := $(BUILD)/acl
KA_MODEL_SOURCES = $(addprefix $(ROOT)/dv/model/,ka_key.cc ka_model.cc ka_rows.cc ka_rulegen.cc ka_frames.cc ka_build.cc)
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
ACL_PYTHON := $(BUILD)/top/venv/bin/python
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
