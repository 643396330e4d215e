rtl/zf_pkg.sv
rtl/zf_gf_pow_pkg.sv
rtl/zf_inner_slots.sv
rtl/zf_inner_syn.sv
rtl/zf_outer_syn.sv
rtl/zf_rx_map.sv
dv/model/zf_code.cpp
dv/model/zf_map.cpp
dv/unit/zf_rx_map/zf_map_ref.cpp
dv/unit/zf_rx_map/tb_zf_rx_map.sv
