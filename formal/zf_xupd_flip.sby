# ============================================================================
# zf_xupd_flip.sby
# Bank head service proof of the flip choice
# ============================================================================

# Both front ends are cut, so every bank head is free within the store
# rules: a head stays until it is taken and its macro register names its
# macro. Every port is taken within 11 cycles, which bufctl_port_wait
# proves. Task take checks that an inner head is taken within 6 cycles and
# an outer one within 4, the service that the flip store proofs assume.
# Task take_ready checks the same with every port ready in every cycle,
# take_inner the inner heads alone with every port ready, and take_eleven
# a service of 11 cycles for both stores with every port ready. Only task
# take runs in make formal.

[tasks]
take
take_ready
take_inner
take_eleven

[options]
vcd off
mode bmc
depth 16
take_eleven: depth 24

[engines]
smtbmc yices

[script]
take: read_slang --keep-hierarchy -DZF_FORMAL -DSYNTHESIS -f xupd.f -f sources.f --top zf_xupd_flip_fv_top
take_ready: read_slang --keep-hierarchy -DZF_FORMAL -DSYNTHESIS -f xupd.f -f sources.f --top zf_xupd_flip_fv_top -G READY=1
take_inner: read_slang --keep-hierarchy -DZF_FORMAL -DSYNTHESIS -DZF_FV_TAKE_OUT=40 -f xupd.f -f sources.f --top zf_xupd_flip_fv_top -G READY=1
take_eleven: read_slang --keep-hierarchy -DZF_FORMAL -DSYNTHESIS -DZF_FV_TAKE_IN=11 -DZF_FV_TAKE_OUT=11 -f xupd.f -f sources.f --top zf_xupd_flip_fv_top -G READY=1
hierarchy -top zf_xupd_flip_fv_top
cutpoint t:zf_xupd_front*
setundef -undriven -anyseq
prep -top zf_xupd_flip_fv_top
flatten
opt -fast

[file sources.f]
zf_xupd_head_props.sv
zf_xupd_head_bind.sv
zf_xupd_flip_fv_top.sv

[files]
xupd.f build/formal/lists/xupd.f
strip build/formal/strip
formal/zf_fv_macros.svh
formal/zf_xupd_head_props.sv
formal/zf_xupd_head_bind.sv
formal/zf_xupd_flip_fv_top.sv
