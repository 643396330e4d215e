# ============================================================================
# zf_xupd_store.sby
# Flip store overwrite proof of the front ends
# ============================================================================

# Task inner proves the inner store by k-induction at a quarter of the time
# scale with two banks, and inner_fill shows that a bank of it reaches 7 of
# its 10 rows. Task outer checks the outer store with two banks at the full
# time scale from reset to a depth of 150 cycles, and outer_step checks one
# slot from any boundary at which each bank owes at most CARRY rows, which
# with the empty store at reset covers every slot. Section 4.2 of the formal
# proofs page gives the sizes and the rules.

[tasks]
inner in_front
inner_fill in_front
outer out_front
outer_step out_front

[options]
vcd off
inner: mode prove
inner: depth 8
inner_fill: mode cover
inner_fill: depth 50
outer: mode bmc
outer: depth 150
outer_step: mode bmc
outer_step: depth 138

[engines]
inner: smtbmc yices
inner_fill: smtbmc yices
outer: abc bmc3
outer_step: abc bmc3

[script]
in_front: read_slang -DZF_FORMAL -DSYNTHESIS -f rtl.f -f sources.f --top zf_xupd_store_fv_top -G OUTER=0 -G SLOT=34 -G FIRST=4 -G LAST=21 -G GAP=2 -G TAKE=6 -G FILL=7
outer: read_slang -DZF_FORMAL -DSYNTHESIS -f rtl.f -f sources.f --top zf_xupd_store_fv_top -G OUTER=1 -G SLOT=136 -G FIRST=20 -G LAST=130 -G GAP=4 -G TAKE=4 -G HALF_DECODES=16 -G CHIEN=4 -G CHIEN_FIRST=34 -G ROUND=31
outer_step: read_slang -DZF_FORMAL -DSYNTHESIS -f rtl.f -f sources.f --top zf_xupd_store_fv_top -G OUTER=1 -G SLOT=136 -G FIRST=20 -G LAST=130 -G GAP=4 -G TAKE=4 -G HALF_DECODES=16 -G CHIEN=4 -G CHIEN_FIRST=34 -G ROUND=31 -G CARRY=8
hierarchy -top zf_xupd_store_fv_top
setundef -undriven -anyseq
prep -top zf_xupd_store_fv_top
flatten
opt -fast

[file sources.f]
zf_xupd_store_props.sv
zf_xupd_store_bind.sv
zf_xupd_store_fv_top.sv

[files]
in_front: rtl.f build/formal/lists/store_inner.f
in_front: strip_xupd_store_inner build/formal/strip_xupd_store_inner
out_front: rtl.f build/formal/lists/store_outer.f
out_front: strip_xupd_store_outer build/formal/strip_xupd_store_outer
formal/zf_fv_macros.svh
formal/zf_xupd_store_props.sv
formal/zf_xupd_store_bind.sv
formal/zf_xupd_store_fv_top.sv
