// ============================================================================
// zf_sched_lane_props.sv
// Half timing properties of zf_sched_lane
// ============================================================================

`include "zf_fv_macros.svh"

module zf_sched_lane_props
  import zf_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_slot_end,
  input logic i_owed,
  input logic i_evaluate,
  input logic i_half_in_bound,

  // Lane state for the invariants
  input logic        i_step,
  input logic        i_occupied,
  input logic        i_inner_half,
  input logic        i_idle,
  input logic        i_in_wait,
  input logic        i_in_read,
  input logic        i_in_drain,
  input logic        i_kes_read,
  input logic        i_out_wait,
  input logic        i_out_land,
  input logic        i_done,
  input logic [15:0] i_half_cycles,
  input logic [15:0] i_drain,
  input logic [15:0] i_wait,
  input logic [15:0] i_group,
  input logic [15:0] i_kes_index,
  input logic        i_kes_send,
  input logic [15:0] i_since_read,
  input logic        i_stop_r,
  input logic        i_final_half
);

  localparam int HALF_LIMIT = 2 * SCHED_OUTER_BOUND;

  // A half may run past its slot, but the lane has taken the step that it
  // owes before the end of the next slot, so no half is left unevaluated.
  `ZF_PROPERTY(p_late_in_slot, i_slot_end, !i_owed)

  // Every half is evaluated within the worst-case cycle count of its kind.
  `ZF_PROPERTY(p_half_bound, i_evaluate, i_half_in_bound)

  // ==========================================================================
  // Invariants
  // ==========================================================================

  // Cycles since the last step, which keep counting after the evaluation
  // where the half length stops. The lane-bound proof relates them to the
  // slot grid.
  logic [15:0] since_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_step_r <= '0;
    end else if (i_step) begin
      since_step_r <= 16'd1;
    end else if (since_step_r != 16'(HALF_LIMIT)) begin
      since_step_r <= since_step_r + 16'd1;
    end
  end

  // The checks below make the lane-bound proof inductive. A bounded check
  // from reset leaves them out with ZF_NO_INVARIANTS.
`ifndef ZF_NO_INVARIANTS

  // Phase of an occupied lane, and the kind of half that each phase serves
  logic phase_legal;

  assign phase_legal = i_idle || i_in_wait || i_in_read || i_in_drain || i_kes_read ||
                       i_out_wait || i_out_land || i_evaluate || i_done;

  `ZF_PROPERTY(p_phase_legal, 1'b1, phase_legal)
  `ZF_PROPERTY(p_occupied_phase, 1'b1, i_occupied == !i_idle)
  `ZF_PROPERTY(p_inner_phase, i_in_wait || i_in_read || i_in_drain || i_kes_read, i_inner_half)
  `ZF_PROPERTY(p_outer_phase, i_out_wait || i_out_land, !i_inner_half)

  // Counters of the phases, at rest outside their own
  `ZF_PROPERTY(p_since_range, 1'b1, since_step_r <= 16'(HALF_LIMIT))
  `ZF_PROPERTY(p_half_cycles, !i_idle && !i_done, i_half_cycles == since_step_r)
  `ZF_PROPERTY(p_half_done, i_done, i_half_cycles <= since_step_r)
  `ZF_PROPERTY(p_drain_range, i_drain != '0, i_in_drain && (i_drain <= 16'(INNER_LATENCY)))
  `ZF_PROPERTY(p_wait_range, 1'b1, i_wait < 16'(SCHED_DONE_WAIT))
  `ZF_PROPERTY(p_group_range, i_in_read, i_group < 16'(SCHED_GROUPS))
  `ZF_PROPERTY(p_kes_range, i_kes_read, i_kes_index < 16'(SCHED_KES_READS))
  `ZF_PROPERTY(p_group_home, i_idle || i_in_wait || !i_inner_half, i_group == '0)
  `ZF_PROPERTY(p_kes_home, i_idle || !i_inner_half || !(i_kes_read || i_evaluate || i_done),
               i_kes_index == '0)
  `ZF_PROPERTY(p_stop_phase, i_stop_r, i_done)
  `ZF_PROPERTY(p_stop_final, i_done && i_final_half, i_stop_r)
  `ZF_PROPERTY(p_kes_send_phase, i_kes_send, i_inner_half && (i_kes_read || i_evaluate || i_done))
  `ZF_PROPERTY(p_since_read_phase, i_since_read != '0,
               i_inner_half && (i_evaluate || i_done) && (i_since_read <= 16'(OUTER_COMMIT_GAP)))
`endif

endmodule
