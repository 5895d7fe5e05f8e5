# Line and branch coverage of the RTL. Included from the top Makefile.
#
# Every unit testbench and both builds of the top-level harness are built
# with Verilator line coverage, which also counts each side of every if,
# case item and conditional operator as a branch point. Each test runs once
# on its fixed seed, the counts are merged, and dv/coverage/report.py checks
# the points of rtl/*.v against COVERAGE_TARGET percent. Points that cannot
# be reached are listed with a reason in COVERAGE_WAIVERS. A build or test
# that fails, or a result that is missing, fails the check.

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
# optimization level, so the unit tests, which run for seconds, are compiled
# without it and the harness, whose tests run longer, at -O1 for its
# per-cycle code only. The compile jobs share the jobs of the calling make.
COVERAGE_UNIT_OPT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
COVERAGE_HARNESS_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

COVERAGE_INCLUDES := $(wildcard rtl/include/*.vh)
COVERAGE_HOOK := dv/coverage/write_hook.sv dv/coverage/write_hook.cpp

# The harness fragment gives the top-level test names and build options.
# Include it here unless the top Makefile already has, and keep its tests out
# of the top Makefile's test list.
ifeq ($(HARNESS_BUILDS),)
COVERAGE_SAVED_TOP_TESTS := $(TOP_TESTS)
COVERAGE_SAVED_TOP_TEST_DEPS := $(TOP_TEST_DEPS)
-include dv/harness/harness.mk
TOP_TESTS := $(COVERAGE_SAVED_TOP_TESTS)
TOP_TEST_DEPS := $(COVERAGE_SAVED_TOP_TEST_DEPS)
endif

# Unit testbenches

COVERAGE_UNIT_RESULTS := $(UNIT_TESTS:%=$(COVERAGE_DIR)/unit/%.result)
# Keep the binaries between runs
.SECONDARY: $(UNIT_TESTS:%=$(COVERAGE_DIR)/unit/%/Vtb)

$(COVERAGE_DIR)/unit/%/Vtb: dv/tests/unit/%.sv dv/tests/unit/%.f $(RTL_FILES) $(ASSERT_FILES) \
    $(COVERAGE_INCLUDES) dv/coverage.mk
	@mkdir -p $(@D)
	@$(VERILATOR) --main --exe --timing $(COVERAGE_VFLAGS) -Irtl/include --top-module tb \
	  -f dv/tests/unit/$*.f dv/tests/unit/$*.sv --Mdir $(@D) > $(@D)/build.log 2>&1 \
	  || { echo "FAIL $*: coverage build failed (log: $(@D)/build.log)"; exit 1; }
	@$(MAKE) --no-print-directory -C $(@D) -f Vtb.mk $(COVERAGE_UNIT_OPT) >> $(@D)/build.log 2>&1 \
	  || { echo "FAIL $*: coverage build failed (log: $(@D)/build.log)"; exit 1; }

$(COVERAGE_DIR)/unit/%.result: $(COVERAGE_DIR)/unit/%/Vtb
	@log=$(@D)/$*.log; \
	timeout $(COVERAGE_TIMEOUT) $< +verilator+seed+$(TEST_SEED) +verilator+coverage+file+$(@D)/$*.dat > $$log 2>&1; \
	status=$$?; \
	$(call JUDGE,$*,$$status,$$log,$@)

# Top-level harness, one binary per build. The hook writes the counts from
# the model's final blocks, as the harness main does not.

COVERAGE_HARNESS_RESULTS :=

define COVERAGE_HARNESS_RULES
$(COVERAGE_DIR)/harness/$(1)/harness: $(MODEL_SOURCES) $(MODEL_HEADERS) $(HARNESS_SOURCES) $(HARNESS_HEADERS) \
    $(HARNESS_FILELIST) $(HARNESS_RTL) $(COVERAGE_INCLUDES) $(HARNESS_ASSERTS) $(COVERAGE_HOOK) \
    dv/harness/harness.mk dv/coverage.mk
	@mkdir -p $$(@D)
	@$(VERILATOR) --cc --exe $(COVERAGE_VFLAGS) --x-initial unique \
	  --top-module $(HARNESS_TOP) -f $(HARNESS_FILELIST) $(HARNESS_ASSERTS) dv/coverage/write_hook.sv \
	  $(HARNESS_PARAMS_$(1)) $(HARNESS_VFLAGS) --Mdir $$(@D)/obj -o $$(abspath $$@) \
	  -CFLAGS "-std=c++17 $(HARNESS_DEFS_$(1)) -I$(abspath dv/harness) -I$(abspath dv/model)" \
	  $(abspath $(MODEL_SOURCES) $(HARNESS_SOURCES) dv/coverage/write_hook.cpp) > $$(@D)/build.log 2>&1 \
	  || { echo "FAIL $(1) harness: coverage build failed (log: $$(@D)/build.log)"; exit 1; }
	@$(MAKE) --no-print-directory -C $$(@D)/obj -f V$(HARNESS_TOP).mk $(COVERAGE_HARNESS_OPT) >> $$(@D)/build.log 2>&1 \
	  || { echo "FAIL $(1) harness: coverage build failed (log: $$(@D)/build.log)"; exit 1; }

$(COVERAGE_DIR)/harness/$(1)/%.result: $(COVERAGE_DIR)/harness/$(1)/harness
	@log=$$(@D)/$$*.log; \
	command='$$(subst $(HARNESS_OUT)/$(1)/harness,$$<,$$(TOP_TEST_CMD_$$*_$(1)))'; \
	if [ -n "$$$$command" ]; then \
	  timeout $(COVERAGE_TIMEOUT) $$$$command +verilator+coverage+file+$$(@D)/$$*.dat > $$$$log 2>&1; \
	  status=$$$$?; \
	else \
	  echo "FAIL $$*_$(1): no harness command" > $$$$log; \
	  status=1; \
	fi; \
	$$(call JUDGE,$$*_$(1),$$$$status,$$$$log,$$@)

COVERAGE_HARNESS_RESULTS += $(HARNESS_TESTS_$(1):%=$(COVERAGE_DIR)/harness/$(1)/%.result)
endef
$(foreach build,$(HARNESS_BUILDS),$(eval $(call COVERAGE_HARNESS_RULES,$(build))))

# Harness runs first, as they are the longest
COVERAGE_RESULTS := $(COVERAGE_HARNESS_RESULTS) $(COVERAGE_UNIT_RESULTS)

.PHONY: coverage coverage-runs

coverage-runs: $(COVERAGE_RESULTS)

coverage:
	@mkdir -p $(COVERAGE_DIR)
	@date +%s > $(COVERAGE_DIR)/start
	@rm -rf $(COVERAGE_DIR)/annotate $(COVERAGE_DIR)/*.dat $(COVERAGE_DIR)/missed.txt
	@find $(COVERAGE_DIR) \( -name '*.dat' -o -name '*.result' -o \( -name '*.log' ! -name build.log \) \) -delete
	@$(MAKE) --no-print-directory -k -j$(JOBS) coverage-runs || true
	@$(PYTHON) $(COVERAGE_REPORT) --target $(COVERAGE_TARGET) --waivers $(COVERAGE_WAIVERS) \
	  --merge-tool $(VERILATOR_COVERAGE) --out $(COVERAGE_DIR) \
	  $(if $(COVERAGE_HARNESS_RESULTS),,--missing "harness tests") $(if $(COVERAGE_UNIT_RESULTS),,--missing "unit tests") \
	  $(COVERAGE_RESULTS); \
	status=$$?; \
	echo "coverage took $$(( $$(date +%s) - $$(cat $(COVERAGE_DIR)/start) )) s"; \
	exit $$status
