// ============================================================================
// zf_sched_ctrl_props.sv
// Admission and block window properties of zf_sched_ctrl
// ============================================================================

`include "zf_fv_macros.svh"

module zf_sched_ctrl_props
  import zf_pkg::*;
(
  input logic        i_clk,
  input logic        i_rst_n,
  input logic        i_slot_end,
  input logic        i_admit,
  input logic        i_accept,
  input logic        i_running,
  input logic        i_word_last,
  input logic        i_hold_free,
  input logic        i_direct,
  input logic        i_wait_slot,
  input lane_t       i_due_lane,
  input logic        i_blk_clean,
  input logic        i_release_hold,
  input lane_t       i_hold_lane,
  input logic        i_hold_wait,
  input logic  [1:0] i_lane_occupied,
  input logic  [1:0] i_lane_stop,
  input logic  [1:0] i_lane_report
);

  // The 13th slot end after the last word is the last at which a block may
  // still run, and its block must stop there.
  localparam int WINDOW_SLOTS = 2 * MAX_ITER + 1;
  localparam int AGE_W = $clog2(WINDOW_SLOTS + 1);

  // ==========================================================================
  // Block trackers
  // ==========================================================================

  // A tracker follows the block of each lane from its admission and counts
  // the slot ends since then. It starts at the admission slot end and moves
  // at every slot end, one cycle ahead of the lane itself. A block that stops
  // at an evaluation after its slot end leaves the tracker when its lane
  // reports it.
  logic [1:0]            tracked_r;
  logic [1:0]            held_r;
  logic [1:0][AGE_W-1:0] age_r;
  logic                  hold_tracked_r;
  logic [1:0]            retiring_r;
  logic [1:0]            starts;

  // A block that takes a lane at a slot end while the lane's previous block
  // is still there: the next report of that lane is the previous block's.
  always_comb begin
    starts = '0;
    if (i_release_hold) starts[i_hold_lane] = 1'b1;
    if (i_accept && !i_blk_clean && i_direct) starts[i_due_lane] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retiring_r <= '0;
    end else if (i_slot_end) begin
      retiring_r <= starts & i_lane_occupied;
    end else begin
      retiring_r <= retiring_r & ~i_lane_report;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracked_r      <= '0;
      held_r         <= '0;
      age_r          <= '0;
      hold_tracked_r <= 1'b0;
    end else if (!i_slot_end) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (i_lane_report[lane] && !retiring_r[lane]) tracked_r[lane] <= 1'b0;
      end
    end else if (i_slot_end) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (tracked_r[lane]) begin
          if (i_lane_stop[lane]) tracked_r[lane] <= 1'b0;
          if (age_r[lane] != AGE_W'(WINDOW_SLOTS)) age_r[lane] <= age_r[lane] + AGE_W'(1);
        end
      end
      hold_tracked_r <= 1'b0;
      if (i_release_hold) begin
        tracked_r[i_hold_lane] <= 1'b1;
        held_r[i_hold_lane]    <= 1'b1;
        age_r[i_hold_lane]     <= AGE_W'(1);
      end
      if (i_accept && !i_blk_clean) begin
        if (i_direct) begin
          tracked_r[i_due_lane] <= 1'b1;
          held_r[i_due_lane]    <= 1'b0;
          age_r[i_due_lane]     <= '0;
        end else begin
          hold_tracked_r <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Admission into the grid, a lane and the holding bank
  `ZF_PROPERTY(p_admit_on_grid, i_admit && i_running, i_word_last)
  `ZF_PROPERTY(p_admit_has_lane, i_admit, i_direct || i_wait_slot)
  `ZF_PROPERTY(p_hold_single, i_admit, i_hold_free)

  // Stop by the 13th slot end after the last word
  `ZF_PROPERTY(p_window_lane0, i_slot_end && tracked_r[0] && (age_r[0] == AGE_W'(WINDOW_SLOTS - 1)),
               i_lane_stop[0])
  `ZF_PROPERTY(p_window_lane1, i_slot_end && tracked_r[1] && (age_r[1] == AGE_W'(WINDOW_SLOTS - 1)),
               i_lane_stop[1])

  // Every tracked block sits in its lane, and every occupied lane is tracked.
  // A lane may take its step after the boundary, so this holds at slot ends.
  `ZF_PROPERTY(p_lane_tracked, i_slot_end, tracked_r == i_lane_occupied)
  `ZF_PROPERTY(p_hold_tracked, 1'b1, hold_tracked_r == i_hold_wait)

endmodule
