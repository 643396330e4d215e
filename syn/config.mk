# ============================================================================
# config.mk
# Layout settings for the stock OpenROAD flow
# ============================================================================

# make pnr sets DESIGN_NAME to one unit and gives its netlist in
# SYNTH_NETLIST_FILES.
export DESIGN_NAME     ?= zf_top
export DESIGN_NICKNAME  = $(DESIGN_NAME)
export PLATFORM         = asap7

ZF_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export VERILOG_FILES = $(addprefix $(ZF_ROOT)/,$(filter %.sv %.v,$(shell sed 's://.*::' $(ZF_ROOT)/rtl/zf_top.f)))
export SDC_FILE      = $(ZF_ROOT)/syn/zf.sdc

# ============================================================================
# Macros
# ============================================================================

export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeram_256x64.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# ============================================================================
# Corners
# ============================================================================

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Constraints and reports
# ============================================================================

# The reset net is buffered in the layout, so the constraints time it there.
export ZF_RESET_TIMED      = 1
export POST_FINAL_REPORT_TCL = $(ZF_ROOT)/syn/corner_report.tcl

# ============================================================================
# Floorplan and placement
# ============================================================================

# zf_regs, zf_rx_map and zf_sched are set by their ports (631, 16,755 and
# 18,076) rather than by their cells, so their cores are drawn larger to give
# the pins room.
UTILIZATION_zf_regs   = 10
UTILIZATION_zf_rx_map = 7
UTILIZATION_zf_sched  = 12

export CORE_UTILIZATION ?= $(or $(UTILIZATION_$(DESIGN_NAME)),40)
export PLACE_DENSITY    ?= 0.55
export TNS_END_PERCENT   = 100
export HOLD_SLACK_MARGIN = 20
