# ============================================================================
# zf_xupd_updates.sby
# Update conservation check of zf_xupd
# ============================================================================

# Task drain reads copies with small flip stores, group budgets and class
# count, cuts the position maps, takes results in the first cycle after
# reset only, and has the store ready for every flip from cycle 4, so decodes
# settle within the depth. Tasks full and full_short are the whole unit with
# free inputs, to 10 and 9 cycles.

[tasks]
drain
full whole
full_short whole

[options]
mode bmc
drain: depth 20
full: depth 10
full_short: depth 9

[engines]
abc bmc3

[script]
drain: read_slang -DZF_FORMAL -DSYNTHESIS -DZF_MAPS_CUT -f sources_small.f --top zf_xupd_fv_top -G INPUT_CYCLES=1 -G READY_CYCLES=4
whole: read_slang -DZF_FORMAL -DSYNTHESIS -f sources.f --top zf_xupd_fv_top
hierarchy -top zf_xupd_fv_top
cutpoint t:zf_xupd_power*
drain: cutpoint t:zf_xupd_map
setundef -undriven -anyseq
prep -top zf_xupd_fv_top
flatten
opt -fast

[file sources.f]
strip/zf_pkg.sv
strip/zf_xupd_pkg.sv
strip/zf_gf_pow_pkg.sv
strip/zf_xupd_map.sv
strip/zf_xupd_alpha.sv
strip/zf_xupd_front.sv
strip/zf_xupd_group.sv
strip/zf_xupd_power12.sv
strip/zf_xupd_power10.sv
strip/zf_xupd.sv
zf_xupd_props.sv
zf_xupd_bind.sv
zf_xupd_fv_top.sv

[file sources_small.f]
small/zf_pkg.sv
small/zf_xupd_pkg.sv
small/zf_gf_pow_pkg.sv
small/zf_xupd_map.sv
small/zf_xupd_alpha.sv
small/zf_xupd_front.sv
small/zf_xupd_group.sv
small/zf_xupd_power12.sv
small/zf_xupd_power10.sv
small/zf_xupd.sv
zf_xupd_props.sv
zf_xupd_bind.sv
zf_xupd_fv_top.sv

[files]
strip/zf_pkg.sv build/formal/strip/zf_pkg.sv
strip/zf_xupd_pkg.sv build/formal/strip/zf_xupd_pkg.sv
strip/zf_gf_pow_pkg.sv build/formal/strip/zf_gf_pow_pkg.sv
strip/zf_xupd_map.sv build/formal/strip/zf_xupd_map.sv
strip/zf_xupd_alpha.sv build/formal/strip/zf_xupd_alpha.sv
strip/zf_xupd_front.sv build/formal/strip/zf_xupd_front.sv
strip/zf_xupd_group.sv build/formal/strip/zf_xupd_group.sv
strip/zf_xupd_power12.sv build/formal/strip/zf_xupd_power12.sv
strip/zf_xupd_power10.sv build/formal/strip/zf_xupd_power10.sv
strip/zf_xupd.sv build/formal/strip/zf_xupd.sv
small/zf_pkg.sv build/formal/strip_xupd_small/zf_pkg.sv
small/zf_xupd_pkg.sv build/formal/strip_xupd_small/zf_xupd_pkg.sv
small/zf_gf_pow_pkg.sv build/formal/strip_xupd_small/zf_gf_pow_pkg.sv
small/zf_xupd_map.sv build/formal/strip_xupd_small/zf_xupd_map.sv
small/zf_xupd_alpha.sv build/formal/strip_xupd_small/zf_xupd_alpha.sv
small/zf_xupd_front.sv build/formal/strip_xupd_small/zf_xupd_front.sv
small/zf_xupd_group.sv build/formal/strip_xupd_small/zf_xupd_group.sv
small/zf_xupd_power12.sv build/formal/strip_xupd_small/zf_xupd_power12.sv
small/zf_xupd_power10.sv build/formal/strip_xupd_small/zf_xupd_power10.sv
small/zf_xupd.sv build/formal/strip_xupd_small/zf_xupd.sv
formal/zf_fv_macros.svh
formal/zf_xupd_props.sv
formal/zf_xupd_bind.sv
formal/zf_xupd_fv_top.sv
