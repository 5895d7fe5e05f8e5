# Router top-level tests on the Verilated mlg_rtr_top in its wrapper,
# registered with the harness rules of dv/harness/harness.mk

RTR_MODEL_OUT ?= build/rtr/model
RTR_CXX ?= g++

RTR_TESTS := reset_values apb_first_cycle refusals counters_irq traffic malformed routing route_timing enable_edges \
  back_to_back latency full_queue full_ring holdoff_single disable_offsets reenable flush_release ring_upsets \
  holdoff_exact ordering_cases poison_holdoff tmr_upsets tmr_held_output upset_rate reset_midtraffic reset_packet_positions wsafe_traffic \
  wrapper_instructions wrapper_resets throughput fairness flood_share
# Drops ended by their tlast word and a flush over a held last word
RTR_TESTS += tlast_drops flush_held_last
# Two outputs: multicast at different rates and behind each other, and a
# dead output beside a live one
RTR_TESTS_TWO_OUTPUTS := multicast_rates multicast_upset holdoff_flush writeback_queue flush_beside flush_dead_last

RTR_MODEL_SOURCES := dv/rtr/model/rtr_model.cpp dv/rtr/model/rtr_packets.cpp dv/model/wrapper_model.cpp
RTR_MODEL_HEADERS := $(wildcard dv/rtr/model/*.h) dv/model/wrapper_model.h

HARNESSES += rtr
rtr_TOP := mlg_rtr_top
rtr_FILELIST := rtl/mlg_rtr.f
rtr_ASSERTS := $(sort $(wildcard dv/assert/mlg_rtr_*_chk.sv)) dv/assert/mlg_ram_2p_chk.sv
# Makes the ring SRAM models and the TMR copies reachable from the upset tests
rtr_VFLAGS := --vpi dv/rtr/verilator_public.vlt
rtr_SOURCES := $(RTR_MODEL_SOURCES) $(wildcard dv/rtr/harness/*.cpp) dv/harness/wrapper_port.cpp \
  dv/harness/tmr_access.cpp
rtr_HEADERS := $(RTR_MODEL_HEADERS) $(wildcard dv/rtr/harness/*.h) dv/harness/wrapper_port.h dv/harness/tmr_access.h \
  dv/rtr/verilator_public.vlt
rtr_INCLUDES := dv/rtr/harness dv/rtr/model dv/harness dv/model
rtr_BUILDS := rtr rtr_small
rtr_PARAMS_rtr := -GRTR_INPUTS=4 -GRTR_OUTPUTS=2 -GRTR_RING_ADDR_W=9
rtr_DEFS_rtr := -DRTR_HARNESS_INPUTS=4 -DRTR_HARNESS_OUTPUTS=2 -DRTR_HARNESS_RING_ADDR_W=9 -DRTR_HARNESS_SMALL=0
rtr_TESTS_rtr := $(RTR_TESTS) $(RTR_TESTS_TWO_OUTPUTS)
rtr_PARAMS_rtr_small := -GRTR_INPUTS=2 -GRTR_OUTPUTS=1 -GRTR_RING_ADDR_W=8
rtr_DEFS_rtr_small := -DRTR_HARNESS_INPUTS=2 -DRTR_HARNESS_OUTPUTS=1 -DRTR_HARNESS_RING_ADDR_W=8 -DRTR_HARNESS_SMALL=1
rtr_TESTS_rtr_small := $(RTR_TESTS)
rtr_FIRST := throughput_rtr fairness_rtr
$(eval $(call HARNESS_REGISTER,rtr))

.PHONY: rtr-model-selftest

# Reference model on its own
$(RTR_MODEL_OUT)/model_selftest: $(RTR_MODEL_SOURCES) $(RTR_MODEL_HEADERS) dv/rtr/model/rtr_model_selftest.cpp
	@mkdir -p $(@D)
	$(RTR_CXX) -std=c++17 -O2 -Wall -Wextra -Idv/model -o $@ $(RTR_MODEL_SOURCES) dv/rtr/model/rtr_model_selftest.cpp

rtr-model-selftest: $(RTR_MODEL_OUT)/model_selftest
	$(RTR_MODEL_OUT)/model_selftest

# The model's self-test as a top-level test; the harness tests have their rules
TOP_TESTS += rtr_model_selftest
TOP_TEST_DEPS += $(RTR_MODEL_OUT)/model_selftest
TOP_TEST_CMD_rtr_model_selftest := $(RTR_MODEL_OUT)/model_selftest
