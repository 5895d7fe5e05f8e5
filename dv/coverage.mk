# Line and branch coverage of the RTL. Included from the top Makefile.
#
# Every unit testbench and every build of the top-level harnesses are built
# with Verilator line coverage, which also counts each side of every if,
# case item and conditional operator as a branch point. Each test runs once
# on its fixed seed, the counts are merged, and dv/coverage/report.py checks
# the points of rtl/*.v against COVERAGE_TARGET percent. Points that cannot
# be reached are listed with a reason in COVERAGE_WAIVERS. A build or test
# that fails, or a result that is missing, fails the check. The harness tests
# run once for make test and make coverage together (see
# dv/harness/harness.mk), so their counts sit beside their test results.

COVERAGE_DIR := $(BUILD_DIR)/coverage
COVERAGE_TARGET ?= 90
COVERAGE_WAIVERS := dv/coverage_waivers
# Instrumented builds run several times slower than the test builds, so the
# coverage runs have a time limit of their own
COVERAGE_TIMEOUT ?= 900
COVERAGE_REPORT := dv/coverage/report.py
VERILATOR_COVERAGE ?= verilator_coverage
PYTHON ?= python3

COVERAGE_VFLAGS := --coverage-line --assert -Wno-fatal
# The generated code is large, and the compiler's time grows fast with the
# optimization level, so the unit tests, which mostly run for seconds, are
# compiled without it. Those that run for minutes are compiled at -O1, which
# took tb_encoder's run from about 350 s to 110 s for 80 s more compile. The
# compile jobs share the jobs of the calling make.
COVERAGE_UNIT_OPT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
COVERAGE_LONG_UNIT_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
COVERAGE_INCLUDES := $(wildcard rtl/include/*.vh)

# The harness fragment gives the top-level test runs. Include it here unless
# the top Makefile already has, and keep its tests out of the top Makefile's
# test list.
ifeq ($(HARNESSES),)
COVERAGE_SAVED_TOP_TESTS := $(TOP_TESTS)
COVERAGE_SAVED_TOP_TEST_DEPS := $(TOP_TEST_DEPS)
-include dv/harness/harness.mk
TOP_TESTS := $(COVERAGE_SAVED_TOP_TESTS)
TOP_TEST_DEPS := $(COVERAGE_SAVED_TOP_TEST_DEPS)
endif

# Unit testbenches

COVERAGE_UNIT_RESULTS := $(UNIT_TESTS:%=$(COVERAGE_DIR)/unit/%.result)
# Unit tests that run for minutes under coverage, started first
COVERAGE_UNIT_LONG := tb_encoder
COVERAGE_FIRST_RESULTS := $(COVERAGE_UNIT_LONG:%=$(COVERAGE_DIR)/unit/%.result)
# Keep the binaries between runs
.SECONDARY: $(UNIT_TESTS:%=$(COVERAGE_DIR)/unit/%/Vtb)

$(COVERAGE_DIR)/unit/%/Vtb: dv/tests/unit/%.sv dv/tests/unit/%.f $(RTL_FILES) $(ASSERT_FILES) \
    $(COVERAGE_INCLUDES) dv/coverage.mk
	@mkdir -p $(@D)
	@$(VERILATOR) --main --exe --timing $(COVERAGE_VFLAGS) -Irtl/include --top-module tb \
	  -f dv/tests/unit/$*.f dv/tests/unit/$*.sv --Mdir $(@D) > $(@D)/build.log 2>&1 \
	  || { echo "FAIL $*: coverage build failed (log: $(@D)/build.log)"; exit 1; }
	+@$(MAKE) --no-print-directory -C $(@D) -f Vtb.mk \
	  $(if $(filter $*,$(COVERAGE_UNIT_LONG)),$(COVERAGE_LONG_UNIT_OPT),$(COVERAGE_UNIT_OPT)) >> $(@D)/build.log 2>&1 \
	  || { echo "FAIL $*: coverage build failed (log: $(@D)/build.log)"; exit 1; }

$(COVERAGE_DIR)/unit/%.result: $(COVERAGE_DIR)/unit/%/Vtb
	@log=$(@D)/$*.log; \
	timeout $(COVERAGE_TIMEOUT) $< +verilator+seed+$(TEST_SEED) +verilator+coverage+file+$(@D)/$*.dat > $$log 2>&1; \
	status=$$?; \
	$(call JUDGE,$*,$$status,$$log,$@)

# Harness runs first, as they are the longest
COVERAGE_RESULTS := $(HARNESS_RESULTS) $(COVERAGE_UNIT_RESULTS)

.PHONY: coverage coverage-runs coverage-report

coverage-runs: $(COVERAGE_RESULTS)

# Old counts and results go before the runs, so that a run that fails to
# start leaves nothing behind that the report could take.
COVERAGE_CLEAR = rm -rf $(COVERAGE_DIR)/annotate $(COVERAGE_DIR)/*.dat $(COVERAGE_DIR)/missed.txt; \
	mkdir -p $(COVERAGE_DIR); date +%s > $(COVERAGE_DIR)/start; \
	find $(COVERAGE_DIR) \( -name '*.dat' -o -name '*.result' -o \( -name '*.log' ! -name build.log \) \) -delete; \
	rm -f $(HARNESS_RESULTS) $(HARNESS_RESULTS:.result=.log) $(HARNESS_RESULTS:.result=.dat)

COVERAGE_REPORT_CMD = $(PYTHON) $(COVERAGE_REPORT) --target $(COVERAGE_TARGET) --waivers $(COVERAGE_WAIVERS) \
	--merge-tool $(VERILATOR_COVERAGE) --known $(KNOWN_FAILURES) --out $(COVERAGE_DIR) \
	$(if $(HARNESS_RESULTS),,--missing "harness tests") $(if $(COVERAGE_UNIT_RESULTS),,--missing "unit tests") \
	$(COVERAGE_RESULTS); \
	status=$$?; \
	echo "coverage took $$(( $$(date +%s) - $$(cat $(COVERAGE_DIR)/start) )) s"; \
	exit $$status

coverage-report:
	@$(COVERAGE_REPORT_CMD)

# The router alone: its harness tests on both builds and its unit tests,
# checked on the router's own files. Shared units such as the TMR register
# are left to the full run, which also reaches them from the other blocks.
COVERAGE_RTR_RESULTS := $(rtr_RESULTS) $(rtr_small_RESULTS) $(filter $(COVERAGE_DIR)/unit/tb_rtr_%,$(COVERAGE_UNIT_RESULTS))
COVERAGE_RTR_DIR := $(COVERAGE_DIR)/rtr

.PHONY: coverage-rtr

coverage-rtr:
	@rm -rf $(COVERAGE_RTR_DIR)
	@rm -f $(COVERAGE_RTR_RESULTS) $(COVERAGE_RTR_RESULTS:.result=.dat) $(COVERAGE_RTR_RESULTS:.result=.log)
	+@$(MAKE) --no-print-directory -k -j$(JOBS) $(COVERAGE_RTR_RESULTS) || true
	@$(PYTHON) $(COVERAGE_REPORT) --target $(COVERAGE_TARGET) --waivers $(COVERAGE_WAIVERS) \
	  --merge-tool $(VERILATOR_COVERAGE) --known $(KNOWN_FAILURES) --out $(COVERAGE_RTR_DIR) --files 'rtl/mlg_rtr_*.v' \
	  $(if $(rtr_RESULTS),,--missing "router harness tests") $(COVERAGE_RTR_RESULTS)
