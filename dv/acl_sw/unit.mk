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
