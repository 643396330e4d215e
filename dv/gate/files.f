+define+ZF_NETLIST
dv/gate/fakeram_256x64.sv
dv/gate/zf_gate_xcheck.sv
