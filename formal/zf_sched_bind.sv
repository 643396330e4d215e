// ============================================================================
// zf_sched_bind.sv
// Scheduler properties bound into the RTL
// ============================================================================

bind zf_sched_ctrl zf_sched_ctrl_props u_props (
  .i_clk          (i_clk),
  .i_rst_n        (i_rst_n),
  .i_slot_end     (slot_end),
  .i_admit        (admit),
  .i_accept       (accept),
  .i_running      (running),
  .i_word_last    (word_last),
  .i_hold_free    (hold_free),
  .i_direct       (direct),
  .i_wait_slot    (wait_slot),
  .i_due_lane     (due_lane),
  .i_blk_clean    (i_blk_clean),
  .i_release_hold (release_hold),
  .i_hold_lane    (hold_lane_r),
  .i_hold_wait    (hold_wait_r),
  .i_lane_occupied(i_lane_occupied),
  .i_lane_stop    (i_lane_stop),
  .i_lane_report  (i_lane_report)
);

bind zf_sched_lane zf_sched_lane_props u_props (
  .i_clk          (i_clk),
  .i_rst_n        (i_rst_n),
  .i_slot_end     (i_slot_end),
  .i_owed         (owed_r),
  .i_evaluate     (phase_r == PH_EVAL),
  .i_half_in_bound(half_in_bound)
);
