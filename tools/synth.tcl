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

source [file join [file dirname [info script]] libraries.tcl]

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

# ============================================================================
# Unit borders
# ============================================================================

# The constraints give each side of a unit port a quarter of the period. In
# the full-size design every net of zf_top that is not a port joins two kept
# places. The launch side runs from the clock edge to the output pin that
# drives such a net, and the receive side from an input pin on it to the
# capturing register, with its setup time. Both are timed as maximum delays
# of a quarter period, without the clock uncertainty, which the whole path
# carries once. This comes last, because the delays cut the paths for every
# later report.
if {[llength $keep] > 0} {
  set budget [expr {0.25 * [get_property [get_clocks core_clk] period]}]
  set launch_pins  [dict create]
  set receive_pins [dict create]
  foreach net [get_nets *] {
    set name [get_full_name $net]
    if {[string first / $name] >= 0 || [llength [get_ports -quiet $name]] > 0} {
      continue
    }
    set source ""
    set from   ""
    set sinks  [dict create]
    foreach pin [get_pins -of_objects $net] {
      set path  [split [get_full_name $pin] /]
      set place [expr {[llength $path] > 2 ? [lindex $path 0] : "top"}]
      if {[get_property $pin direction] eq "output"} {
        set source $pin
        set from   $place
      } else {
        dict lappend sinks $place $pin
      }
    }
    if {$source eq ""} { continue }

    # The few cells of zf_top itself count as a place of their own
    dict for {place pins} $sinks {
      if {$place eq $from} { continue }
      if {$from ne "top"} { dict lappend launch_pins "$from $place" $source }
      if {$place ne "top"} { dict lappend receive_pins "$from $place" {*}$pins }
    }
  }
  set all_launch  [list]
  set all_receive [list]
  dict for {pair pins} $launch_pins  { lappend all_launch  {*}$pins }
  dict for {pair pins} $receive_pins { lappend all_receive {*}$pins }
  unset_clock_uncertainty -setup [get_clocks core_clk]

  puts "==== borders $top"
  puts "budget [format %.1f $budget] ps a side, [llength $all_launch] output and [llength $all_receive] input pins"
  set_max_delay $budget -to $all_launch
  puts "---- launch side, worst endpoint of each pair of places"
  dict for {pair pins} $launch_pins {
    puts "pair [join $pair { -> }], [llength $pins] pins"
    report_checks -to $pins -format end -digits 1
  }
  puts "---- launch side over the budget"
  report_checks -to $all_launch -slack_max 0 -path_count 50 -format end -digits 1
  report_checks -to $all_launch -digits 1
  unset_path_exceptions -to $all_launch

  set_max_delay $budget -from $all_receive
  puts "---- receive side, worst endpoint of each pair of places"
  dict for {pair pins} $receive_pins {
    puts "pair [join $pair { -> }], [llength $pins] pins"
    report_checks -from $pins -format end -digits 1
  }
  puts "---- receive side over the budget"
  report_checks -from $all_receive -slack_max 0 -path_count 50 -format end -digits 1
  report_checks -from $all_receive -digits 1
}
