# GATE-LEVEL SIMULATION (make gate-test, make gate-reset-x)
# The flat netlist of make synth, with the platform's cell models read in
# place and our own model of the flow-table macro. Include this file after
# dv/top/unit.mk, whose harness, sources and traces it reuses.
GATE_BUILD = $(BUILD)/gate-sim
GATE_NETLIST = $(SYNTH_DIR)/kt_top.v
GATE_CELL_DIR = $(ASAP7_DIR)/verilog/stdcell
GATE_CELLS = $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v
GATE_RAM = $(ROOT)/dv/models/fakeram7_2048x39.sv
GATE_TESTS ?= one_flow
GATE_SYNTH_INPUTS := $(wildcard $(ROOT)/rtl/*.sv $(ROOT)/rtl/*.svh) $(ROOT)/rtl/kt_top.f \
  $(ROOT)/syn/kt_top.sdc $(ROOT)/tools/synth.tcl

# The cell models start every sequential table at X, and no specify block
# runs, so the netlist simulates with zero delays like the RTL.
GATE_SIM_FLAGS = -nospecify --timescale 1ns/1ps

.PHONY: gate-test gate-reset-x gate-cells

gate-cells:
	@test -f "$(GATE_CELL_DIR)/empty.v" || { echo "ASAP7 cell models not found in '$(GATE_CELL_DIR)'"; exit 1; }

$(GATE_NETLIST): $(GATE_SYNTH_INPUTS)
	$(MAKE) synth

# HARNESS ON THE NETLIST
GATE_TOP_BIN = $(GATE_BUILD)/top/tb_top

$(GATE_TOP_BIN): $(GATE_NETLIST) $(GATE_RAM) $(TOP_SOURCES) $(TOP_HEADERS) | gate-cells
	mkdir -p $(@D)
	$(SIM_VERILATE) --cc --exe --build -j 0 --x-initial unique --x-assign unique --top-module kt_top \
	  $(GATE_CELLS) $(GATE_RAM) $(GATE_NETLIST) -o tb_top \
	  -CFLAGS "-O2 -std=c++17 -I$(TOP_DIR) -I$(ROOT)/dv/model" $(TOP_SOURCES) -Mdir $(@D)

gate-test: $(GATE_TOP_BIN) $(TOP_PCAPS)/.done
	mkdir -p $(GATE_BUILD)/run-top
	$(GATE_TOP_BIN) $(TOP_RUN_FLAGS) --out-dir $(GATE_BUILD)/run-top $(GATE_TESTS)

# RESET FROM X
gate-reset-x: $(GATE_NETLIST) $(GATE_RAM) $(ROOT)/dv/gate/tb_reset_x.sv | gate-cells
	mkdir -p $(GATE_BUILD)/reset-x
	cd $(GATE_BUILD)/reset-x && $(SIM) $(GATE_SIM_FLAGS) $(GATE_CELLS) $(GATE_RAM) $(GATE_NETLIST) \
	  $(ROOT)/dv/gate/tb_reset_x.sv --top tb --seed $(SEED)
