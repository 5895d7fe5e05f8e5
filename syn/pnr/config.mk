# Layout of one block on IHP SG13G2 with the OpenROAD flow
#
# The calling make gives DESIGN_NAME, the netlist (SYNTH_NETLIST_FILES),
# PNR_MACROS (the SRAM macros that the netlist uses) and WORK_HOME.

PNR_CONFIG_DIR := $(patsubst %/,%,$(dir $(DESIGN_CONFIG)))
PNR_SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

export PLATFORM = ihp-sg13g2
export DESIGN_NICKNAME = $(DESIGN_NAME)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
# Constraints: the detector's unless the block has its own
PNR_SDC_mlg_cmp_top = mlg_cmp_top.sdc
PNR_SDC_mlg_rtr_top = mlg_rtr_top.sdc
export SDC_FILE = $(abspath $(PNR_CONFIG_DIR)/../$(or $(PNR_SDC_$(DESIGN_NAME)),mlg_top.sdc))

# Corners
export CORNERS = slow fast

# SRAM macros
export ADDITIONAL_LEFS = $(PNR_MACROS:%=$(PNR_SRAM_DIR)/lef/%.lef)
export ADDITIONAL_SLOW_LIBS = $(PNR_MACROS:%=$(PNR_SRAM_DIR)/lib/%_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(PNR_MACROS:%=$(PNR_SRAM_DIR)/lib/%_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS = $(PNR_MACROS:%=$(PNR_SRAM_DIR)/lib/%_typ_1p20V_25C.lib)
export ADDITIONAL_GDS = $(PNR_MACROS:%=$(PNR_SRAM_DIR)/gds/%.gds)

# Floorplan
export CORE_UTILIZATION ?= 40
export MACRO_PLACE_HALO = 20 20
export PDN_TCL = $(PNR_CONFIG_DIR)/pdn.tcl

# Placement and repair
export PLACE_DENSITY ?= 0.60
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = 0.2
export SETUP_SLACK_MARGIN = 0.05

# Decap cells break the metal 1 rule M1.b, so rows are filled with fill cells alone.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# Sign-off report
export POST_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)/signoff.tcl
