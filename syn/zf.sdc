# ============================================================================
# zf.sdc
# Clock and port constraints for every unit
# ============================================================================

# ============================================================================
# Clock
# ============================================================================

# Units are picoseconds, as in the ASAP7 libraries. 425 MHz.
set CLOCK_PERIOD    2353
set CLOCK_PORT      i_clk
set RESET_PORT      i_rst_n

create_clock -name core_clk -period $CLOCK_PERIOD [get_ports $CLOCK_PORT]
set_clock_uncertainty -setup 50 [get_clocks core_clk]

# Launch and capture of a hold check see the same edge, so the period jitter
# is left out and only skew margin remains.
set_clock_uncertainty -hold  20 [get_clocks core_clk]

# ============================================================================
# Gated clocks
# ============================================================================

# The syndrome banks of zf_sched clock each codeword through an integrated
# clock gate (zf_clock_gate). The gate passes core_clk unchanged, so its
# registers stay in core_clk and no generated clock is declared. The enable
# is checked against the rising edge at the gate, with the margins below.
set_clock_gating_check -setup 50 -hold 20 [get_clocks core_clk]

# ============================================================================
# Port delays
# ============================================================================

# Unit ports face registers or short glue in the neighbouring unit, so each
# side gets a quarter of the period.
set INPUT_DELAY_MAX  [expr {0.25 * $CLOCK_PERIOD}]
set OUTPUT_DELAY_MAX [expr {0.25 * $CLOCK_PERIOD}]
set OUTPUT_DELAY_MIN 0

# The neighbouring register hangs on the same balanced clock tree, so its data
# leaves no earlier than the clock reaches this unit's registers, plus its
# clock-to-output time. The minimum input delay is therefore referred to the
# clock pin of one of the unit's own registers, which carries the insertion
# delay once the tree is built. 30 ps lies below the smallest register's
# clock-to-output at the fast corner (about 34 ps), and the hold uncertainty
# covers the skew between leaves. Referred to the clock port instead, the
# minimum delay left 500 ps of the tree's delay to hold buffers in zf_sched.
set INPUT_DELAY_MIN  30
set reference_registers [get_cells -filter "ref_name =~ DFF*" [all_registers -edge_triggered]]
set REFERENCE_PIN    [lindex [get_pins -of_objects $reference_registers -filter "is_clock"] 0]

set data_inputs [list]
foreach port [all_inputs] {
  set name [get_name $port]
  if {$name ne $CLOCK_PORT && $name ne $RESET_PORT} {
    lappend data_inputs $port
  }
}

set_input_delay  -max $INPUT_DELAY_MAX  -clock core_clk $data_inputs
set_input_delay  -min $INPUT_DELAY_MIN  -clock core_clk -reference_pin $REFERENCE_PIN $data_inputs
set_output_delay -max $OUTPUT_DELAY_MAX -clock core_clk [all_outputs]
set_output_delay -min $OUTPUT_DELAY_MIN -clock core_clk [all_outputs]

# ============================================================================
# Reset
# ============================================================================

# The reset is synchronous and arrives from a register, like any data input.
# The synthesis runs of single units cut it and leave it to their layouts,
# which build its buffer tree. The layout settings and the full-size
# synthesis run set ZF_RESET_TIMED, so that the buffers of zf_top between the
# reset port and the units are timed too.
if {[info exists ::env(ZF_RESET_TIMED)] && $::env(ZF_RESET_TIMED)} {
  set_input_delay -max $INPUT_DELAY_MAX -clock core_clk [get_ports $RESET_PORT]
  set_input_delay -min $INPUT_DELAY_MIN -clock core_clk -reference_pin $REFERENCE_PIN \
    [get_ports $RESET_PORT]
} else {
  set_false_path -from [get_ports $RESET_PORT]
}

# ============================================================================
# Drive and load
# ============================================================================

set_load 2 [all_outputs]
