// ============================================================================
// zf_xupd_group_bind.sv
// Group port properties bound into the RTL
// ============================================================================

bind zf_xupd_group zf_xupd_group_props #(
  .OUTER_BANK(OUTER_BANK),
  .GROUP     (GROUP)
) u_group_props (
  .i_clk        (i_clk),
  .i_rst_n      (i_rst_n),
  .i_cross_valid(i_cross_valid),
  .i_cross_item (i_cross_item),
  .i_inc_valid  (o_inc_valid),
  .i_inc_lane   (o_inc_lane),
  .i_inc_index  (o_inc_index),
  .i_join       (head_join),
  .i_busy       (o_busy),
  .i_watch      (1'b0),
  .i_watch_slot ('0)
);
