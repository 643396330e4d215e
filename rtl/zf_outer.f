rtl/zf_pkg.sv
rtl/zf_gf_pow_pkg.sv
rtl/zf_outer_tables_pkg.sv
rtl/zf_outer_pkg.sv
rtl/zf_clock_gate.sv
rtl/zf_gf12_log.sv
rtl/zf_outer_kes_step.sv
rtl/zf_outer_kes.sv
rtl/zf_outer_buffer.sv
rtl/zf_outer_closed_ge.sv
rtl/zf_outer_closed.sv
rtl/zf_outer_chien_engine.sv
rtl/zf_outer_chien.sv
rtl/zf_outer_expand.sv
rtl/zf_outer.sv
