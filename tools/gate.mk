# GATE-LEVEL SIMULATION (make gate-test, make gate-reset-x)
# The flat netlists of make synth, with the platform's cell models read in
# place and our own model of the 2048x39 macro. Include this file after
# dv/top/unit.mk, dv/pol/unit.mk and dv/acl/unit.mk, whose harnesses, sources
# and traces it reuses.
GATE_BUILD = $(BUILD)/gate-sim
GATE_NETLIST = $(SYNTH_DIR)/kt_top.v
GATE_POL_NETLIST = $(SYNTH_POL_DIR)/kt_pol_top.v
GATE_ACL_NETLIST = $(SYNTH_ACL_DIR)/kt_acl_top.v
GATE_CELL_DIR = $(ASAP7_DIR)/verilog/stdcell
GATE_CELLS = $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v
GATE_RAM = $(ROOT)/dv/models/fakeram7_2048x39.sv
GATE_TESTS ?= one_flow
GATE_POL_TESTS ?= chain_random
GATE_ACL_TESTS ?= acl_two_trees
GATE_SYNTH_INPUTS := $(wildcard $(ROOT)/rtl/*.sv $(ROOT)/rtl/*.svh) $(ROOT)/rtl/kt_top.f \
  $(ROOT)/rtl/kt_pol_top.f $(ROOT)/rtl/kt_acl_top.f $(ROOT)/syn/kt_top.sdc $(ROOT)/tools/synth.tcl

# The cell models start every sequential table at X, and no specify block
# runs, so the netlist simulates with zero delays like the RTL.
GATE_SIM_FLAGS = -nospecify --timescale 1ns/1ps

.PHONY: gate-test gate-reset-x gate-cells

gate-cells:
	@test -f "$(GATE_CELL_DIR)/empty.v" || { echo "ASAP7 cell models not found in '$(GATE_CELL_DIR)'"; exit 1; }

$(GATE_NETLIST) $(GATE_POL_NETLIST) $(GATE_ACL_NETLIST) &: $(GATE_SYNTH_INPUTS)
	$(MAKE) synth

# HARNESS ON THE NETLIST
GATE_TOP_BIN = $(GATE_BUILD)/top/tb_top

$(GATE_TOP_BIN): $(GATE_NETLIST) $(GATE_RAM) $(TOP_SOURCES) $(TOP_HEADERS) | gate-cells
	mkdir -p $(@D)
	$(SIM_VERILATE) --cc --exe --build -j 0 --x-initial unique --x-assign unique --top-module kt_top \
	  $(GATE_CELLS) $(GATE_RAM) $(GATE_NETLIST) -o tb_top \
	  -CFLAGS "-O2 -std=c++17 -I$(TOP_DIR) -I$(ROOT)/dv/model" $(TOP_SOURCES) -Mdir $(@D)

# kt_top stays RTL in the chained harness and feeds the engine's netlist, so
# each extended verdict is still checked against the model.
GATE_POL_BIN = $(GATE_BUILD)/pol/tb_pol

$(GATE_POL_BIN): $(GATE_POL_NETLIST) $(GATE_RAM) $(TOP_RTL) $(POL_DIR)/kp_tb_chain.sv $(POL_SOURCES) \
  $(POL_HEADERS) | gate-cells
	mkdir -p $(@D)
	$(SIM_VERILATE) --cc --exe --build -j 0 --assert --x-initial unique --x-assign unique \
	  --top-module kp_tb_chain $(VLT_WAIVERS) -f $(TOP_F) $(GATE_CELLS) $(GATE_RAM) $(GATE_POL_NETLIST) \
	  $(POL_DIR)/kp_tb_chain.sv -o tb_pol \
	  -CFLAGS "-O2 -std=c++17 -I$(POL_DIR) -I$(ROOT)/dv/model -I$(ROOT)/dv/top" $(POL_SOURCES) -Mdir $(@D)

GATE_ACL_BIN = $(GATE_BUILD)/acl/tb_acl
GATE_ACL_BACKDOOR = $(ACL_DIR)/ka_gate_backdoor.vlt

$(GATE_ACL_BIN): $(GATE_ACL_NETLIST) $(GATE_RAM) $(GATE_ACL_BACKDOOR) $(ACL_SOURCES) $(ACL_HEADERS) \
  | gate-cells
	mkdir -p $(@D)
	$(SIM_VERILATE) --cc --exe --build -j 0 --x-initial unique --x-assign unique --vpi \
	  --top-module kt_acl_top $(GATE_ACL_BACKDOOR) $(GATE_CELLS) $(GATE_RAM) $(GATE_ACL_NETLIST) -o tb_acl \
	  -CFLAGS "-O2 -std=c++17 -I$(ACL_DIR) -I$(ROOT)/dv/model -I$(ROOT)/dv/top -I$(ROOT)/sw" $(ACL_SOURCES) \
	  -Mdir $(@D)

gate-test: $(GATE_TOP_BIN) $(GATE_POL_BIN) $(GATE_ACL_BIN) $(TOP_PCAPS)/.done $(ACL_PCAPS)/.done
	mkdir -p $(GATE_BUILD)/run-top $(GATE_BUILD)/run-pol $(GATE_BUILD)/run-acl
	$(GATE_TOP_BIN) $(TOP_RUN_FLAGS) --out-dir $(GATE_BUILD)/run-top $(GATE_TESTS)
	$(GATE_POL_BIN) $(POL_RUN_FLAGS) --out-dir $(GATE_BUILD)/run-pol $(GATE_POL_TESTS)
	$(GATE_ACL_BIN) $(ACL_RUN_FLAGS) --out-dir $(GATE_BUILD)/run-acl $(GATE_ACL_TESTS)

# RESET FROM X
gate-reset-x: $(GATE_NETLIST) $(GATE_POL_NETLIST) $(GATE_ACL_NETLIST) $(GATE_RAM) \
  $(wildcard $(ROOT)/dv/gate/*.sv*) | gate-cells
	mkdir -p $(GATE_BUILD)/reset-x $(GATE_BUILD)/pol-reset-x $(GATE_BUILD)/acl-reset-x
	cd $(GATE_BUILD)/reset-x && $(SIM) $(GATE_SIM_FLAGS) -I$(ROOT)/dv/gate $(GATE_CELLS) $(GATE_RAM) \
	  $(GATE_NETLIST) $(ROOT)/dv/gate/tb_reset_x.sv --top tb --seed $(SEED)
	cd $(GATE_BUILD)/pol-reset-x && $(SIM) $(GATE_SIM_FLAGS) -I$(ROOT)/dv/gate $(GATE_CELLS) $(GATE_RAM) \
	  $(GATE_POL_NETLIST) $(ROOT)/dv/gate/tb_pol_reset_x.sv --top tb_pol_reset_x --seed $(SEED)
	cd $(GATE_BUILD)/acl-reset-x && $(SIM) $(GATE_SIM_FLAGS) -I$(ROOT)/dv/gate $(GATE_CELLS) $(GATE_RAM) \
	  $(GATE_ACL_NETLIST) $(ROOT)/dv/gate/tb_acl_reset_x.sv --top tb_acl_reset_x --seed $(SEED)
