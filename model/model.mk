# MODEL CHECKING OF THE UPDATE PIPELINE

RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS ?= -std=c11 -O2 -mcx16
MODEL_SRC := $(ROOT)/model/kt_update_pipe.m
MODEL_OUT := $(BUILD)/model

# Configurations: constants replaced in the model source
MODEL_CONFIGS := rate stall
MODEL_SET_rate :=
MODEL_SET_stall := VRD_DEPTH=2 VRD_STALLS=1 EXP_STALLS=1

# Broken variants and the property each must violate
MODEL_FAULTS := free_at_wb export_from_ram run_restarts
MODEL_SET_free_at_wb := FAULT=FAULT_FREE_AT_WB
MODEL_SET_export_from_ram := FAULT=FAULT_EXPORT_FROM_RAM
MODEL_SET_run_restarts := FAULT=FAULT_RUN_RESTARTS
MODEL_EXPECT_free_at_wb := bypassed set view equals the serial set
MODEL_EXPECT_export_from_ram := export carries the victim's newest stats
MODEL_EXPECT_run_restarts := no more than FORCE_SCAN packets pass a walking flush

model_name = $(word 1,$(subst =, ,$(1)))
model_value = $(word 2,$(subst =, ,$(1)))
model_sed = -e '' $(foreach s,$(1),-e 's/^\(  $(call model_name,$(s)):\) [^;]*;/\1 $(call model_value,$(s));/')
model_grep = $(foreach s,$(1),grep -q '^  $(call model_name,$(s)): $(call model_value,$(s));' $(2) &&) true

.PHONY: model model-check-fault model-tool

model-tool:
	@command -v $(RUMUR) >/dev/null || { echo "model: $(RUMUR) not found (Debian package rumur)"; exit 1; }

# variant source, verifier source and verifier
define model_variant
$(MODEL_OUT)/$(1).m: $(MODEL_SRC) $(ROOT)/model/model.mk | model-tool
	@mkdir -p $(MODEL_OUT)
	sed $(call model_sed,$(2)) $$< > $$@
	@$(call model_grep,$(2),$$@) || { echo "model: a constant of $(1) was not replaced"; rm -f $$@; exit 1; }

$(MODEL_OUT)/$(1).c: $(MODEL_OUT)/$(1).m
	$(RUMUR) $(3) --output $$@ $$<

$(MODEL_OUT)/$(1): $(MODEL_OUT)/$(1).c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $$@ $$< -lpthread
endef

$(foreach c,$(MODEL_CONFIGS),$(eval $(call model_variant,$(c),$(MODEL_SET_$(c)),--quiet)))
$(foreach f,$(MODEL_FAULTS),$(eval $(call model_variant,fault_$(f),$(MODEL_SET_$(f)),--quiet --threads 1)))

# Each configuration must be explored to the end with no error.
model: $(addprefix $(MODEL_OUT)/,$(MODEL_CONFIGS))
	@cd $(MODEL_OUT) && for c in $(MODEL_CONFIGS); do \
	  start=$$(date +%s); \
	  ./$$c > $$c.log 2>&1; rc=$$?; \
	  end=$$(date +%s); \
	  states=$$(grep -E '^[[:space:]]+[0-9]+ states, ' $$c.log | sed 's/^[[:space:]]*//'); \
	  if [ $$rc -ne 0 ] || ! grep -q 'No error found' $$c.log; then \
	    echo "model $$c: FAIL after $$((end - start)) s, see $(MODEL_OUT)/$$c.log"; \
	    grep -m1 -E 'failed|error' $$c.log; exit 1; \
	  fi; \
	  echo "model $$c: pass, $$states wall $$((end - start)) s"; \
	done

# Each broken variant must fail on its own property.
model-check-fault: $(addprefix $(MODEL_OUT)/fault_,$(MODEL_FAULTS))
	@cd $(MODEL_OUT) && \
	$(foreach f,$(MODEL_FAULTS), \
	  ./fault_$(f) > fault_$(f).log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] || ! grep -q "Assertion failed: .*$(MODEL_EXPECT_$(f))" fault_$(f).log; then \
	    echo "model fault $(f): NOT CAUGHT, see $(MODEL_OUT)/fault_$(f).log"; exit 1; \
	  fi; \
	  echo "model fault $(f): caught, $(MODEL_EXPECT_$(f)), $$(grep -c '^Rule' fault_$(f).log) slots"; \
	  grep -E '^(Rule|Startstate)' fault_$(f).log | sed 's/^/    /'; \
	)

# MODEL CHECKING OF THE POLICER PIPELINE

POL_MODEL_SRC := $(ROOT)/model/kt_pol_pipe.m
POL_MODEL_THREADS ?= 3

# The first configuration has both sub-tables at two sets of two ways, the
# second two sets of one way, where the shared pair is reached at two sets.
# The others keep one set of one way in each to stay within a few minutes.
POL_MODEL_SMALL := SETS=1 WAYS=1 OTHERS=1 SCRUB_ANY=0
POL_MODEL_CONFIGS := pol_two pol_sets pol_mark pol_stall pol_pace pol_pace_drop
POL_MODEL_SET_pol_two :=
POL_MODEL_SET_pol_sets := WAYS=1
POL_MODEL_SET_pol_mark := $(POL_MODEL_SMALL)
POL_MODEL_SET_pol_stall := $(POL_MODEL_SMALL) POP_STALLS=1 OUT_DEPTH=2
POL_MODEL_SET_pol_pace := $(POL_MODEL_SMALL) PACER=1
POL_MODEL_SET_pol_pace_drop := $(POL_MODEL_SMALL) PACER=1 RED_DROP=1

POL_MODEL_FAULTS := no_tat_bypass no_tag_bypass scrub_ram no_pair_bypass both_sets sweep_sub0 idle_hit
POL_MODEL_SET_no_tat_bypass := FAULT=FAULT_NO_TAT_BYPASS
POL_MODEL_SET_no_tag_bypass := FAULT=FAULT_NO_TAG_BYPASS
POL_MODEL_SET_scrub_ram := FAULT=FAULT_SCRUB_RAM
POL_MODEL_SET_no_pair_bypass := FAULT=FAULT_NO_PAIR_BYPASS $(POL_MODEL_SMALL)
POL_MODEL_SET_both_sets := FAULT=FAULT_BOTH_SETS
POL_MODEL_SET_sweep_sub0 := FAULT=FAULT_SWEEP_SUB0
POL_MODEL_SET_idle_hit := FAULT=FAULT_IDLE_HIT WAYS=1
POL_MODEL_EXPECT_no_tat_bypass := equals serial application
POL_MODEL_EXPECT_no_tag_bypass := serial application|at most one busy way|two ways of one set
POL_MODEL_EXPECT_scrub_ram := equals serial application
POL_MODEL_EXPECT_no_pair_bypass := equals serial application
POL_MODEL_EXPECT_both_sets := serial application|at most one busy way|two ways of one set
POL_MODEL_EXPECT_sweep_sub0 := equals serial application
POL_MODEL_EXPECT_idle_hit := outcome equals serial application

define pol_model_variant
$(MODEL_OUT)/$(1).m: $(4) $(ROOT)/model/model.mk | model-tool
	@mkdir -p $(MODEL_OUT)
	sed $(call model_sed,$(2)) $$< > $$@
	@$(call model_grep,$(2),$$@) || { echo "model: a constant of $(1) was not replaced"; rm -f $$@; exit 1; }

$(MODEL_OUT)/$(1).c: $(MODEL_OUT)/$(1).m
	$(RUMUR) $(3) --output $$@ $$<

$(MODEL_OUT)/$(1): $(MODEL_OUT)/$(1).c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $$@ $$< -lpthread
endef

$(foreach c,$(POL_MODEL_CONFIGS),$(eval $(call pol_model_variant,$(c),$(POL_MODEL_SET_$(c)),--quiet --threads $(POL_MODEL_THREADS),$(POL_MODEL_SRC))))
$(foreach f,$(POL_MODEL_FAULTS),$(eval $(call pol_model_variant,fault_$(f),$(POL_MODEL_SET_$(f)),--quiet --threads 1,$(POL_MODEL_SRC))))

# Every configuration explored to the end with no error and every cover hit
model_run = cd $(MODEL_OUT) && for c in $(1); do \
	  start=$$(date +%s); \
	  ./$$c > $$c.log 2>&1; rc=$$?; \
	  end=$$(date +%s); \
	  states=$$(grep -a -E '^[[:space:]]+[0-9]+ states, ' $$c.log | sed 's/^[[:space:]]*//'); \
	  if [ $$rc -ne 0 ] || ! grep -a -q 'No error found' $$c.log; then \
	    echo "model $$c: FAIL after $$((end - start)) s, see $(MODEL_OUT)/$$c.log"; \
	    grep -a -m1 -E 'failed|error|not hit' $$c.log; exit 1; \
	  fi; \
	  echo "model $$c: pass, $$states wall $$((end - start)) s"; \
	done

# Every broken variant fails on its own property
model_run_faults = cd $(MODEL_OUT) && \
	$(foreach f,$(1), \
	  ./fault_$(f) > fault_$(f).log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] || ! grep -a -q -E 'failed: .*($($(2)$(f)))|"[^"]*($($(2)$(f)))[^"]*" failed' fault_$(f).log; then \
	    echo "model fault $(f): NOT CAUGHT, see $(MODEL_OUT)/fault_$(f).log"; exit 1; \
	  fi; \
	  echo "model fault $(f): caught, $$(grep -a -m1 -o -E 'failed: .*|"[^"]*" failed' fault_$(f).log | sed 's/^failed: [^ ]*: //'), $$(grep -a -c '^Rule' fault_$(f).log) slots"; \
	)

.PHONY: model-pol model-pol-check-fault
model: model-pol
model-check-fault: model-pol-check-fault

model-pol: $(addprefix $(MODEL_OUT)/,$(POL_MODEL_CONFIGS))
	@$(call model_run,$(POL_MODEL_CONFIGS))

model-pol-check-fault: $(addprefix $(MODEL_OUT)/fault_,$(POL_MODEL_FAULTS))
	@$(call model_run_faults,$(POL_MODEL_FAULTS),POL_MODEL_EXPECT_)

# MODEL CHECKING OF THE ACL COMMIT PROTOCOL

ACL_MODEL_SRC := $(ROOT)/model/kt_acl_commit.m
ACL_MODEL_THREADS ?= $(POL_MODEL_THREADS)

# Each configuration leaves one of three things out to stay within a few
# minutes: rows whose words span slots, leaves that fill the quota, a MISS
# action that changes
ACL_MODEL_CONFIGS := acl_commit acl_split acl_miss
ACL_MODEL_SET_acl_commit := DEFAULTS=0 SPLIT_ROWS=0
ACL_MODEL_SET_acl_split := DEFAULTS=0 FULL_LEAVES=0
ACL_MODEL_SET_acl_miss := SPLIT_ROWS=0 FULL_LEAVES=0

ACL_MODEL_FAULTS := early_reuse commit_pending
ACL_MODEL_SET_early_reuse := FAULT=FAULT_EARLY_REUSE DEFAULTS=0 SPLIT_ROWS=0
ACL_MODEL_SET_commit_pending := FAULT=FAULT_COMMIT_PENDING DEFAULTS=0 SPLIT_ROWS=0
ACL_MODEL_EXPECT_early_reuse := own generation
ACL_MODEL_EXPECT_commit_pending := in memory before a lookup of the new generation

$(foreach c,$(ACL_MODEL_CONFIGS),$(eval $(call pol_model_variant,$(c),$(ACL_MODEL_SET_$(c)),--quiet --threads $(ACL_MODEL_THREADS),$(ACL_MODEL_SRC))))
$(foreach f,$(ACL_MODEL_FAULTS),$(eval $(call pol_model_variant,fault_$(f),$(ACL_MODEL_SET_$(f)),--quiet --threads 1,$(ACL_MODEL_SRC))))

.PHONY: model-acl model-acl-check-fault
model: model-acl
model-check-fault: model-acl-check-fault

model-acl: $(addprefix $(MODEL_OUT)/,$(ACL_MODEL_CONFIGS))
	@$(call model_run,$(ACL_MODEL_CONFIGS))

model-acl-check-fault: $(addprefix $(MODEL_OUT)/fault_,$(ACL_MODEL_FAULTS))
	@$(call model_run_faults,$(ACL_MODEL_FAULTS),ACL_MODEL_EXPECT_)
