PARSER_DIR := $(ROOT)/dv/parser
PARSER_F := $(PARSER_DIR)/parser.f
PARSER_SRC := $(addprefix $(ROOT)/rtl/,kt_pkg.sv kt_assert.svh kt_fifo.sv kt_axis_slice.sv \
  kt_rx_window.sv kt_rx_ext_walk.sv kt_rx_key.sv kt_rx_crc.sv kt_rx_parser.sv kt_meta_fifo.sv) \
  $(addprefix $(PARSER_DIR)/,kt_parser_ref_pkg.sv kt_parser_tb_pkg.sv tb_parser.sv parser.f)

.PHONY: test-parser test-parser-vl
UNIT_TESTS += test-parser

test-parser:
	mkdir -p $(BUILD)/parser
	cd $(BUILD)/parser && $(SIM) -F $(PARSER_F) --top tb_parser --seed $(SEED) +seed=$(SEED)

# Registers start from random values here, so nothing may rely on them
$(BUILD)/parser-vl/Vtb_parser: $(PARSER_SRC)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique -F $(PARSER_F) --top-module tb_parser \
	  -Mdir $(BUILD)/parser-vl -j 4

test-parser-vl: $(BUILD)/parser-vl/Vtb_parser
	$< +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED)

# The same bench on the ACL's parser, which pushes the full key
.PHONY: test-parser-acl test-parser-acl-vl
UNIT_TESTS += test-parser-acl

test-parser-acl:
	mkdir -p $(BUILD)/parser-acl
	cd $(BUILD)/parser-acl && $(SIM) -F $(PARSER_F) --top tb_parser -GFullKey=1 --seed $(SEED) \
	  +seed=$(SEED)

$(BUILD)/parser-acl-vl/Vtb_parser: $(PARSER_SRC)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique -F $(PARSER_F) --top-module tb_parser -GFullKey=1 \
	  -Mdir $(BUILD)/parser-acl-vl -j 2

test-parser-acl-vl: $(BUILD)/parser-acl-vl/Vtb_parser
	$< +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED)
