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
set_clock_uncertainty 50 [get_clocks core_clk]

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
set INPUT_DELAY_MIN  20
set OUTPUT_DELAY_MAX [expr {0.25 * $CLOCK_PERIOD}]
set OUTPUT_DELAY_MIN 0

set data_inputs [list]
foreach port [all_inputs] {
  set name [get_name $port]
  if {$name ne $CLOCK_PORT && $name ne $RESET_PORT} {
    lappend data_inputs $port
  }
}

set_input_delay  -max $INPUT_DELAY_MAX  -clock core_clk $data_inputs
set_input_delay  -min $INPUT_DELAY_MIN  -clock core_clk $data_inputs
set_output_delay -max $OUTPUT_DELAY_MAX -clock core_clk [all_outputs]
set_output_delay -min $OUTPUT_DELAY_MIN -clock core_clk [all_outputs]

# ============================================================================
# Reset
# ============================================================================

# The reset net is unbuffered until placement, so only data pins are timed
# before it. The layout times reset once its tree is built.
set_false_path -from [get_ports $RESET_PORT]

# ============================================================================
# Drive and load
# ============================================================================

set_load 2 [all_outputs]
