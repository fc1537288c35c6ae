# The ACL's software headers against the register map and row layouts.
ACL_SW_DIR := $(ROOT)/dv/acl_sw
ACL_SW_CXX ?= g++

.PHONY: test-acl-headers
UNIT_TESTS += test-acl-headers

$(BUILD)/acl_sw/header_check: $(ACL_SW_DIR)/header_check.cc $(ROOT)/sw/kt_acl_regs.h \
  $(ROOT)/sw/kt_acl_rule.h
	mkdir -p $(BUILD)/acl_sw
	$(ACL_SW_CXX) -O2 -std=c++17 -Wall -Wextra -Werror -I$(ROOT)/sw $< -o $@

test-acl-headers: $(BUILD)/acl_sw/header_check
	$<

# The package's types against the specification's tables
.PHONY: test-acl-layout
UNIT_TESTS += test-acl-layout

$(BUILD)/acl_sw-vl/Vtb_acl_layout: $(ROOT)/rtl/kt_pkg.sv $(ROOT)/rtl/kt_acl_pkg.sv \
  $(ACL_SW_DIR)/tb_acl_layout.sv
	mkdir -p $(BUILD)/acl_sw-vl
	$(VERILATOR) --binary -Wno-fatal -Wno-lint -Wno-style -j 2 $^ --top-module tb_acl_layout \
	  -Mdir $(BUILD)/acl_sw-vl

test-acl-layout: $(BUILD)/acl_sw-vl/Vtb_acl_layout
	$<

# The driver: compiled lists against the linear search, update sequences,
# commit and reclaim order and recovery, against a register model of the ACL
KA_DRIVER_SOURCES := $(addprefix $(ROOT)/sw/,kt_acl_compile.cc kt_acl_alloc.cc kt_acl_driver.cc)
KA_DRIVER_HEADERS := $(addprefix $(ROOT)/sw/,kt_acl_compile.h kt_acl_alloc.h kt_acl_driver.h kt_acl_regs.h \
  kt_acl_rule.h)

.PHONY: test-acl-driver acl-fit
UNIT_TESTS += test-acl-driver

$(BUILD)/acl_sw/driver_test: $(ACL_SW_DIR)/driver_test.cc $(ACL_SW_DIR)/fake_acl.cc $(ACL_SW_DIR)/fake_acl.h \
  $(KA_DRIVER_SOURCES) $(KA_DRIVER_HEADERS) $(KA_GEN_SOURCES) $(ROOT)/dv/model/ka_frames.cc $(KA_MODEL_HEADERS)
	mkdir -p $(@D)
	$(ACL_SW_CXX) $(KA_CXXFLAGS) -o $@ $(ACL_SW_DIR)/driver_test.cc $(ACL_SW_DIR)/fake_acl.cc \
	  $(KA_DRIVER_SOURCES) $(KA_GEN_SOURCES) $(ROOT)/dv/model/ka_frames.cc

test-acl-driver: $(BUILD)/acl_sw/driver_test
	$< $(SEED) driver

# Lists and changes refused because the program does not fit, the 1,024-rule
# lists among them. A known issue until every kind fits.
.PHONY: test-acl-driver-fit
KNOWN_ISSUE_TESTS += test-acl-driver-fit

test-acl-driver-fit: $(BUILD)/acl_sw/driver_test
	$< $(SEED) fit

# Fit of 1,024-rule sets of every kind within half of each memory
$(BUILD)/acl_sw/acl_fit: $(ACL_SW_DIR)/acl_fit.cc $(KA_DRIVER_SOURCES) $(KA_DRIVER_HEADERS) $(KA_GEN_SOURCES) \
  $(KA_MODEL_HEADERS)
	mkdir -p $(@D)
	$(ACL_SW_CXX) $(KA_CXXFLAGS) -o $@ $< $(KA_DRIVER_SOURCES) $(KA_GEN_SOURCES)

acl-fit: $(BUILD)/acl_sw/acl_fit
	$< $(SEED)
