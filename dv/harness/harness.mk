# Top-level tests on the Verilated core in its wrapper (alone: make -f dv/harness/harness.mk harness-test)

HARNESS_OUT ?= build/harness
MODEL_OUT ?= build/model
HARNESS_FILELIST ?= rtl/mlg.f
HARNESS_ASSERTS ?= $(sort $(wildcard dv/assert/*.sv))
# Extra options for the Verilator build, such as a configuration file that
# makes the SRAM models reachable from sram_access.cpp
HARNESS_VFLAGS ?= --vpi dv/verilator_public.vlt
HARNESS_SEED ?= 1
# Verilator itself: the simulator's compatible build runs this suite about
# fifteen times slower, past the per-test time limit
HARNESS_VERILATE ?= verilator
HARNESS_CXX ?= g++
# Compile jobs of one harness build, 0 for every core
HARNESS_BUILD_JOBS ?= $(or $(JOBS),0)
PYTHON ?= python3

# The core inside its test wrapper
HARNESS_TOP ?= mlg_top
HARNESS_BUILDS := default small
HARNESS_PARAMS_default := -GNUM_CHANNELS=4 -GBANK_DEPTH=4096
HARNESS_DEFS_default := -DHARNESS_CHANNELS=4 -DHARNESS_BANK_DEPTH=4096
HARNESS_PARAMS_small := -GNUM_CHANNELS=1 -GBANK_DEPTH=1024
HARNESS_DEFS_small := -DHARNESS_CHANNELS=1 -DHARNESS_BANK_DEPTH=1024

HARNESS_TESTS := reset_values apb_first_cycle registers learn_watch four_channels bands_k frame_sizes malformed \
  dead_pixels watchdog backpressure token_bucket token_exact trigger axi_window axi_stress axi_insert_race \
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
HARNESS_TESTS_default := $(HARNESS_TESTS) isolation $(HARNESS_TESTS_LIMITS) $(HARNESS_TESTS_AGING) $(HARNESS_TESTS_REGISTERS) $(HARNESS_TESTS_ENCODER) isolation_rate isolation_differential \
  handover aging_full_rate frames_in_flight
HARNESS_TESTS_small := $(HARNESS_TESTS) $(HARNESS_TESTS_LIMITS) $(HARNESS_TESTS_AGING) $(HARNESS_TESTS_REGISTERS) $(HARNESS_TESTS_ENCODER) sequence_wrap

MODEL_SOURCES := dv/model/tile_features.cpp dv/model/filter_memory.cpp dv/model/model.cpp dv/model/telemetry.cpp \
  dv/model/wrapper_model.cpp
MODEL_HEADERS := $(wildcard dv/model/*.h)
HARNESS_SOURCES := $(wildcard dv/harness/*.cpp)
HARNESS_HEADERS := $(wildcard dv/harness/*.h)
HARNESS_RTL := $(filter %.v %.sv,$(shell cat $(HARNESS_FILELIST) 2> /dev/null))
HARNESS_BINARIES := $(HARNESS_BUILDS:%=$(HARNESS_OUT)/%/harness)

.PHONY: model-selftest harness-build harness-test

# Reference model on its own
$(MODEL_OUT)/model_selftest: $(MODEL_SOURCES) $(MODEL_HEADERS) dv/model/model_selftest.cpp
	@mkdir -p $(@D)
	$(HARNESS_CXX) -std=c++17 -O2 -Wall -Wextra -o $@ $(MODEL_SOURCES) dv/model/model_selftest.cpp

model-selftest: $(MODEL_OUT)/model_selftest
	$(MODEL_OUT)/model_selftest --dump | $(PYTHON) dv/model/crosscheck.py
	$(MODEL_OUT)/model_selftest

# One harness binary per build
define HARNESS_BUILD_RULES
$(HARNESS_OUT)/$(1)/harness: $(MODEL_SOURCES) $(MODEL_HEADERS) $(HARNESS_SOURCES) $(HARNESS_HEADERS) \
    $(HARNESS_FILELIST) $(HARNESS_RTL) $(wildcard rtl/include/*.vh) $(HARNESS_ASSERTS)
	@mkdir -p $(HARNESS_OUT)/$(1)
	@echo "building the $(1) harness, log in $(HARNESS_OUT)/$(1)/build.log"
	@$(HARNESS_VERILATE) --cc --exe --build -j $(HARNESS_BUILD_JOBS) -O2 --assert -Wno-fatal --x-initial unique \
	  --top-module $(HARNESS_TOP) -f $(HARNESS_FILELIST) $(HARNESS_ASSERTS) $(HARNESS_PARAMS_$(1)) $(HARNESS_VFLAGS) \
	  --Mdir $(HARNESS_OUT)/$(1)/obj -o $(abspath $(HARNESS_OUT)/$(1)/harness) \
	  -CFLAGS "-std=c++17 -O2 $(HARNESS_DEFS_$(1)) -I$(abspath dv/harness) -I$(abspath dv/model)" \
	  $(abspath $(MODEL_SOURCES) $(HARNESS_SOURCES)) > $(HARNESS_OUT)/$(1)/build.log 2>&1 \
	  || { tail -40 $(HARNESS_OUT)/$(1)/build.log; exit 1; }

$(foreach t,$(HARNESS_TESTS_$(1)),$(eval TOP_TEST_CMD_$(t)_$(1) := $(HARNESS_OUT)/$(1)/harness +test=$(t) \
  +seed=$(HARNESS_SEED) +verilator+seed+$(HARNESS_SEED) +verilator+rand+reset+2))
endef
$(foreach b,$(HARNESS_BUILDS),$(eval $(call HARNESS_BUILD_RULES,$(b))))

harness-build: $(HARNESS_BINARIES)

# Hook into the top Makefile's test runner
HARNESS_TOP_TESTS := model_selftest $(foreach b,$(HARNESS_BUILDS),$(HARNESS_TESTS_$(b):%=%_$(b)))
TOP_TESTS += $(HARNESS_TOP_TESTS)
TOP_TEST_DEPS += $(HARNESS_BINARIES) $(MODEL_OUT)/model_selftest
TOP_TEST_CMD_model_selftest := sh -c '$(MODEL_OUT)/model_selftest --dump | $(PYTHON) dv/model/crosscheck.py \
  && $(MODEL_OUT)/model_selftest'

# Standalone run of every test with a closing count
harness-test: $(HARNESS_BINARIES) $(MODEL_OUT)/model_selftest
	@mkdir -p $(HARNESS_OUT)/logs
	@printf '%s\n' $(HARNESS_TOP_TESTS) | xargs -P $(or $(JOBS),$(shell nproc)) -I{} sh -c \
	  'make -s -f $(firstword $(MAKEFILE_LIST)) harness-run-one HARNESS_ONE={} > /dev/null 2>&1; \
	   tail -n 1 $(HARNESS_OUT)/logs/{}.log'
	@grep -h '^throughput:' $(HARNESS_OUT)/logs/*.log || true
	@pass=$$(for t in $(HARNESS_TOP_TESTS); do tail -n 1 $(HARNESS_OUT)/logs/$$t.log; done | grep -c '^PASS '); \
	  total=$(words $(HARNESS_TOP_TESTS)); echo "$$pass passed, $$((total - pass)) failed"; test $$pass -eq $$total

harness-run-one:
	@$(TOP_TEST_CMD_$(HARNESS_ONE)) > $(HARNESS_OUT)/logs/$(HARNESS_ONE).log 2>&1 || true
