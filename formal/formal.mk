# Proofs of the update pipeline, the policer pipe and the ACL lookup pipeline, and the same
# properties in simulation.
FORMAL_DIR := $(ROOT)/formal
FORMAL_OUT := $(BUILD)/formal
SBY ?= sby
FORMAL_JOBS ?= 2
FORMAL_SEEDS ?= $(SEED) 2 3

FORMAL_RTL := $(addprefix $(ROOT)/rtl/,kt_pkg.sv kt_ram_sp.sv kt_flow_scanner.sv \
  kt_flow_table.sv kt_update_pipe.sv)
FORMAL_SVA := $(FORMAL_DIR)/kt_pipe_formal_alu.sv $(FORMAL_DIR)/kt_pipe_formal.sv \
  $(FORMAL_DIR)/kt_pipe_sva.sv $(FORMAL_DIR)/tb_pipe_sva.sv
POL_FORMAL_RTL := $(addprefix $(ROOT)/rtl/,kt_pkg.sv kt_pol_pkg.sv kt_ram_sp.sv kt_pol_meter.sv \
  kt_pol_choose.sv \
  kt_pol_table.sv kt_pol_pipe.sv)
POL_FORMAL_SVA := $(FORMAL_DIR)/kt_pol_pipe_formal.sv $(FORMAL_DIR)/kt_pol_pipe_sva.sv \
  $(FORMAL_DIR)/tb_pol_pipe_sva.sv
SCRUB_FORMAL_RTL := $(addprefix $(ROOT)/rtl/,kt_pkg.sv kt_pol_pkg.sv)
SCRUB_FORMAL_SVA := $(FORMAL_DIR)/kt_pol_scrub_formal.sv $(FORMAL_DIR)/tb_pol_scrub.sv
ACL_FORMAL_RTL := $(addprefix $(ROOT)/rtl/,kt_pkg.sv kt_acl_pkg.sv kt_ram_sp.sv kt_fifo.sv \
  kt_acl_walk.sv kt_acl_match.sv kt_acl_out.sv)
ACL_FORMAL_SVA := $(FORMAL_DIR)/kt_acl_formal.sv $(FORMAL_DIR)/kt_acl_sva.sv \
  $(FORMAL_DIR)/tb_acl_sva.sv
ACL_FORMAL_CYCLES ?= 30000

.PHONY: formal formal-pipe formal-pol formal-scrub formal-acl test-formal-sva test-formal-sva-vl
UNIT_TESTS += test-formal-sva test-formal-sva-vl

# Every task of the job file: the proof and the reachability checks. sby
# exits non-zero on a failed, undecided or broken task.
formal: formal-pipe formal-pol formal-scrub

formal-pipe:
	mkdir -p $(FORMAL_OUT)
	cd $(FORMAL_DIR) && $(SBY) -f -j $(FORMAL_JOBS) --prefix $(FORMAL_OUT)/kt_pipe kt_pipe.sby

formal-pol:
	mkdir -p $(FORMAL_OUT)
	cd $(FORMAL_DIR) && $(SBY) -f -j $(FORMAL_JOBS) --prefix $(FORMAL_OUT)/kt_pol_pipe kt_pol_pipe.sby

formal-scrub:
	mkdir -p $(FORMAL_OUT)
	cd $(FORMAL_DIR) && $(SBY) -f -j $(FORMAL_JOBS) --prefix $(FORMAL_OUT)/kt_pol_scrub kt_pol_scrub.sby

# The ACL's proof does not close yet: the base case stops before the first
# verdict and induction finds no inductive window, so each task ends at its
# time-out and the target fails. It stays out of make formal until it closes.
formal-acl:
	mkdir -p $(FORMAL_OUT)
	cd $(FORMAL_DIR) && $(SBY) -f -j $(FORMAL_JOBS) --prefix $(FORMAL_OUT)/kt_acl kt_acl.sby

test-formal-sva:
	mkdir -p $(FORMAL_OUT)/sim
	cd $(FORMAL_OUT)/sim && for seed in $(FORMAL_SEEDS); do \
	  $(SIM) -I$(ROOT)/rtl $(FORMAL_RTL) $(FORMAL_SVA) --top tb_pipe_sva --seed $$seed \
	    || exit 1; \
	  $(SIM) -I$(ROOT)/rtl -I$(FORMAL_DIR) $(POL_FORMAL_RTL) $(POL_FORMAL_SVA) \
	    --top tb_pol_pipe_sva --seed $$seed || exit 1; \
	  $(SIM) -I$(ROOT)/rtl -I$(FORMAL_DIR) $(SCRUB_FORMAL_RTL) $(SCRUB_FORMAL_SVA) \
	    --top tb_pol_scrub --seed $$seed || exit 1; \
	  $(SIM) -I$(ROOT)/rtl $(ACL_FORMAL_RTL) $(ACL_FORMAL_SVA) --top tb_acl_sva --seed $$seed \
	    +cycles=$(ACL_FORMAL_CYCLES) || exit 1; \
	done

$(FORMAL_OUT)/sim-vl/Vtb_pipe_sva: $(FORMAL_RTL) $(FORMAL_SVA)
	mkdir -p $(dir $@)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -I$(ROOT)/rtl \
	  $(FORMAL_RTL) $(FORMAL_SVA) --top-module tb_pipe_sva -Mdir $(dir $@) -j 4 \
	  > $(dir $@)build.log 2>&1 || (tail -40 $(dir $@)build.log; false)

$(FORMAL_OUT)/sim-vl-pol/Vtb_pol_pipe_sva: $(POL_FORMAL_RTL) $(POL_FORMAL_SVA) $(FORMAL_DIR)/kt_pol_rules.svh
	mkdir -p $(dir $@)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -I$(ROOT)/rtl -I$(FORMAL_DIR) \
	  $(POL_FORMAL_RTL) $(POL_FORMAL_SVA) --top-module tb_pol_pipe_sva -Mdir $(dir $@) -j 4 \
	  > $(dir $@)build.log 2>&1 || (tail -40 $(dir $@)build.log; false)

$(FORMAL_OUT)/sim-vl-scrub/Vtb_pol_scrub: $(SCRUB_FORMAL_RTL) $(SCRUB_FORMAL_SVA) $(FORMAL_DIR)/kt_pol_rules.svh
	mkdir -p $(dir $@)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -I$(ROOT)/rtl -I$(FORMAL_DIR) \
	  $(SCRUB_FORMAL_RTL) $(SCRUB_FORMAL_SVA) --top-module tb_pol_scrub -Mdir $(dir $@) -j 4 \
	  > $(dir $@)build.log 2>&1 || (tail -40 $(dir $@)build.log; false)

$(FORMAL_OUT)/sim-vl-acl/Vtb_acl_sva: $(ACL_FORMAL_RTL) $(ACL_FORMAL_SVA)
	mkdir -p $(dir $@)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -I$(ROOT)/rtl \
	  $(ACL_FORMAL_RTL) $(ACL_FORMAL_SVA) --top-module tb_acl_sva -Mdir $(dir $@) -j 2 \
	  > $(dir $@)build.log 2>&1 || (tail -40 $(dir $@)build.log; false)

test-formal-sva-vl: $(FORMAL_OUT)/sim-vl/Vtb_pipe_sva $(FORMAL_OUT)/sim-vl-pol/Vtb_pol_pipe_sva \
  $(FORMAL_OUT)/sim-vl-scrub/Vtb_pol_scrub $(FORMAL_OUT)/sim-vl-acl/Vtb_acl_sva
	for seed in $(FORMAL_SEEDS); do \
	  $(FORMAL_OUT)/sim-vl/Vtb_pipe_sva +verilator+seed+$$seed || exit 1; \
	  $(FORMAL_OUT)/sim-vl-pol/Vtb_pol_pipe_sva +verilator+seed+$$seed || exit 1; \
	  $(FORMAL_OUT)/sim-vl-scrub/Vtb_pol_scrub +verilator+seed+$$seed || exit 1; \
	  $(FORMAL_OUT)/sim-vl-acl/Vtb_acl_sva +verilator+seed+$$seed +cycles=$(ACL_FORMAL_CYCLES) \
	    || exit 1; \
	done
