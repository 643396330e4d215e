# ============================================================================
# zf_xupd_group.sby
# Conservation proof of the group ports of zf_xupd
# ============================================================================

# Both read the small copy, whose group budgets are 4 (outer bank) and 3
# (inner bank, a ring that is not a power of two). Task outer proves an
# outer-bank port (16 crossings a cycle), task inner an inner-bank port (8
# crossings a cycle), each unbounded. The power units stay in the proof.

[tasks]
outer outer_bank
inner inner_bank

[options]
vcd off
mode prove

[engines]
abc pdr

[script]
outer_bank: read_slang -DZF_FORMAL -DSYNTHESIS -f sources.f --top zf_xupd_group_fv_top -G OUTER_BANK=1
inner_bank: read_slang -DZF_FORMAL -DSYNTHESIS -f sources.f --top zf_xupd_group_fv_top -G OUTER_BANK=0
hierarchy -top zf_xupd_group_fv_top
setundef -undriven -anyseq
prep -top zf_xupd_group_fv_top
flatten
opt -fast

[file sources.f]
small/zf_pkg.sv
small/zf_xupd_pkg.sv
small/zf_gf_pow_pkg.sv
small/zf_xupd_power12.sv
small/zf_xupd_power10.sv
small/zf_xupd_group.sv
zf_xupd_group_props.sv
zf_xupd_group_fv_top.sv

[files]
small/zf_pkg.sv build/formal/strip_xupd_small/zf_pkg.sv
small/zf_xupd_pkg.sv build/formal/strip_xupd_small/zf_xupd_pkg.sv
small/zf_gf_pow_pkg.sv build/formal/strip_xupd_small/zf_gf_pow_pkg.sv
small/zf_xupd_power12.sv build/formal/strip_xupd_small/zf_xupd_power12.sv
small/zf_xupd_power10.sv build/formal/strip_xupd_small/zf_xupd_power10.sv
small/zf_xupd_group.sv build/formal/strip_xupd_small/zf_xupd_group.sv
formal/zf_fv_macros.svh
formal/zf_xupd_group_props.sv
formal/zf_xupd_group_fv_top.sv
