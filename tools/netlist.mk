# Simulator commands for the netlist checks, included by tools.mk

STDCELL_VERILOG_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog

# The kit's cell and macro models run without their specify blocks, so the
# netlist starts from X and has no delays.
NETLIST_SIM_MODELS = $(STDCELL_VERILOG_DIR)/sg13g2_stdcell.v $(STDCELL_VERILOG_DIR)/sg13g2_udp.v \
	$(SRAM_DIR)/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
	$(SRAM_DIR)/verilog/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v $(SRAM_MACROS:%=$(SRAM_DIR)/verilog/%.v)
# $(call NETLIST_SIM_CMD,netlist,testbench,defines,plusargs): run a netlist testbench with top tb
NETLIST_SIM_CMD = $(SIM) sim -nospecify +define+FUNCTIONAL $(3:%=+define+%) $(NETLIST_SIM_MODELS) \
	$(1) $(2) --top tb --seed 1 $(4)
# $(call ELAB_LIST_CMD,file list,extra sources,top): elaborate the RTL with a bound lister and run time zero
ELAB_LIST_CMD = $(SIM) sim -f $(1) $(2) --top $(3) --seed 1
