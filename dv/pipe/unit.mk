# Update pipeline testbench at full size and at four sets by two ways.
PIPE_DIR := $(ROOT)/dv/pipe
PIPE_OUT := $(BUILD)/pipe
PIPE_SRCS := $(PIPE_DIR)/pipe.f $(wildcard $(PIPE_DIR)/*.sv $(PIPE_DIR)/*.cpp $(PIPE_DIR)/*.h) \
  $(ROOT)/dv/common/bench_args.h \
  $(ROOT)/rtl/kt_pkg.sv $(ROOT)/rtl/kt_ram_sp.sv $(ROOT)/rtl/kt_flow_scanner.sv \
  $(ROOT)/rtl/kt_flow_table.sv $(ROOT)/rtl/kt_update_pipe.sv
PIPE_OPTS := --cc --exe --build -j 4 --assert --x-assign unique --x-initial unique \
  -Wno-fatal --top-module kt_pipe_tb -F $(PIPE_DIR)/pipe.f \
  $(PIPE_DIR)/pipe_tb.cpp $(PIPE_DIR)/pipe_model.cpp -CFLAGS -O2 -CFLAGS -I$(PIPE_DIR)
PIPE_GEOM_full := -GSets=2048 -GWays=4 -CFLAGS -DPIPE_SETS=2048 -CFLAGS -DPIPE_WAYS=4
PIPE_GEOM_small := -GSets=4 -GWays=2 -CFLAGS -DPIPE_SETS=4 -CFLAGS -DPIPE_WAYS=2
PIPE_RUN_ARGS = +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED)

$(PIPE_OUT)/sim-%/Vkt_pipe_tb: $(PIPE_SRCS)
	mkdir -p $(dir $@)
	$(SIM_VERILATE) $(PIPE_OPTS) $(PIPE_GEOM_$*) --Mdir $(dir $@) > $(dir $@)build.log 2>&1 \
	  || (tail -40 $(dir $@)build.log; false)

$(PIPE_OUT)/vl-%/Vkt_pipe_tb: $(PIPE_SRCS)
	mkdir -p $(dir $@)
	$(VERILATOR) $(PIPE_OPTS) $(PIPE_GEOM_$*) --Mdir $(dir $@) > $(dir $@)build.log 2>&1 \
	  || (tail -40 $(dir $@)build.log; false)

.PHONY: test-pipe test-pipe-vl
UNIT_TESTS += test-pipe

test-pipe: $(PIPE_OUT)/sim-small/Vkt_pipe_tb $(PIPE_OUT)/sim-full/Vkt_pipe_tb
	$(PIPE_OUT)/sim-small/Vkt_pipe_tb $(PIPE_RUN_ARGS)
	$(PIPE_OUT)/sim-full/Vkt_pipe_tb $(PIPE_RUN_ARGS)

test-pipe-vl: $(PIPE_OUT)/vl-small/Vkt_pipe_tb $(PIPE_OUT)/vl-full/Vkt_pipe_tb
	$(PIPE_OUT)/vl-small/Vkt_pipe_tb $(PIPE_RUN_ARGS)
	$(PIPE_OUT)/vl-full/Vkt_pipe_tb $(PIPE_RUN_ARGS)
