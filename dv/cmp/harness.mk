# Compressor top-level tests on the Verilated mlg_cmp_top in its wrapper
# (alone: make -f dv/cmp/harness.mk cmp-harness-test)

CMP_HARNESS_OUT ?= build/cmp/harness
CMP_MODEL_OUT ?= build/cmp/model
CMP_FILELIST ?= rtl/build_cmp.f
CMP_ASSERTS ?= $(sort $(wildcard dv/assert/mlg_cmp_*_chk.sv))
# Makes the ring SRAM model, the block store and the TMR copies reachable
# from the upset tests
CMP_VFLAGS ?= --vpi dv/cmp/verilator_public.vlt
CMP_SEED ?= 1
CMP_VERILATE ?= verilator
CMP_CXX ?= g++
CMP_BUILD_JOBS ?= $(or $(JOBS),2)
CMP_TOP := mlg_cmp_top

CMP_TESTS := reset_values apb_first_cycle content back_to_back throughput latency counter_delay backpressure holdoff_full \
  apid_change sequence_wrap malformed disable_cut reset_midtraffic reset_packet_positions wrapper_instructions \
  wsafe_traffic ring_upsets scrub_holdoff store_parity tmr_upsets

CMP_MODEL_SOURCES := dv/cmp/model/cmp_coding.cpp dv/cmp/model/cmp_content.cpp dv/cmp/model/cmp_model.cpp \
  dv/cmp/model/cmp_wrapper_cells.cpp dv/model/wrapper_model.cpp
CMP_MODEL_HEADERS := $(wildcard dv/cmp/model/*.h) dv/model/wrapper_model.h
# The independent decoder joins the build once it is there
CMP_DECODER_SOURCES := $(filter-out %_selftest.cpp,$(wildcard dv/cmp/decoder/*.cpp))
CMP_DECODER_HEADERS := $(wildcard dv/cmp/decoder/*.h)
CMP_HARNESS_SOURCES := $(wildcard dv/cmp/harness/*.cpp) dv/harness/wrapper_port.cpp dv/harness/tmr_access.cpp \
  $(CMP_DECODER_SOURCES)
CMP_HARNESS_HEADERS := $(wildcard dv/cmp/harness/*.h) dv/harness/wrapper_port.h dv/harness/tmr_access.h \
  $(CMP_DECODER_HEADERS)
CMP_INCLUDES := -I$(abspath dv/cmp/harness) -I$(abspath dv/cmp/model) -I$(abspath dv/harness) -I$(abspath dv/model) \
  $(if $(CMP_DECODER_HEADERS),-I$(abspath dv/cmp/decoder))
CMP_RTL := $(filter %.v %.sv,$(shell cat rtl/mlg_cmp.f 2> /dev/null))
CMP_HARNESS := $(CMP_HARNESS_OUT)/harness

.PHONY: cmp-model-selftest cmp-worked-example cmp-harness-build cmp-harness-test cmp-run-one

# Reference model on its own
$(CMP_MODEL_OUT)/model_selftest: $(CMP_MODEL_SOURCES) $(CMP_MODEL_HEADERS) dv/cmp/model/cmp_model_selftest.cpp
	@mkdir -p $(@D)
	$(CMP_CXX) -std=c++17 -O2 -Wall -Wextra -Idv/model -o $@ $(CMP_MODEL_SOURCES) dv/cmp/model/cmp_model_selftest.cpp

cmp-model-selftest: $(CMP_MODEL_OUT)/model_selftest
	$(CMP_MODEL_OUT)/model_selftest

# The figures of the worked example in the design description
cmp-worked-example: $(CMP_MODEL_OUT)/model_selftest
	$(CMP_MODEL_OUT)/model_selftest --worked-example

$(CMP_HARNESS): $(CMP_MODEL_SOURCES) $(CMP_MODEL_HEADERS) $(CMP_HARNESS_SOURCES) $(CMP_HARNESS_HEADERS) \
    $(CMP_FILELIST) $(wildcard rtl/mlg_cmp.f) $(CMP_RTL) $(wildcard rtl/include/*.vh) $(CMP_ASSERTS) dv/cmp/verilator_public.vlt
	@mkdir -p $(CMP_HARNESS_OUT)
	@echo "building the compressor harness, log in $(CMP_HARNESS_OUT)/build.log"
	@$(CMP_VERILATE) --cc --exe --build -j $(CMP_BUILD_JOBS) -O2 --assert -Wno-fatal --x-initial unique \
	  --top-module $(CMP_TOP) -f $(CMP_FILELIST) $(CMP_ASSERTS) $(CMP_VFLAGS) \
	  --Mdir $(CMP_HARNESS_OUT)/obj -o $(abspath $(CMP_HARNESS)) \
	  -CFLAGS "-std=c++17 -O2 $(CMP_INCLUDES)" \
	  $(abspath $(CMP_MODEL_SOURCES) $(CMP_HARNESS_SOURCES)) > $(CMP_HARNESS_OUT)/build.log 2>&1 \
	  || { tail -40 $(CMP_HARNESS_OUT)/build.log; exit 1; }

cmp-harness-build: $(CMP_HARNESS)

$(foreach t,$(CMP_TESTS),$(eval TOP_TEST_CMD_cmp_$(t) := $(CMP_HARNESS) +test=$(t) \
  +seed=$(CMP_SEED) +verilator+seed+$(CMP_SEED) +verilator+rand+reset+2))

# Hook into the top Makefile's test runner
CMP_TOP_TESTS := cmp_model_selftest $(CMP_TESTS:%=cmp_%)
TOP_TESTS += $(CMP_TOP_TESTS)
TOP_TEST_DEPS += $(CMP_HARNESS) $(CMP_MODEL_OUT)/model_selftest
TOP_TEST_CMD_cmp_model_selftest := $(CMP_MODEL_OUT)/model_selftest

# Standalone run of every test with a closing count
cmp-harness-test: $(CMP_HARNESS) $(CMP_MODEL_OUT)/model_selftest
	@mkdir -p $(CMP_HARNESS_OUT)/logs
	@printf '%s\n' $(CMP_TOP_TESTS) | xargs -P $(or $(JOBS),2) -I{} sh -c \
	  'make -s -f $(firstword $(MAKEFILE_LIST)) cmp-run-one CMP_ONE={} > /dev/null 2>&1; \
	   tail -n 1 $(CMP_HARNESS_OUT)/logs/{}.log'
	@grep -h '^throughput:\|^latency:\|^ratio:\|^cover:' $(CMP_HARNESS_OUT)/logs/*.log || true
	@pass=$$(for t in $(CMP_TOP_TESTS); do tail -n 1 $(CMP_HARNESS_OUT)/logs/$$t.log; done | grep -c '^PASS '); \
	  total=$(words $(CMP_TOP_TESTS)); echo "$$pass passed, $$((total - pass)) failed"; test $$pass -eq $$total

cmp-run-one:
	@mkdir -p $(CMP_HARNESS_OUT)/logs
	@$(TOP_TEST_CMD_$(CMP_ONE)) > $(CMP_HARNESS_OUT)/logs/$(CMP_ONE).log 2>&1 || true
