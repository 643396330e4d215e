rtl/zf_pkg.sv
rtl/zf_tx_tables_pkg.sv
rtl/zf_ram_sp.sv
rtl/zf_clock_gate.sv
rtl/zf_inner_enc.sv
rtl/zf_inner_step.sv
rtl/zf_outer_enc.sv
rtl/zf_scrambler.sv
rtl/zf_tx_held.sv
rtl/zf_tx_store.sv
rtl/zf_tx.sv
+incdir+dv/model
dv/model/zf_code.cpp
dv/model/zf_map.cpp
dv/model/zf_frame.cpp
dv/model/zf_block.cpp
dv/model/zf_rx.cpp
dv/model/zf_tx.cpp
dv/model/zf_model_codec.cpp
dv/model/zf_model_chain.cpp
dv/unit/zf_rx_map/zf_map_ref.cpp
dv/unit/zf_tx/zf_tx_ref.cpp
dv/unit/zf_tx/tb_zf_tx.sv
