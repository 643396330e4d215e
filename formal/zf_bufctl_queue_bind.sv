// ============================================================================
// zf_bufctl_queue_bind.sv
// Engine queue checks bound into the store
// ============================================================================

bind zf_flip_engine zf_flip_engine_props #(
  .DEPTH(DEPTH)
) u_engine_props (
  .i_clk       (i_clk),
  .i_rst_n     (i_rst_n),
  .i_push_valid(i_push_valid),
  .i_head      (head_r),
  .i_tail      (tail_r)
);

bind zf_flip_ports zf_bufctl_room_props u_room_props (
  .i_clk        (i_clk),
  .i_rst_n      (i_rst_n),
  .i_take       (take_r),
  .i_take_item  (take_item_r),
  .i_engine_free(i_engine_free)
);
