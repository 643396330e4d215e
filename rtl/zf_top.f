rtl/zf_pkg.sv
rtl/zf_gf_pow_pkg.sv
rtl/zf_gf10_tab_pkg.sv
rtl/zf_gf10_pkg.sv
rtl/zf_inner_pkg.sv
rtl/zf_outer_tables_pkg.sv
rtl/zf_outer_pkg.sv
rtl/zf_tx_tables_pkg.sv
rtl/zf_xupd_pkg.sv
rtl/zf_bufctl.sv
rtl/zf_clock_gate.sv
rtl/zf_flip_engine.sv
rtl/zf_flip_pending.sv
rtl/zf_flip_ports.sv
rtl/zf_gf12_log.sv
rtl/zf_inner.sv
rtl/zf_inner_bm.sv
rtl/zf_inner_enc.sv
rtl/zf_inner_step.sv
rtl/zf_inner_engine.sv
rtl/zf_inner_prep.sv
rtl/zf_inner_roots.sv
rtl/zf_inner_slots.sv
rtl/zf_inner_solve.sv
rtl/zf_inner_syn.sv
rtl/zf_outer.sv
rtl/zf_outer_buffer.sv
rtl/zf_outer_chien.sv
rtl/zf_outer_chien_engine.sv
rtl/zf_outer_closed.sv
rtl/zf_outer_closed_ge.sv
rtl/zf_outer_enc.sv
rtl/zf_outer_expand.sv
rtl/zf_outer_kes.sv
rtl/zf_outer_kes_step.sv
rtl/zf_outer_syn.sv
rtl/zf_ram_sp.sv
rtl/zf_regs.sv
rtl/zf_rx_align.sv
rtl/zf_rx_descrambler.sv
rtl/zf_rx_fas_search.sv
rtl/zf_rx_map.sv
rtl/zf_rx_mfas.sv
rtl/zf_rx_out.sv
rtl/zf_sched.sv
rtl/zf_sched_ctrl.sv
rtl/zf_sched_lane.sv
rtl/zf_scrambler.sv
rtl/zf_syn_bank.sv
rtl/zf_top.sv
rtl/zf_tx_held.sv
rtl/zf_tx_store.sv
rtl/zf_tx.sv
rtl/zf_xupd.sv
rtl/zf_xupd_alpha.sv
rtl/zf_xupd_rules.sv
rtl/zf_xupd_store.sv
rtl/zf_xupd_front.sv
rtl/zf_xupd_group.sv
rtl/zf_xupd_map.sv
rtl/zf_xupd_power10.sv
rtl/zf_xupd_power12.sv
