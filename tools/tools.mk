# Tool commands. Every name of the team's proprietary tools stays in this folder.

# Simulator for tests (four-state, SystemVerilog testbenches with DPI-C)
SIM ?= poppy sim
# The same simulator building a C++ harness with Verilator's options
SIM_VERILATE ?= poppy verilate
# Open tools
VERILATOR ?= verilator
SLANG ?= slang

# Elaboration check: the whole design read as for synthesis, refusing latches,
# combinational loops, undriven and multiply driven nets. The flow-table
# macro is read from its port view.
ELAB_CMD = gatesyn lint --rules chip --no-latches --portable -DKT_MACROS \
  --ours $(ROOT)/syn/fakeram7_2048x39_bb.v --empty-blackboxes
