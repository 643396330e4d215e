# ============================================================================
# reset_fanout.tcl
# gatesyn timing of the reset tree of a netlist
# ============================================================================
#
# gatesyn tools/reset_fanout.tcl TOP NETLIST SDC

lassign $argv top netlist sdc_file
if {$sdc_file eq ""} {
  puts stderr "usage: gatesyn tools/reset_fanout.tcl TOP NETLIST SDC"
  exit 2
}

# ============================================================================
# Netlist as written
# ============================================================================

# The netlist is timed as it stands, with the buffers that synthesis built on
# the reset and with every load of a wide net. The levels are flattened, so
# a cell inside a kept unit is named by its instance and a dot.
source [file join [file dirname [info script]] libraries.tcl]
read_liberty {*}$libraries
read_verilog $netlist
link_design -as_written $top
read_sdc $sdc_file

set reset_port i_rst_n
set budget [expr {0.25 * [get_property [get_clocks core_clk] period]}]

# ============================================================================
# Reset pins of the units
# ============================================================================

# The reset runs through buffers and inverters of the top level. The first
# pins that it reaches inside a unit stand for the unit's reset pin.
set entry [dict create]
set tree  [list]
set nets  [list [get_nets $reset_port]]
while {[llength $nets] > 0} {
  set net  [lindex $nets 0]
  set nets [lrange $nets 1 end]
  foreach pin [get_pins -of_objects $net] {
    if {[get_property $pin direction] ne "input"} { continue }
    set cell [get_cells -of_objects $pin]
    set name [get_full_name $cell]
    set cut  [string first . $name]
    if {$cut > 0} {
      dict lappend entry [string range $name 0 [expr {$cut - 1}]] $pin
    } elseif {[get_property $cell is_buffer] || [get_property $cell is_inverter]} {
      lappend tree $cell
      lappend nets [get_nets -of_objects [get_pins -of_objects $cell -filter "direction == output"]]
    } else {
      puts stderr "error: the reset reaches the top-level cell $name, which is no buffer"
      exit 1
    }
  }
}
if {[dict size $entry] == 0} {
  puts stderr "error: the reset reaches no unit"
  exit 1
}
set all_entry [list]
dict for {place pins} $entry { lappend all_entry {*}$pins }

# ============================================================================
# Reset paths against the clock
# ============================================================================

puts "==== reset $top"
puts "---- reset paths, worst endpoint of each place"
report_checks -from [get_ports $reset_port] -digits 1
dict for {place pins} $entry {
  report_checks -from [get_ports $reset_port] -to [get_cells $place.*] -format end -digits 1
}

# ============================================================================
# Fan-out against the unit budget
# ============================================================================

# Each unit is laid out with its reset pin due a quarter period after the
# clock edge. The arrival at that pin counts from the clock edge through the
# input delay of the top's port, as a maximum delay of a quarter period
# without the clock uncertainty.
unset_clock_uncertainty -setup [get_clocks core_clk]
set_max_delay $budget -to $all_entry

puts "---- reset fan-out"
puts "budget [format %.1f $budget] ps at the reset pins of each place, [llength $tree] cells in the top level"
report_checks -to $all_entry -digits 1
puts [format "%-12s %6s %10s %10s" Place Pins Arrival Slack]
set worst      1e30
set worst_from ""
dict for {place pins} $entry {
  set slack 1e30
  foreach pin $pins {
    set slack [expr {min($slack, [get_property $pin slack_max])}]
  }
  if {$slack >= 1e29} {
    puts stderr "error: the reset pins of $place are not timed"
    exit 1
  }
  puts [format "%-12s %6d %10.1f %10.1f" $place [llength $pins] [expr {$budget - $slack}] $slack]
  if {$slack < $worst} {
    set worst      $slack
    set worst_from $place
  }
}
puts [format "reset fan-out slack %.1f ps at %s" $worst $worst_from]
