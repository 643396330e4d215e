# ============================================================================
# zf_xupd_updates.sby
# Update conservation check of zf_xupd
# ============================================================================

# Task drain reads copies with small flip stores, group budgets and class
# count, leaves out the crossing and increment properties, takes results of one
# position a decode in the two cycles after the first half start only, and
# has the store ready for every flip from cycle 5, so decodes settle within
# the depth. Task drain_reach shows that a settled cycle after results in
# both cycles is reached. It looks from frame 12 on only, since no such
# cycle can come earlier and the solver is slow to show that. Task
# full_short is the whole unit with free inputs to 9 frames. Task full takes
# the same inputs to 10 frames without the increment properties, which the
# group port proofs cover. Nothing is cut: the design is flattened as it is
# read, so a cutpoint on a module would select nothing.

[tasks]
drain small
drain_reach small
full
full_short

[options]
vcd off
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
small: read_slang -DZF_FORMAL -DSYNTHESIS -DZF_MAPS_CUT -DZF_GROUPS_CUT -f xupd_small.f -f sources.f --top zf_xupd_fv_top -G INPUT_CYCLES=2 -G READY_CYCLES=4 -G POSITIONS=1
full: read_slang -DZF_FORMAL -DSYNTHESIS -DZF_GROUPS_CUT -f xupd.f -f sources.f --top zf_xupd_fv_top
full_short: read_slang -DZF_FORMAL -DSYNTHESIS -f xupd.f -f sources.f --top zf_xupd_fv_top
hierarchy -top zf_xupd_fv_top
setundef -undriven -anyseq
prep -top zf_xupd_fv_top
flatten
opt -fast

[file sources.f]
zf_xupd_props.sv
zf_xupd_bind.sv
zf_xupd_fv_top.sv

[files]
xupd.f build/formal/lists/xupd.f
xupd_small.f build/formal/lists/xupd_small.f
strip build/formal/strip
strip_xupd_small build/formal/strip_xupd_small
formal/zf_fv_macros.svh
formal/zf_xupd_props.sv
formal/zf_xupd_bind.sv
formal/zf_xupd_fv_top.sv
