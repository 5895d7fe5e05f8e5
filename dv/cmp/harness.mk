# Compressor top-level tests on the Verilated mlg_cmp_top in its wrapper,
# registered with the harness rules of dv/harness/harness.mk

CMP_MODEL_OUT ?= build/cmp/model
CMP_CXX ?= g++

CMP_TESTS := reset_values apb_first_cycle content back_to_back throughput latency counter_delay backpressure holdoff_full \
  apid_change sequence_wrap malformed disable_cut reset_midtraffic reset_packet_positions wrapper_instructions \
  wsafe_traffic ring_upsets scrub_holdoff store_parity tmr_upsets

CMP_MODEL_SOURCES := dv/cmp/model/cmp_coding.cpp dv/cmp/model/cmp_content.cpp dv/cmp/model/cmp_model.cpp \
  dv/cmp/model/cmp_wrapper_cells.cpp dv/model/wrapper_model.cpp
CMP_MODEL_HEADERS := $(wildcard dv/cmp/model/*.h) dv/model/wrapper_model.h

HARNESSES += cmp
cmp_TOP := mlg_cmp_top
cmp_FILELIST := rtl/build_cmp.f
cmp_ASSERTS := $(sort $(wildcard dv/assert/mlg_cmp_*_chk.sv))
# Makes the ring SRAM model, the block store and the TMR copies reachable
# from the upset tests
cmp_VFLAGS := --vpi dv/cmp/verilator_public.vlt
# The decoder written apart from the model checks every packet
cmp_SOURCES := $(CMP_MODEL_SOURCES) $(wildcard dv/cmp/harness/*.cpp) dv/harness/wrapper_port.cpp \
  dv/harness/tmr_access.cpp dv/cmp/decoder/decoder.cpp
cmp_HEADERS := $(CMP_MODEL_HEADERS) $(wildcard dv/cmp/harness/*.h) dv/harness/wrapper_port.h dv/harness/tmr_access.h \
  dv/cmp/decoder/decoder.h dv/cmp/verilator_public.vlt
cmp_INCLUDES := dv/cmp/harness dv/cmp/model dv/harness dv/model dv/cmp/decoder
cmp_BUILDS := cmp
cmp_TESTS_cmp := $(CMP_TESTS)
cmp_FIRST := throughput_cmp
$(eval $(call HARNESS_REGISTER,cmp))

.PHONY: cmp-model-selftest cmp-worked-example

# Reference model on its own
$(CMP_MODEL_OUT)/model_selftest: $(CMP_MODEL_SOURCES) $(CMP_MODEL_HEADERS) dv/cmp/model/cmp_model_selftest.cpp
	@mkdir -p $(@D)
	$(CMP_CXX) -std=c++17 -O2 -Wall -Wextra -Idv/model -o $@ $(CMP_MODEL_SOURCES) dv/cmp/model/cmp_model_selftest.cpp

cmp-model-selftest: $(CMP_MODEL_OUT)/model_selftest
	$(CMP_MODEL_OUT)/model_selftest

# The figures of the worked example in the design description
cmp-worked-example: $(CMP_MODEL_OUT)/model_selftest
	$(CMP_MODEL_OUT)/model_selftest --worked-example

# The model's self-test as a top-level test; the harness tests have their rules
TOP_TESTS += cmp_model_selftest
TOP_TEST_DEPS += $(CMP_MODEL_OUT)/model_selftest
TOP_TEST_CMD_cmp_model_selftest := $(CMP_MODEL_OUT)/model_selftest
