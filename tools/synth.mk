# SYNTHESIS AND TIMING (make synth)
# Two builds at the ASAP7 slow corner: the flat netlist with its timing, and
# one that keeps each unit as a module, for the area of each unit.
GATESYN ?= gatesyn
ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
SYNTH_DIR = $(BUILD)/synth
SYNTH_THREADS ?= $(shell nproc)

.PHONY: synth
synth:
	@test -d "$(ASAP7_DIR)/lib" || { echo "ASAP7 platform not found at '$(ASAP7_DIR)'"; exit 1; }
	rm -rf $(SYNTH_DIR)
	mkdir -p $(SYNTH_DIR)/units
	$(GATESYN) $(ROOT)/tools/synth.tcl flat $(ROOT) $(SYNTH_DIR) $(ASAP7_DIR) $(SYNTH_THREADS) \
	  > $(SYNTH_DIR)/synth.log 2>&1
	$(GATESYN) $(ROOT)/tools/synth.tcl units $(ROOT) $(SYNTH_DIR)/units $(ASAP7_DIR) $(SYNTH_THREADS) \
	  > $(SYNTH_DIR)/units/synth.log 2>&1
	python3 $(ROOT)/tools/synth_summary.py $(SYNTH_DIR) --write $(SYNTH_DIR)/summary.txt
