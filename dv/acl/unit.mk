# Prefix and range ACL: model self-test, key cross-check against tshark, and the C++ harness.

ACL_DIR := $(ROOT)/dv/acl
ACL_BUILD := $(BUILD)/acl
KA_MODEL_SOURCES = $(addprefix $(ROOT)/dv/model/,ka_key.cc ka_model.cc ka_rows.cc ka_rulegen.cc ka_frames.cc ka_build.cc)
KA_MODEL_HEADERS = $(wildcard $(ROOT)/dv/model/ka_*.h)
KA_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -I$(ROOT)/dv/model

.PHONY: test-ka-model
UNIT_TESTS += test-ka-model

# MODEL
$(ACL_BUILD)/ka_selftest: $(ROOT)/dv/model/ka_selftest.cc $(KA_MODEL_SOURCES) $(KA_MODEL_HEADERS)
	mkdir -p $(@D)
	$(MODEL_CXX) $(KA_CXXFLAGS) -o $@ $< $(KA_MODEL_SOURCES)

test-ka-model: $(ACL_BUILD)/ka_selftest
	$<
