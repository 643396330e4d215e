// ============================================================================
// zf_xupd_store_bind.sv
// Flip store check bound into the store of each front end
// ============================================================================

bind zf_xupd_store zf_xupd_store_props #(
  .OUTER(OUTER)
) u_store_props (
  .i_clk       (i_clk),
  .i_rst_n     (i_rst_n),
  .i_write_next(write_nxt),
  .i_flip_row  (flip_row_r),
  .i_head_taken(i_head_taken)
);
