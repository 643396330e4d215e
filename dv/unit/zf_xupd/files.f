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
+incdir+dv/model
dv/model/zf_code.cpp
dv/model/zf_map.cpp
dv/model/zf_model_codec.cpp
dv/unit/zf_xupd/tb_zf_xupd.sv
