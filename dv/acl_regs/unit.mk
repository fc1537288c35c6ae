# ACL register unit test, in the simulator and in Verilator.
ACL_REGS_DIR := $(ROOT)/dv/acl_regs
ACL_REGS_SRCS := $(ROOT)/rtl/kt_pkg.sv $(ROOT)/rtl/kt_acl_pkg.sv $(ROOT)/rtl/kt_apb_completer.sv \
  $(ROOT)/rtl/kt_acl_regs.sv $(ACL_REGS_DIR)/tb_acl_regs.sv
ACL_REGS_OPTS := --timescale 1ns/100ps +incdir+$(ROOT)/rtl +incdir+$(ROOT)/dv/common

.PHONY: test-acl-regs test-acl-regs-vl
UNIT_TESTS += test-acl-regs test-acl-regs-vl

test-acl-regs:
	mkdir -p $(BUILD)/acl_regs
	cd $(BUILD)/acl_regs && $(SIM) $(ACL_REGS_OPTS) $(ACL_REGS_SRCS) --top tb_acl_regs \
	  --seed $(SEED) +seed=$(SEED)

# Registers start from random values here, so nothing may rely on them
$(BUILD)/acl_regs-vl/Vtb_acl_regs: $(ACL_REGS_SRCS) $(ROOT)/rtl/kt_assert.svh \
  $(ROOT)/dv/common/apb_driver.svh
	mkdir -p $(BUILD)/acl_regs-vl
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
	  --x-assign unique --x-initial unique $(ACL_REGS_OPTS) $(ACL_REGS_SRCS) \
	  --top-module tb_acl_regs -Mdir $(BUILD)/acl_regs-vl

test-acl-regs-vl: $(BUILD)/acl_regs-vl/Vtb_acl_regs
	$< +verilator+seed+$(SEED) +verilator+rand+reset+2 +seed=$(SEED)

# The software header against the package's register map
.PHONY: test-acl-header
UNIT_TESTS += test-acl-header

$(BUILD)/acl_header-vl/Vtb_acl_header: $(ROOT)/rtl/kt_pkg.sv $(ROOT)/rtl/kt_acl_pkg.sv \
  $(ACL_REGS_DIR)/tb_acl_header.sv $(ACL_REGS_DIR)/acl_header_dpi.cc $(ROOT)/sw/kt_acl_regs.h
	mkdir -p $(@D)
	$(VERILATOR) --binary -Wno-fatal -Wno-lint -Wno-style -j 2 -CFLAGS "-I$(ROOT)/sw" \
	  $(ROOT)/rtl/kt_pkg.sv $(ROOT)/rtl/kt_acl_pkg.sv $(ACL_REGS_DIR)/tb_acl_header.sv \
	  $(ACL_REGS_DIR)/acl_header_dpi.cc --top-module tb_acl_header -Mdir $(@D)

test-acl-header: $(BUILD)/acl_header-vl/Vtb_acl_header
	$<
