// ============================================================================
// zf_sched_lane_props.sv
// Half timing properties of zf_sched_lane
// ============================================================================

`include "zf_fv_macros.svh"

module zf_sched_lane_props (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_slot_end,
  input logic i_occupied,
  input logic i_half_done,
  input logic i_half_in_bound
);

  // A half has landed and evaluated by the end cycle of its slot, so the
  // lane's next half never starts before the last one ends.
  `ZF_PROPERTY(p_half_in_slot, i_slot_end && i_occupied, i_half_done)

  // Every half ends within the worst-case cycle count of its kind.
  `ZF_PROPERTY(p_half_bound, i_slot_end && i_occupied, i_half_in_bound)

endmodule
