# ============================================================================
# zf_sched_window.sby
# Block window proofs of zf_sched
# ============================================================================

[tasks]
window
full
late
bound

[options]
vcd off
window: mode prove
full: mode bmc
full: depth 140
late: mode bmc
late: depth 420
bound: mode prove
bound: depth 2

[engines]
window: abc pdr
full: abc bmc3
late: abc bmc3
bound: smtbmc yices

[script]
window: read_slang -DZF_FORMAL -G OUTER_SPAN=5 -G XUPD_TAIL=1 -G XUPD_IN_TAIL=1 -f sources.f --top zf_sched_fv_top
full: read_slang -DZF_FORMAL -G OUTER_FLOOR=84 -f sources.f --top zf_sched_fv_top
late: read_slang -DZF_FORMAL -DZF_NO_INVARIANTS -G FULL_RATE=1 -f sources.f --top zf_sched_fv_top
bound: read_slang -DZF_FORMAL -G FULL_RATE=1 -f sources.f --top zf_sched_fv_top
hierarchy -top zf_sched_fv_top
setundef -undriven -anyseq
prep -top zf_sched_fv_top
cutpoint w:*u_lane.unsolved_sum
flatten
opt -fast

[file sources.f]
zf_pkg.sv
zf_sched_stubs.sv
zf_sched_lane.sv
zf_sched_ctrl.sv
zf_sched.sv
zf_sched_ctrl_props.sv
zf_sched_lane_props.sv
zf_sched_bound_props.sv
zf_sched_bind.sv
zf_sched_fv_env.sv
zf_sched_fv_top.sv

[files]
window: zf_pkg.sv build/formal/strip_small/zf_pkg.sv
window: zf_sched_lane.sv build/formal/strip_small/zf_sched_lane.sv
window: zf_sched_ctrl.sv build/formal/strip_small/zf_sched_ctrl.sv
window: zf_sched.sv build/formal/strip_small/zf_sched.sv
late: zf_pkg.sv build/formal/strip_contract/zf_pkg.sv
late: zf_sched_lane.sv build/formal/strip_contract/zf_sched_lane.sv
late: zf_sched_ctrl.sv build/formal/strip_contract/zf_sched_ctrl.sv
late: zf_sched.sv build/formal/strip_contract/zf_sched.sv
bound: zf_pkg.sv build/formal/strip_contract/zf_pkg.sv
bound: zf_sched_lane.sv build/formal/strip_contract/zf_sched_lane.sv
bound: zf_sched_ctrl.sv build/formal/strip_contract/zf_sched_ctrl.sv
bound: zf_sched.sv build/formal/strip_contract/zf_sched.sv
full: zf_pkg.sv build/formal/strip_full/zf_pkg.sv
full: zf_sched_lane.sv build/formal/strip_full/zf_sched_lane.sv
full: zf_sched_ctrl.sv build/formal/strip_full/zf_sched_ctrl.sv
full: zf_sched.sv build/formal/strip_full/zf_sched.sv
formal/zf_fv_macros.svh
formal/zf_sched_stubs.sv
formal/zf_sched_ctrl_props.sv
formal/zf_sched_lane_props.sv
formal/zf_sched_bound_props.sv
formal/zf_sched_bind.sv
formal/zf_sched_fv_env.sv
formal/zf_sched_fv_top.sv
