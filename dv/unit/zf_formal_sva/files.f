+incdir+formal
rtl/zf_pkg.sv
rtl/zf_clock_gate.sv
rtl/zf_syn_bank.sv
rtl/zf_sched_lane.sv
rtl/zf_sched_ctrl.sv
rtl/zf_sched.sv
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
formal/zf_sched_ctrl_props.sv
formal/zf_sched_lane_props.sv
formal/zf_sched_bound_props.sv
formal/zf_sched_bind.sv
formal/zf_sched_fv_env.sv
formal/zf_xupd_props.sv
formal/zf_xupd_bind.sv
formal/zf_xupd_group_props.sv
formal/zf_xupd_group_bind.sv
formal/zf_xupd_store_props.sv
formal/zf_xupd_store_bind.sv
dv/unit/zf_formal_sva/tb_zf_formal_sva.sv
