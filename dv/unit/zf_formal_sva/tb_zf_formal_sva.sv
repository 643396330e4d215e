// ============================================================================
// tb_zf_formal_sva.sv
// Proof properties of zf_sched and zf_xupd in simulation
// ============================================================================

module tb_zf_formal_sva;
  import zf_pkg::*;
  import zf_xupd_pkg::*;

  localparam int SCHED_CYCLES = 24000;
  localparam int XUPD_CYCLES = 12000;
  localparam int MAX_CYCLES = 60000;
  localparam int OUTER_SPAN = OUTER_DONE_LATENCY;
  localparam int XUPD_TAIL = XUPD_INC_LATENCY + SCHED_OUT_DRAIN;
  localparam int XUPD_IN_TAIL = 1 + XUPD_INC_LATENCY + SCHED_IN_DRAIN;

  logic clk;
  logic rst_n;
  int   cycle;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Scheduler with the proof environment
  // ==========================================================================

  logic                         pick_word;
  logic                         pick_relock;
  logic     [              9:0] pick_index;
  logic                         pick_admit;
  iter_t                        pick_iterations;
  logic                         pick_dirty;
  logic                         pick_done;
  logic     [              1:0] pick_busy;
  rx_addr_t                     pick_base;

  logic                         word_valid;
  logic                         word_relock;
  logic                         blk_valid;
  logic                         blk_admit;
  dec_cfg_t                     blk_cfg;
  logic                         blk_dirty;
  in_syn_t  [        IN_CW-1:0] syn_in;
  out_syn_t [       OUT_CW-1:0] syn_out;
  logic                         outer_done;
  lane_t                        outer_done_lane;
  logic     [              1:0] xupd_busy;
  logic                         in_valid;
  logic     [INNER_ENGINES-1:0] in_cw_valid;
  in_tag_t                      in_tag;
  in_syn_t  [INNER_ENGINES-1:0] in_syn;
  logic                         kes_valid;
  logic     [     KES_RATE-1:0] kes_cw_valid;
  lane_t                        kes_lane;
  logic     [  SCHED_KES_W-1:0] kes_index;
  out_syn_t [     KES_RATE-1:0] kes_syn;
  logic                         kes_first;
  logic                         kes_last;
  logic                         commit_start;
  lane_t                        commit_lane;
  logic                         discard_valid;
  lane_t                        discard_lane;
  rx_addr_t [              1:0] sched_lane_base;
  iter_t    [              1:0] sched_lane_iter;
  logic     [              1:0] sched_half_start;
  logic     [              1:0] sched_half_inner;
  logic                         blk_decoded;
  logic                         blk_undecoded;
  logic                         blk_cut;
  logic                         blk_clean;
  logic     [              8:0] uncorr_inner;
  logic     [              6:0] uncorr_outer;

  zf_sched_fv_env #(
    .OUTER_SPAN  (OUTER_SPAN),
    .XUPD_TAIL   (XUPD_TAIL),
    .XUPD_IN_TAIL(XUPD_IN_TAIL)
  ) u_env (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_pick_word      (pick_word),
    .i_pick_relock    (pick_relock),
    .i_pick_index     (pick_index),
    .i_pick_admit     (pick_admit),
    .i_pick_iterations(pick_iterations),
    .i_pick_dirty     (pick_dirty),
    .i_pick_done      (pick_done),
    .i_pick_busy      (pick_busy),
    .i_in_valid       (in_valid),
    .i_in_lane        (in_tag.lane),
    .i_kes_last       (kes_last),
    .i_kes_lane       (kes_lane),
    .i_commit_start   (commit_start),
    .i_commit_lane    (commit_lane),
    .o_word_valid     (word_valid),
    .o_word_relock    (word_relock),
    .o_blk_valid      (blk_valid),
    .o_blk_admit      (blk_admit),
    .o_blk_cfg        (blk_cfg),
    .o_blk_dirty      (blk_dirty),
    .o_outer_done     (outer_done),
    .o_outer_done_lane(outer_done_lane),
    .o_xupd_busy      (xupd_busy)
  );

  always_comb begin
    for (int c = 0; c < IN_CW; c++) syn_in[c] = '0;
    for (int c = 0; c < OUT_CW; c++) syn_out[c] = '0;
    syn_in[0][0] = gf10_t'(blk_dirty);
  end

  zf_sched u_sched (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_word_valid     (word_valid),
    .i_word_relock    (word_relock),
    .i_blk_valid      (blk_valid),
    .i_blk_admit      (blk_admit),
    .i_blk_cfg        (blk_cfg),
    .i_blk_base       (pick_base),
    .i_syn_in         (syn_in),
    .i_syn_out        (syn_out),
    .o_in_valid       (in_valid),
    .o_in_cw_valid    (in_cw_valid),
    .o_in_tag         (in_tag),
    .o_in_syn         (in_syn),
    .o_kes_valid      (kes_valid),
    .o_kes_cw_valid   (kes_cw_valid),
    .o_kes_lane       (kes_lane),
    .o_kes_index      (kes_index),
    .o_kes_syn        (kes_syn),
    .o_kes_first      (kes_first),
    .o_kes_last       (kes_last),
    .o_commit_start   (commit_start),
    .o_commit_lane    (commit_lane),
    .o_discard_valid  (discard_valid),
    .o_discard_lane   (discard_lane),
    .i_outer_done     (outer_done),
    .i_outer_done_lane(outer_done_lane),
    .i_in_clear_valid ('0),
    .i_in_clear_lane  (1'b0),
    .i_in_clear_cw    ('0),
    .i_out_clear_valid(1'b0),
    .i_out_clear_lane (1'b0),
    .i_out_clear_cw   ('0),
    .i_out_inc_valid  ('0),
    .i_out_inc_lane   ('0),
    .i_out_inc_index  ('0),
    .i_out_inc        ('0),
    .i_in_inc_valid   ('0),
    .i_in_inc_lane    ('0),
    .i_in_inc_index   ('0),
    .i_in_inc         ('0),
    .i_xupd_busy      (xupd_busy),
    .o_lane_base      (sched_lane_base),
    .o_lane_iter      (sched_lane_iter),
    .o_half_start     (sched_half_start),
    .o_half_inner     (sched_half_inner),
    .o_blk_decoded    (blk_decoded),
    .o_blk_undecoded  (blk_undecoded),
    .o_blk_cut        (blk_cut),
    .o_blk_clean      (blk_clean),
    .o_uncorr_inner   (uncorr_inner),
    .o_uncorr_outer   (uncorr_outer)
  );

  // Mostly full rate, few relocks and some clean blocks
  always_ff @(negedge clk) begin
    pick_word       <= ($urandom_range(0, 99) < 90);
    pick_relock     <= ($urandom_range(0, 9999) == 0);
    pick_index      <= 10'($urandom_range(0, BLOCK_WORDS - 1));
    pick_admit      <= ($urandom_range(0, 9) != 0);
    pick_iterations <= iter_t'($urandom_range(1, MAX_ITER));
    pick_dirty      <= ($urandom_range(0, 7) != 0);
    pick_done       <= ($urandom_range(0, 99) == 0);
    pick_busy       <= 2'($urandom());
    pick_base       <= rx_addr_t'($urandom_range(0, RX_DELAY - 1));
  end

  // ==========================================================================
  // Scheduler at full rate with the lane-bound invariants
  // ==========================================================================

  // A word every cycle, no relock, one reset at the start and a block
  // admitted in the first cycle after it, as in the lane-bound proof.
  logic                  full_rst_n;
  logic                  full_first;
  logic                  full_admit;
  logic                  full_index_end;
  iter_t                 full_iterations;
  logic                  full_dirty;
  logic                  full_done;
  logic     [       1:0] full_busy;
  rx_addr_t              full_base;
  logic                  full_blk_valid;
  logic                  full_blk_admit;
  dec_cfg_t              full_blk_cfg;
  logic                  full_blk_dirty;
  in_syn_t  [ IN_CW-1:0] full_syn_in;
  out_syn_t [OUT_CW-1:0] full_syn_out;
  logic                  full_outer_done;
  lane_t                 full_outer_done_lane;
  logic     [       1:0] full_xupd_busy;
  logic                  full_in_valid;
  in_tag_t               full_in_tag;
  logic                  full_kes_last;
  lane_t                 full_kes_lane;
  logic                  full_commit_start;
  lane_t                 full_commit_lane;
  logic                  full_blk_decoded;

  zf_sched_fv_env #(
    .OUTER_SPAN  (OUTER_SPAN),
    .XUPD_TAIL   (XUPD_TAIL),
    .XUPD_IN_TAIL(XUPD_IN_TAIL)
  ) u_env_full (
    .i_clk            (clk),
    .i_rst_n          (full_rst_n),
    .i_pick_word      (1'b1),
    .i_pick_relock    (1'b0),
    .i_pick_index     (10'(BLOCK_WORDS - 1)),
    .i_pick_admit     (full_admit || full_first || !full_rst_n),
    .i_pick_iterations(full_iterations),
    .i_pick_dirty     (full_dirty),
    .i_pick_done      (full_done),
    .i_pick_busy      (full_busy),
    .i_in_valid       (full_in_valid),
    .i_in_lane        (full_in_tag.lane),
    .i_kes_last       (full_kes_last),
    .i_kes_lane       (full_kes_lane),
    .i_commit_start   (full_commit_start),
    .i_commit_lane    (full_commit_lane),
    .o_word_valid     (),
    .o_word_relock    (),
    .o_blk_valid      (full_blk_valid),
    .o_blk_admit      (full_blk_admit),
    .o_blk_cfg        (full_blk_cfg),
    .o_blk_dirty      (full_blk_dirty),
    .o_outer_done     (full_outer_done),
    .o_outer_done_lane(full_outer_done_lane),
    .o_xupd_busy      (full_xupd_busy)
  );

  always_comb begin
    for (int c = 0; c < IN_CW; c++) full_syn_in[c] = '0;
    for (int c = 0; c < OUT_CW; c++) full_syn_out[c] = '0;
    full_syn_in[0][0] = gf10_t'(full_blk_dirty);
  end

  zf_sched u_sched_full (
    .i_clk            (clk),
    .i_rst_n          (full_rst_n),
    .i_word_valid     (1'b1),
    .i_word_relock    (1'b0),
    .i_blk_valid      (full_blk_valid),
    .i_blk_admit      (full_blk_admit),
    .i_blk_cfg        (full_blk_cfg),
    .i_blk_base       (full_base),
    .i_syn_in         (full_syn_in),
    .i_syn_out        (full_syn_out),
    .o_in_valid       (full_in_valid),
    .o_in_cw_valid    (),
    .o_in_tag         (full_in_tag),
    .o_in_syn         (),
    .o_kes_valid      (),
    .o_kes_cw_valid   (),
    .o_kes_lane       (full_kes_lane),
    .o_kes_index      (),
    .o_kes_syn        (),
    .o_kes_first      (),
    .o_kes_last       (full_kes_last),
    .o_commit_start   (full_commit_start),
    .o_commit_lane    (full_commit_lane),
    .o_discard_valid  (),
    .o_discard_lane   (),
    .i_outer_done     (full_outer_done),
    .i_outer_done_lane(full_outer_done_lane),
    .i_in_clear_valid ('0),
    .i_in_clear_lane  (1'b0),
    .i_in_clear_cw    ('0),
    .i_out_clear_valid(1'b0),
    .i_out_clear_lane (1'b0),
    .i_out_clear_cw   ('0),
    .i_out_inc_valid  ('0),
    .i_out_inc_lane   ('0),
    .i_out_inc_index  ('0),
    .i_out_inc        ('0),
    .i_in_inc_valid   ('0),
    .i_in_inc_lane    ('0),
    .i_in_inc_index   ('0),
    .i_in_inc         ('0),
    .i_xupd_busy      (full_xupd_busy),
    .o_lane_base      (),
    .o_lane_iter      (),
    .o_half_start     (),
    .o_half_inner     (),
    .o_blk_decoded    (full_blk_decoded),
    .o_blk_undecoded  (),
    .o_blk_cut        (),
    .o_blk_clean      (),
    .o_uncorr_inner   (),
    .o_uncorr_outer   ()
  );

  // Most blocks admitted, with any iteration count, and late outer dones
  always_ff @(negedge clk) begin
    full_admit      <= ($urandom_range(0, 7) != 0);
    full_iterations <= iter_t'($urandom_range(1, MAX_ITER));
    full_dirty      <= ($urandom_range(0, 7) != 0);
    full_done       <= ($urandom_range(0, 199) == 0);
    full_busy       <= 2'($urandom());
    full_base       <= rx_addr_t'($urandom_range(0, RX_DELAY - 1));
  end

  always_ff @(posedge clk) full_first <= !full_rst_n;

  // Lane and stand-in state seen by the invariants
  logic  [1:0]       full_step;
  logic  [1:0]       full_owed;
  logic  [1:0]       full_enter_owed;
  logic  [1:0]       full_cut;
  logic  [1:0]       full_cut_next;
  logic  [1:0]       full_occupied;
  logic  [1:0]       full_inner_half;
  iter_t [1:0]       full_lane_iterations;
  logic  [1:0]       full_in_wait;
  logic  [1:0]       full_in_read;
  logic  [1:0]       full_in_drain;
  logic  [1:0]       full_kes_read;
  logic  [1:0]       full_out_wait;
  logic  [1:0]       full_out_land;
  logic  [1:0]       full_evaluate;
  logic  [1:0]       full_done_phase;
  logic  [1:0][15:0] full_since_step;
  logic  [1:0][15:0] full_half_cycles;
  logic  [1:0][15:0] full_drain;
  logic  [1:0][15:0] full_group;
  logic  [1:0][15:0] full_kes_index;
  logic  [1:0]       full_kes_send;
  logic  [1:0][15:0] full_since_read;
  logic  [1:0][15:0] full_age;
  logic  [1:0][15:0] full_span;
  logic  [1:0][15:0] full_in_left;
  logic  [1:0][15:0] full_out_left;

  for (genvar lane = 0; lane < 2; lane++) begin : g_full_lane
    assign full_step[lane]            = u_sched_full.g_lane[lane].u_lane.step;
    assign full_owed[lane]            = u_sched_full.g_lane[lane].u_lane.owed_r;
    assign full_enter_owed[lane]      = u_sched_full.g_lane[lane].u_lane.enter_owed_r;
    assign full_cut[lane]             = u_sched_full.g_lane[lane].u_lane.cut_r;
    assign full_cut_next[lane]        = u_sched_full.g_lane[lane].u_lane.cut_next_r;
    assign full_occupied[lane]        = u_sched_full.g_lane[lane].u_lane.occupied_r;
    assign full_inner_half[lane]      = u_sched_full.g_lane[lane].u_lane.inner_half_r;
    assign full_lane_iterations[lane] = u_sched_full.g_lane[lane].u_lane.iterations_r;
    assign full_in_wait[lane]         = u_sched_full.g_lane[lane].u_lane.u_props.i_in_wait;
    assign full_in_read[lane]         = u_sched_full.g_lane[lane].u_lane.u_props.i_in_read;
    assign full_in_drain[lane]        = u_sched_full.g_lane[lane].u_lane.u_props.i_in_drain;
    assign full_kes_read[lane]        = u_sched_full.g_lane[lane].u_lane.u_props.i_kes_read;
    assign full_out_wait[lane]        = u_sched_full.g_lane[lane].u_lane.u_props.i_out_wait;
    assign full_out_land[lane]        = u_sched_full.g_lane[lane].u_lane.u_props.i_out_land;
    assign full_evaluate[lane]        = u_sched_full.g_lane[lane].u_lane.u_props.i_evaluate;
    assign full_done_phase[lane]      = u_sched_full.g_lane[lane].u_lane.u_props.i_done;
    assign full_since_step[lane]      = u_sched_full.g_lane[lane].u_lane.u_props.since_step_r;
    assign full_half_cycles[lane]     = u_sched_full.g_lane[lane].u_lane.u_props.i_half_cycles;
    assign full_drain[lane]           = u_sched_full.g_lane[lane].u_lane.u_props.i_drain;
    assign full_group[lane]           = u_sched_full.g_lane[lane].u_lane.u_props.i_group;
    assign full_kes_index[lane]       = u_sched_full.g_lane[lane].u_lane.u_props.i_kes_index;
    assign full_kes_send[lane]        = u_sched_full.g_lane[lane].u_lane.kes_send_r;
    assign full_since_read[lane]      = u_sched_full.g_lane[lane].u_lane.u_props.i_since_read;
    assign full_age[lane]             = 16'(u_sched_full.u_ctrl.u_props.age_r[lane]);
    assign full_span[lane]            = 16'(u_env_full.span_r[lane]);
    assign full_in_left[lane]         = 16'(u_env_full.in_left_r[lane]);
    assign full_out_left[lane]        = 16'(u_env_full.out_left_r[lane]);
  end

  zf_sched_bound_props #(
    .OUTER_SPAN  (OUTER_SPAN),
    .XUPD_TAIL   (XUPD_TAIL),
    .XUPD_IN_TAIL(XUPD_IN_TAIL)
  ) u_bound_full (
    .i_clk             (clk),
    .i_rst_n           (full_rst_n),
    .i_first           (full_first),
    .i_commit          (full_commit_start),
    .i_word            (16'(u_sched_full.u_ctrl.word_r)),
    .i_slot_odd        (u_sched_full.u_ctrl.slot_odd_r),
    .i_boundary        (u_sched_full.u_ctrl.boundary_r),
    .i_index           (16'(u_env_full.index_r)),
    .i_whole           (u_env_full.whole_r),
    .i_hold_wait       (u_sched_full.u_ctrl.hold_wait_r),
    .i_hold_lane       (u_sched_full.u_ctrl.hold_lane_r),
    .i_hold_cut        (u_sched_full.u_ctrl.hold_cut_r),
    .i_enter           (u_sched_full.u_ctrl.enter_r),
    .i_hold_tracked    (u_sched_full.u_ctrl.u_props.hold_tracked_r),
    .i_enter_iterations(u_sched_full.u_ctrl.enter_iterations_r),
    .i_hold_iterations (u_sched_full.u_ctrl.hold_iterations_r),
    .i_step            (full_step),
    .i_owed            (full_owed),
    .i_enter_owed      (full_enter_owed),
    .i_cut             (full_cut),
    .i_cut_next        (full_cut_next),
    .i_occupied        (full_occupied),
    .i_inner_half      (full_inner_half),
    .i_stop            (u_sched_full.lane_stop),
    .i_final_half      (u_sched_full.lane_final_half),
    .i_iter            (u_sched_full.lane_iter),
    .i_iterations      (full_lane_iterations),
    .i_in_wait         (full_in_wait),
    .i_in_read         (full_in_read),
    .i_in_drain        (full_in_drain),
    .i_kes_read        (full_kes_read),
    .i_out_wait        (full_out_wait),
    .i_out_land        (full_out_land),
    .i_evaluate        (full_evaluate),
    .i_done            (full_done_phase),
    .i_since_step      (full_since_step),
    .i_half_cycles     (full_half_cycles),
    .i_drain           (full_drain),
    .i_group           (full_group),
    .i_kes_index       (full_kes_index),
    .i_kes_send        (full_kes_send),
    .i_since_read      (full_since_read),
    .i_tracked         (u_sched_full.u_ctrl.u_props.tracked_r),
    .i_held            (u_sched_full.u_ctrl.u_props.held_r),
    .i_retiring        (u_sched_full.u_ctrl.u_props.retiring_r),
    .i_age             (full_age),
    .i_active          (u_env_full.active_r),
    .i_span            (full_span),
    .i_in_left         (full_in_left),
    .i_out_left        (full_out_left)
  );

  // ==========================================================================
  // Update unit with random legal decode results
  // ==========================================================================

  logic                                                           x_in_valid;
  logic      [INNER_ENGINES-1:0]                                  x_in_cw_valid;
  in_tag_t                                                        x_in_tag;
  in_dec_t   [INNER_ENGINES-1:0]                                  x_in_dec;
  logic                                                           x_out_dec_valid;
  out_dec_t                                                       x_out_dec;
  rx_addr_t  [              1:0]                                  x_lane_base;
  iter_t     [              1:0]                                  x_lane_iter;
  logic      [              1:0]                                  x_half_start;
  logic      [              1:0]                                  x_half_inner;
  logic      [INNER_ENGINES-1:0]                                  x_in_clear_valid;
  lane_t                                                          x_in_clear_lane;
  in_cw_t    [INNER_ENGINES-1:0]                                  x_in_clear_cw;
  logic                                                           x_out_clear_valid;
  lane_t                                                          x_out_clear_lane;
  out_cw_t                                                        x_out_clear_cw;
  logic      [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  x_out_inc_valid;
  lane_t     [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  x_out_inc_lane;
  logic      [   UPD_GROUPS-1:0][GROUP_RATE-1:0][OUT_INDEX_W-1:0] x_out_inc_index;
  out_syn_t  [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  x_out_inc;
  logic      [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  x_in_inc_valid;
  lane_t     [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  x_in_inc_lane;
  logic      [   UPD_GROUPS-1:0][GROUP_RATE-1:0][ IN_INDEX_W-1:0] x_in_inc_index;
  in_syn_t   [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  x_in_inc;
  logic      [              1:0]                                  x_busy;
  logic      [   FLIP_PORTS-1:0]                                  x_flip_valid;
  flip_req_t [   FLIP_PORTS-1:0]                                  x_flip;
  logic      [   FLIP_PORTS-1:0]                                  x_flip_ready;
  logic      [     MAX_ITER-1:0][           5:0]                  x_corr_iter;
  logic      [              5:0]                                  x_flip_defer;

  zf_xupd u_xupd (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_in_valid       (x_in_valid),
    .i_in_cw_valid    (x_in_cw_valid),
    .i_in_tag         (x_in_tag),
    .i_in_dec         (x_in_dec),
    .i_out_dec_valid  (x_out_dec_valid),
    .i_out_dec        (x_out_dec),
    .i_out_done       (1'b0),
    .i_out_done_lane  (1'b0),
    .i_lane_base      (x_lane_base),
    .i_lane_iter      (x_lane_iter),
    .i_half_start     (x_half_start),
    .i_half_inner     (x_half_inner),
    .o_in_clear_valid (x_in_clear_valid),
    .o_in_clear_lane  (x_in_clear_lane),
    .o_in_clear_cw    (x_in_clear_cw),
    .o_out_clear_valid(x_out_clear_valid),
    .o_out_clear_lane (x_out_clear_lane),
    .o_out_clear_cw   (x_out_clear_cw),
    .o_out_inc_valid  (x_out_inc_valid),
    .o_out_inc_lane   (x_out_inc_lane),
    .o_out_inc_index  (x_out_inc_index),
    .o_out_inc        (x_out_inc),
    .o_in_inc_valid   (x_in_inc_valid),
    .o_in_inc_lane    (x_in_inc_lane),
    .o_in_inc_index   (x_in_inc_index),
    .o_in_inc         (x_in_inc),
    .o_busy           (x_busy),
    .o_flip_valid     (x_flip_valid),
    .o_flip           (x_flip),
    .i_flip_ready     (x_flip_ready),
    .o_corr_iter      (x_corr_iter),
    .o_flip_defer     (x_flip_defer)
  );

  // One lane takes inner groups and the other outer decodes, in bursts up
  // to the sizes of a half. Once both lanes are idle, a half starts on each
  // and the lanes trade kinds. Decodes take any count, acceptance and legal
  // degrees, so clean codewords, rejections and budget deferrals all occur.
  lane_t inner_lane;
  logic  half_open;
  int    idle_cycles;
  int    groups;
  int    outer_decodes;

  always_ff @(negedge clk) begin
    x_in_valid      <= 1'b0;
    x_out_dec_valid <= 1'b0;
    x_half_start    <= '0;
    x_flip_ready    <= FLIP_PORTS'($urandom());
    if (rst_n && (cycle < SCHED_CYCLES + XUPD_CYCLES)) begin
      x_in_valid <= half_open && (groups < SCHED_GROUPS) && ($urandom_range(0, 3) == 0);
      x_in_tag <= '{
        lane: inner_lane,
        iter: iter_t'($urandom_range(1, MAX_ITER)),
        group: 6'(groups),
        last: 1'b0
      };
      for (int e = 0; e < INNER_ENGINES; e++) begin
        x_in_cw_valid[e]  <= ($urandom_range(0, 3) != 0);
        x_in_dec[e].ok    <= ($urandom_range(0, 4) != 0);
        x_in_dec[e].count <= 3'($urandom_range(0, IN_T));
        for (int k = 0; k < IN_T; k++) x_in_dec[e].pos[k] <= in_deg_t'($urandom_range(0, IN_N - 1));
      end
      x_out_dec_valid <= half_open && (outer_decodes < OUT_CW) && ($urandom_range(0, 5) == 0);
      x_out_dec.lane  <= !inner_lane;
      x_out_dec.cw    <= out_cw_t'($urandom());
      x_out_dec.count <= 4'($urandom_range(0, OUT_T));
      for (int k = 0; k < OUT_T; k++) x_out_dec.pos[k] <= out_deg_t'($urandom_range(0, OUT_N - 1));
      if (!half_open && (idle_cycles > 4)) begin
        x_half_start              <= 2'b11;
        x_half_inner[!inner_lane] <= 1'b1;
        x_half_inner[inner_lane]  <= 1'b0;
        x_in_valid                <= 1'b0;
        x_out_dec_valid           <= 1'b0;
      end
    end
  end

  // A half closes after a random number of cycles and its lanes trade kinds
  // at the next start.
  always @(posedge clk) begin
    if (!rst_n || (x_busy != '0) || x_in_valid || x_out_dec_valid) idle_cycles <= 0;
    else idle_cycles <= idle_cycles + 1;
    if (!rst_n) begin
      half_open     <= 1'b0;
      inner_lane    <= 1'b1;
      groups        <= 0;
      outer_decodes <= 0;
    end else if (x_half_start != '0) begin
      half_open     <= 1'b1;
      inner_lane    <= !inner_lane;
      groups        <= 0;
      outer_decodes <= 0;
    end else begin
      groups        <= groups + int'(x_in_valid);
      outer_decodes <= outer_decodes + int'(x_out_dec_valid);
      if (half_open && ($urandom_range(0, 299) == 0)) half_open <= 1'b0;
    end
  end

  always_comb begin
    x_lane_base[0] = rx_addr_t'(1);
    x_lane_base[1] = rx_addr_t'(1300);
    x_lane_iter[0] = iter_t'(3);
    x_lane_iter[1] = iter_t'(4);
  end

  // ==========================================================================
  // Sequence and watchdog
  // ==========================================================================

  int blocks_decoded;
  int full_blocks_decoded;
  int flips;

  always @(posedge clk) begin
    if (rst_n) begin
      blocks_decoded <= blocks_decoded + int'(blk_decoded);
      flips          <= flips + $countones(x_flip_valid & x_flip_ready);
    end
    if (full_rst_n) full_blocks_decoded <= full_blocks_decoded + int'(full_blk_decoded);
  end

  initial begin
    cycle               = 0;
    blocks_decoded      = 0;
    full_blocks_decoded = 0;
    flips               = 0;
    rst_n               = 1'b0;
    full_rst_n          = 1'b0;
    repeat (4) @(posedge clk);
    rst_n      <= 1'b1;
    full_rst_n <= 1'b1;
    repeat (SCHED_CYCLES / 2) @(posedge clk);

    // Reset in mid-traffic, then traffic again from the first cycle after it
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (SCHED_CYCLES / 2 + XUPD_CYCLES + 400) @(posedge clk);

    if (blocks_decoded < 5) $fatal(1, "only %0d blocks decoded", blocks_decoded);
    if (full_blocks_decoded < 20)
      $fatal(1, "only %0d blocks decoded at full rate", full_blocks_decoded);
    if (flips < 1000) $fatal(1, "only %0d flips issued", flips);
    $display("%0d blocks decoded, %0d at full rate, %0d flips", blocks_decoded,
             full_blocks_decoded, flips);
    $display("PASS tb_zf_formal_sva");
    $finish;
  end

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
  end

endmodule
