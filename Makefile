# Lint, test and synthesis checks. Run from the repository root.

SHELL := /bin/bash

include tools/tools.mk

BUILD_DIR := build
BUILDS := default small cmp rtr rtr_small
RTL_LIST := rtl/mlg.f
RTL_FILES := $(filter %.v,$(shell cat $(RTL_LIST)))
RTL_MODULES := $(basename $(notdir $(RTL_FILES)))
# The compressor's and the router's checkers bind to units that the
# detector's build lacks.
CMP_ASSERT_FILES := $(sort $(wildcard dv/assert/mlg_cmp_*.sv)) dv/assert/mlg_ram_2p_chk.sv
RTR_ASSERT_FILES := $(sort $(wildcard dv/assert/mlg_rtr_*.sv)) dv/assert/mlg_ram_2p_chk.sv
ASSERT_FILES := $(filter-out $(CMP_ASSERT_FILES) $(RTR_ASSERT_FILES),$(sort $(wildcard dv/assert/*.sv)))

# SRAM macros behind mlg_ram_1p and mlg_ram_2p
SRAM_MACROS := RM_IHPSG13_1P_512x64_c2_bm_bist \
	RM_IHPSG13_1P_64x64_c2_bm_bist \
	RM_IHPSG13_1P_2048x64_c2_bm_bist \
	RM_IHPSG13_1P_4096x8_c3_bm_bist \
	RM_IHPSG13_1P_1024x64_c2_bm_bist \
	RM_IHPSG13_1P_1024x8_c2_bm_bist \
	RM_IHPSG13_2P_512x32_c2_bm_bist \
	RM_IHPSG13_2P_512x8_c2_bm_bist \
	RM_IHPSG13_2P_256x32_c2_bm_bist \
	RM_IHPSG13_2P_256x8_c2_bm_bist

# Until the top exists, every module in the source list is checked alone.
LINT_TOP ?= $(if $(wildcard rtl/mlg_top.v),mlg_top)

# Top and bound checkers of each build in rtl/build_NAME.f
BUILD_TOP_default = $(LINT_TOP)
BUILD_TOP_small = $(LINT_TOP)
BUILD_TOP_cmp = mlg_cmp_top
BUILD_TOP_rtr = mlg_rtr_top
BUILD_TOP_rtr_small = mlg_rtr_top
BUILD_ASSERTS_default = $(ASSERT_FILES)
BUILD_ASSERTS_small = $(ASSERT_FILES)
BUILD_ASSERTS_cmp = $(CMP_ASSERT_FILES)
BUILD_ASSERTS_rtr = $(RTR_ASSERT_FILES)
BUILD_ASSERTS_rtr_small = $(RTR_ASSERT_FILES)

VERILATOR ?= verilator
VERILATOR_LINT := $(VERILATOR) --lint-only -Wall dv/lint/verilator.vlt
SLANG ?= slang
SLANG_LINT := $(SLANG) -q -Wextra -Werror
FORMATTER ?= verible-verilog-format
RUMUR ?= rumur
CC ?= cc

JOBS ?= $(shell nproc)
TEST_SEED ?= 1
# Wall-clock limit of one test run, a guard against hangs; each test also has
# its own cycle watchdog. The full scrub pass on the default build needs
# several minutes when every core runs a test.
TEST_TIMEOUT ?= 1200
MODEL_TIMEOUT ?= 300

.PHONY: all synth pnr test-results model format format-check check-tools clean FORCE
.DELETE_ON_ERROR:

all: lint test elab

check-tools:
	@for tool in $(VERILATOR) $(SLANG) $(FORMATTER) $(SBY) $(PYTHON) verilator_coverage $(TOOL_COMMANDS); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@for folder in $(TOOL_FOLDERS); do \
	  [ -d $$folder ] || { echo "missing folder: $$folder (is PDK_ROOT set?)"; exit 1; }; \
	done

# Lint

LINT_DIR := $(BUILD_DIR)/lint
ifneq ($(LINT_TOP),)
LINT_JOBS := $(BUILDS:%=lint-build-%)
ELAB_JOBS := $(BUILDS:%=elab-build-%)
else
LINT_JOBS := $(RTL_MODULES:%=lint-module-%)
ELAB_JOBS := $(RTL_MODULES:%=elab-module-%)
endif

# $(call LINT_CMD,file list,top,more files for slang)
LINT_CMD = $(VERILATOR_LINT) -f $(1) --top-module $(2) 2>&1 | grep -v '^- ' ; [ $${PIPESTATUS[0]} -eq 0 ] && \
	$(SLANG_LINT) -f $(1) $(3) --top $(2)

lint-build-%: FORCE
	@echo "lint $* build, top $(BUILD_TOP_$*)"
	@$(call LINT_CMD,rtl/build_$*.f,$(BUILD_TOP_$*),$(BUILD_ASSERTS_$*))

lint-module-%: FORCE
	@echo "lint $*"
	@$(call LINT_CMD,$(RTL_LIST),$*,)

# Synthesis lint

elab-build-%: FORCE
	@echo "elab $* build, top $(BUILD_TOP_$*)"
	@$(call SYNTH_LINT_CMD,$(BUILD_TOP_$*),rtl/build_$*.f)

elab-module-%: FORCE
	@echo "elab $*"
	@$(call SYNTH_LINT_CMD,$*,$(RTL_LIST))

# Each lint and elab job of make lint and make elab keeps its output in a log
# beside its result, and the summary shows the logs of the failed ones.
$(LINT_DIR)/%.result: FORCE
	@mkdir -p $(@D)
	@log=$(@D)/$*.log; \
	$(MAKE) --no-print-directory -s $* > $$log 2>&1; \
	status=$$?; \
	if [ $$status -eq 0 ]; then echo "PASS $*"; else printf 'FAIL %s: exit status %s\n' $* $$status; fi >> $$log; \
	$(call JUDGE,$*,$$status,$$log,$@)

# $(call LINT_SUMMARY,goal,jobs)
LINT_SUMMARY = for job in $(2); do \
	  grep -qx PASS $(LINT_DIR)/$$job.result 2> /dev/null || { echo "$$job:"; tail -n 30 $(LINT_DIR)/$$job.log 2> /dev/null; }; \
	done; \
	$(call SUMMARIZE,$(2:%=$(LINT_DIR)/%.result)) && echo "$(1) passed: $(2:$(1)-%=%)"

# Synthesis
#
# make synth [SYNTH_TOP=module] [SYNTH_BUILD=small] [SYNTH_PARAMS="NAME=VALUE .."]
# [SYNTH_SDC=file] maps one top at the slow corner (1.08 V, 125 C) with the
# constraints in syn/ and fails on negative setup slack. A unit can be the
# top, with its ports as the timing boundary, and one that is not yet in the
# source list is found in rtl/ with its submodules. The compressor maps with
# SYNTH_TOP=mlg_cmp_top SYNTH_BUILD=cmp SYNTH_SDC=syn/mlg_cmp_top.sdc, and the
# router with SYNTH_TOP=mlg_rtr_top SYNTH_BUILD=rtr (or rtr_small)
# SYNTH_SDC=syn/mlg_rtr_top.sdc.

SYNTH_DIR := $(BUILD_DIR)/synth
SYNTH_TOP ?= mlg_top
SYNTH_BUILD ?= default
SYNTH_PARAMS ?=
SYNTH_SDC ?= syn/mlg_top.sdc
SYNTH_LIBRARY_DIR := rtl
SYNTH_NAME = $(SYNTH_TOP)$(filter-out _default,_$(SYNTH_BUILD))
SLOW_CORNER := slow_1p08V_125C
STDCELL_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
SYNTH_LIBS = $(STDCELL_DIR)/lib/sg13g2_stdcell_$(SLOW_CORNER).lib \
	$(SRAM_MACROS:%=$(SRAM_DIR)/lib/%_$(SLOW_CORNER).lib)
SYNTH_LEFS = $(STDCELL_DIR)/lef/sg13g2_tech.lef $(STDCELL_DIR)/lef/sg13g2_stdcell.lef
# Cells that the layout platform bars
DONT_USE_CELLS := sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2

synth:
	@mkdir -p $(SYNTH_DIR)
	@prefix=$(SYNTH_DIR)/$(SYNTH_NAME); \
	rm -f $$prefix.v $$prefix.*.rpt; \
	touch $$prefix.start; \
	echo "synthesis of $(SYNTH_TOP), $(SYNTH_BUILD) build, log in $$prefix.log"; \
	$(call SYNTH_CMD,$(SYNTH_TOP),rtl/build_$(SYNTH_BUILD).f,$(SYNTH_SDC),$$prefix) > $$prefix.log 2>&1 \
	  || { grep -i -m 20 error $$prefix.log; echo "FAIL $(SYNTH_NAME): synthesis stopped"; exit 1; }; \
	$(call SYNTH_CHECK,$(SYNTH_NAME),$$prefix)

# Layout
#
# make pnr [PNR_BLOCKS="top .."] [PNR_BUILD=small] takes each block, one at a
# time, through synthesis, the OpenROAD flow with syn/pnr/config.mk, the
# report check and the equivalence proof of the routed netlist against the
# RTL of the build's file list. A block uses its own constraints where
# PNR_SDC_<block> names them, otherwise syn/mlg_top.sdc. A block passes only
# when every step does. mlg_top is laid out whole, by default in the small
# build, which takes about a quarter of the time of the default build. The
# compressor is laid out with PNR_BUILD=cmp PNR_BLOCKS=mlg_cmp_top and the
# router with PNR_BUILD=rtr PNR_BLOCKS=mlg_rtr_top (or PNR_BUILD=rtr_small).
# It does not run in CI.

PNR_BUILD ?= small
PNR_DIR = $(BUILD_DIR)/pnr/$(PNR_BUILD)
PNR_BLOCKS ?= mlg_top
PNR_CONFIG := syn/pnr/config.mk
PNR_SDC := syn/mlg_top.sdc
PNR_SDC_mlg_cmp_top := syn/mlg_cmp_top.sdc
PNR_SDC_mlg_rtr_top := syn/mlg_rtr_top.sdc
PNR_RESULTS_LIST := $(PNR_BLOCKS:%=$(PNR_DIR)/%.result)

pnr:
	@for tool in $(PNR_TOOL_COMMANDS); do \
	  command -v $$tool > /dev/null || { echo "FAIL pnr: missing tool $$tool"; exit 1; }; \
	done
	@for folder in $(PNR_TOOL_FOLDERS); do \
	  [ -d $$folder ] || { echo "FAIL pnr: missing folder $$folder (are FLOW_HOME and PDK_ROOT set?)"; exit 1; }; \
	done
	@rm -f $(PNR_RESULTS_LIST)
	@$(MAKE) --no-print-directory -k $(PNR_RESULTS_LIST) || true
	@grep -h "^[A-Z]* layout " $(PNR_BLOCKS:%=$(PNR_DIR)/%.log) 2> /dev/null || true
	@$(call SUMMARIZE,$(PNR_RESULTS_LIST))

$(PNR_DIR)/%.result: FORCE
	@echo "layout of $*, $(PNR_BUILD) build, log in $(PNR_DIR)/$*.log"
	@work=$(PNR_DIR)/$*; log=$(PNR_DIR)/$*.log; prefix=$$work/synth/$*; \
	rm -rf $$work; mkdir -p $$work/synth; \
	( \
	  start=$$SECONDS; \
	  $(call SYNTH_CMD,$*,rtl/build_$(PNR_BUILD).f,$(or $(PNR_SDC_$*),$(PNR_SDC)),$$prefix) > $$prefix.log 2>&1 \
	    || { echo "FAIL $*: synthesis stopped"; exit 1; }; \
	  $(call SYNTH_CHECK,$*,$$prefix) | sed 's/^/synthesis estimate: /'; \
	  macros=$$(grep -o 'RM_IHPSG13_[A-Za-z0-9_]*' $$prefix.v | sort -u | tr '\n' ' '); \
	  $(call EQUIV_REF,$*,rtl/build_$(PNR_BUILD).f,$$($(call SYNTH_PARAMETERS,$$prefix)),$$macros,$$work/equivalence) \
	    || { echo "FAIL $*: no reference for the equivalence check"; exit 1; }; \
	  echo "synthesis took $$((SECONDS - start)) s, macros: $$macros"; \
	  start=$$SECONDS; \
	  $(call PNR_CMD,$*,$$prefix.v,$$macros,$$work,$(PNR_CONFIG),$(or $(PNR_SDC_$*),$(PNR_SDC))) \
	    || { echo "FAIL $*: the layout flow stopped"; exit 1; }; \
	  echo "layout took $$((SECONDS - start)) s"; \
	  $(PYTHON) syn/pnr/check_reports.py --top $* $(call PNR_REPORTS,$$work,$*) || exit 1; \
	  start=$$SECONDS; \
	  $(call EQUIV_CMD,$*,$(call PNR_RESULTS,$$work,$*)/6_final.v,$$macros,$$work/equivalence) \
	    || { echo "FAIL $*: the routed netlist is not proved equal to the RTL"; exit 1; }; \
	  echo "equivalence took $$((SECONDS - start)) s"; \
	) > $$log 2>&1; \
	status=$$?; \
	if [ $$status -eq 0 ]; then echo "PASS $*" >> $$log; fi; \
	$(call JUDGE,$*,$$status,$$log,$@)

# Tests
#
# A unit test is dv/tests/unit/tb_NAME.sv with top module tb, compiled with
# the file list dv/tests/unit/tb_NAME.f beside it. It passes when the
# simulator exits 0 and the log holds the line "PASS tb_NAME".
# Top-level tests are added by dv/harness/harness.mk: each name in TOP_TESTS
# passes on exit 0 with the line "PASS <name>". A name without a rule of its
# own runs the command TOP_TEST_CMD_<name> after TOP_TEST_DEPS are built.
# The harness tests have their own rules, which make coverage shares.

TEST_DIR := $(BUILD_DIR)/test
# Unit tests whose design starts from random flip-flop values instead of
# unknowns, with the modules that do so
RANDOM_START_tb_cmp_coder := mlg_cmp_coder mlg_cmp_packer
RANDOM_START_tb_rtr_input := mlg_rtr_ingest mlg_rtr_queue mlg_tmr_copy
RANDOM_START_tb_rtr_input_small := mlg_rtr_ingest mlg_rtr_queue mlg_tmr_copy
KNOWN_FAILURES := dv/tests/known_failures.txt
UNIT_TESTS := $(basename $(notdir $(sort $(wildcard dv/tests/unit/tb_*.sv))))
TOP_TESTS ?=
TOP_TEST_DEPS ?=
include dv/harness/harness.mk
include dv/cmp/harness.mk
include dv/rtr/harness.mk
include dv/cmp/decoder/decoder.mk

UNIT_RESULTS := $(UNIT_TESTS:%=$(TEST_DIR)/unit/%.result)
TOP_RESULTS := $(TOP_TESTS:%=$(TEST_DIR)/top/%.result)

# Judge one log: $(call JUDGE,name,exit status,log,result)
JUDGE = if [ $(2) -eq 0 ] && grep -qxF "PASS $(1)" $(3) && ! grep -q "^FAIL $(1)" $(3); \
	then echo PASS > $(4); else echo FAIL > $(4); fi

$(TEST_DIR)/unit/%.result: FORCE
	@mkdir -p $(@D)
	@list=dv/tests/unit/$*.f; log=$(@D)/$*.log; \
	if [ -f $$list ]; then \
	  timeout $(TEST_TIMEOUT) $(call SIM_CMD,$$list,dv/tests/unit/$*.sv,$(TEST_SEED)) > $$log 2>&1; \
	  status=$$?; \
	else \
	  echo "FAIL $*: missing file list $$list" > $$log; \
	  status=1; \
	fi; \
	$(call JUDGE,$*,$$status,$$log,$@)

$(TEST_DIR)/top/%.result: $(TOP_TEST_DEPS) FORCE
	@mkdir -p $(@D)
	@log=$(@D)/$*.log; \
	$(if $(TOP_TEST_CMD_$*),timeout $(TEST_TIMEOUT) $(TOP_TEST_CMD_$*) > $$log 2>&1; status=$$?;,echo "FAIL $*: no TOP_TEST_CMD_$*" > $$log; status=1;) \
	$(call JUDGE,$*,$$status,$$log,$@)

test-results: $(UNIT_RESULTS) $(TOP_RESULTS)

# Print one line per test and the closing count; a missing result is a failure.
# Known failures (name and reason per line) are reported but do not fail the run.
define SUMMARIZE
passed=0; failed=0; known=0; \
for result in $(1); do \
  name=$$(basename $$result .result); \
  outcome=$$(cat $$result 2> /dev/null || echo FAIL); \
  reason=$$(awk -v name="$$name" '$$1 == name { $$1 = ""; sub(/^ +/, ""); print; exit }' $(wildcard $(KNOWN_FAILURES))); \
  listed=$$(awk -v name="$$name" '$$1 == name { print "yes"; exit }' $(wildcard $(KNOWN_FAILURES))); \
  if [ "$$outcome" = PASS ]; then \
    passed=$$((passed + 1)); \
    if [ -n "$$listed" ]; then echo "PASS $$name (listed as a known failure)"; else echo "PASS $$name"; fi; \
  elif [ -n "$$listed" ]; then \
    known=$$((known + 1)); \
    echo "KNOWN $$name: $$reason"; \
  else \
    failed=$$((failed + 1)); \
    echo "FAIL $$name (log: $${result%.result}.log)"; \
    grep -m 1 "^FAIL" $${result%.result}.log 2> /dev/null | sed 's/^/  /'; \
  fi; \
done; \
[ $$known -eq 0 ] || echo "$$known known failures"; \
echo "$$passed passed, $$failed failed"; \
[ $$failed -eq 0 ] && [ $$((passed + known)) -gt 0 ]
endef

# Formal proofs
#
# Every dv/formal/NAME.sby runs with all its tasks under build/formal. A proof
# passes only when SymbiYosys passes every task, so a failed, undecided or
# timed-out task fails it.

FORMAL_DIR := $(BUILD_DIR)/formal
# Proofs that fail today, each listed in the known issues with its reason.
# They stay out of make formal and run by name, for example
# make build/formal/NAME.result
FORMAL_HELD_OUT :=
FORMAL_PROOFS := $(filter-out $(FORMAL_HELD_OUT),$(basename $(notdir $(sort $(wildcard dv/formal/*.sby)))))
FORMAL_TIMEOUT ?= 900

# The longest proofs, started first
FORMAL_FIRST := mlg_memory_service_channels mlg_enc_maps_order mlg_presence_memory mlg_memory_service_host \
	mlg_top_contain mlg_rtr_service mlg_rtr_ring_order
FORMAL_RESULTS := $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(filter $(FORMAL_PROOFS),$(FORMAL_FIRST)) \
	$(filter-out $(FORMAL_FIRST),$(FORMAL_PROOFS))))

$(FORMAL_DIR)/%.result: dv/formal/%.sby FORCE
	@mkdir -p $(@D)
	@log=$(@D)/$*.log; \
	( cd dv/formal && timeout $(FORMAL_TIMEOUT) $(SBY) -f --prefix ../../$(FORMAL_DIR)/$* $*.sby ) > $$log 2>&1; \
	status=$$?; \
	if [ $$status -eq 0 ]; then echo "PASS $*"; \
	elif [ $$status -eq 124 ]; then printf 'FAIL %s: time limit of %s s\n' $* $(FORMAL_TIMEOUT); \
	else printf 'FAIL %s: exit status %s\n' $* $$status; fi >> $$log; \
	$(call JUDGE,$*,$$status,$$log,$@)

# Line and branch coverage of the RTL over all tests: make coverage
include dv/coverage.mk

# Netlist checks after make synth: make netlist-tmr, make netlist-sim
include dv/netlist/netlist.mk

# Mutation check
#
# Every row of dv/mutants/mutants.tsv is a one-line fault that is applied to
# a copy of the RTL under build/mutants and run against its unit test, which
# must fail. Rows of a unit whose test fails unmutated are not run and fail
# the check, and a survivor with a formal job in dv/mutants/equiv must be
# proved equivalent.

MUTANT_DIR := $(BUILD_DIR)/mutants
MUTANT_FLAGS ?=
SBY ?= sby

MUTANT_RESULT := $(MUTANT_DIR)/mutants.result

# The run shares the job slots of the calling make through its jobserver.
$(MUTANT_RESULT): FORCE
	@mkdir -p $(@D)
	@log=$(@D)/mutants.log; \
	dv/mutants/run.py --build $(MUTANT_DIR) --jobs $(JOBS) --test-timeout $(TEST_TIMEOUT) \
	  --sim '$(call SIM_CMD,{list},{tb},$(TEST_SEED))' \
	  --lint '$(VERILATOR) --lint-only -Wno-fatal -f {list} --top-module {top}' \
	  --prove '$(SBY) -f {sby}' $(MUTANT_FLAGS) > $$log 2>&1; \
	status=$$?; \
	if [ $$status -eq 0 ]; then echo "PASS mutants" >> $$log; fi; \
	$(call JUDGE,mutants,$$status,$$log,$@)

# Murphi models

MODEL_DIR := $(BUILD_DIR)/model
MODELS := $(basename $(notdir $(sort $(wildcard dv/model/murphi/*.m))))

model:
	@rm -rf $(MODEL_DIR)
	@$(if $(MODELS),$(MAKE) --no-print-directory -k -j$(JOBS) $(MODELS:%=$(MODEL_DIR)/%.result) || true)
	@$(call SUMMARIZE,$(MODELS:%=$(MODEL_DIR)/%.result))

$(MODEL_DIR)/%.result: dv/model/murphi/%.m FORCE
	@mkdir -p $(@D)
	@log=$(@D)/$*.log; \
	{ $(RUMUR) --output $(@D)/$*.c $< && \
	  $(CC) -O2 -mcx16 -o $(@D)/$* $(@D)/$*.c -lpthread && \
	  timeout $(MODEL_TIMEOUT) $(@D)/$*; } > $$log 2>&1; \
	status=$$?; \
	if [ $$status -eq 0 ]; then echo "PASS $*"; \
	elif [ $$status -eq 124 ]; then printf '\nFAIL %s: time limit of %s s\n' $* $(MODEL_TIMEOUT); \
	else printf '\nFAIL %s: exit status %s\n' $* $$status; fi >> $$log; \
	$(call JUDGE,$*,$$status,$$log,$@)

# Check goals
#
# The goals lint, elab, formal, mutants, coverage, test and test-top each
# give the results of their jobs in CHECK_JOBS_<goal>, what those need built
# first in CHECK_BUILDS_<goal>, the commands that clear their old results in
# CHECK_CLEAR_<goal>, and a recipe that judges them. The goals of one command
# run all their jobs together on JOBS slots. Every harness build has a lane
# of its own, which runs the build's tests as soon as it is done, those of
# HARNESS_FIRST_RESULTS first. The other builds run beside them, with lint and
# elab, and once every build is done one more lane runs the remaining jobs.
# Each lane starts the jobs named in CHECK_LONGEST first, in that order.
# Within one make a job whose build has just finished would start only after
# every other job that can run, which is why the lanes are sub-makes of their
# own. Each goal then prints its summary in the order given and fails on its
# own results, and a failed goal does not stop the ones after it.

CHECK_GOALS := lint elab formal mutants coverage test test-top
CHECK_ASKED ?= $(filter $(CHECK_GOALS),$(patsubst all,lint test elab,$(or $(MAKECMDGOALS),all)))
ifneq ($(CHECK_ASKED),)
MAKEFLAGS += -k
endif

CHECK_JOBS_lint := $(LINT_JOBS:%=$(LINT_DIR)/%.result)
CHECK_JOBS_elab := $(ELAB_JOBS:%=$(LINT_DIR)/%.result)
CHECK_JOBS_formal := $(FORMAL_RESULTS)
CHECK_JOBS_mutants := $(MUTANT_RESULT)
CHECK_JOBS_coverage := $(COVERAGE_RESULTS)
CHECK_JOBS_test := $(UNIT_RESULTS) $(TOP_RESULTS)
CHECK_JOBS_test-top := $(TOP_RESULTS)

CHECK_BUILDS_lint := $(CHECK_JOBS_lint)
CHECK_BUILDS_elab := $(CHECK_JOBS_elab)
CHECK_BUILDS_coverage := $(HARNESS_INSTRUMENTED_BINARIES) $(COVERAGE_UNIT_LONG:%=$(COVERAGE_DIR)/unit/%/Vtb)
CHECK_BUILDS_test := $(HARNESS_INSTRUMENTED_BINARIES) $(TOP_TEST_DEPS)
CHECK_BUILDS_test-top := $(CHECK_BUILDS_test)

CHECK_CLEAR_lint := rm -f $(CHECK_JOBS_lint) $(CHECK_JOBS_lint:.result=.log)
CHECK_CLEAR_elab := rm -f $(CHECK_JOBS_elab) $(CHECK_JOBS_elab:.result=.log)
CHECK_CLEAR_formal := rm -rf $(FORMAL_DIR)
CHECK_CLEAR_mutants := rm -f $(MUTANT_RESULT) $(MUTANT_RESULT:.result=.log)
CHECK_CLEAR_coverage := $(COVERAGE_CLEAR)
CHECK_CLEAR_test := rm -rf $(TEST_DIR)
CHECK_CLEAR_test-top := rm -rf $(TEST_DIR)/top

# The longest jobs by CPU time, longest first. The proofs and the mutation
# run lead, because they are the longest and spread their tasks over the
# free slots.
CHECK_LONGEST := mlg_rtr_queue_bound mlg_rtr_ring_order mlg_rtr_service mlg_enc_maps_order \
	mlg_memory_service_channels mlg_top_contain mlg_presence_memory mlg_memory_service_host mutants \
	upset_rate_default scrub_pass_time_default sequence_wrap_small aging_full_rate_default throughput_default upsets_default \
	scrub_repair_default isolation_rate_default rmw_upset_default isolation_default fairness_rtr \
	frame_sizes_default bands_k_default tb_encoder random_mix_default wrapper_safe_default malformed_default \
	reset_mid_packet_default upset_rate_rtr throughput_rtr fairness_rtr_small

# Words in their first order, each once
unique = $(if $(1),$(firstword $(1)) $(call unique,$(filter-out $(firstword $(1)),$(1))))
# $(call longest_first,jobs)
longest_first = $(call unique,$(foreach name,$(CHECK_LONGEST),$(filter %/$(name).result,$(1))) $(1))

CHECK_ALL := $(call unique,$(foreach goal,$(CHECK_ASKED),$(CHECK_JOBS_$(goal))))
CHECK_BUILDS := $(call unique,$(foreach goal,$(filter-out lint elab,$(CHECK_ASKED)) $(filter lint elab,$(CHECK_ASKED)), \
	$(CHECK_BUILDS_$(goal))))
CHECK_BUILD_STEPS := $(CHECK_BUILDS:%=check-build/%)
# $(call check_harness_jobs,build)
check_harness_jobs = $(filter $(CHECK_ALL),$(call unique,$(filter $($(1)_RESULTS),$(HARNESS_FIRST_RESULTS)) \
	$(call longest_first,$($(1)_RESULTS))))
CHECK_HARNESS_LANES := $(foreach build,$(HARNESS_BUILD_NAMES),$(if $(call check_harness_jobs,$(build)),check-harness/$(build)))
CHECK_REST := $(call longest_first,$(filter-out $(HARNESS_RESULTS) $(CHECK_BUILDS),$(CHECK_ALL)))

.PHONY: $(CHECK_GOALS) check-jobs check-lanes check-lane-rest $(CHECK_BUILD_STEPS) $(CHECK_HARNESS_LANES)

check-jobs:
	@$(foreach goal,$(CHECK_ASKED),$(CHECK_CLEAR_$(goal));)
	@echo "running $(words $(CHECK_ALL)) jobs of $(CHECK_ASKED) in $(JOBS) slots"
	@$(MAKE) --no-print-directory -j$(JOBS) CHECK_ASKED="$(CHECK_ASKED)" check-lanes || true

check-lanes: $(CHECK_HARNESS_LANES) check-lane-rest

# A build runs in a sub-make of its own, so that a failed one stops only its
# own tests.
$(CHECK_BUILD_STEPS): check-build/%:
	+@$(MAKE) --no-print-directory $* || true

define CHECK_HARNESS_RULE
check-harness/$(1): check-build/$(call HARNESS_INSTRUMENTED,$(1))
	+@$$(MAKE) --no-print-directory $$(call check_harness_jobs,$(1)) || true
endef
$(foreach build,$(CHECK_HARNESS_LANES:check-harness/%=%),$(eval $(call CHECK_HARNESS_RULE,$(build))))

check-lane-rest: $(CHECK_BUILD_STEPS)
	+@$(if $(CHECK_REST),$(MAKE) --no-print-directory $(CHECK_REST) || true,:)

lint: check-jobs
	@$(call LINT_SUMMARY,lint,$(LINT_JOBS))

elab: check-jobs
	@$(call LINT_SUMMARY,elab,$(ELAB_JOBS))

formal: check-jobs
	@$(call SUMMARIZE,$(FORMAL_RESULTS))

mutants: check-jobs
	@grep -v "^PASS mutants$$" $(MUTANT_RESULT:.result=.log) 2> /dev/null || true
	@$(call SUMMARIZE,$(MUTANT_RESULT))

coverage: check-jobs
	@$(COVERAGE_REPORT_CMD)

test: check-jobs
	@$(if $(TOP_TESTS),,echo "no top-level tests are listed")
	@$(call SUMMARIZE,$(UNIT_RESULTS) $(TOP_RESULTS))

test-top: check-jobs
	@$(call SUMMARIZE,$(TOP_RESULTS))

# Formatting

FORMAT_FILES = $(shell find rtl dv -name '*.v' -o -name '*.sv' | sort)

format:
	@$(FORMATTER) --inplace $(FORMAT_FILES)

format-check:
	@$(FORMATTER) --verify --inplace $(FORMAT_FILES)

clean:
	rm -rf $(BUILD_DIR)

FORCE:
