# Policer and pacing engine: model self-test, rate accuracy and the C++ harness.

POL_DIR := $(ROOT)/dv/pol
POL_BUILD := $(BUILD)/pol
KP_MODEL_SOURCES = $(addprefix $(ROOT)/dv/model/,kp_model.cc kp_frames.cc kp_gcra_float.cc) $(MODEL_SOURCES)
KP_MODEL_HEADERS = $(wildcard $(ROOT)/dv/model/*.h)
KP_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -I$(ROOT)/dv/model

.PHONY: test-kp-model pol-rate-accuracy
UNIT_TESTS += test-kp-model pol-rate-accuracy

# MODEL
$(POL_BUILD)/kp_selftest: $(ROOT)/dv/model/kp_selftest.cc $(KP_MODEL_SOURCES) $(KP_MODEL_HEADERS)
	mkdir -p $(@D)
	$(MODEL_CXX) $(KP_CXXFLAGS) -o $@ $< $(KP_MODEL_SOURCES)

$(POL_BUILD)/kp_rate_accuracy: $(POL_DIR)/kp_rate_accuracy.cc $(KP_MODEL_SOURCES) $(KP_MODEL_HEADERS)
	mkdir -p $(@D)
	$(MODEL_CXX) $(KP_CXXFLAGS) -o $@ $< $(KP_MODEL_SOURCES)

test-kp-model: $(POL_BUILD)/kp_selftest
	$<

# Model against the floating-point GCRA, 1 Mb/s to 100 Gb/s, 64 to 9,000 bytes
pol-rate-accuracy: $(POL_BUILD)/kp_rate_accuracy
	$<
