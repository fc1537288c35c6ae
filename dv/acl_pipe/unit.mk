# ACL lookup pipeline (walk, match, verdict queue) against a reference walk.
ACL_PIPE_DIR := $(ROOT)/dv/acl_pipe
ACL_PIPE_RTL := $(ROOT)/rtl/kt_pkg.sv $(ROOT)/rtl/kt_acl_pkg.sv $(ROOT)/rtl/kt_ram_sp.sv \
  $(ROOT)/rtl/kt_fifo.sv $(ROOT)/rtl/kt_acl_walk.sv $(ROOT)/rtl/kt_acl_match.sv \
  $(ROOT)/rtl/kt_acl_out.sv
ACL_PIPE_TB := $(ACL_PIPE_DIR)/tb_acl_pipe.sv
ACL_PIPE_PROGRAMS ?= 12
ACL_PIPE_SEEDS ?= 1 2 3

.PHONY: test-acl-pipe test-acl-pipe-vl
UNIT_TESTS += test-acl-pipe test-acl-pipe-vl

test-acl-pipe:
	mkdir -p $(BUILD)/acl_pipe
	@cd $(BUILD)/acl_pipe && for seed in $(ACL_PIPE_SEEDS); do \
	  $(SIM) -I$(ROOT)/rtl $(ACL_PIPE_RTL) $(ACL_PIPE_TB) --top tb --seed $$seed +seed=$$seed \
	    +programs=$(ACL_PIPE_PROGRAMS) || exit 1; \
	done

$(BUILD)/acl_pipe-vl/Vtb: $(ACL_PIPE_RTL) $(ACL_PIPE_TB)
	mkdir -p $(BUILD)/acl_pipe-vl
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -I$(ROOT)/rtl \
	  $(ACL_PIPE_RTL) $(ACL_PIPE_TB) --top-module tb -Mdir $(BUILD)/acl_pipe-vl -j 2 \
	  > $(BUILD)/acl_pipe-vl.log 2>&1 || (tail -40 $(BUILD)/acl_pipe-vl.log; false)

# Each run writes coverage.dat where it starts, so the coverage build keeps
# the last seed's counts
test-acl-pipe-vl: $(BUILD)/acl_pipe-vl/Vtb
	@for seed in $(ACL_PIPE_SEEDS); do \
	  $< +verilator+seed+$$seed +seed=$$seed +programs=$(ACL_PIPE_PROGRAMS) || exit 1; \
	done
