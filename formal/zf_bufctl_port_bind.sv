// ============================================================================
// zf_bufctl_port_bind.sv
// Port checks bound into the store
// ============================================================================

// The port proof keeps the engine of macro 0 alone and defines
// ZF_FV_PORT_MACRO, since the wait of a cut engine's port is unbounded.
`ifndef ZF_FV_PORT_MACRO
`define ZF_FV_PORT_MACRO -1
`endif

bind zf_flip_ports zf_bufctl_port_props #(
  .MACRO(`ZF_FV_PORT_MACRO)
) u_port_props (
  .i_clk        (i_clk),
  .i_rst_n      (i_rst_n),
  .i_flip_valid (i_flip_valid),
  .i_flip       (i_flip),
  .i_flip_ready (o_flip_ready),
  .i_take       (take_r),
  .i_take_item  (take_item_r),
  .i_engine_free(i_engine_free)
);
