# Policer pipeline and table testbench against a serial reference model.
POL_PIPE_DIR := $(ROOT)/dv/pol_pipe
POL_PIPE_OUT := $(BUILD)/pol_pipe
POL_PIPE_SRCS := $(wildcard $(POL_PIPE_DIR)/*.sv $(POL_PIPE_DIR)/*.cpp) $(ROOT)/dv/common/bench_args.h \
  $(ROOT)/rtl/kt_pkg.sv $(ROOT)/rtl/kt_pol_pkg.sv $(ROOT)/rtl/kt_ram_sp.sv \
  $(ROOT)/rtl/kt_pol_table.sv $(ROOT)/rtl/kt_pol_meter.sv $(ROOT)/rtl/kt_pol_choose.sv \
  $(ROOT)/rtl/kt_pol_pipe.sv
POL_PIPE_OPTS := --cc --exe --build -j 3 --assert --x-assign unique --x-initial unique \
  -Wno-fatal --top-module kt_pol_pipe_tb +incdir+$(ROOT)/rtl \
  $(filter %.sv,$(POL_PIPE_SRCS)) $(POL_PIPE_DIR)/pol_pipe_tb.cpp -CFLAGS -O2
POL_PIPE_SEEDS ?= 1 2 3

$(POL_PIPE_OUT)/sim/Vkt_pol_pipe_tb: $(POL_PIPE_SRCS)
	mkdir -p $(dir $@)
	$(SIM_VERILATE) $(POL_PIPE_OPTS) --Mdir $(dir $@) > $(dir $@)build.log 2>&1 \
	  || (tail -40 $(dir $@)build.log; false)

.PHONY: test-pol-pipe test-pol-pipe-vl
UNIT_TESTS += test-pol-pipe

test-pol-pipe: $(POL_PIPE_OUT)/sim/Vkt_pol_pipe_tb
	@for seed in $(POL_PIPE_SEEDS); do \
	  $(POL_PIPE_OUT)/sim/Vkt_pol_pipe_tb +seed=$$seed +verilator+rand+reset+2 \
	    +verilator+seed+$$seed || exit 1; \
	done

# The same bench built with Verilator, for coverage. Verilator needs the
# packages read first.
POL_PIPE_VL_SV := $(filter %_pkg.sv,$(POL_PIPE_SRCS)) \
  $(filter-out %_pkg.sv,$(filter %.sv,$(POL_PIPE_SRCS)))
POL_PIPE_VL_OPTS := $(filter-out %.sv,$(POL_PIPE_OPTS)) $(POL_PIPE_VL_SV)

$(POL_PIPE_OUT)/vl/Vkt_pol_pipe_tb: $(POL_PIPE_SRCS)
	mkdir -p $(dir $@)
	$(VERILATOR) $(POL_PIPE_VL_OPTS) --Mdir $(dir $@) > $(dir $@)build.log 2>&1 \
	  || (tail -40 $(dir $@)build.log; false)

test-pol-pipe-vl: $(POL_PIPE_OUT)/vl/Vkt_pol_pipe_tb
	@for seed in $(POL_PIPE_SEEDS); do \
	  $(POL_PIPE_OUT)/vl/Vkt_pol_pipe_tb +seed=$$seed +verilator+rand+reset+2 \
	    +verilator+seed+$$seed || exit 1; \
	done
