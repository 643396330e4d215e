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
  .i_half_in_bound(half_in_bound),
  .i_step         (step),
  .i_occupied     (occupied_r),
  .i_inner_half   (inner_half_r),
  .i_idle         (phase_r == PH_IDLE),
  .i_in_wait      (phase_r == PH_IN_WAIT),
  .i_in_read      (phase_r == PH_IN_READ),
  .i_in_drain     (phase_r == PH_IN_DRAIN),
  .i_kes_read     (phase_r == PH_KES_READ),
  .i_out_wait     (phase_r == PH_OUT_WAIT),
  .i_out_land     (phase_r == PH_OUT_LAND),
  .i_done         (phase_r == PH_DONE),
  .i_half_cycles  (16'(half_cycles_r)),
  .i_drain        (16'(drain_r)),
  .i_wait         (16'(wait_r)),
  .i_group        (16'(group_r)),
  .i_kes_index    (16'(kes_index_r)),
  .i_kes_send     (kes_send_r),
  .i_since_read   (16'(since_read_r)),
  .i_stop_r       (stop_r),
  .i_final_half   (final_half)
);
