// ============================================================================
// zf_xupd_head_bind.sv
// Bank head service check bound into zf_xupd
// ============================================================================

`ifndef ZF_FV_TAKE_IN
`define ZF_FV_TAKE_IN 6
`endif
`ifndef ZF_FV_TAKE_OUT
`define ZF_FV_TAKE_OUT 4
`endif

bind zf_xupd zf_xupd_head_props #(
  .TAKE_IN (`ZF_FV_TAKE_IN),
  .TAKE_OUT(`ZF_FV_TAKE_OUT)
) u_head_props (
  .i_clk           (i_clk),
  .i_rst_n         (i_rst_n),
  .i_in_head_valid (in_head_valid),
  .i_in_head_item  (in_head_item),
  .i_in_head_macro (in_head_macro),
  .i_in_head_taken (in_head_taken),
  .i_out_head_valid(out_head_valid),
  .i_out_head_item (out_head_item),
  .i_out_head_macro(out_head_macro),
  .i_out_head_taken(out_head_taken),
  .i_flip_valid    (o_flip_valid),
  .i_flip_ready    (i_flip_ready)
);
