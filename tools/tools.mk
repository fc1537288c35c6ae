# Tool commands. Every name of the team's proprietary tools stays in this folder.

# Simulator for tests (four-state, SystemVerilog testbenches with DPI-C)
SIM ?= poppy sim
# The same simulator building a C++ harness with Verilator's options
SIM_VERILATE ?= poppy verilate
# Open tools
VERILATOR ?= verilator
SLANG ?= slang
