# ============================================================================
# tools.mk
# Simulator, synthesis and equivalence commands
# ============================================================================

POPPY   ?= poppy
GATESYN ?= gatesyn
EQCHECK ?= eqcheck
LAYPNR  ?= laypnr

TOOL_COMMANDS := $(POPPY) $(GATESYN)

ASAP7_DIR  = $(FLOW_HOME)/platforms/asap7
MACRO_HDL  = $(ASAP7_DIR)/verilog/fakeram_256x64.v
SEQ_HDL    = $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v

# ============================================================================
# Simulation
# ============================================================================

# $(call sim_run,FILELIST,TOP,SEED,EXTRA)
sim_run = $(POPPY) sim -f $(1) --top $(2) --seed $(3) $(4)

# Extra arguments for a random start state of one module: $(call sim_random_state,SEED,MODULE)
sim_random_state = --two-state=random:$(1) --two-state-module $(2)

# ============================================================================
# Synthesis lint and synthesis
# ============================================================================

# $(call elab_run,TOP,FILELIST)
# The wrapper's integrated clock gate cell is declared by the platform's cell
# model and kept as a black box, as is the wrapper itself.
elab_run = $(GATESYN) lint --top $(1) --rules chip --no-latches --portable \
           --ours $(MACRO_HDL) --blackbox fakeram_256x64 --blackbox zf_clock_gate \
           --ours $(SEQ_HDL) --blackbox ICGx1_ASAP7_75t_R -f $(2)

# $(call synth_run,TOP,FILELIST,SDC,OUTDIR)
synth_run = $(GATESYN) tools/synth.tcl $(1) $(2) $(3) $(4)

# $(call synth_summary,UNITS,SYNTHDIR,OUTFILE)
synth_summary = sh tools/synth_summary.sh $(1) $(2) $(3)

# ============================================================================
# Equivalence and layout
# ============================================================================

# $(call eq_run,JOB)
eq_run = $(EQCHECK) --config $(1)

# The layout uses the stock flow with the router in place of openroad.
PNR_EXE = $(shell command -v $(LAYPNR))
