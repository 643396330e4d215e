+incdir+formal
rtl/zf_pkg.sv
rtl/zf_xupd_pkg.sv
rtl/zf_gf_pow_pkg.sv
rtl/zf_xupd_map.sv
rtl/zf_xupd_alpha.sv
rtl/zf_xupd_rules.sv
rtl/zf_xupd_store.sv
rtl/zf_xupd_front.sv
rtl/zf_xupd_group.sv
rtl/zf_xupd_power12.sv
rtl/zf_xupd_power10.sv
rtl/zf_xupd.sv
formal/zf_xupd_head_props.sv
formal/zf_xupd_head_bind.sv
dv/unit/zf_xupd_heads/tb_zf_xupd_heads.sv
