// ============================================================================
// zf_sched_lane_props.sv
// Half timing properties of zf_sched_lane
// ============================================================================

`include "zf_fv_macros.svh"

module zf_sched_lane_props (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_slot_end,
  input logic i_owed,
  input logic i_evaluate,
  input logic i_half_in_bound
);

  // A half may run past its slot, but the lane has taken the step that it
  // owes before the end of the next slot, so no half is left unevaluated.
  `ZF_PROPERTY(p_late_in_slot, i_slot_end, !i_owed)

  // Every half is evaluated within the worst-case cycle count of its kind.
  `ZF_PROPERTY(p_half_bound, i_evaluate, i_half_in_bound)

endmodule
