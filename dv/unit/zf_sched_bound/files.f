rtl/zf_pkg.sv
rtl/zf_clock_gate.sv
rtl/zf_syn_bank.sv
rtl/zf_sched_lane.sv
rtl/zf_sched_ctrl.sv
rtl/zf_sched.sv
+incdir+dv/model
dv/model/zf_code.cpp
dv/model/zf_map.cpp
dv/model/zf_frame.cpp
dv/model/zf_block.cpp
dv/model/zf_rx.cpp
dv/model/zf_tx.cpp
dv/model/zf_model_codec.cpp
dv/model/zf_model_chain.cpp
dv/unit/zf_sched/tb_zf_sched.sv
dv/unit/zf_sched_bound/tb_zf_sched_bound.sv
