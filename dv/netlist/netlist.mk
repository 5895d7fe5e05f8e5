# Checks of the synthesized netlist, outside CI. Both take the netlist that
# make synth wrote for SYNTH_TOP and SYNTH_BUILD, and fail if it is missing
# or older than the RTL. The detector's top is the default, the compressor
# is checked with SYNTH_TOP=mlg_cmp_top SYNTH_BUILD=cmp and the router with
# SYNTH_TOP=mlg_rtr_top SYNTH_BUILD=rtr (or rtr_small).
#
# make netlist-tmr: every triplicated register of the RTL keeps three
#   flip-flops per bit in the netlist.
# make netlist-sim: the netlist, started from X, leaves reset with its control
#   outputs known and outvotes and counts an upset TMR copy. The detector
#   matches the reference model's register reads, packets and AXI window
#   data on every channel, the compressor its register reads, interrupts,
#   packets and raw-pixel CRCs for tiles of several kinds of content, and
#   the router its register reads, interrupts and every word of the packets
#   of every input at every output, multicast included, with one input held
#   off by a full queue.

NETLIST_DIR := $(BUILD_DIR)/netlist
NETLIST_FILE = $(SYNTH_DIR)/$(SYNTH_NAME).v
NETLIST_START = $(SYNTH_DIR)/$(SYNTH_NAME).start
NETLIST_OUT = $(NETLIST_DIR)/$(SYNTH_NAME)
NETLIST_BUILD_FILE = rtl/build_$(SYNTH_BUILD).f
NETLIST_CHANNELS = $(shell sed -n 's/^-GNUM_CHANNELS=//p' $(NETLIST_BUILD_FILE))
NETLIST_BANK_DEPTH = $(shell sed -n 's/^-GBANK_DEPTH=//p' $(NETLIST_BUILD_FILE))
NETLIST_DEFINES = MLG_CHANNELS=$(NETLIST_CHANNELS) $(if $(filter mlg_top,$(SYNTH_TOP)),MLG_NETLIST_WRAPPED)
NETLIST_EXPECT := $(NETLIST_DIR)/expect
NETLIST_CMP_EXPECT := $(NETLIST_DIR)/cmp_expect
NETLIST_RTR_EXPECT := $(NETLIST_DIR)/rtr_expect
NETLIST_RTR_BUILD = $(foreach name,INPUTS OUTPUTS RING_ADDR_W,$(shell sed -n 's/^-GRTR_$(name)=//p' $(NETLIST_BUILD_FILE)))

# Testbench, expected values and plusargs of each top
ifeq ($(SYNTH_TOP),mlg_cmp_top)
NETLIST_BENCH := tb_cmp_netlist
NETLIST_SIM_EXPECT = $(NETLIST_CMP_EXPECT)
NETLIST_SIM_EXPECT_ARGS = --out $(NETLIST_OUT)
NETLIST_SIM_DEFINES =
NETLIST_SIM_ARGS = +script=$(NETLIST_OUT)/script.hex +beats=$(NETLIST_OUT)/beats.hex \
	+packets=$(NETLIST_OUT)/packets.hex +index=$(NETLIST_OUT)/index.hex
else ifeq ($(SYNTH_TOP),mlg_rtr_top)
NETLIST_BENCH := tb_rtr_netlist
NETLIST_SIM_EXPECT = $(NETLIST_RTR_EXPECT)
NETLIST_SIM_EXPECT_ARGS = --inputs $(word 1,$(NETLIST_RTR_BUILD)) --outputs $(word 2,$(NETLIST_RTR_BUILD)) \
	--ring-addr-w $(word 3,$(NETLIST_RTR_BUILD)) --out $(NETLIST_OUT)
NETLIST_SIM_DEFINES = MLG_RTR_INPUTS=$(word 1,$(NETLIST_RTR_BUILD)) MLG_RTR_OUTPUTS=$(word 2,$(NETLIST_RTR_BUILD))
NETLIST_SIM_ARGS = +script=$(NETLIST_OUT)/script.hex +words=$(NETLIST_OUT)/words.hex \
	+packets=$(NETLIST_OUT)/packets.hex +index=$(NETLIST_OUT)/index.hex
else
NETLIST_BENCH := tb_netlist
NETLIST_SIM_EXPECT = $(NETLIST_EXPECT)
NETLIST_SIM_EXPECT_ARGS = --channels $(NETLIST_CHANNELS) --bank-depth $(NETLIST_BANK_DEPTH) --out $(NETLIST_OUT)
NETLIST_SIM_DEFINES = $(NETLIST_DEFINES)
NETLIST_SIM_ARGS = +script=$(NETLIST_OUT)/script.hex +pixels=$(NETLIST_OUT)/pixels.hex \
	+packets=$(NETLIST_OUT)/packets.hex
endif

.PHONY: netlist-tmr netlist-sim netlist-fresh

# The netlist must exist, and no RTL source may have changed since its
# synthesis started.
netlist-fresh:
	@[ -f $(NETLIST_FILE) ] && [ -f $(NETLIST_START) ] \
	  || { echo "FAIL $(SYNTH_NAME): no netlist $(NETLIST_FILE), run make synth first"; exit 1; }
	@newer=$$(find rtl \( -name '*.v' -o -name '*.vh' -o -name '*.f' \) -newer $(NETLIST_START) | head -3); \
	[ -z "$$newer" ] || { echo "FAIL $(SYNTH_NAME): the netlist is older than $$newer, run make synth again"; exit 1; }

netlist-tmr: netlist-fresh
	@mkdir -p $(NETLIST_OUT)
	@$(call ELAB_LIST_CMD,$(NETLIST_BUILD_FILE),dv/netlist/tmr_list.sv,$(SYNTH_TOP)) > $(NETLIST_OUT)/tmr_rtl.log 2>&1 \
	  || { tail -5 $(NETLIST_OUT)/tmr_rtl.log; echo "FAIL netlist-tmr: the RTL did not elaborate"; exit 1; }
	@$(PYTHON) dv/netlist/tmr_check.py --netlist $(NETLIST_FILE) --top $(SYNTH_TOP) \
	  --rtl-list $(NETLIST_OUT)/tmr_rtl.log --report $(NETLIST_OUT)/tmr.rpt

$(NETLIST_EXPECT): $(MODEL_SOURCES) $(MODEL_HEADERS) dv/netlist/expect.cpp
	@mkdir -p $(@D)
	$(HARNESS_CXX) -std=c++17 -O2 -Wall -Wextra -Idv/model -o $@ $(MODEL_SOURCES) dv/netlist/expect.cpp

# The compressor's model sources come from dv/cmp/harness.mk
$(NETLIST_CMP_EXPECT): $(CMP_MODEL_SOURCES) $(CMP_MODEL_HEADERS) dv/netlist/cmp_expect.cpp
	@mkdir -p $(@D)
	$(HARNESS_CXX) -std=c++17 -O2 -Wall -Wextra -Idv/cmp/model -Idv/model -o $@ $(CMP_MODEL_SOURCES) dv/netlist/cmp_expect.cpp

# The router's model sources come from dv/rtr/harness.mk
$(NETLIST_RTR_EXPECT): $(RTR_MODEL_SOURCES) $(RTR_MODEL_HEADERS) dv/netlist/rtr_expect.cpp
	@mkdir -p $(@D)
	$(HARNESS_CXX) -std=c++17 -O2 -Wall -Wextra -Idv/rtr/model -Idv/model -o $@ $(RTR_MODEL_SOURCES) dv/netlist/rtr_expect.cpp

netlist-sim: netlist-fresh $(NETLIST_SIM_EXPECT)
	@case "$(SYNTH_TOP)" in mlg_top|mlg_core|mlg_cmp_top|mlg_rtr_top) ;; *) echo "FAIL netlist-sim: no testbench for $(SYNTH_TOP)"; exit 1;; esac
	@mkdir -p $(NETLIST_OUT)
	@$(NETLIST_SIM_EXPECT) $(NETLIST_SIM_EXPECT_ARGS)
	@log=$(NETLIST_OUT)/sim.log; \
	echo "netlist simulation of $(SYNTH_NAME), log in $$log"; \
	timeout $(TEST_TIMEOUT) $(call NETLIST_SIM_CMD,$(NETLIST_FILE),dv/netlist/$(NETLIST_BENCH).sv,$(NETLIST_SIM_DEFINES), \
	  $(NETLIST_SIM_ARGS)) > $$log 2>&1; \
	status=$$?; \
	grep -m 10 -E "^(ERROR|$(NETLIST_BENCH))" $$log; \
	if [ $$status -eq 0 ] && grep -qxF "PASS $(NETLIST_BENCH)" $$log; then \
	  echo "PASS netlist-sim $(SYNTH_NAME)"; \
	else \
	  echo "FAIL netlist-sim $(SYNTH_NAME): exit status $$status"; exit 1; \
	fi
