+incdir+formal
rtl/zf_pkg.sv
rtl/zf_ram_sp.sv
rtl/zf_clock_gate.sv
rtl/zf_flip_engine.sv
rtl/zf_flip_pending.sv
rtl/zf_flip_ports.sv
rtl/zf_bufctl.sv
formal/zf_flip_engine_props.sv
formal/zf_bufctl_room_props.sv
formal/zf_bufctl_queue_bind.sv
dv/unit/zf_bufctl/tb_zf_bufctl.sv
