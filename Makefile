# ============================================================================
# Makefile
# Lint, tests, synthesis checks and flows
# ============================================================================

SHELL          := /bin/bash
.DEFAULT_GOAL  := ci

BUILD          := build
RTL_LIST       := rtl/zf_top.f
TOP            := zf_top
PYTHON         ?= python3
VERILATOR      ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
SLANG          ?= slang
TEST_TIMEOUT   ?= 900
VERILATOR_JOBS ?= $(shell nproc)
UNIT_VLT_JOBS  ?= 2

# The C++ of the whole design takes minutes at the default -Os. -O1 on the
# evaluation code builds in less than half the time and runs about as fast.
VERILATOR_OPT  ?= -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

# Every Verilator test build counts lines, branches and cover groups, and
# every run leaves its counts beside its result for make coverage.
VERILATOR_COV  ?= --coverage-line --coverage-user
SYNTH_UNITS    := $(shell awk '!/^\#/ && NF >= 3 { print $$1 }' syn/units.txt)

MODEL_PYTHON   ?= $(PYTHON)

# ============================================================================
# Source lists
# ============================================================================

DEP_DIR        := $(BUILD)/deps
RTL_FILES      := $(if $(wildcard $(RTL_LIST)),$(shell sed -n 's:^\(rtl/[^ ]*\.sv\).*:\1:p' $(RTL_LIST)))

# $(call list_sources,LIST): a file list, the files it names and the headers
# (.svh, .h) in their folders and in its include folders. A target that reads
# a file list depends on all of these.
list_words    = $(if $(wildcard $(1)),$(shell sed 's://.*::' $(1)))
list_headers  = $(wildcard $(foreach folder,$(sort $(dir $(filter-out +%,$(1))) \
                  $(patsubst +incdir+%,%/,$(filter +incdir+%,$(1)))),$(folder)*.svh $(folder)*.h))
list_sources  = $(1) $(filter-out +%,$(call list_words,$(1))) $(call list_headers,$(call list_words,$(1)))

include tools/tools.mk
-include dv/model/model.mk
-include formal/formal.mk
-include dv/mutants/mutants.mk

# ============================================================================
# Tool check
# ============================================================================

# Every command that a target runs must be present. A missing one fails the
# target instead of skipping it.
define need_file
	@test -f $(1) || { echo "error: $(1) is missing" >&2; exit 1; }
endef

.PHONY: check-tools
check-tools:
	@for command in $(VERILATOR) $(VERILATOR_COVERAGE) $(SLANG) $(PYTHON) $(TOOL_COMMANDS); do \
	  command -v $$command > /dev/null || { echo "error: $$command not found on PATH" >&2; exit 1; }; \
	done

# ============================================================================
# Lint
# ============================================================================

LINT_DIR := $(BUILD)/lint

.PHONY: lint lint-verilator lint-slang lint-units
lint: lint-verilator lint-slang

lint-verilator: check-tools
	$(call need_file,$(RTL_LIST))
	@mkdir -p $(LINT_DIR)
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) \
	  dv/lint/zf_waivers.vlt -f $(RTL_LIST) 2>&1 | tee $(LINT_DIR)/verilator.log; \
	  exit $${PIPESTATUS[0]}

lint-slang: check-tools
	$(call need_file,$(RTL_LIST))
	@mkdir -p $(LINT_DIR)
	$(SLANG) --top $(TOP) -f dv/lint/slang.f -f $(RTL_LIST) 2>&1 | tee $(LINT_DIR)/slang.log; \
	  exit $${PIPESTATUS[0]}

# Each unit on its own, for a report by unit
lint-units: check-tools
	$(call need_file,$(RTL_LIST))
	@mkdir -p $(LINT_DIR)
	@for unit in $(SYNTH_UNITS); do \
	  if $(VERILATOR) --lint-only -Wall --top-module $$unit dv/lint/zf_waivers.vlt \
	      -f $(RTL_LIST) > $(LINT_DIR)/$$unit.log 2>&1; then echo "clean $$unit"; \
	  else echo "findings $$unit: $$(grep -c '^%' $(LINT_DIR)/$$unit.log) (see $(LINT_DIR)/$$unit.log)"; fi; \
	done

# ============================================================================
# Synthesis lint
# ============================================================================

ELAB_DIR := $(BUILD)/elab

.PHONY: elab
elab: check-tools
	$(call need_file,$(RTL_LIST))
	@mkdir -p $(ELAB_DIR)
	$(call elab_run,$(TOP),$(RTL_LIST)) 2>&1 | tee $(ELAB_DIR)/elab.log; \
	  exit $${PIPESTATUS[0]}

# ============================================================================
# Synthesis
# ============================================================================

SYNTH_DIR   := $(BUILD)/synth
SYNTH_SDC   := syn/zf.sdc
SYNTH_LOGS  := $(foreach unit,$(SYNTH_UNITS),$(SYNTH_DIR)/$(unit)/synth.log)
SYNTH_DEPS  := $(foreach unit,$(SYNTH_UNITS),$(DEP_DIR)/synth.$(unit).d)

# A unit is synthesized again only when a file of its own hierarchy, the file
# list, the constraints or the synthesis script has changed.
.PHONY: synth synth-units
synth: check-tools
	$(call need_file,$(RTL_LIST))
	@$(MAKE) --no-print-directory -k synth-units; status=$$?; \
	  $(call synth_summary,syn/units.txt,$(SYNTH_DIR),$(SYNTH_DIR)/summary.txt) || status=1; \
	  exit $$status

synth-units: $(SYNTH_LOGS)

# slang lists the files that the unit's hierarchy reads. Where it cannot, the
# log depends on every file of the list.
$(DEP_DIR)/synth.%.d: $(RTL_LIST) $(RTL_FILES)
	@mkdir -p $(@D)
	@$(SLANG) --top $* -DSYNTHESIS -f $(RTL_LIST) --parse-only -q --depfile-trim --Mall $@ \
	  --depfile-target $(SYNTH_DIR)/$*/synth.log > /dev/null 2>&1 \
	  || echo "$(SYNTH_DIR)/$*/synth.log: $(RTL_FILES)" > $@

ifneq ($(MAKECMDGOALS),clean)
include $(SYNTH_DEPS)
endif

# The full-size design keeps every unit in place, as the hierarchical layout
# settings of syn/config.mk do, so that its log also gives the count of each
# unit within the whole.
SYNTH_KEPT  := $(filter-out $(TOP),$(SYNTH_UNITS))

# The full-size run also times the reset, with the buffers that synthesis
# builds between the reset port and the units (syn/zf.sdc).
$(SYNTH_DIR)/$(TOP)/synth.log: export ZF_RESET_TIMED = 1

$(SYNTH_DIR)/%/synth.log: $(RTL_LIST) $(SYNTH_SDC) $(SYNTH_SCRIPTS)
	@mkdir -p $(@D)
	$(call synth_run,$*,$(RTL_LIST),$(SYNTH_SDC),$(@D),$(if $(filter $(TOP),$*),$(SYNTH_KEPT))) > $@.tmp 2>&1 \
	  || { tail -n 20 $@.tmp; echo "error: synthesis of $* failed" >&2; exit 1; }
	@mv $@.tmp $@
	@grep -E '^(cells|worst slack|reset fan-out slack) ' $@ | sed 's/^/$*: /'

# ============================================================================
# Tests
# ============================================================================

TEST_DIR    := $(BUILD)/test
RESULT_DIR  := $(TEST_DIR)/results
CHANNEL_DIR := $(BUILD)/channel

# Unit testbenches: dv/unit/NAME/files.f with top module tb_NAME
UNIT_NAMES  := $(patsubst dv/unit/%/files.f,%,$(wildcard dv/unit/*/files.f))

# Top-level scenarios: name, seed and the simulators that run it
TOP_TESTS   := dv/tests/tests.txt
TOP_SIM     := $(shell awk '!/^\#/ { for (i = 3; i <= NF; i++) if ($$i == "sim") print $$1 }' $(TOP_TESTS))
TOP_VLT     := $(shell awk '!/^\#/ { for (i = 3; i <= NF; i++) if ($$i == "verilator") print $$1 }' $(TOP_TESTS))
test_seed    = $(shell awk '$$1 == "$(1)" { print $$2 }' $(TOP_TESTS))

# Top-level testbench, its list with the model's DPI sources and the sources
# that every top-level build reads
TB_DIR     := $(BUILD)/tb
TB_LIST    := $(TB_DIR)/files.f
TB_VLT     := $(TB_DIR)/verilator/Vtb_zf_top
TB_SOURCES := $(call list_sources,$(RTL_LIST)) $(call list_sources,dv/tb/files.f) \
              $(MODEL_DPI_SRCS) $(MODEL_HDRS) $(MODEL_DPI_SVH)

# The top-level Verilator build is the longest step, so its tests come first.
RESULTS := $(foreach test,$(TOP_VLT),$(RESULT_DIR)/top.$(test).verilator.res) \
           $(foreach test,$(TOP_SIM),$(RESULT_DIR)/top.$(test).sim.res) \
           $(foreach unit,$(UNIT_NAMES),$(RESULT_DIR)/unit.$(unit).sim.res $(RESULT_DIR)/unit.$(unit).verilator.res) \
           $(RESULT_DIR)/model.res $(RESULT_DIR)/model.galois.res

# $(call record,RESULT,PASSWORD,COMMAND[,LIMIT]): runs COMMAND into the log
# beside RESULT within LIMIT seconds (TEST_TIMEOUT if not given) and writes
# PASS only if it exits 0 and prints the PASS line. Make
# runs a recipe line that names $(MAKE) even under -n, -q or -t, so such a run
# only prints the command and writes no result.
DRY_RUN := $(strip $(foreach flag,n q t,$(findstring $(flag),$(firstword -$(MAKEFLAGS)))))

ifneq ($(DRY_RUN),)
define record
	@echo "record $(notdir $(1:.res=)): $(strip $(3))"
endef
else
define record
	@mkdir -p $(dir $(1))
	@if timeout $(or $(strip $(4)),$(TEST_TIMEOUT)) bash -c '$(3)' > $(1:.res=.log) 2>&1 \
	    $(if $(2),&& grep -q '^$(2)' $(1:.res=.log)); then \
	  echo PASS > $(1); echo "PASS $(notdir $(1:.res=))"; \
	else \
	  echo FAIL > $(1); echo "FAIL $(notdir $(1:.res=)) (see $(1:.res=.log))"; \
	fi
endef
endif

.PHONY: test test-results
test: check-tools
	@rm -rf $(RESULT_DIR)
	@$(MAKE) --no-print-directory -k test-results || true
	@sh dv/tests/summary.sh $(RESULT_DIR) dv/tests/known_failures.txt $(RESULTS)

test-results: $(TB_VLT) $(RESULTS)

# Prerequisites that name the pattern's stem are expanded a second time.
.SECONDEXPANSION:

# Model tests
$(RESULT_DIR)/model.res: $(MODEL_TEST_INPUTS)
	$(call record,$@,,$(MAKE) --no-print-directory model-test)

# After the model tests, so that two make calls never build the model library
# at once
$(RESULT_DIR)/model.galois.res: $(RESULT_DIR)/model.res $(MODEL_GALOIS_INPUTS)
	$(call record,$@,,$(MAKE) --no-print-directory model-galois)

# Unit testbenches in both simulators
UNIT_VLT_DIR := $(BUILD)/unit

$(RESULT_DIR)/unit.%.sim.res: $$(call list_sources,dv/unit/$$*/files.f)
	$(call record,$@,PASS tb_$*,$(call sim_run,dv/unit/$*/files.f,tb_$*,1,))

$(RESULT_DIR)/unit.%.verilator.res: $$(call list_sources,dv/unit/$$*/files.f)
	@mkdir -p $(UNIT_VLT_DIR)/$*/obj
	$(call record,$@,PASS tb_$*,\
	  $(VERILATOR) --binary --timing --assert -Wno-fatal -j $(UNIT_VLT_JOBS) $(VERILATOR_OPT) \
	    $(VERILATOR_COV) -Mdir $(UNIT_VLT_DIR)/$*/obj -o Vtb_$* --top-module tb_$* -f dv/unit/$*/files.f \
	  && $(UNIT_VLT_DIR)/$*/obj/Vtb_$* +verilator+seed+1 +verilator+coverage+file+$(@:.res=.dat))

# Top-level testbench. The list is written by a function, not a rule, so that
# the Verilator build can start as the first job of a parallel run.
define write_tb_list
	@mkdir -p $(dir $(1))
	@{ cat $(RTL_LIST); echo "+incdir+dv/model"; \
	   for source in $(MODEL_DPI_SRCS); do echo "$$source"; done; \
	   cat dv/tb/files.f; } > $(1)
endef

$(TB_LIST): $(RTL_LIST) dv/tb/files.f $(wildcard dv/model/model.mk)
	$(call write_tb_list,$@)

$(CHANNEL_DIR)/%.txt: dv/channel/zf_channel.py $(TOP_TESTS)
	@mkdir -p $(@D)
	$(PYTHON) dv/channel/zf_channel.py --scenario $* --seed $(call test_seed,$*) --out $@

.PRECIOUS: $(CHANNEL_DIR)/%.txt

$(TB_VLT): $(TB_SOURCES)
	$(call write_tb_list,$(@D)/files.f)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -j $(VERILATOR_JOBS) $(VERILATOR_OPT) \
	  $(VERILATOR_COV) --x-assign unique --x-initial unique -CFLAGS -I$(CURDIR)/dv/model \
	  -Mdir $(@D) -o Vtb_zf_top --top-module tb_zf_top -f $(@D)/files.f \
	  > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

# Every scenario starts from a random state of every flop and RAM model, in
# the event-driven simulator from the scenario's seed and in Verilator from
# its own.
$(RESULT_DIR)/top.%.sim.res: $(TB_LIST) $(TB_SOURCES) $(CHANNEL_DIR)/%.txt
	$(call record,$@,PASS tb_zf_top,$(call sim_run,$(TB_LIST),tb_zf_top,$(call test_seed,$*),\
	  $(call sim_random_state,$(call test_seed,$*),$(TOP)) \
	  +test=$* +seed=$(call test_seed,$*) +channel=$(CHANNEL_DIR)/$*.txt))

$(RESULT_DIR)/top.%.verilator.res: $(TB_VLT) $(CHANNEL_DIR)/%.txt
	$(call record,$@,PASS tb_zf_top,$(TB_VLT) +verilator+seed+$(call test_seed,$*) \
	  +verilator+rand+reset+2 +verilator+coverage+file+$(@:.res=.dat) \
	  +test=$* +seed=$(call test_seed,$*) +channel=$(CHANNEL_DIR)/$*.txt)

# ============================================================================
# Stress
# ============================================================================

# The stress scenarios of tests.txt run 8 errored blocks in make test and
# STRESS_BLOCKS here, in both simulators. Each log ends with the latest lane
# step after its boundary, which the summary repeats.
STRESS_BLOCKS  ?= 24
STRESS_TESTS   := $(shell awk '!/^\#/ && $$1 ~ /^stress_/ { print $$1 }' $(TOP_TESTS))
STRESS_DIR     := $(BUILD)/stress/$(STRESS_BLOCKS)
STRESS_RESULTS := $(foreach test,$(STRESS_TESTS),$(STRESS_DIR)/top.$(test).verilator.res \
                    $(STRESS_DIR)/top.$(test).sim.res)

.PHONY: stress stress-results
stress: check-tools
	@rm -f $(STRESS_RESULTS)
	@$(MAKE) --no-print-directory -k stress-results || true
	@grep -H "^latest lane step" $(STRESS_RESULTS:.res=.log) | sed 's:^$(STRESS_DIR)/::' || true
	@sh dv/tests/summary.sh $(STRESS_DIR) dv/tests/known_failures.txt $(STRESS_RESULTS)

stress-results: $(TB_VLT) $(STRESS_RESULTS)

$(STRESS_DIR)/%.txt: dv/channel/zf_channel.py $(TOP_TESTS)
	@mkdir -p $(@D)
	$(PYTHON) dv/channel/zf_channel.py --scenario $* --seed $(call test_seed,$*) \
	  --blocks $(STRESS_BLOCKS) --out $@

.PRECIOUS: $(STRESS_DIR)/%.txt

$(STRESS_DIR)/top.%.sim.res: $(TB_LIST) $(TB_SOURCES) $(STRESS_DIR)/%.txt
	$(call record,$@,PASS tb_zf_top,$(call sim_run,$(TB_LIST),tb_zf_top,$(call test_seed,$*),\
	  $(call sim_random_state,$(call test_seed,$*),$(TOP)) \
	  +test=$* +seed=$(call test_seed,$*) +channel=$(STRESS_DIR)/$*.txt +blocks=$(STRESS_BLOCKS)))

$(STRESS_DIR)/top.%.verilator.res: $(TB_VLT) $(STRESS_DIR)/%.txt
	$(call record,$@,PASS tb_zf_top,$(TB_VLT) +verilator+seed+$(call test_seed,$*) \
	  +verilator+rand+reset+2 +verilator+coverage+file+$(@:.res=.dat) +test=$* \
	  +seed=$(call test_seed,$*) +channel=$(STRESS_DIR)/$*.txt +blocks=$(STRESS_BLOCKS))
# Netlist simulation
# ============================================================================

# The full-size netlist of make synth runs in the top-level testbench from x
# in every flop and macro word, with the macro model and the known-output
# checks of dv/gate. make gate runs one scenario bit exact against the model.
# The x-start check runs a scenario with register reads under traffic and is
# part of make ci.
GATE_DIR      := $(BUILD)/gate
GATE_LOG      := $(SYNTH_DIR)/$(TOP)/synth.log
GATE_NETLIST  := $(SYNTH_DIR)/$(TOP)/$(TOP).v
GATE_LIST     := $(GATE_DIR)/files.f
GATE_TEST     ?= awgn
XSTART_TEST   ?= apb_first_cycle
GATE_RESULT   := $(GATE_DIR)/gate.$(GATE_TEST).res
XSTART_RESULT := $(RESULT_DIR)/xstart.res
RTL_PACKAGES  := $(filter %_pkg.sv,$(RTL_FILES))
GATE_SOURCES  := $(GATE_LOG) $(RTL_PACKAGES) $(call list_sources,dv/gate/files.f) \
                 $(call list_sources,dv/tb/files.f) $(MODEL_DPI_SRCS) $(MODEL_HDRS) $(MODEL_DPI_SVH)

# The netlist takes the place of the RTL modules. The packages stay, for the
# testbench.
$(GATE_LIST): $(RTL_LIST) dv/tb/files.f dv/gate/files.f $(wildcard dv/model/model.mk)
	@mkdir -p $(@D)
	@{ for package in $(RTL_PACKAGES); do echo "$$package"; done; \
	   echo "+incdir+dv/model"; \
	   for source in $(MODEL_DPI_SRCS); do echo "$$source"; done; \
	   echo "$(GATE_NETLIST)"; cat dv/gate/files.f dv/tb/files.f; } > $@

gate_run = $(call netlist_sim_run,$(GATE_LIST),tb_zf_top,$(call test_seed,$(1)),\
             +test=$(1) +seed=$(call test_seed,$(1)) +channel=$(CHANNEL_DIR)/$(1).txt $(2))

$(GATE_RESULT): $(GATE_LIST) $(GATE_SOURCES) $(CHANNEL_DIR)/$(GATE_TEST).txt
	$(call need_file,$(GATE_NETLIST))
	$(call record,$@,PASS tb_zf_top,$(call gate_run,$(GATE_TEST)))

$(XSTART_RESULT): $(GATE_LIST) $(GATE_SOURCES) $(CHANNEL_DIR)/$(XSTART_TEST).txt
	$(call need_file,$(GATE_NETLIST))
	$(call record,$@,PASS tb_zf_top,$(call gate_run,$(XSTART_TEST),+status_reads))

.PHONY: gate xstart
gate: check-tools
	@rm -f $(GATE_RESULT)
	@$(MAKE) --no-print-directory $(GATE_RESULT)
	@grep -qx PASS $(GATE_RESULT)

xstart: check-tools
	@rm -f $(XSTART_RESULT)
	@$(MAKE) --no-print-directory $(XSTART_RESULT)
	@grep -qx PASS $(XSTART_RESULT)

# ============================================================================
# Model targets
# ============================================================================

ifeq ($(wildcard dv/model/model.mk),)
.PHONY: model-test model-galois ber
model-test model-galois ber:
	@echo "error: dv/model/model.mk is missing, so $@ cannot run" >&2; exit 1
endif

# Cycle models of the flip path (specification, sections 9.2 and 9.3)
.PHONY: flip-model
flip-model: scripts/flip_service.py scripts/flip_store.py
	$(PYTHON) scripts/flip_service.py
	$(PYTHON) scripts/flip_store.py

# ============================================================================
# Flows not yet in place
# ============================================================================

ifeq ($(wildcard formal/formal.mk),)
.PHONY: formal
formal:
	@echo "error: formal/formal.mk is missing, so formal cannot run" >&2; exit 1
FORMAL_NAMES :=
endif

ifeq ($(wildcard dv/mutants/mutants.mk),)
.PHONY: mutants
mutants:
	@echo "error: dv/mutants/mutants.mk is missing, so mutants cannot run" >&2; exit 1
endif

# ============================================================================
# Layout
# ============================================================================

# Each unit is laid out alone from syn/config.mk and syn/zf.sdc. The units
# that the lane rework leaves alone come first, then zf_bufctl with the macros.
PNR_DIR     := $(BUILD)/pnr
PNR_UNITS   := zf_rx_out zf_regs zf_rx_align zf_inner zf_tx zf_rx_map zf_bufctl \
               zf_sched zf_outer zf_xupd
PNR_CORES   ?= 4
PNR_INPUTS  := syn/config.mk syn/zf.sdc syn/corner_report.tcl
PNR_REPORT  := scripts/pnr_report.py
PNR_RESULTS := $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit)/pnr.res)
PNR_DEPS    := $(foreach unit,$(PNR_UNITS),$(DEP_DIR)/pnr.$(unit).d)
pnr_final    = $(PNR_DIR)/$(1)/flow/results/asap7/$(1)/base/6_final.v

.PHONY: pnr pnr-units pnr-check-tools
pnr: pnr-check-tools
	@$(MAKE) --no-print-directory -k pnr-units; \
	  $(PYTHON) $(PNR_REPORT) $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit)/flow)

pnr-units: $(PNR_RESULTS)

pnr-check-tools:
	@for command in $(PNR_COMMANDS) $(PYTHON); do \
	  command -v $$command > /dev/null || { echo "error: $$command not found on PATH" >&2; exit 1; }; \
	done
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || { echo "error: FLOW_HOME is not set" >&2; exit 1; }

$(DEP_DIR)/pnr.%.d: $(RTL_LIST) $(RTL_FILES)
	@mkdir -p $(@D)
	@$(SLANG) --top $* -DSYNTHESIS -f $(RTL_LIST) --parse-only -q --depfile-trim --Mall $@ \
	  --depfile-target $(PNR_DIR)/$*/netlist.v > /dev/null 2>&1 \
	  || echo "$(PNR_DIR)/$*/netlist.v: $(RTL_FILES)" > $@

ifneq ($(filter pnr pnr-units $(PNR_DIR)/%,$(MAKECMDGOALS)),)
include $(PNR_DEPS)
endif

# Layout netlist of one unit, synthesized with the layout's constraints
$(PNR_DIR)/%/netlist.v: $(RTL_LIST) $(SYNTH_SDC) $(PNR_TOOL_SCRIPTS)
	@rm -rf $(@D)/stages
	@mkdir -p $(@D)
	$(call pnr_synth_run,$*,$(RTL_LIST),$(SYNTH_SDC),$(@D)) > $(@D)/netlist.log 2>&1 \
	  || { tail -n 20 $(@D)/netlist.log; echo "error: synthesis of $* failed" >&2; rm -f $@; exit 1; }

# Layout of one unit, from a fresh work folder, and its report. A layout that
# stops or misses a limit writes FAIL, so that make pnr goes on to the others.
$(PNR_DIR)/%/pnr.res: $(PNR_DIR)/%/netlist.v $(PNR_INPUTS) $(PNR_REPORT) $(PNR_TOOL_SCRIPTS)
	@rm -rf $(@D)/flow $@
	@echo "layout $*"
	@$(call pnr_flow_run,$*,$<,$(@D)/flow,$(PNR_CORES)) > $(@D)/flow.log 2>&1 \
	  || echo "error: the flow stopped, see $(@D)/flow.log" >&2
	@if $(PYTHON) $(PNR_REPORT) $(@D)/flow > $(@D)/report.txt 2>&1; then \
	  echo PASS > $@; else echo FAIL > $@; fi
	@cat $(@D)/report.txt; echo "$$(cat $@) $*"

# Proof that the routed netlist equals the RTL, outside CI
$(PNR_DIR)/%/eq.res: $(PNR_DIR)/%/pnr.res $(PNR_EQ_SCRIPTS)
	@rm -f $@
	@test -f $(call pnr_final,$*) || { echo "error: no routed netlist of $*" >&2; echo FAIL > $@; exit 1; }
	@if $(call pnr_eq_run,$*,$(RTL_LIST),$(call pnr_final,$*),$(PNR_DIR)/$*/stages,$(PNR_DIR)/$*/eq) \
	    > $(PNR_DIR)/$*/eq.log 2>&1 && grep -q '^EQUIVALENT' $(PNR_DIR)/$*/eq.log; then \
	  echo PASS > $@; else echo FAIL > $@; fi
	@cat $(PNR_DIR)/$*/eq.log; echo "$$(cat $@) $*"

.PRECIOUS: $(PNR_DIR)/%/netlist.v

# ============================================================================
# Coverage
# ============================================================================

# Line, branch and cover group counts of every Verilator test run, unit and
# top level, merged and reported per unit. The target fails when a unit or the
# whole RTL is below 90% of lines or of branches, a bin of the plan list is
# missing or not hit, the counts hold a bin the list lacks, a unit has no
# points or the counts cannot be read.
COVERAGE_DIR  := $(BUILD)/coverage
VLT_RESULTS   := $(filter %.verilator.res,$(RESULTS))
COVERAGE_DATS  = $(wildcard $(RESULT_DIR)/*.verilator.dat)

.PHONY: coverage coverage-report
coverage: check-tools
	@rm -rf $(RESULT_DIR)
	@$(MAKE) --no-print-directory -k $(TB_VLT) $(VLT_RESULTS) || true
	@$(MAKE) --no-print-directory coverage-report

coverage-report:
	@test -n "$(COVERAGE_DATS)" || { echo "error: no coverage counts in $(RESULT_DIR)" >&2; exit 1; }
	@rm -rf $(COVERAGE_DIR)
	@mkdir -p $(COVERAGE_DIR)
	$(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_DATS)
	$(VERILATOR_COVERAGE) --write-info $(COVERAGE_DIR)/merged.info $(COVERAGE_DIR)/merged.dat
	$(VERILATOR_COVERAGE) --annotate $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/merged.dat \
	  > $(COVERAGE_DIR)/annotate.log
	$(PYTHON) dv/coverage/zf_coverage.py --units syn/units.txt --bins dv/coverage/plan_bins.txt \
	  --runs $(words $(COVERAGE_DATS)) \
	  $(COVERAGE_DIR)/merged.dat > $(COVERAGE_DIR)/report.txt; status=$$?; \
	  cat $(COVERAGE_DIR)/report.txt; exit $$status

# ============================================================================
# CI
# ============================================================================

# Lint and synthesis lint are counted with the tests, so the closing line of
# make test covers every check.

# Every proof is a test of its own. Without the proof list, one result stands
# for make formal, which then fails.
FORMAL_RESULTS := $(if $(FORMAL_NAMES),$(foreach name,$(FORMAL_NAMES),$(RESULT_DIR)/formal.$(name).res),\
                    $(RESULT_DIR)/formal.res)

.PHONY: ci ci-results
# Proofs of the mutant rows that no test can kill, named in their waivers
MUTANT_PROOFS := $(patsubst %,$(BUILD)/proof/mutant.%.res,\
                   $(shell awk -F'\t' '$$10 ~ /build\/proof\/mutant/ { print $$1 }' dv/mutants/mutants.tsv))

ci: check-tools
	@rm -rf $(RESULT_DIR) $(MUTANT_PROOFS)
	@$(MAKE) --no-print-directory -k ci-results || true
	@sh dv/tests/summary.sh $(RESULT_DIR) dv/tests/known_failures.txt \
	  $(RESULT_DIR)/lint.res $(RESULT_DIR)/elab.res $(RESULT_DIR)/mutants.res $(FORMAL_RESULTS) \
	  $(MUTANT_PROOFS) $(RESULTS) $(XSTART_RESULT) $(RESULT_DIR)/coverage.res

# The proofs come first, because each takes minutes on one core.
ci-results: $(FORMAL_RESULTS) $(MUTANT_PROOFS) $(TB_VLT) $(RESULT_DIR)/lint.res $(RESULT_DIR)/elab.res \
  $(RESULT_DIR)/mutants.res $(RESULTS) $(XSTART_RESULT) $(RESULT_DIR)/coverage.res

$(RESULT_DIR)/lint.res: $(call list_sources,$(RTL_LIST)) dv/lint/zf_waivers.vlt dv/lint/slang.f
	$(call record,$@,,$(MAKE) --no-print-directory lint)

$(RESULT_DIR)/formal.res:
	$(call record,$@,,$(MAKE) --no-print-directory formal)

$(RESULT_DIR)/formal.%.res: $$(call formal_inputs,$$*) | $(FORMAL_STAMP)
	$(call record,$@,PASS $*,$(MAKE) --no-print-directory formal-$*,$(call formal_record_limit,$*))

$(RESULT_DIR)/elab.res: $(call list_sources,$(RTL_LIST))
	$(call record,$@,,$(MAKE) --no-print-directory elab)

# The report of the counts that the Verilator runs above left
$(RESULT_DIR)/coverage.res: $(VLT_RESULTS) dv/coverage/zf_coverage.py syn/units.txt dv/coverage/plan_bins.txt
	$(call record,$@,PASS coverage,$(MAKE) --no-print-directory coverage-report)

# Mutants of the units whose own tests pass
$(RESULT_DIR)/mutants.res: $(MUTANT_INPUTS)
	$(call record,$@,,$(MAKE) --no-print-directory mutants)

.PHONY: clean
clean:
	rm -rf $(BUILD)
