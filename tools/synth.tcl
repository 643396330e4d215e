# ============================================================================
# synth.tcl
# gatesyn run of one unit at the slow corner
# ============================================================================
#
# gatesyn tools/synth.tcl TOP FILELIST SDC OUTDIR

lassign $argv top file_list sdc_file out_dir
if {$out_dir eq ""} {
  puts stderr "usage: gatesyn tools/synth.tcl TOP FILELIST SDC OUTDIR"
  exit 2
}
file mkdir $out_dir

# ============================================================================
# Libraries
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

set threads 4
if {[info exists ::env(SYNTH_THREADS)]} {
  set threads $::env(SYNTH_THREADS)
}
set_thread_count $threads

read_liberty {*}$libraries
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*}

# ============================================================================
# Sources
# ============================================================================

set sources  [list]
set includes [list]
set handle [open $file_list r]
foreach line [split [read $handle] "\n"] {
  regsub {//.*$} $line {} line
  regsub {#.*$}  $line {} line
  foreach word $line {
    if {[string match +incdir+* $word]} {
      foreach dir [split [string range $word 8 end] +] {
        if {$dir ne ""} { lappend includes $dir }
      }
    } elseif {[string match *.sv $word] || [string match *.v $word]} {
      lappend sources $word
    }
  }
}
close $handle

set_reset_inputs i_rst_n
set read_options [list -top $top]
foreach dir $includes {
  lappend read_options -include $dir
}
read_rtl {*}$read_options {*}$sources

# Modules named in SYNTH_KEEP are built in place, each with its own count
set keep [list]
if {[info exists ::env(SYNTH_KEEP)]} {
  set keep $::env(SYNTH_KEEP)
}
if {[llength $keep] > 0} {
  set_keep_hierarchy -in_place {*}$keep
}
link_design $top
read_sdc $sdc_file

# ============================================================================
# Build and report
# ============================================================================

synthesize -effort 2
write_netlist $out_dir/$top.v

puts "==== results $top"
report_results

# Worst path in full, the next endpoints by slack, and the figures behind the
# layout estimate, so that a unit alone and in place can be compared
puts "==== paths $top"
report_checks -digits 1
report_checks -path_count 20 -format end -digits 1
puts "==== estimate $top"
report_estimate

# Worst endpoint inside each kept place, named by its instance
if {[llength $keep] > 0} {
  set places [dict create]
  foreach cell [get_cells *] {
    set name [get_name $cell]
    set cut  [string first / $name]
    if {$cut > 0} {
      dict set places [string range $name 0 [expr {$cut - 1}]] 1
    }
  }
  puts "==== places $top"
  foreach place [lsort [dict keys $places]] {
    report_checks -to "$place/*" -format end -digits 1
  }
}
puts "==== cells $top"
report_cell_usage -flat
if {[llength $keep] > 0} {
  puts "==== modules $top"
  report_cell_usage
}
