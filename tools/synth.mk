# SYNTHESIS AND TIMING (make synth)
# Two builds of kt_top and two of the policer engine at the ASAP7 slow corner:
# the flat netlist with its timing, and one that keeps each unit as a module,
# for the area of each unit. The ACL gets the flat build only. The engine's
# and the ACL's reports go to folders of their own. gatesyn leaves the reset
# net to layout and times no removal, so each flat netlist then goes through
# laypnr up to the clock tree, where recovery and removal of the buffered
# reset net are timed at both corners.
GATESYN ?= gatesyn
LAYPNR ?= $(shell command -v laypnr)
ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
SYNTH_DIR = $(BUILD)/synth
SYNTH_POL_DIR = $(SYNTH_DIR)/kt_pol_top
SYNTH_ACL_DIR = $(SYNTH_DIR)/kt_acl_top
SYNTH_THREADS ?= $(shell nproc)
RESET_DIR = $(SYNTH_DIR)/reset
RESET_TOPS = kt_top kt_pol_top kt_acl_top
RESET_CORES ?= $(shell echo $$(( $$(nproc) / 3 > 1 ? $$(nproc) / 3 : 1 )))
reset_netlist_dir = $(if $(filter kt_top,$(1)),$(SYNTH_DIR),$(SYNTH_DIR)/$(1))
reset_flow = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
  $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk OPENROAD_EXE=$(LAYPNR) \
  NUM_CORES=$(RESET_CORES) KT_TOP=$(1) KT_SYNTH_DIR=$(call reset_netlist_dir,$(1)) \
  WORK_HOME=$(RESET_DIR)/$(1)
reset_results = $(RESET_DIR)/$(1)/results/asap7/$(1)/base

.PHONY: synth synth-reset
synth:
	@test -d "$(ASAP7_DIR)/lib" || { echo "ASAP7 platform not found at '$(ASAP7_DIR)'"; exit 1; }
	@test -x "$(LAYPNR)" || { echo "the router was not found"; exit 1; }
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
	-$(MAKE) --no-print-directory -k -j3 synth-reset
	python3 $(ROOT)/tools/synth_summary.py $(SYNTH_DIR) --engine $(SYNTH_POL_DIR) \
	  --acl $(SYNTH_ACL_DIR) --reset $(RESET_DIR) --write $(SYNTH_DIR)/summary.txt

# RESET RELEASE OF ONE BLOCK
# A failed flow leaves no report, which the summary then fails on.
synth-reset: $(RESET_TOPS:%=$(RESET_DIR)/%/reset.done)

$(RESET_DIR)/%/reset.done:
	rm -rf $(RESET_DIR)/$* && mkdir -p $(RESET_DIR)/$*
	cd $(RESET_DIR)/$* && $(call reset_flow,$*) cts > flow.log 2>&1
	cd $(RESET_DIR)/$* && $(call reset_flow,$*) \
	  -o $(call reset_results,$*)/1_2_yosys.v -o $(call reset_results,$*)/1_2_yosys.sdc \
	  run RUN_SCRIPT=$(ROOT)/syn/reset_check.tcl > check.log 2>&1
	touch $@
