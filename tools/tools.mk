# ============================================================================
# tools.mk
# Simulator, synthesis and equivalence commands
# ============================================================================

POPPY   ?= poppy
GATESYN ?= gatesyn
EQCHECK ?= eqcheck
LAYPNR  ?= laypnr

TOOL_COMMANDS := $(POPPY) $(GATESYN) $(EQCHECK)
PNR_COMMANDS  := $(GATESYN) $(LAYPNR) $(EQCHECK)

ASAP7_DIR  = $(FLOW_HOME)/platforms/asap7
MACRO_HDL  = $(ASAP7_DIR)/verilog/fakeram_256x64.v
GATE_HDL   = $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v
GATE_CELL  = ICGx1_ASAP7_75t_R

# ============================================================================
# Simulation
# ============================================================================

# $(call sim_run,FILELIST,TOP,SEED,EXTRA)
sim_run = $(POPPY) sim -f $(1) --top $(2) --seed $(3) $(4)

# Extra arguments for a random start state of one module: $(call sim_random_state,SEED,MODULE)
sim_random_state = --two-state=random:$(1) --two-state-module $(2)

# ============================================================================
# Netlist simulation
# ============================================================================

# Functional cell models of the kit, read as libraries
NETLIST_CELL_HDL = $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v))
NETLIST_THREADS ?= 2

# $(call netlist_sim_run,FILELIST,TOP,SEED,EXTRA): timing is off and no
# start state is given, so every flop and macro word starts at x.
netlist_sim_run = $(POPPY) sim -f $(1) $(addprefix -v ,$(NETLIST_CELL_HDL)) --top $(2) \
                  --seed $(3) -nospecify --threads $(NETLIST_THREADS) \
                  --build-threads $(NETLIST_THREADS) $(4)

# ============================================================================
# Synthesis lint and synthesis
# ============================================================================

# $(call elab_run,TOP,FILELIST)
# The wrapper's synthesis branch names the gate cell, which is read from the
# platform's cell models and kept as a black box. Boxing the wrapper instead
# leaves the cell undefined and makes every enable register look like a clock
# source (SV-258).
elab_run = $(GATESYN) lint --top $(1) --rules chip --no-latches --portable \
           --ours $(MACRO_HDL) --ours $(GATE_HDL) --blackbox fakeram_256x64 \
           --blackbox $(GATE_CELL) -f $(2)

# $(call synth_run,TOP,FILELIST,SDC,OUTDIR[,KEPT]): KEPT names modules that are
# built in place and counted apart. Such a run also times the reset tree of
# its netlist as written.
synth_run = $(if $(5),{ SYNTH_KEEP="$(strip $(5))" )$(GATESYN) tools/synth.tcl $(1) $(2) $(3) $(4)$(if $(5), \
            && $(GATESYN) tools/reset_fanout.tcl $(1) $(4)/$(1).v $(3); })

# Files that every synthesis log depends on, beside its sources
SYNTH_SCRIPTS := tools/synth.tcl tools/libraries.tcl tools/reset_fanout.tcl

# $(call synth_summary,UNITS,SYNTHDIR,OUTFILE)
synth_summary = sh tools/synth_summary.sh $(1) $(2) $(3)

# ============================================================================
# Equivalence and layout
# ============================================================================

# $(call eq_run,JOB)
eq_run = $(EQCHECK) --config $(1)

# The layout uses the stock flow with the router in place of openroad.
PNR_EXE = $(shell command -v $(LAYPNR))

# Slow RVT cells, with the macro last because its Liberty is in ns
PNR_LIB_DIR = $(ASAP7_DIR)/lib/NLDM
PNR_LIBS    = $(addprefix $(PNR_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                fakeram_256x64.lib)

# $(call pnr_synth_run,TOP,FILELIST,SDC,OUTDIR): the layout netlist of one
# unit, with registers kept in their own polarity and the stages that guide
# the proof of the routed netlist
pnr_synth_run = $(GATESYN) --top $(1) $(addprefix --lib ,$(PNR_LIBS)) --threads $(or $(SYNTH_THREADS),2) \
                --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' \
                --reset i_rst_n --same-polarity --sdc $(3) --stages $(4)/stages -o $(4)/netlist.v -f $(2)

# $(call pnr_flow_run,TOP,NETLIST,WORKDIR,CORES): the stock flow from the
# netlist to GDS
pnr_flow_run = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
               DESIGN_NAME=$(1) SYNTH_NETLIST_FILES=$(abspath $(2)) WORK_HOME=$(abspath $(3)) \
               OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(4) finish

# $(call pnr_eq_run,TOP,FILELIST,ROUTED,STAGES,OUTDIR): proves the routed
# netlist equal to the RTL
pnr_eq_run = $(PYTHON) tools/eq_layout.py --top $(1) --list $(2) --netlist $(3) --stages $(4) \
             --out $(5) $(addprefix --lib ,$(PNR_LIBS))

# Files that a layout netlist and its proof depend on, beside the sources
PNR_TOOL_SCRIPTS := tools/tools.mk
PNR_EQ_SCRIPTS   := tools/tools.mk tools/eq_layout.py tools/eq_common.py

# $(call eq_mutant_run,ID,TABLE,OUTDIR): proves that the mutant row ID of
# TABLE equals its RTL, the mutant synthesized against the unmutated RTL.
eq_mutant_run = $(PYTHON) tools/eq_mutant.py --id $(1) --table $(2) --out $(3) \
                --sdc syn/zf.sdc --threads $(or $(SYNTH_THREADS),2)

# Proof of a mutant row that no test can kill: make build/proof/mutant.m47.res
$(BUILD)/proof/mutant.%.res: dv/mutants/mutants.tsv tools/eq_mutant.py tools/eq_common.py $(wildcard rtl/*.sv) \
  syn/zf.sdc
	$(call record,$@,EQUIVALENT,$(call eq_mutant_run,$*,dv/mutants/mutants.tsv,$(BUILD)/proof/mutant.$*))
