// ============================================================================
// zf_sched_bound_props.sv
// Full-rate lane chain invariants of zf_sched
// ============================================================================

`include "zf_fv_macros.svh"

// These hold at full rate only: a word in every cycle, no relock, a single
// reset and a block admitted in the first cycle after it. They tie every
// lane's phase counters and the stand-ins' counters to the slot grid, so the
// lane-bound proof closes by induction.

module zf_sched_bound_props
  import zf_pkg::*;
#(
  parameter int OUTER_SPAN   = OUTER_DONE_LATENCY,
  parameter int XUPD_TAIL    = XUPD_INC_LATENCY + SCHED_OUT_DRAIN,
  parameter int XUPD_IN_TAIL = 1 + XUPD_INC_LATENCY + SCHED_IN_DRAIN
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_first,
  input logic i_commit,

  // Slot grid and block stream
  input logic  [15:0] i_word,
  input logic         i_slot_odd,
  input logic         i_boundary,
  input logic  [15:0] i_index,
  input logic         i_whole,
  input logic         i_hold_wait,
  input logic         i_hold_lane,
  input logic         i_hold_cut,
  input logic  [ 1:0] i_enter,
  input logic         i_hold_tracked,
  input iter_t        i_enter_iterations,
  input iter_t        i_hold_iterations,

  // Lanes
  input logic  [1:0]       i_step,
  input logic  [1:0]       i_owed,
  input logic  [1:0]       i_enter_owed,
  input logic  [1:0]       i_cut,
  input logic  [1:0]       i_cut_next,
  input logic  [1:0]       i_occupied,
  input logic  [1:0]       i_inner_half,
  input logic  [1:0]       i_stop,
  input logic  [1:0]       i_final_half,
  input iter_t [1:0]       i_iter,
  input iter_t [1:0]       i_iterations,
  input logic  [1:0]       i_in_wait,
  input logic  [1:0]       i_in_read,
  input logic  [1:0]       i_in_drain,
  input logic  [1:0]       i_kes_read,
  input logic  [1:0]       i_out_wait,
  input logic  [1:0]       i_out_land,
  input logic  [1:0]       i_evaluate,
  input logic  [1:0]       i_done,
  input logic  [1:0][15:0] i_since_step,
  input logic  [1:0][15:0] i_half_cycles,
  input logic  [1:0][15:0] i_drain,
  input logic  [1:0][15:0] i_group,
  input logic  [1:0][15:0] i_kes_index,
  input logic  [1:0]       i_kes_send,
  input logic  [1:0][15:0] i_since_read,

  // Block trackers
  input logic [1:0]       i_tracked,
  input logic [1:0]       i_held,
  input logic [1:0]       i_retiring,
  input logic [1:0][15:0] i_age,

  // Stand-ins
  input logic [1:0]       i_active,
  input logic [1:0][15:0] i_span,
  input logic [1:0][15:0] i_in_left,
  input logic [1:0][15:0] i_out_left
);

  localparam int BLOCK_LEN = SLOTS_PER_BLOCK * SLOT_WORDS;
  localparam int DRAIN_END = INNER_LATENCY + SCHED_GROUPS + 2;
  localparam int KES_FIRST = DRAIN_END + 1;
  localparam int IN_TAIL = INNER_LATENCY + XUPD_IN_TAIL;
  localparam int IN_LEFT_SUM = IN_TAIL + SCHED_GROUPS + 2;
  localparam int INNER_EVAL_FIRST = DRAIN_END + SCHED_KES_READS + 1;
  localparam int INNER_EVAL_LAST = INNER_EVAL_FIRST + XUPD_IN_TAIL;
  localparam int OUTER_EVAL_LAST = OUTER_SPAN + XUPD_TAIL + 2;
  localparam int OWED_LIMIT = OUTER_SPAN + XUPD_TAIL + 3 - SLOT_WORDS;

  // ==========================================================================
  // Lane bound
  // ==========================================================================

  // A lane's outer half starts in its boundary cycle, and its last update
  // lands at most OUTER_SPAN + XUPD_TAIL cycles after its commit. The lane
  // evaluates two cycles later and steps in the next, so the step that it
  // owes comes that long after the following boundary. A lane that never
  // evaluated its half, or that fell behind the grid, would fail here.
  logic [1:0][15:0] owed_cycles_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (!i_rst_n || !i_owed[lane]) owed_cycles_r[lane] <= '0;
      else if (owed_cycles_r[lane] != 16'hFFFF) owed_cycles_r[lane] <= owed_cycles_r[lane] + 16'd1;
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_owed
    `ZF_PROPERTY(p_owed_bound, 1'b1, owed_cycles_r[lane] <= 16'((OWED_LIMIT > 0) ? OWED_LIMIT : 0))
  end

  // Every commit comes in its boundary cycle, so the commit of a block's
  // last half is never late.
  `ZF_PROPERTY(p_commit_on_boundary, i_commit, i_boundary)

  // The invariants below close the induction. A bounded check from reset
  // leaves them out with ZF_NO_INVARIANTS.
`ifndef ZF_NO_INVARIANTS

  // ==========================================================================
  // Grid and lane start
  // ==========================================================================

  // Valid from the cycle after the first boundary
  logic [1:0] after_reset_r;
  logic       live;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) after_reset_r <= '0;
    else if (after_reset_r != 2'd2) after_reset_r <= after_reset_r + 2'd1;
  end

  assign live = i_rst_n && (after_reset_r == 2'd2);

  // Word of the slot at each lane's last step
  logic [1:0][15:0] late_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (!i_rst_n) late_r[lane] <= '0;
      else if (i_step[lane]) late_r[lane] <= i_word;
    end
  end

  logic [15:0] block_slot;
  logic [15:0] slot_base;

  assign block_slot = i_index / 16'(SLOT_WORDS);
  assign slot_base  = block_slot * 16'(SLOT_WORDS);

  // The first two cycles after reset: the admission, then the boundary at
  // which the first block enters lane 0
  logic start_admit;
  logic start_boundary;
  logic start_lanes;

  assign start_admit = (i_word == '0) && !i_slot_odd && !i_boundary &&
                       (i_index == 16'(BLOCK_LEN - 1)) && (i_enter == '0) && (i_tracked == '0) &&
                       (i_retiring == '0);
  assign start_boundary = (i_word == '0) && !i_slot_odd && i_boundary && (i_index == '0) &&
                          !i_enter[1] && (i_tracked == i_enter) && (i_retiring == '0) &&
                          (!i_tracked[0] || (!i_held[0] && (i_age[0] == '0)));
  assign start_lanes = (i_occupied == '0) && (i_owed == '0) && (i_enter_owed == '0) &&
                       (i_cut == '0) && (i_cut_next == '0) && (i_active == '0) &&
                       (i_in_left == '0) && (i_out_left == '0) && (owed_cycles_r == '0) &&
                       (late_r == '0) && !i_hold_wait && !i_hold_tracked;

  `ZF_PROPERTY(p_start_first, 1'b1, (i_first == (after_reset_r == 2'd0)) && (after_reset_r != 2'd3))
  `ZF_PROPERTY(p_start_admit, after_reset_r == 2'd0, start_admit)
  `ZF_PROPERTY(p_start_boundary, after_reset_r == 2'd1, start_boundary)
  `ZF_PROPERTY(p_start_lanes, after_reset_r != 2'd2, start_lanes)

  `ZF_PROPERTY(p_grid_index, live, i_index < 16'(BLOCK_LEN))
  `ZF_PROPERTY(p_grid_word, live, i_word == i_index - slot_base)
  `ZF_PROPERTY(p_grid_odd, live, i_slot_odd == block_slot[0])
  `ZF_PROPERTY(p_grid_boundary, live, i_boundary == (i_word == '0))
  `ZF_PROPERTY(p_grid_whole, i_rst_n, i_whole)
  `ZF_PROPERTY(p_grid_hold, live && i_hold_wait, (block_slot == '0) && i_hold_lane && !i_hold_cut)
  `ZF_PROPERTY(p_grid_enter0, live && i_enter[0], i_index == '0)
  `ZF_PROPERTY(p_grid_enter1, live && i_enter[1], i_index == 16'(SLOT_WORDS))

  // ==========================================================================
  // Lanes
  // ==========================================================================

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    logic        inner_slot;
    logic        mid_slot;
    logic        inner;
    logic        outer;
    logic [15:0] since;
    logic [15:0] half;
    logic [15:0] gap_expected;

    assign inner_slot = (i_slot_odd == lane[0]);
    assign mid_slot = !i_boundary && !i_owed[lane];
    assign inner = i_occupied[lane] && i_inner_half[lane];
    assign outer = i_occupied[lane] && !i_inner_half[lane];
    assign since = i_since_step[lane];
    assign half = i_half_cycles[lane];
    assign gap_expected = (since - half + 16'd2 > 16'(OUTER_COMMIT_GAP)) ?
        16'(OUTER_COMMIT_GAP) : since - half + 16'd2;

    // Slot of the half and time since its step
    `ZF_PROPERTY(p_lane_kind, live && mid_slot, i_inner_half[lane] == inner_slot)
    `ZF_PROPERTY(p_lane_kind_owed, live && !mid_slot, i_inner_half[lane] == !inner_slot)
    `ZF_PROPERTY(p_lane_since, live && mid_slot, since + late_r[lane] == i_word)
    `ZF_PROPERTY(p_lane_since_owed, live && !mid_slot,
                 since + late_r[lane] == i_word + 16'(SLOT_WORDS))
    `ZF_PROPERTY(p_lane_late, live && (late_r[lane] != '0),
                 !outer && (late_r[lane] <= 16'(OWED_LIMIT)))
    `ZF_PROPERTY(p_lane_owed, live && i_owed[lane],
                 outer && (i_word >= 16'd1) && (i_word <= 16'(OWED_LIMIT)))
    `ZF_PROPERTY(p_lane_owed_cycles, live && (i_owed[lane] || (owed_cycles_r[lane] != '0)),
                 (owed_cycles_r[lane] + 16'd1 == i_word) && (i_word <= 16'(OWED_LIMIT + 1)))
    `ZF_PROPERTY(p_lane_no_cut, live, !i_cut[lane] && !i_cut_next[lane])

    // Inner half
    `ZF_PROPERTY(p_inner_wait, live && i_in_wait[lane], since == 16'd1)
    `ZF_PROPERTY(p_inner_read, live && i_in_read[lane], since == i_group[lane] + 16'd2)
    `ZF_PROPERTY(p_inner_drain, live && i_in_drain[lane],
                 (since >= 16'(SCHED_GROUPS + 2)) && (since <= 16'(DRAIN_END + XUPD_IN_TAIL)) &&
                 (i_drain[lane] == ((since >= 16'(DRAIN_END)) ? 16'd0 : 16'(DRAIN_END) - since)))
    `ZF_PROPERTY(p_inner_kes, live && i_kes_read[lane],
                 (since >= 16'(KES_FIRST) + i_kes_index[lane]) &&
                 (since <= 16'(KES_FIRST + XUPD_IN_TAIL) + i_kes_index[lane]) && i_kes_send[lane])
    `ZF_PROPERTY(p_inner_eval, live && inner && i_evaluate[lane],
                 (half >= 16'(INNER_EVAL_FIRST)) && (half <= 16'(INNER_EVAL_LAST)) &&
                 i_kes_send[lane] && (i_since_read[lane] == 16'd1))
    `ZF_PROPERTY(p_inner_done, live && inner && i_done[lane],
                 (half >= 16'(INNER_EVAL_FIRST + 1)) && (half <= 16'(INNER_EVAL_LAST + 1)) &&
                 i_kes_send[lane] && (i_since_read[lane] == gap_expected))

    // Update stand-in during an inner half
    `ZF_PROPERTY(p_inner_left_start,
                 live && (i_in_wait[lane] || (i_in_read[lane] && (i_group[lane] == '0))),
                 i_in_left[lane] == '0)
    `ZF_PROPERTY(p_inner_left_read, live && i_in_read[lane] && (i_group[lane] != '0),
                 i_in_left[lane] == 16'(IN_TAIL))
    `ZF_PROPERTY(p_inner_left_drain, live && i_in_drain[lane],
                 i_in_left[lane] + since == 16'(IN_LEFT_SUM))
    `ZF_PROPERTY(p_inner_left_tail,
                 live && inner && (i_kes_read[lane] || i_evaluate[lane] || i_done[lane]),
                 (i_in_left[lane] == '0) || ((i_in_left[lane] + since == 16'(IN_LEFT_SUM)) &&
                                             (i_in_left[lane] < 16'(XUPD_IN_TAIL))))
    `ZF_PROPERTY(p_left_range, live,
                 (i_in_left[lane] <= 16'(IN_TAIL)) && (i_out_left[lane] <= 16'(XUPD_TAIL)))
    `ZF_PROPERTY(p_in_left_owner, live && (i_in_left[lane] != '0), inner && !i_in_wait[lane])
    `ZF_PROPERTY(p_out_left_owner, live && (i_out_left[lane] != '0), outer && i_out_land[lane])
    `ZF_PROPERTY(p_active_owner, live && i_active[lane], outer && i_out_wait[lane])

    // Outer half
    `ZF_PROPERTY(p_outer_start, live && outer, late_r[lane] == '0)
    `ZF_PROPERTY(p_outer_wait, live && i_out_wait[lane],
                 i_active[lane] && (i_span[lane] == since) && (since <= 16'(OUTER_SPAN)))
    `ZF_PROPERTY(p_outer_land, live && i_out_land[lane],
                 i_out_left[lane] + since <= 16'(OUTER_SPAN + XUPD_TAIL + 1))
    `ZF_PROPERTY(p_outer_eval, live && outer && i_evaluate[lane], half <= 16'(OUTER_EVAL_LAST))
    `ZF_PROPERTY(p_outer_done, live && outer && i_done[lane], half <= 16'(OUTER_EVAL_LAST + 1))

    `ZF_PROPERTY(p_lane_iterations, live && i_occupied[lane],
                 (i_iter[lane] >= iter_t'(1)) && (i_iter[lane] <= i_iterations[lane]) &&
                 (i_iterations[lane] <= iter_t'(MAX_ITER)))

    // Block tracker of the lane
    `ZF_PROPERTY(p_track_lane, live && i_tracked[lane],
                 (i_held[lane] == lane[0]) && ((lane == 0) || (i_age[lane] != '0)) &&
                 (i_age[lane] < 16'(2 * MAX_ITER + lane)))
    `ZF_PROPERTY(p_track_age, live && i_tracked[lane],
                 (i_age[lane] == block_slot) ||
                 (i_age[lane] == block_slot + 16'(SLOTS_PER_BLOCK)) ||
                 (lane[0] && (i_age[lane] == block_slot + 16'(2 * SLOTS_PER_BLOCK))))
    `ZF_PROPERTY(p_track_occupied, live && mid_slot, i_tracked[lane] == i_occupied[lane])
    `ZF_PROPERTY(p_track_retiring, live && i_retiring[lane],
                 !mid_slot && i_occupied[lane] && i_final_half[lane] && i_tracked[lane] &&
                 (i_age[lane] == 16'(lane)) &&
                 ((i_boundary && i_enter[lane]) || (!i_boundary && i_enter_owed[lane])))
    `ZF_PROPERTY(p_track_age_owed,
                 live && !mid_slot && i_tracked[lane] && i_occupied[lane] && !i_retiring[lane],
                 i_age[lane] + 16'(i_inner_half[lane]) == 16'(2 * i_iter[lane]) + 16'(i_held[lane]))
    `ZF_PROPERTY(p_track_empty, live && i_tracked[lane] && !i_occupied[lane],
                 i_boundary && i_enter[lane])
    `ZF_PROPERTY(p_track_enter_owed, live && i_enter_owed[lane], i_retiring[lane])
    `ZF_PROPERTY(p_track_entry, live && (i_enter[lane] || i_enter_owed[lane]),
                 i_tracked[lane] && (i_age[lane] == 16'(lane)))
    `ZF_PROPERTY(p_track_leaving, live && !mid_slot && i_occupied[lane] && !i_tracked[lane],
                 i_stop[lane] || i_final_half[lane])
  end

  // A waiting block finds lane 0 one block ahead and lane 1 in its last
  // iteration
  logic hold_behind;

  assign hold_behind = (!i_tracked[0] || (i_age[0] == 16'(SLOTS_PER_BLOCK))) &&
                       (!i_occupied[1] ||
                        ((i_iter[1] == i_iterations[1]) && (i_inner_half[1] == i_boundary)));

  `ZF_PROPERTY(p_hold_behind, live && i_hold_wait, hold_behind)
  `ZF_PROPERTY(p_track_apart, live && (i_tracked == 2'b11), i_age[0] != i_age[1])

  // Entry settings
  logic entry_legal;

  assign entry_legal = (i_enter_iterations >= iter_t'(1)) &&
                       (i_enter_iterations <= iter_t'(MAX_ITER)) &&
                       (i_hold_iterations >= iter_t'(1)) &&
                       (i_hold_iterations <= iter_t'(MAX_ITER));

  `ZF_PROPERTY(p_entry_iterations, 1'b1, entry_legal)
`endif

endmodule
