# Top-level harnesses around Verilated tops (alone: make -f dv/harness/harness.mk harness-test)
#
# A harness is a C++ testbench with its own top, RTL file list, model and
# tests. Its make fragment describes it in variables named after it and
# registers it, after this file is included:
#
#   HARNESSES += cmp
#   cmp_TOP := mlg_cmp_top
#   cmp_FILELIST := rtl/mlg_cmp.f
#   cmp_ASSERTS := $(wildcard dv/cmp/assert/*.sv)
#   cmp_SOURCES := $(wildcard dv/cmp/model/*.cpp dv/cmp/harness/*.cpp)
#   cmp_HEADERS := $(wildcard dv/cmp/model/*.h dv/cmp/harness/*.h)
#   cmp_INCLUDES := dv/cmp/model dv/cmp/harness
#   cmp_BUILDS := cmp
#   cmp_PARAMS_cmp := -GNUM_CHANNELS=4
#   cmp_DEFS_cmp := -DCMP_CHANNELS=4
#   cmp_TESTS_cmp := round_trip stored_tile
#   cmp_FIRST := round_trip_cmp
#   $(eval $(call HARNESS_REGISTER,cmp))
#
# Optional are <name>_VFLAGS (more Verilator options) and <name>_FIRST, the
# longest tests, which start first. Build names must differ between
# harnesses. Every test T of build B then runs as the top-level test T_B,
# judged like any other (exit 0 and the line "PASS T_B"), once, on an
# instrumented build whose counts make coverage merges. So make test and make
# coverage share one run of each test. The binary's main must take +test=T,
# +seed=N and the +verilator+ options, print "PASS T_B" or "FAIL T_B: reason",
# and call final() on the model before deleting it, which writes the counts.
# An uninstrumented build of each, for debugging and for harness-test, is
# made by make harness-build.

HARNESS_OUT ?= build/harness
MODEL_OUT ?= build/model
HARNESS_SEED ?= 1
# Verilator itself: the simulator's compatible build runs this suite about
# fifteen times slower, past the per-test time limit
HARNESS_VERILATE ?= verilator
HARNESS_CXX ?= g++
PYTHON ?= python3
JOBS ?= $(shell nproc)
BUILD_DIR ?= build
TEST_DIR ?= $(BUILD_DIR)/test
TEST_TIMEOUT ?= 1200
COVERAGE_DIR ?= $(BUILD_DIR)/coverage
COVERAGE_TIMEOUT ?= 900

# The core inside its test wrapper
HARNESSES += mlg
mlg_TOP := mlg_top
mlg_FILELIST := rtl/mlg.f
mlg_ASSERTS := $(filter-out dv/assert/mlg_cmp_%.sv dv/assert/mlg_rtr_%.sv dv/assert/mlg_ram_2p_chk.sv,$(sort $(wildcard dv/assert/*.sv)))
# Makes the SRAM models and TMR copies reachable from the fault injection
mlg_VFLAGS := --vpi dv/verilator_public.vlt
mlg_BUILDS := default small
mlg_PARAMS_default := -GNUM_CHANNELS=4 -GBANK_DEPTH=4096
mlg_DEFS_default := -DHARNESS_CHANNELS=4 -DHARNESS_BANK_DEPTH=4096
mlg_PARAMS_small := -GNUM_CHANNELS=1 -GBANK_DEPTH=1024
mlg_DEFS_small := -DHARNESS_CHANNELS=1 -DHARNESS_BANK_DEPTH=1024

HARNESS_TESTS := reset_values apb_first_cycle registers learn_watch four_channels bands_k frame_sizes malformed \
  dead_pixels watchdog watchdog_fire_pixel watchdog_short_limit backpressure token_bucket token_exact trigger \
  axi_window axi_stress axi_insert_race upload_learned upload_after_insert \
  reset_midtraffic reset_mid_packet init_random init_garbage ecc_flips scrub_repair upsets tmr_upset disable_reenable aging \
  throughput random_mix scrub_pass_time wrapper_registers wrapper_extest wrapper_clamp wrapper_intest \
  wrapper_safe wrapper_safe_apb wrapper_resets wrapper_reset_pulse wrapper_random_start
# Limits and corner cases; some need four channels, the sequence wrap runs on the faster small build
HARNESS_TESTS_LIMITS := rmw_upset swap_points telemetry_holdoff learn_tmr_upset
HARNESS_TESTS_AGING := aging_abort
HARNESS_TESTS_REGISTERS := slot_table apb_reset_hold clear_refused slot_table_change encoder_parity encoder_tmr_upset \
  lock_timing
# Encoder weights, weight commands and weight memory upsets
HARNESS_TESTS_ENCODER := encoder_weights encoder_offset weight_commands weight_upsets
mlg_TESTS_default := $(HARNESS_TESTS) isolation $(HARNESS_TESTS_LIMITS) $(HARNESS_TESTS_AGING) $(HARNESS_TESTS_REGISTERS) $(HARNESS_TESTS_ENCODER) isolation_rate isolation_differential \
  handover aging_full_rate frames_in_flight upset_rate
mlg_TESTS_small := $(HARNESS_TESTS) $(HARNESS_TESTS_LIMITS) $(HARNESS_TESTS_AGING) $(HARNESS_TESTS_REGISTERS) $(HARNESS_TESTS_ENCODER) sequence_wrap
mlg_FIRST := upset_rate_default scrub_pass_time_default sequence_wrap_small

MODEL_SOURCES := dv/model/tile_features.cpp dv/model/filter_memory.cpp dv/model/model.cpp dv/model/telemetry.cpp \
  dv/model/wrapper_model.cpp
MODEL_HEADERS := $(wildcard dv/model/*.h)
mlg_SOURCES := $(MODEL_SOURCES) $(wildcard dv/harness/*.cpp)
mlg_HEADERS := $(MODEL_HEADERS) $(wildcard dv/harness/*.h)
mlg_INCLUDES := dv/harness dv/model

# Instrumented builds
#
# Line coverage with branch points, see dv/coverage.mk. The compile jobs share
# the jobs of the calling make. The per-cycle code is compiled at -O1 and the
# rest, mostly the construction of the coverage points, without optimization:
# at -O2 the compile took twice the time for a run time less than a tenth
# shorter.
HARNESS_COVERAGE_VFLAGS := --coverage-line --assert -Wno-fatal --x-initial unique
HARNESS_COVERAGE_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
HARNESS_COVERAGE_HOOK := dv/coverage/write_hook.sv dv/coverage/write_hook.cpp
HARNESS_INSTRUMENTED = $(COVERAGE_DIR)/harness/$(1)/harness
# The shorter of the two limits, as each run serves both checks
HARNESS_RUN_TIMEOUT = $$(( $(TEST_TIMEOUT) < $(COVERAGE_TIMEOUT) ? $(TEST_TIMEOUT) : $(COVERAGE_TIMEOUT) ))

# Filled by the registrations: every test name, the results of every run, the
# results to start first, the binaries and the build names
HARNESS_TOP_TESTS :=
HARNESS_RESULTS :=
HARNESS_FIRST_RESULTS :=
HARNESS_INSTRUMENTED_BINARIES :=
HARNESS_BINARIES :=
HARNESS_BUILD_NAMES :=

# $(call HARNESS_BUILD_RULES,harness,build)
define HARNESS_BUILD_RULES
$(1)_DEPS_$(2) := $$($(1)_SOURCES) $$($(1)_HEADERS) $$($(1)_FILELIST) $$($(1)_ASSERTS) $$(wildcard rtl/include/*.vh) \
  $$(filter %.v %.sv,$$(shell cat $$($(1)_FILELIST) 2> /dev/null)) dv/harness/harness.mk
$(1)_CFLAGS_$(2) := -std=c++17 $$($(1)_DEFS_$(2)) $$(foreach folder,$$($(1)_INCLUDES),-I$$(abspath $$(folder)))

$(HARNESS_OUT)/$(2)/harness: $$($(1)_DEPS_$(2))
	@mkdir -p $$(@D)
	@echo "building the $(2) harness, log in $$(@D)/build.log"
	@$$(HARNESS_VERILATE) --cc --exe --build -j $$(JOBS) -O2 --assert -Wno-fatal --x-initial unique \
	  --top-module $$($(1)_TOP) -f $$($(1)_FILELIST) $$($(1)_ASSERTS) $$($(1)_PARAMS_$(2)) $$($(1)_VFLAGS) \
	  --Mdir $$(@D)/obj -o $$(abspath $$@) -CFLAGS "-O2 $$($(1)_CFLAGS_$(2))" \
	  $$(abspath $$($(1)_SOURCES)) > $$(@D)/build.log 2>&1 \
	  || { tail -40 $$(@D)/build.log; exit 1; }

# The hook writes the counts from the model's final blocks
$(call HARNESS_INSTRUMENTED,$(2)): $$($(1)_DEPS_$(2)) $$(HARNESS_COVERAGE_HOOK)
	@mkdir -p $$(@D)
	@echo 'bind $$($(1)_TOP) mlg_coverage_write_hook u_coverage_write_hook ();' > $$(@D)/hook_bind.sv
	@$$(HARNESS_VERILATE) --cc --exe $$(HARNESS_COVERAGE_VFLAGS) --top-module $$($(1)_TOP) \
	  -f $$($(1)_FILELIST) $$($(1)_ASSERTS) dv/coverage/write_hook.sv $$(@D)/hook_bind.sv \
	  $$($(1)_PARAMS_$(2)) $$($(1)_VFLAGS) --Mdir $$(@D)/obj -o $$(abspath $$@) -CFLAGS "$$($(1)_CFLAGS_$(2))" \
	  $$(abspath $$($(1)_SOURCES) dv/coverage/write_hook.cpp) > $$(@D)/build.log 2>&1 \
	  || { echo "FAIL $(2) harness: instrumented build failed (log: $$(@D)/build.log)"; exit 1; }
	+@$$(MAKE) --no-print-directory -C $$(@D)/obj -f V$$($(1)_TOP).mk $$(HARNESS_COVERAGE_OPT) >> $$(@D)/build.log 2>&1 \
	  || { echo "FAIL $(2) harness: instrumented build failed (log: $$(@D)/build.log)"; exit 1; }

$(2)_RESULTS := $$($(1)_TESTS_$(2):%=$$(TEST_DIR)/top/%_$(2).result)

$$($(2)_RESULTS): $$(TEST_DIR)/top/%_$(2).result: $(call HARNESS_INSTRUMENTED,$(2)) FORCE
	@mkdir -p $$(@D)
	@rm -f $$(@:.result=.dat)
	@log=$$(@:.result=.log); \
	timeout $$(HARNESS_RUN_TIMEOUT) $$< +test=$$* +seed=$$(HARNESS_SEED) +verilator+seed+$$(HARNESS_SEED) \
	  +verilator+rand+reset+2 +verilator+coverage+file+$$(@:.result=.dat) > $$$$log 2>&1; \
	status=$$$$?; \
	$$(call JUDGE,$$*_$(2),$$$$status,$$$$log,$$@)

$$(foreach t,$$($(1)_TESTS_$(2)),$$(eval TOP_TEST_CMD_$$(t)_$(2) := $(HARNESS_OUT)/$(2)/harness +test=$$(t) \
  +seed=$$(HARNESS_SEED) +verilator+seed+$$(HARNESS_SEED) +verilator+rand+reset+2))
HARNESS_TOP_TESTS += $$($(1)_TESTS_$(2):%=%_$(2))
HARNESS_RESULTS += $$($(2)_RESULTS)
HARNESS_INSTRUMENTED_BINARIES += $(call HARNESS_INSTRUMENTED,$(2))
HARNESS_BINARIES += $(HARNESS_OUT)/$(2)/harness
HARNESS_BUILD_NAMES += $(2)
endef

# $(call HARNESS_REGISTER,harness)
define HARNESS_REGISTER
$$(foreach build,$$($(1)_BUILDS),$$(eval $$(call HARNESS_BUILD_RULES,$(1),$$(build))))
HARNESS_FIRST_RESULTS += $$($(1)_FIRST:%=$$(TEST_DIR)/top/%.result)
endef

$(eval $(call HARNESS_REGISTER,mlg))

.PHONY: model-selftest harness-build harness-test harness-run-one

# Reference model on its own
$(MODEL_OUT)/model_selftest: $(MODEL_SOURCES) $(MODEL_HEADERS) dv/model/model_selftest.cpp
	@mkdir -p $(@D)
	$(HARNESS_CXX) -std=c++17 -O2 -Wall -Wextra -o $@ $(MODEL_SOURCES) dv/model/model_selftest.cpp

model-selftest: $(MODEL_OUT)/model_selftest
	$(MODEL_OUT)/model_selftest --dump | $(PYTHON) dv/model/crosscheck.py
	$(MODEL_OUT)/model_selftest

harness-build: $(HARNESS_BINARIES)

# Hook into the top Makefile's test runner. The model's self-test runs as a
# command; the harness tests have rules of their own above.
TOP_TESTS += model_selftest $(HARNESS_TOP_TESTS)
TOP_TEST_DEPS += $(MODEL_OUT)/model_selftest
TOP_TEST_CMD_model_selftest := sh -c '$(MODEL_OUT)/model_selftest --dump | $(PYTHON) dv/model/crosscheck.py \
  && $(MODEL_OUT)/model_selftest'

# Standalone run of every test on the uninstrumented builds, with a closing count
harness-test: $(HARNESS_BINARIES) $(MODEL_OUT)/model_selftest
	@mkdir -p $(HARNESS_OUT)/logs
	@printf '%s\n' model_selftest $(HARNESS_TOP_TESTS) | xargs -P $(JOBS) -I{} sh -c \
	  'make -s -f $(firstword $(MAKEFILE_LIST)) harness-run-one HARNESS_ONE={} > /dev/null 2>&1; \
	   tail -n 1 $(HARNESS_OUT)/logs/{}.log'
	@grep -h '^throughput:' $(HARNESS_OUT)/logs/*.log || true
	@pass=$$(for t in model_selftest $(HARNESS_TOP_TESTS); do tail -n 1 $(HARNESS_OUT)/logs/$$t.log; done | grep -c '^PASS '); \
	  total=$(words model_selftest $(HARNESS_TOP_TESTS)); echo "$$pass passed, $$((total - pass)) failed"; test $$pass -eq $$total

harness-run-one:
	@$(TOP_TEST_CMD_$(HARNESS_ONE)) > $(HARNESS_OUT)/logs/$(HARNESS_ONE).log 2>&1 || true
