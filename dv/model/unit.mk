MODEL_DIR := $(ROOT)/dv/model
MODEL_SOURCES := $(addprefix $(MODEL_DIR)/,kt_parser.cc kt_records.cc kt_entropy.cc kt_stats.cc \
	kt_model.cc kt_regs.cc)
MODEL_HEADERS := $(wildcard $(MODEL_DIR)/*.h)
MODEL_CXX ?= g++
MODEL_CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra

.PHONY: test-model
UNIT_TESTS += test-model

$(BUILD)/model/model_selftest: $(MODEL_SOURCES) $(MODEL_HEADERS) $(MODEL_DIR)/model_selftest.cc
	mkdir -p $(@D)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -I$(MODEL_DIR) -o $@ $(MODEL_SOURCES) $(MODEL_DIR)/model_selftest.cc

test-model: $(BUILD)/model/model_selftest
	$<
