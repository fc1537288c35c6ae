# Line, branch and cover-point coverage of the RTL, measured by Verilator over
# the top-level tests of the classifier and the engine and the unit
# testbenches. Include after the unit fragments.

COV_DIR := $(ROOT)/dv/coverage
COV_BUILD := $(BUILD)/coverage
COV_WORK := $(COV_BUILD)/work
COV_DATA := $(COV_BUILD)/data
COV_UNITS ?= parser parser-acl pipe alu entropy tree regs apb pol pol-join pol-regs pol-rate pol-pipe \
  acl-pipe acl-key acl-key-keep acl-regs
COV_JOBS ?= 6
COV_MIN ?= 90
COV_POL_BINDS := $(sort $(wildcard $(COV_DIR)/kt_cover_pol_*.sv))
COV_BINDS := $(filter-out $(COV_POL_BINDS),$(sort $(wildcard $(COV_DIR)/*.sv)))
COV_POL_WRITER := $(COV_DIR)/kt_cover_write.cc
COV_WAIVERS := $(ROOT)/dv/coverage_waivers.txt
COV_RUNS := $(addprefix coverage-run-,top $(COV_UNITS))
COV_MAKEFILE := $(abspath $(firstword $(MAKEFILE_LIST)))
VERILATOR_COVERAGE ?= verilator_coverage

# The ordinary Verilator targets, rebuilt in their own folder with counters
# added and the cover modules bound into kt_top and into the engine. The
# traffic traces and their Python are those of the main build.
COV_MAKE = $(MAKE) --no-print-directory -f $(COV_MAKEFILE) BUILD=$(COV_WORK) \
  VERILATOR="$(VERILATOR) --coverage-line --coverage-user" TOP_VL_FLAGS="$(COV_BINDS)" \
  POL_VL_FLAGS="$(COV_POL_BINDS) $(COV_POL_WRITER)" \
  TOP_PCAPS=$(TOP_PCAPS) TOP_PYTHON=$(TOP_PYTHON)

$(TOP_VL_BIN): $(COV_BINDS)
$(POL_VL_BIN): $(COV_POL_BINDS) $(COV_POL_WRITER)

.PHONY: coverage $(COV_RUNS)

# The keep-fault run uses the key bench's binary, so it waits for that build
# rather than verilating into the same folder at the same time
coverage-run-acl-key-keep: coverage-run-acl-key

# Each run has its own folder, because the unit benches write coverage.dat where they start
$(COV_RUNS): coverage-run-%:
	@echo "coverage: test-$*-vl"
	@mkdir -p $(COV_DATA)/$*
	@cd $(COV_DATA)/$* && $(COV_MAKE) test-$*-vl > run.log 2>&1 \
	  || (touch failed; grep -E "FAIL|ERROR|Error" run.log | head -20; echo "test-$*-vl failed, log $(COV_DATA)/$*/run.log")

coverage: top-pcaps
	rm -rf $(COV_DATA) $(COV_WORK)/top/run-vl $(COV_BUILD)/annotated
	@$(MAKE) --no-print-directory -f $(COV_MAKEFILE) -j$(COV_JOBS) $(COV_RUNS)
	@cp $(COV_WORK)/top/run-vl/coverage_*.dat $(COV_DATA)/top/ 2>/dev/null || true
	@status=0; \
	for run in top $(COV_UNITS); do \
	  if [ -e $(COV_DATA)/$$run/failed ]; then echo "FAIL: test-$$run-vl failed"; status=1; fi; \
	done; \
	for unit in $(COV_UNITS); do \
	  if ! ls $(COV_DATA)/$$unit/*.dat > /dev/null 2>&1; then echo "FAIL: no coverage data from test-$$unit-vl"; status=1; fi; \
	done; \
	top_list=$$($(COV_WORK)/top/vl/tb_top --list) && [ -n "$$top_list" ] \
	  || { echo "FAIL: no test list from the top-level harness"; status=1; }; \
	for test in $$(echo "$$top_list" | cut -d' ' -f1); do \
	  if [ ! -s $(COV_DATA)/top/coverage_$$test.dat ]; then echo "FAIL: no coverage data from $$test"; status=1; fi; \
	done; \
	pol_list=$$($(COV_WORK)/pol/vl/tb_pol --list) && [ -n "$$pol_list" ] \
	  || { echo "FAIL: no test list from the engine harness"; status=1; }; \
	tests=$$(echo "$$pol_list" | awk '$$2 != "targets" && $$2 != "accuracy"' | wc -l); \
	files=$$(ls $(COV_DATA)/pol/coverage_pol_*.dat 2> /dev/null | wc -l); \
	if [ "$$files" -ne "$$tests" ]; then echo "FAIL: coverage data from $$files of $$tests engine tests"; status=1; fi; \
	$(VERILATOR_COVERAGE) --write $(COV_BUILD)/merged.dat $(COV_DATA)/*/*.dat || exit 1; \
	python3 $(COV_DIR)/coverage_report.py --data $(COV_BUILD)/merged.dat \
	  --normalized $(COV_BUILD)/normalized.dat --rtl $(ROOT)/rtl --covers $(COV_DIR) \
	  --waivers $(COV_WAIVERS) --min $(COV_MIN) --uncovered $(COV_BUILD)/uncovered.txt \
	  > $(COV_BUILD)/summary.txt || status=1; \
	cat $(COV_BUILD)/summary.txt; \
	$(VERILATOR_COVERAGE) --annotate $(COV_BUILD)/annotated --annotate-min 1 $(COV_BUILD)/normalized.dat \
	  > /dev/null || status=1; \
	$(VERILATOR_COVERAGE) --write-info $(COV_BUILD)/coverage.info $(COV_BUILD)/normalized.dat || status=1; \
	echo "annotated sources in $(COV_BUILD)/annotated, summary in $(COV_BUILD)/summary.txt"; \
	exit $$status
