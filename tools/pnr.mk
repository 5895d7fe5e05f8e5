# Layout and equivalence commands for make pnr, included by tools.mk.
# FLOW_HOME (the OpenROAD-flow-scripts flow folder) and PDK_ROOT come from
# the environment.

# Router
PNR_ROUTER := laypnr
PNR_CORES ?= 4
PNR_PLATFORM := ihp-sg13g2
# Wiring check of the router's own, added to the sign-off report
PNR_SIGNOFF_HOOK := tools/pnr_signoff.tcl
# $(call PNR_RESULTS,work folder,top): where the flow keeps its results
PNR_RESULTS = $(1)/results/$(PNR_PLATFORM)/$(2)/base
PNR_REPORTS = $(1)/reports/$(PNR_PLATFORM)/$(2)/base
# $(call PNR_CMD,top,netlist,macros,work folder,config,constraints): lay out
# a netlist from the stock flow with the router in place of openroad. The
# netlist and constraints are put where the flow's synthesis would leave
# them, and -o keeps the flow from redoing that step.
PNR_CMD = flow_work=$$(mkdir -p $(4) && cd $(4) && pwd); \
	results=$(call PNR_RESULTS,$$flow_work,$(1)); \
	mkdir -p $$results && cp $(2) $$results/1_2_yosys.v && cp $(6) $$results/1_2_yosys.sdc && \
	env -u MAKEFLAGS -u MAKEOVERRIDES -u MFLAGS PNR_SIGNOFF_HOOK=$(abspath $(PNR_SIGNOFF_HOOK)) \
	  $(MAKE) --no-print-directory \
	  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(5)) DESIGN_NAME=$(1) \
	  SYNTH_NETLIST_FILES=$$results/1_2_yosys.v PNR_MACROS="$(3)" WORK_HOME=$$flow_work \
	  OPENROAD_EXE=$$(command -v $(PNR_ROUTER)) NUM_CORES=$(PNR_CORES) \
	  -o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc finish

# Equivalence checker
EQUIV := eqcheck
EQUIV_WALL ?= 3600
# $(call EQUIV_REF_CMD,top,file list,parameters,libraries,reference): write
# the RTL as the checker's reference, with the macros as boxes
EQUIV_REF_CMD = $(SYNTH) ref --top $(1) $$(printf -- '--lib %s ' $(4)) $(SYNTH_DEFINES) \
	$$(for parameter in $(3); do printf -- '-G %s ' $$parameter; done) --findings $(5).findings -o $(5) -f $(2)
# $(call EQUIV_JOB,top,libraries,clocks): the job file. The checker refuses
# inputs in its working folder, so both designs lie in in/ below it.
EQUIV_JOB = printf '%s\n' "input_paths:" \
	"  - ['in/ref.v', 'in/ref.v.boxes']" \
	"  - ['in/net.v', 'in/ref.v.boxes']" \
	"verilog_design1_top: $(1)" \
	"verilog_design2_top: $(1)" \
	"liberty_files: [$$(echo $(2) | sed 's/ /, /g')]" \
	"mode: replace" \
	"golden_x: free" \
	"coarse_cells: true" \
	"clock: [$$(echo $(3) | sed 's/ /, /g')]" \
	"$$([ $$(echo $(3) | wc -w) -gt 1 ] && echo 'control_rule: off')" \
	"report_json: report.json" \
	"log_file: equivalence.log" \
	"threads: $(JOBS)" \
	"budget_wall_s: $(EQUIV_WALL)"
# $(call EQUIV_LIBS,macros): the slow corner's Liberty files
EQUIV_LIBS = $(STDCELL_DIR)/lib/sg13g2_stdcell_$(SLOW_CORNER).lib \
	$$(for macro in $(1); do echo $(SRAM_DIR)/lib/$${macro}_$(SLOW_CORNER).lib; done)
# $(call EQUIV_REF,top,file list,parameters,macros,folder): write the
# reference right after synthesis, so that both read the same RTL
EQUIV_REF = rm -rf $(5) && mkdir -p $(5)/in && \
	$(call EQUIV_REF_CMD,$(1),$(2),$(3),$(call EQUIV_LIBS,$(4)),$(5)/in/ref.v)
# $(call EQUIV_CMD,top,routed netlist,macros,folder): prove the routed
# netlist equal to the reference at its ports, with the macros compared at
# their pins. Only exit 0 passes.
EQUIV_CMD = cp $(2) $(4)/in/net.v && \
	clocks=$$(for clock in clk wrck; do grep -q "^ *input $$clock;" $(2) && echo $$clock; done); \
	$(call EQUIV_JOB,$(1),$(call EQUIV_LIBS,$(3)),$$clocks) > $(4)/job.yaml && \
	( cd $(4) && $(EQUIV) --config job.yaml )

# Commands and folders that make pnr needs beyond those of CI
PNR_TOOL_COMMANDS = $(SYNTH) $(PNR_ROUTER) $(EQUIV) klayout
PNR_TOOL_FOLDERS = $(FLOW_HOME)/platforms/$(PNR_PLATFORM) $(SRAM_DIR)/lef

# $(call SYNTH_PARAMETERS,output prefix): the build parameters that synthesis
# gave the top, as NAME=VALUE words
SYNTH_PARAMETERS = sed -n 's/^parameters: //p' $(1).timing.rpt
