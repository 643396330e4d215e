# ============================================================================
# zf_bufctl_flip.sby
# Flip path proofs of the receive store
# ============================================================================

# Every task reads the full-size store at full rate, with the RAM wrapper
# replaced by a stand-in of free read data. Both tasks keep the engine of
# macro 0, cut the other 51, and prove by k-induction. Task queue proves the
# queue wait of the kept engine, and task port_wait the room rule of every
# port and the wait of every port that offers a flip to macro 0.

[tasks]
queue
port_wait

[options]
vcd off
mode prove
depth 20

[engines]
smtbmc yices

[script]
queue: read_slang --keep-hierarchy -DZF_FORMAL -DSYNTHESIS -f sources.f --top zf_bufctl_fv_top
port_wait: read_slang --keep-hierarchy -DZF_FORMAL -DSYNTHESIS -DZF_FV_PORT_MACRO=0 -f sources.f --top zf_bufctl_fv_top
hierarchy -top zf_bufctl_fv_top
cutpoint zf_flip_engine$zf_bufctl_fv_top.u_dut.g_engine?[123456789]?.u_engine
cutpoint zf_flip_engine$zf_bufctl_fv_top.u_dut.g_engine?[12345][0123456789]?.u_engine
chformal -remove -assert c:*g_room?[123456789]?.p_room*
chformal -remove -assert c:*g_room?[12345][0123456789]?.p_room*
queue: chformal -remove -assert c:*p_port_*
setundef -undriven -anyseq
prep -top zf_bufctl_fv_top
flatten
opt -fast

[file sources.f]
strip/zf_pkg.sv
zf_bufctl_stubs.sv
strip/zf_flip_engine.sv
strip/zf_flip_pending.sv
strip/zf_flip_ports.sv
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
strip/zf_flip_pending.sv build/formal/strip/zf_flip_pending.sv
strip/zf_flip_ports.sv build/formal/strip/zf_flip_ports.sv
strip/zf_bufctl.sv build/formal/strip/zf_bufctl.sv
formal/zf_fv_macros.svh
formal/zf_bufctl_stubs.sv
formal/zf_flip_engine_props.sv
formal/zf_bufctl_room_props.sv
formal/zf_bufctl_port_props.sv
formal/zf_bufctl_queue_bind.sv
formal/zf_bufctl_port_bind.sv
formal/zf_bufctl_fv_top.sv
