# Proofs of the update pipeline, and the same properties in simulation.
FORMAL_DIR := $(ROOT)/formal
FORMAL_OUT := $(BUILD)/formal
SBY ?= sby
FORMAL_JOBS ?= 2
FORMAL_SEEDS ?= $(SEED) 2 3

FORMAL_RTL := $(addprefix $(ROOT)/rtl/,kt_pkg.sv kt_ram_sp.sv kt_flow_scanner.sv \
  kt_flow_table.sv kt_update_pipe.sv)
FORMAL_SVA := $(FORMAL_DIR)/kt_pipe_formal_alu.sv $(FORMAL_DIR)/kt_pipe_formal.sv \
  $(FORMAL_DIR)/kt_pipe_sva.sv $(FORMAL_DIR)/tb_pipe_sva.sv

.PHONY: formal test-formal-sva test-formal-sva-vl
UNIT_TESTS += test-formal-sva test-formal-sva-vl

# Every task of the job file: the proof and the reachability checks. sby
# exits non-zero on a failed, undecided or broken task.
formal:
	mkdir -p $(FORMAL_OUT)
	cd $(FORMAL_DIR) && $(SBY) -f -j $(FORMAL_JOBS) --prefix $(FORMAL_OUT)/kt_pipe kt_pipe.sby

test-formal-sva:
	mkdir -p $(FORMAL_OUT)/sim
	cd $(FORMAL_OUT)/sim && for seed in $(FORMAL_SEEDS); do \
	  $(SIM) -I$(ROOT)/rtl $(FORMAL_RTL) $(FORMAL_SVA) --top tb_pipe_sva --seed $$seed \
	    || exit 1; \
	done

$(FORMAL_OUT)/sim-vl/Vtb_pipe_sva: $(FORMAL_RTL) $(FORMAL_SVA)
	mkdir -p $(dir $@)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -I$(ROOT)/rtl \
	  $(FORMAL_RTL) $(FORMAL_SVA) --top-module tb_pipe_sva -Mdir $(dir $@) -j 4 \
	  > $(dir $@)build.log 2>&1 || (tail -40 $(dir $@)build.log; false)

test-formal-sva-vl: $(FORMAL_OUT)/sim-vl/Vtb_pipe_sva
	for seed in $(FORMAL_SEEDS); do $< +verilator+seed+$$seed || exit 1; done
