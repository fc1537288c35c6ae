# ACL key unit test against the model's keys, in the simulator and in Verilator.
ACL_KEY_DIR := $(ROOT)/dv/acl_key
ACL_KEY_RTL := $(addprefix $(ROOT)/rtl/,kt_pkg.sv kt_acl_pkg.sv kt_fifo.sv kt_axis_slice.sv \
  kt_rx_crc.sv kt_rx_window.sv kt_rx_ext_walk.sv kt_rx_key.sv kt_rx_parser.sv kt_acl_key.sv)
ACL_KEY_MODEL := $(addprefix $(ROOT)/dv/model/,ka_key.cc ka_frames.cc ka_model.cc ka_rows.cc)
ACL_KEY_SRCS := $(ACL_KEY_RTL) $(ACL_KEY_DIR)/tb_acl_key.sv $(ACL_KEY_DIR)/acl_key_dpi.cc \
  $(ACL_KEY_MODEL)
ACL_KEY_HEADERS := $(wildcard $(ROOT)/dv/model/ka_*.h) $(ROOT)/sw/kt_acl_rule.h \
  $(ROOT)/rtl/kt_assert.svh

.PHONY: test-acl-key test-acl-key-vl
UNIT_TESTS += test-acl-key test-acl-key-vl

test-acl-key:
	mkdir -p $(BUILD)/acl_key
	cd $(BUILD)/acl_key && $(SIM) -I$(ROOT)/rtl -I$(ROOT)/dv/model -I$(ROOT)/sw $(ACL_KEY_SRCS) \
	  --top tb_acl_key --seed $(SEED) +seed=$(SEED)

# Registers start from random values here, so nothing may rely on them
$(BUILD)/acl_key-vl/Vtb_acl_key: $(ACL_KEY_SRCS) $(ACL_KEY_HEADERS)
	mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
	  --x-assign unique --x-initial unique -I$(ROOT)/rtl \
	  -CFLAGS "-std=c++17 -O1 -I$(ROOT)/dv/model -I$(ROOT)/sw" $(ACL_KEY_SRCS) \
	  --top-module tb_acl_key -Mdir $(@D)

test-acl-key-vl: $(BUILD)/acl_key-vl/Vtb_acl_key
	$< +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED)

# The same bench with keep faults on up to the sixth beat of one frame in three
.PHONY: test-acl-key-keep test-acl-key-keep-vl
UNIT_TESTS += test-acl-key-keep test-acl-key-keep-vl

test-acl-key-keep:
	mkdir -p $(BUILD)/acl_key_keep
	cd $(BUILD)/acl_key_keep && $(SIM) -I$(ROOT)/rtl -I$(ROOT)/dv/model -I$(ROOT)/sw \
	  $(ACL_KEY_SRCS) --top tb_acl_key --seed $(SEED) +seed=$(SEED) +keep_faults

test-acl-key-keep-vl: $(BUILD)/acl_key-vl/Vtb_acl_key
	$< +seed=$(SEED) +keep_faults +verilator+rand+reset+2 +verilator+seed+$(SEED)
