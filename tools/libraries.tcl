# ============================================================================
# libraries.tcl
# ASAP7 slow-corner libraries of synthesis
# ============================================================================

set platform  $::env(FLOW_HOME)/platforms/asap7
set lib_dir   $platform/lib/NLDM
set vt        RVT

# The first library sets the time unit, so the macro, in ns, is read last.
set libraries [list \
  $lib_dir/asap7sc7p5t_AO_${vt}_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_${vt}_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_${vt}_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_${vt}_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_${vt}_SS_nldm_211120.lib.gz \
  $lib_dir/fakeram_256x64.lib]
