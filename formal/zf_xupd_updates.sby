# ============================================================================
# zf_xupd_updates.sby
# Update conservation check of zf_xupd
# ============================================================================

# Task drain reads copies with small flip stores, group budgets and class
# count, cuts the position maps and the group ports, takes results of one
# position a decode in the two cycles after the first half start only, and
# has the store ready for every flip from cycle 5, so decodes settle within
# the depth. Task drain_reach shows that a settled cycle after results in
# both cycles is reached. It looks from frame 12 on only, since no such
# cycle can come earlier and the solver is slow to show that. Task
# full_short is the whole unit with free inputs to 9 frames. Task full takes
# the same inputs to 10 frames with the group ports cut, which the group
# port proofs cover.

[tasks]
drain small
drain_reach small
full
full_short

[options]
~drain_reach: mode bmc
drain_reach: mode cover
drain_reach: skip 12
small: depth 14
full: depth 10
full_short: depth 9

[engines]
~drain_reach: abc bmc3
drain_reach: smtbmc bitwuzla

[script]
small: read_slang -DZF_FORMAL -DSYNTHESIS -DZF_MAPS_CUT -DZF_GROUPS_CUT -f sources_small.f --top zf_xupd_fv_top -G INPUT_CYCLES=2 -G READY_CYCLES=4 -G POSITIONS=1
full: read_slang -DZF_FORMAL -DSYNTHESIS -DZF_GROUPS_CUT -f sources.f --top zf_xupd_fv_top
full_short: read_slang -DZF_FORMAL -DSYNTHESIS -f sources.f --top zf_xupd_fv_top
hierarchy -top zf_xupd_fv_top
cutpoint t:zf_xupd_power*
full: cutpoint t:zf_xupd_group
small: cutpoint t:zf_xupd_group
small: cutpoint t:zf_xupd_map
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
strip/zf_xupd_rules.sv
strip/zf_xupd_store.sv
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
small/zf_xupd_rules.sv
small/zf_xupd_store.sv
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
strip/zf_xupd_rules.sv build/formal/strip/zf_xupd_rules.sv
strip/zf_xupd_store.sv build/formal/strip/zf_xupd_store.sv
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
small/zf_xupd_rules.sv build/formal/strip_xupd_small/zf_xupd_rules.sv
small/zf_xupd_store.sv build/formal/strip_xupd_small/zf_xupd_store.sv
small/zf_xupd_front.sv build/formal/strip_xupd_small/zf_xupd_front.sv
small/zf_xupd_group.sv build/formal/strip_xupd_small/zf_xupd_group.sv
small/zf_xupd_power12.sv build/formal/strip_xupd_small/zf_xupd_power12.sv
small/zf_xupd_power10.sv build/formal/strip_xupd_small/zf_xupd_power10.sv
small/zf_xupd.sv build/formal/strip_xupd_small/zf_xupd.sv
formal/zf_fv_macros.svh
formal/zf_xupd_props.sv
formal/zf_xupd_bind.sv
formal/zf_xupd_fv_top.sv
