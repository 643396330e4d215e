# ============================================================================
# zf_bufctl_flip.sby
# Flip path proofs of the receive store
# ============================================================================

# Every task reads the full-size store at full rate, with the RAM wrapper
# replaced by a stand-in of free read data. Tasks queue_7 and queue_6 keep
# the engine of macro 0 (seven macros) or of macro 4 (six macros), cut the
# other engines, and prove the queue wait of the kept one by k-induction.
# Task port_wait checks the wait of every flip port to a depth of 24 cycles.

[tasks]
queue_7 queue prove
queue_6 queue prove
port_wait bmc

[options]
prove: mode prove
prove: depth 20
bmc: mode bmc
bmc: depth 24

[engines]
prove: smtbmc yices
bmc: abc bmc3

[script]
read_slang --keep-hierarchy -DZF_FORMAL -DSYNTHESIS -f sources.f --top zf_bufctl_fv_top
hierarchy -top zf_bufctl_fv_top
queue_7: cutpoint zf_flip_engine$zf_bufctl_fv_top.u_dut.g_engine?[1234567]?.u_engine
queue_6: cutpoint zf_flip_engine$zf_bufctl_fv_top.u_dut.g_engine?[0123567]?.u_engine
queue: chformal -remove -assert c:*p_port_wait*
queue_7: chformal -remove -assert c:*g_room?[1234567]?.p_room*
queue_6: chformal -remove -assert c:*g_room?[0123567]?.p_room*
port_wait: chformal -remove -assert c:*p_queue_wait*
setundef -undriven -anyseq
prep -top zf_bufctl_fv_top
flatten
opt -fast

[file sources.f]
strip/zf_pkg.sv
zf_bufctl_stubs.sv
strip/zf_flip_engine.sv
strip/zf_bufctl.sv
zf_flip_engine_props.sv
zf_bufctl_room_props.sv
zf_bufctl_port_props.sv
zf_bufctl_queue_bind.sv
zf_bufctl_port_bind.sv
zf_bufctl_fv_top.sv

[files]
strip/zf_pkg.sv build/formal/strip/zf_pkg.sv
zf_bufctl_stubs.sv
strip/zf_flip_engine.sv build/formal/strip/zf_flip_engine.sv
strip/zf_bufctl.sv build/formal/strip/zf_bufctl.sv
formal/zf_fv_macros.svh
formal/zf_bufctl_stubs.sv
formal/zf_flip_engine_props.sv
formal/zf_bufctl_room_props.sv
formal/zf_bufctl_port_props.sv
formal/zf_bufctl_queue_bind.sv
formal/zf_bufctl_port_bind.sv
formal/zf_bufctl_fv_top.sv
