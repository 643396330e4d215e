// ============================================================================
// zf_bufctl_port_bind.sv
// Port wait check bound into the store
// ============================================================================

bind zf_bufctl zf_bufctl_port_props u_port_props (
  .i_clk       (i_clk),
  .i_rst_n     (i_rst_n),
  .i_flip_valid(i_flip_valid),
  .i_flip_ready(o_flip_ready)
);
