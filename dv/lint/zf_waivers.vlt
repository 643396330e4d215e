// ============================================================================
// zf_waivers.vlt
// Lint waivers of the Verilator run, with reasons
// ============================================================================

`verilator_config

// Packages hold constants and tables for several units, and no unit uses all
// of them.
lint_off -rule UNUSEDPARAM -file "*rtl/*_pkg.sv"

// No register field lies above bit 15, so the upper APB write data is unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/zf_regs.sv" -match "*'i_pwdata'[31:16]*"

// A group function reads only the codeword index bits that name the group.
lint_off -rule UNUSEDSIGNAL -file "*rtl/zf_pkg.sv" -match "*function variable*'cw'*"
