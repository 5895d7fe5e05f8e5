# Tool commands for the Makefile. Every option of the simulator and of
# synthesis lives here, so a change of tools stays in this folder.

# PDK_ROOT comes from the environment
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

# Simulator
SIM := poppy
SIM_FLAGS ?=
# $(call SIM_CMD,file list,testbench,seed): compile and run a testbench with top tb
SIM_CMD = $(SIM) sim $(SIM_FLAGS) -f $(1) $(2) --top tb --seed $(3)
# Verilator-compatible C++ build for the top-level harness
VERILATE := $(SIM) verilate

# Synthesis lint
SYNTH := gatesyn
SYNTH_DEFINE := MLG_SYNTH
SYNTH_DEFINES := -D $(SYNTH_DEFINE)
# The macros' Verilog is read as trusted models, so only our own text is judged.
SYNTH_LINT_MODELS = $(foreach macro,$(SRAM_MACROS),--ours $(SRAM_DIR)/verilog/$(macro).v) \
	--ours $(SRAM_DIR)/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
	--ours $(SRAM_DIR)/verilog/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v
# $(call SYNTH_LINT_CMD,top,file list): refuse latches, loops, undriven and multiply driven nets
SYNTH_LINT_CMD = $(SYNTH) lint --top $(1) --rules chip --no-latches $(SYNTH_DEFINES) \
	$(SYNTH_LINT_MODELS) -f $(2)

# Synthesis
# $(call SYNTH_CMD,top,file list,constraints,output prefix): map the top to
# SYNTH_LIBS (macros last) with SYNTH_LEFS for the wires and without
# DONT_USE_CELLS, and write PREFIX.v, PREFIX.timing.rpt and PREFIX.area.rpt.
# Parameters of the file list reach the top only if it declares them, and
# SYNTH_PARAMS (NAME=VALUE) win over them. Modules missing from the list are
# looked up by file name in SYNTH_LIBRARY_DIR.
SYNTH_CMD = $(SYNTH) tools/synth.tcl top=$(1) list=$(2) sdc=$(3) out=$(4) \
	$(SYNTH_LIBS:%=lib=%) $(SYNTH_LEFS:%=lef=%) $(DONT_USE_CELLS:%=dont_use=%) define=$(SYNTH_DEFINE) \
	$(SYNTH_PARAMS:%=param=%) $(SYNTH_LIBRARY_DIR:%=library_dir=%) threads=$(JOBS)
# $(call SYNTH_CHECK,top,output prefix): one summary line, and failure on
# negative setup slack or a missing report section
SYNTH_CHECK = awk -v top=$(1) -f tools/synth_check.awk $(2).timing.rpt $(2).area.rpt $(2).log

# Commands that must be on PATH, and folders that must exist
TOOL_COMMANDS = $(SIM) $(SYNTH)
TOOL_FOLDERS = $(SRAM_DIR)/verilog

# Layout and equivalence
include tools/pnr.mk

# Netlist simulation
include tools/netlist.mk
