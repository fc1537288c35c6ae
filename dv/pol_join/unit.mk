POL_JOIN_DIR := $(ROOT)/dv/pol_join
POL_JOIN_F := $(POL_JOIN_DIR)/pol_join.f
POL_JOIN_SRC := $(addprefix $(ROOT)/rtl/,kt_pkg.sv kt_pol_pkg.sv kt_assert.svh kt_fifo.sv \
  kt_axis_slice.sv kt_rx_window.sv kt_rx_ext_walk.sv kt_rx_key.sv kt_rx_crc.sv kt_rx_parser.sv kt_pol_join.sv) \
  $(addprefix $(ROOT)/dv/parser/,kt_parser_ref_pkg.sv kt_parser_tb_pkg.sv) \
  $(addprefix $(POL_JOIN_DIR)/,kt_pol_join_ref_pkg.sv tb_pol_join.sv pol_join.f)

.PHONY: test-pol-join test-pol-join-vl
UNIT_TESTS += test-pol-join

test-pol-join:
	mkdir -p $(BUILD)/pol_join
	cd $(BUILD)/pol_join && $(SIM) -F $(POL_JOIN_F) --top tb_pol_join --seed $(SEED) +seed=$(SEED)

# Registers start from random values here, so nothing may rely on them
$(BUILD)/pol_join-vl/Vtb_pol_join: $(POL_JOIN_SRC)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique -F $(POL_JOIN_F) --top-module tb_pol_join \
	  -Mdir $(BUILD)/pol_join-vl -j 3

test-pol-join-vl: $(BUILD)/pol_join-vl/Vtb_pol_join
	$< +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED)
