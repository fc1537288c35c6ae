# SYNTHESIS AND TIMING (make synth)
# Two builds of kt_top and two of the policer engine at the ASAP7 slow corner:
# the flat netlist with its timing, and one that keeps each unit as a module,
# for the area of each unit. The ACL gets the flat build only. The engine's
# and the ACL's reports go to folders of their own.
GATESYN ?= gatesyn
ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
SYNTH_DIR = $(BUILD)/synth
SYNTH_POL_DIR = $(SYNTH_DIR)/kt_pol_top
SYNTH_ACL_DIR = $(SYNTH_DIR)/kt_acl_top
SYNTH_THREADS ?= $(shell nproc)

.PHONY: synth
synth:
	@test -d "$(ASAP7_DIR)/lib" || { echo "ASAP7 platform not found at '$(ASAP7_DIR)'"; exit 1; }
	rm -rf $(SYNTH_DIR)
	mkdir -p $(SYNTH_DIR)/units $(SYNTH_POL_DIR)/units $(SYNTH_ACL_DIR)
	$(GATESYN) $(ROOT)/tools/synth.tcl flat $(ROOT) $(SYNTH_DIR) $(ASAP7_DIR) $(SYNTH_THREADS) \
	  > $(SYNTH_DIR)/synth.log 2>&1
	$(GATESYN) $(ROOT)/tools/synth.tcl units $(ROOT) $(SYNTH_DIR)/units $(ASAP7_DIR) $(SYNTH_THREADS) \
	  > $(SYNTH_DIR)/units/synth.log 2>&1
	$(GATESYN) $(ROOT)/tools/synth.tcl flat $(ROOT) $(SYNTH_POL_DIR) $(ASAP7_DIR) $(SYNTH_THREADS) \
	  kt_pol_top kt_pol_top > $(SYNTH_POL_DIR)/synth.log 2>&1
	$(GATESYN) $(ROOT)/tools/synth.tcl units $(ROOT) $(SYNTH_POL_DIR)/units $(ASAP7_DIR) \
	  $(SYNTH_THREADS) kt_pol_top kt_pol_top > $(SYNTH_POL_DIR)/units/synth.log 2>&1
	$(GATESYN) $(ROOT)/tools/synth.tcl flat $(ROOT) $(SYNTH_ACL_DIR) $(ASAP7_DIR) $(SYNTH_THREADS) \
	  kt_acl_top kt_acl_top > $(SYNTH_ACL_DIR)/synth.log 2>&1
	python3 $(ROOT)/tools/synth_summary.py $(SYNTH_DIR) --engine $(SYNTH_POL_DIR) \
	  --acl $(SYNTH_ACL_DIR) --write $(SYNTH_DIR)/summary.txt
