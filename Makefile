# Kithairon-MAP build and test entry points.
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD ?= $(ROOT)/build
SEED ?= 1
export KT_ROOT := $(ROOT)

include $(ROOT)/tools/tools.mk
include $(ROOT)/tools/synth.mk
include $(ROOT)/tools/pnr.mk

TOP_F := $(ROOT)/rtl/kt_top.f
POL_TOP_F := $(ROOT)/rtl/kt_pol_top.f
ACL_TOP_F := $(ROOT)/rtl/kt_acl_top.f
VLT_WAIVERS := $(ROOT)/lint/verilator.vlt

.PHONY: all lint lint-compile format format-check test elab model mutants ci coverage formal
all: lint test elab

# ---------------------------------------------------------------------------
# LINT: every shipped block in both builds (RAM on flops for simulation, RAM
# on macros)
# ---------------------------------------------------------------------------
lint: format-check lint-pol lint-acl lint-parser-acl
	$(VERILATOR) --lint-only -Wall $(VLT_WAIVERS) -f $(TOP_F) --top-module kt_top
	$(VERILATOR) --lint-only -Wall $(VLT_WAIVERS) -DKT_MACROS \
	  $(ROOT)/syn/fakeram7_2048x39_bb.v -f $(TOP_F) --top-module kt_top
	$(SLANG) -q --top kt_top -f $(TOP_F)
	$(SLANG) -q --top kt_top -DKT_MACROS $(ROOT)/syn/fakeram7_2048x39_bb.v -f $(TOP_F)

# The policer and pacing engine, kt_pol_top, in the same two builds
.PHONY: lint-pol
lint-pol:
	$(VERILATOR) --lint-only -Wall $(VLT_WAIVERS) -f $(POL_TOP_F) --top-module kt_pol_top
	$(VERILATOR) --lint-only -Wall $(VLT_WAIVERS) -DKT_MACROS \
	  $(ROOT)/syn/fakeram7_2048x39_bb.v -f $(POL_TOP_F) --top-module kt_pol_top
	$(SLANG) -q --top kt_pol_top -f $(POL_TOP_F)
	$(SLANG) -q --top kt_pol_top -DKT_MACROS $(ROOT)/syn/fakeram7_2048x39_bb.v -f $(POL_TOP_F)

# The prefix and range ACL, kt_acl_top, in the same two builds
.PHONY: lint-acl
lint-acl:
	$(VERILATOR) --lint-only -Wall $(VLT_WAIVERS) -f $(ACL_TOP_F) --top-module kt_acl_top
	$(VERILATOR) --lint-only -Wall $(VLT_WAIVERS) -DKT_MACROS \
	  $(ROOT)/syn/fakeram7_2048x39_bb.v -f $(ACL_TOP_F) --top-module kt_acl_top
	$(SLANG) -q --top kt_acl_top -f $(ACL_TOP_F)
	$(SLANG) -q --top kt_acl_top -DKT_MACROS $(ROOT)/syn/fakeram7_2048x39_bb.v -f $(ACL_TOP_F)

# The parser's full-key build, which the ACL instantiates
.PHONY: lint-parser-acl
lint-parser-acl:
	$(VERILATOR) --lint-only -Wall $(VLT_WAIVERS) -f $(TOP_F) --top-module kt_rx_parser -GFullKey=1
	$(SLANG) -q --top kt_rx_parser -GFullKey=1 -f $(TOP_F)

# Verible formatting of the hand-written RTL (the entropy table is generated)
VERIBLE_FORMAT ?= verible-verilog-format
FORMAT_FLAGS := --indentation_spaces=2 --port_declarations_indentation=indent \
  --named_port_indentation=indent --formal_parameters_indentation=indent --column_limit=100
FORMAT_FILES := $(filter-out %/kt_entropy_table.sv,$(wildcard $(ROOT)/rtl/*.sv))
format:
	$(VERIBLE_FORMAT) --inplace $(FORMAT_FLAGS) $(FORMAT_FILES)

# The formatter exits 0 on a file it cannot parse and reports only on stderr,
# so any message fails the check as well.
format-check:
	@for file in $(FORMAT_FILES); do \
	  errors=$$($(VERIBLE_FORMAT) --verify $(FORMAT_FLAGS) $$file 2>&1 > /dev/null) \
	    || { echo "not formatted: $$file"; exit 1; }; \
	  test -z "$$errors" || { echo "$$errors"; echo "not parsed: $$file"; exit 1; }; \
	done

# Compile check only, for mutants
lint-compile:
	$(VERILATOR) --lint-only -Wno-fatal -Wno-lint -Wno-style -f $(TOP_F) --top-module kt_top
	$(VERILATOR) --lint-only -Wno-fatal -Wno-lint -Wno-style -f $(POL_TOP_F) --top-module kt_pol_top
	$(VERILATOR) --lint-only -Wno-fatal -Wno-lint -Wno-style -f $(ACL_TOP_F) --top-module kt_acl_top

# ---------------------------------------------------------------------------
# ELAB: the design as synthesis reads it
# ---------------------------------------------------------------------------
elab: elab-pol elab-acl elab-parser-acl
	$(ELAB_CMD) --top kt_top -f $(TOP_F)

.PHONY: elab-pol elab-acl elab-parser-acl
elab-pol:
	$(ELAB_CMD) --top kt_pol_top -f $(POL_TOP_F)

elab-acl:
	$(ELAB_CMD) --top kt_acl_top -f $(ACL_TOP_F)

elab-parser-acl:
	$(ELAB_CMD) --top kt_rx_parser -G FullKey=1 -f $(TOP_F)

# ---------------------------------------------------------------------------
# TESTS: each dv/<unit>/unit.mk appends its phony target to UNIT_TESTS
# ---------------------------------------------------------------------------
UNIT_TESTS :=
KNOWN_ISSUE_TESTS :=
include $(wildcard $(ROOT)/dv/*/unit.mk)
include $(ROOT)/formal/formal.mk
include $(ROOT)/dv/coverage.mk
-include $(ROOT)/model/model.mk
include $(ROOT)/tools/gate.mk

# Known issues run after the unit tests and report a failure without failing the build
test: $(UNIT_TESTS)
	@for target in $(KNOWN_ISSUE_TESTS); do \
	  $(MAKE) --no-print-directory $$target || echo "known issue: $$target failed"; \
	done

# ---------------------------------------------------------------------------
# MUTANTS: deliberate one-line faults, each run on a copy against its test
# ---------------------------------------------------------------------------
MUTANT_TESTS ?=
mutants: top-pcaps
	python3 $(ROOT)/dv/mutants/mutants.py run --build $(BUILD)/mutants \
	  --make-var TOP_PCAPS=$(TOP_PCAPS) --make-var TOP_PYTHON=$(TOP_PYTHON) \
	  $(if $(MUTANT_TESTS),--tests $(MUTANT_TESTS))

# ---------------------------------------------------------------------------
# CI
# ---------------------------------------------------------------------------
ci:
	$(MAKE) lint
	$(MAKE) test
	$(MAKE) elab
	$(MAKE) coverage
	$(MAKE) formal
	$(MAKE) mutants
