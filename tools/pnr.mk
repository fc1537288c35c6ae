# PLACE AND ROUTE UNIT BY UNIT (make pnr)
# kt_top, the policer engine and the ACL are each past 40,000 cells, so every
# unit under each top is synthesized, laid out, checked and proved equal to
# its RTL on its own, all from the one layout config and SDC in syn/. The
# reset synchronizer, the same module in all three tops, is laid out once.
# Runs outside CI.
GATESYN ?= gatesyn
LAYPNR ?= $(shell command -v laypnr)
EQCHECK ?= eqcheck
ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
PNR_DIR = $(BUILD)/pnr
PNR_TOP_UNITS = kt_rst_sync kt_rx_parser kt_meta_fifo kt_entropy kt_update_pipe kt_feature_alu \
  kt_tree kt_verdict kt_export kt_regs
PNR_ENGINE_UNITS = kt_pol_join kt_pol_rate kt_pol_pipe kt_pol_table kt_pol_out kt_pol_regs
PNR_ACL_UNITS = kt_acl_key kt_acl_walk kt_acl_match kt_acl_out kt_acl_regs
PNR_UNITS ?= $(PNR_TOP_UNITS) $(PNR_ENGINE_UNITS) $(PNR_ACL_UNITS)
# Each unit is synthesized from the file list of its own top
pnr_design = $(if $(filter $(1),$(PNR_ENGINE_UNITS)),kt_pol_top,$(if $(filter $(1),$(PNR_ACL_UNITS)),kt_acl_top,kt_top))
PNR_JOBS ?= 4
PNR_CORES ?= $(shell echo $$(( $$(nproc) / $(PNR_JOBS) > 1 ? $$(nproc) / $(PNR_JOBS) : 1 )))
PNR_EQ_WALL ?= 3600

# The equivalence check reads the slow-corner cells that synthesis mapped to
PNR_LIB_DIR = $(ASAP7_DIR)/lib/NLDM
PNR_LIBS = $(PNR_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(PNR_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(PNR_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(PNR_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(PNR_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(PNR_LIB_DIR)/fakeram7_2048x39.lib

# The flow gets a clean environment, so options of this make do not leak in.
# With -o the flow takes the unit netlist as given and redoes no stage.
PNR_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
  $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk \
  OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES)
pnr_comma := ,
pnr_space := $() $()
pnr_flow = $(PNR_FLOW) KT_TOP=$(1) KT_SYNTH_DIR=$(PNR_DIR)/$(1)/synth WORK_HOME=$(PNR_DIR)/$(1)/flow
pnr_results = $(PNR_DIR)/$(1)/flow/results/asap7/$(1)/base
# A script on the routed unit, with the flow's stages left as they are
pnr_script = cd $(PNR_DIR)/$(1)/flow && $(call pnr_flow,$(1)) \
  -o $(call pnr_results,$(1))/1_2_yosys.v -o $(call pnr_results,$(1))/1_2_yosys.sdc \
  run RUN_SCRIPT=$(2) > $(3) 2>&1

.PHONY: pnr pnr-units
pnr:
	@test -d "$(ASAP7_DIR)/lib" || { echo "ASAP7 platform not found at '$(ASAP7_DIR)'"; exit 1; }
	@test -x "$(LAYPNR)" || { echo "the router was not found"; exit 1; }
	rm -rf $(PNR_DIR)
	mkdir -p $(PNR_DIR)
	-$(MAKE) -f $(ROOT)/tools/pnr.mk -k -j$(PNR_JOBS) ROOT=$(ROOT) BUILD=$(BUILD) pnr-units
	python3 $(ROOT)/tools/pnr_summary.py $(PNR_DIR) --write $(PNR_DIR)/summary.txt \
	  --top $(filter $(PNR_TOP_UNITS),$(PNR_UNITS)) --top-all $(PNR_TOP_UNITS) \
	  --engine $(filter $(PNR_ENGINE_UNITS),$(PNR_UNITS)) --engine-all $(PNR_ENGINE_UNITS) \
	  --acl $(filter $(PNR_ACL_UNITS),$(PNR_UNITS)) --acl-all $(PNR_ACL_UNITS)

pnr-units: $(PNR_UNITS:%=$(PNR_DIR)/%/unit.done)

# One unit: synthesis, layout, checks on the routed design, equivalence.
# A PNR_UNITS of fewer units is for trials: the summary fails any unit of a
# block that the run left out.
# An x in the reference is free, so the routed netlist must agree with the RTL
# whatever value it stands for.
$(PNR_DIR)/%/unit.done:
	rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*/synth $(PNR_DIR)/$*/flow $(PNR_DIR)/$*/eq/in
	cd $(PNR_DIR)/$*/synth && $(GATESYN) $(ROOT)/tools/synth.tcl flat $(ROOT) . $(ASAP7_DIR) \
	  $(PNR_CORES) $* $(call pnr_design,$*) > synth.log 2>&1
	cd $(PNR_DIR)/$*/flow && $(call pnr_flow,$*) > flow.log 2>&1
	$(call pnr_script,$*,$(ROOT)/syn/pnr_check.tcl,check.log)
	$(call pnr_script,$*,$(ROOT)/tools/pnr_wiring.tcl,wiring.log)
	cp $(PNR_DIR)/$*/synth/reference.v $(PNR_DIR)/$*/synth/reference.v.boxes $(PNR_DIR)/$*/eq/in/
	cp -r $(PNR_DIR)/$*/synth/stages $(PNR_DIR)/$*/eq/in/stages
	cp $(call pnr_results,$*)/6_final_logic.v $(PNR_DIR)/$*/eq/in/routed.v
	cd $(PNR_DIR)/$*/eq && { \
	  echo "input_paths:"; \
	  echo "  - ['in/reference.v', 'in/reference.v.boxes']"; \
	  echo "  - ['in/routed.v', 'in/reference.v.boxes']"; \
	  echo "verilog_design1_top: '$*'"; \
	  echo "verilog_design2_top: '$*'"; \
	  echo "liberty_files: [$(subst $(pnr_space),$(pnr_comma) ,$(strip $(foreach lib,$(PNR_LIBS),'$(lib)')))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk_i']"; \
	  echo "hints: ['in/stages']"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'detail.log'"; \
	  echo "budget_wall_s: $(PNR_EQ_WALL)"; \
	} > job.yaml
	cd $(PNR_DIR)/$*/eq && $(EQCHECK) --config job.yaml > eqcheck.log 2>&1; \
	  echo $$? > exit_code; test "$$(cat exit_code)" = 0
	touch $@
