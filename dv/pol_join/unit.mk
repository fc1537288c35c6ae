POL_JOIN_DIR := $(ROOT)/dv/pol_join
POL_JOIN_F := $(POL_JOIN_DIR)/pol_join.f

.PHONY: test-pol-join
UNIT_TESTS += test-pol-join

test-pol-join:
	mkdir -p $(BUILD)/pol_join
	cd $(BUILD)/pol_join && $(SIM) -F $(POL_JOIN_F) --top tb_pol_join --seed $(SEED) +seed=$(SEED)
