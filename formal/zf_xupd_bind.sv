// ============================================================================
// zf_xupd_bind.sv
// Crossing update properties bound into the RTL
// ============================================================================

bind zf_xupd zf_xupd_props u_props (
  .i_clk            (i_clk),
  .i_rst_n          (i_rst_n),
  .i_in_valid       (i_in_valid),
  .i_in_cw_valid    (i_in_cw_valid),
  .i_in_tag         (i_in_tag),
  .i_in_dec         (i_in_dec),
  .i_out_dec_valid  (i_out_dec_valid),
  .i_out_dec        (i_out_dec),
  .i_in_clear_valid (o_in_clear_valid),
  .i_in_clear_lane  (o_in_clear_lane),
  .i_out_clear_valid(o_out_clear_valid),
  .i_out_clear_lane (o_out_clear_lane),
  .i_flip_valid     (o_flip_valid),
  .i_flip_ready     (i_flip_ready),
  .i_out_inc_valid  (o_out_inc_valid),
  .i_in_inc_valid   (o_in_inc_valid),
  .i_in_cross_valid (in_cross_valid),
  .i_out_cross_valid(out_cross_valid),
  .i_busy           (o_busy),
  .i_corr_iter      (o_corr_iter),
  .i_flip_defer     (o_flip_defer)
);
