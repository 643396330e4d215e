// ============================================================================
// zf_sched_fv_top.sv
// Window proof harness of zf_sched
// ============================================================================

module zf_sched_fv_top
  import zf_pkg::*;
#(
  parameter int OUTER_SPAN   = OUTER_DONE_LATENCY,
  parameter int OUTER_FLOOR  = OUTER_SPAN,
  parameter int XUPD_TAIL    = XUPD_INC_LATENCY + SCHED_OUT_DRAIN,
  parameter int XUPD_IN_TAIL = 1 + XUPD_INC_LATENCY + SCHED_IN_DRAIN,
  parameter bit FULL_RATE    = 1'b0
) (
  input logic           i_clk,
  input logic           i_rst_n,
  input logic           i_pick_word,
  input logic           i_pick_relock,
  input logic     [9:0] i_pick_index,
  input logic           i_pick_admit,
  input iter_t          i_pick_iterations,
  input logic           i_pick_dirty,
  input logic           i_pick_done,
  input logic     [1:0] i_pick_busy,
  input rx_addr_t       i_pick_base
);

  // ==========================================================================
  // Start from reset
  // ==========================================================================

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // A word every cycle and no relock, where a slot leaves the least time.
  // The first block ends and is admitted in the first cycle after reset, and
  // no later reset comes, so every slot end falls at a known step.
  logic first_r = 1'b0;

  always_ff @(posedge i_clk) first_r <= !started_r;

  always_comb begin
    if (FULL_RATE) begin
      assume (i_pick_word && !i_pick_relock);
      if (started_r) assume (i_rst_n);
      if (first_r) assume (u_env.o_blk_admit);
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic                             word_valid;
  logic                             word_relock;
  logic                             blk_valid;
  logic                             blk_admit;
  dec_cfg_t                         blk_cfg;
  logic                             blk_dirty;
  in_syn_t  [            IN_CW-1:0] syn_in;
  out_syn_t [           OUT_CW-1:0] syn_out;
  logic                             outer_done;
  lane_t                            outer_done_lane;
  logic     [                  1:0] xupd_busy;
  logic                             in_valid;
  logic     [    INNER_ENGINES-1:0] in_cw_valid;
  in_tag_t                          in_tag;
  in_syn_t  [    INNER_ENGINES-1:0] in_syn;
  logic                             kes_valid;
  logic     [         KES_RATE-1:0] kes_cw_valid;
  lane_t                            kes_lane;
  logic     [      SCHED_KES_W-1:0] kes_index;
  out_syn_t [         KES_RATE-1:0] kes_syn;
  logic                             kes_first;
  logic                             kes_last;
  logic                             commit_start;
  lane_t                            commit_lane;
  logic                             discard_valid;
  lane_t                            discard_lane;
  rx_addr_t [                  1:0] lane_base;
  iter_t    [                  1:0] lane_iter;
  logic     [                  1:0] half_start;
  logic     [                  1:0] half_inner;
  logic                             blk_decoded;
  logic                             blk_undecoded;
  logic                             blk_cut;
  logic                             blk_clean;
  logic     [ SCHED_IN_COUNT_W-1:0] uncorr_inner;
  logic     [SCHED_OUT_COUNT_W-1:0] uncorr_outer;

  zf_sched_fv_env #(
    .OUTER_SPAN  (OUTER_SPAN),
    .OUTER_FLOOR (OUTER_FLOOR),
    .XUPD_TAIL   (XUPD_TAIL),
    .XUPD_IN_TAIL(XUPD_IN_TAIL)
  ) u_env (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_pick_word      (i_pick_word),
    .i_pick_relock    (i_pick_relock),
    .i_pick_index     (i_pick_index),
    .i_pick_admit     (i_pick_admit),
    .i_pick_iterations(i_pick_iterations),
    .i_pick_dirty     (i_pick_dirty),
    .i_pick_done      (i_pick_done),
    .i_pick_busy      (i_pick_busy),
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

  // One syndrome bit decides whether the block is clean.
  always_comb begin
    for (int c = 0; c < IN_CW; c++) syn_in[c] = '0;
    for (int c = 0; c < OUT_CW; c++) syn_out[c] = '0;
    syn_in[0][0] = gf10_t'(blk_dirty);
  end

  // ==========================================================================
  // Scheduler, with no updates from zf_xupd
  // ==========================================================================

  zf_sched u_dut (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_word_valid     (word_valid),
    .i_word_relock    (word_relock),
    .i_blk_valid      (blk_valid),
    .i_blk_admit      (blk_admit),
    .i_blk_cfg        (blk_cfg),
    .i_blk_base       (i_pick_base),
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
    .o_lane_base      (lane_base),
    .o_lane_iter      (lane_iter),
    .o_half_start     (half_start),
    .o_half_inner     (half_inner),
    .o_blk_decoded    (blk_decoded),
    .o_blk_undecoded  (blk_undecoded),
    .o_blk_cut        (blk_cut),
    .o_blk_clean      (blk_clean),
    .o_uncorr_inner   (uncorr_inner),
    .o_uncorr_outer   (uncorr_outer)
  );

  // ==========================================================================
  // Proof lemmas
  // ==========================================================================

  // These relate the block grid of the stream, the slot grid and the lane
  // state. Each is proved with the properties and only shortens the search.
  localparam int BLOCK_LEN = SLOTS_PER_BLOCK * SLOT_WORDS;
  localparam int GRID_W = 10;

  logic [GRID_W-1:0] grid_words_r;
  logic [GRID_W-1:0] since_relock_r;
  logic              relocked_r;
  logic              running;
  logic              restart;

  assign running = u_dut.u_ctrl.running;
  assign restart = u_dut.u_ctrl.restart;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grid_words_r   <= '0;
      since_relock_r <= '0;
      relocked_r     <= 1'b0;
    end else begin
      if (restart) begin
        grid_words_r <= '0;
        relocked_r   <= 1'b0;
      end else if (word_valid) begin
        grid_words_r <= (grid_words_r == GRID_W'(BLOCK_LEN - 1)) ? '0 : grid_words_r + GRID_W'(1);
      end
      if (word_relock) begin
        since_relock_r <= GRID_W'(1);
        relocked_r     <= 1'b1;
      end else if (word_valid && (since_relock_r != GRID_W'(BLOCK_LEN))) begin
        since_relock_r <= since_relock_r + GRID_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && running && !relocked_r) begin
      l_block_grid : assert (u_env.index_r == grid_words_r);
      l_slot_word : assert (u_dut.u_ctrl.word_r == grid_words_r % SLOT_WORDS);
      l_slot_odd : assert (u_dut.u_ctrl.slot_odd_r == ((grid_words_r / SLOT_WORDS) % 2 == 1));
    end
    if (i_rst_n && running && relocked_r) begin
      l_relock_cut : assert (since_relock_r <= GRID_W'(2 * SLOT_WORDS));
    end
  end

  // At full rate the stream never relocks and the first block sets the grid.
  always_ff @(posedge i_clk) begin
    if (FULL_RATE && i_rst_n) begin
      l_full_grid : assert (!relocked_r && (first_r || (grid_words_r == u_env.index_r)));
    end
  end

  // The scheduler's view of the outer decoder matches the stand-in.
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      l_outer_open : assert (u_dut.outer_open_r == (|u_env.active_r));
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lemma
    logic        tracked;
    logic        held;
    logic  [3:0] age;
    iter_t       iter;
    iter_t       iterations;
    logic        inner_half;
    logic        owed;

    assign tracked    = u_dut.u_ctrl.u_props.tracked_r[lane];
    assign held       = u_dut.u_ctrl.u_props.held_r[lane];
    assign age        = u_dut.u_ctrl.u_props.age_r[lane];
    assign iter       = u_dut.g_lane[lane].u_lane.iter_r;
    assign iterations = u_dut.g_lane[lane].u_lane.iterations_r;
    assign inner_half = u_dut.g_lane[lane].u_lane.inner_half_r;
    assign owed       = u_dut.g_lane[lane].u_lane.owed_r;

    always_ff @(posedge i_clk) begin
      if (i_rst_n) begin
        l_enter_owed : assert (!u_dut.g_lane[lane].u_lane.enter_owed_r || owed);
        l_cut_next : assert (!u_dut.g_lane[lane].u_lane.cut_next_r || owed);
      end
      if (i_rst_n && tracked && !u_dut.u_ctrl.boundary_r && !owed) begin
        l_iterations :
        assert ((iter >= iter_t'(1)) && (iter <= iterations) && (iterations <= iter_t'(MAX_ITER)));
        l_age : assert (5'(age) + 5'(inner_half ? 2 : 1) == 5'(2 * iter) + 5'(held));
      end
    end
  end

  // ==========================================================================
  // Full-rate invariants
  // ==========================================================================

  if (FULL_RATE) begin : g_bound
    logic  [1:0]       step;
    logic  [1:0]       owed;
    logic  [1:0]       enter_owed;
    logic  [1:0]       cut;
    logic  [1:0]       cut_next;
    logic  [1:0]       occupied;
    logic  [1:0]       inner_half;
    logic  [1:0]       in_wait;
    logic  [1:0]       in_read;
    logic  [1:0]       in_drain;
    logic  [1:0]       kes_read;
    logic  [1:0]       out_wait;
    logic  [1:0]       out_land;
    logic  [1:0]       evaluate;
    logic  [1:0]       done;
    logic  [1:0][15:0] since_step;
    logic  [1:0][15:0] half_cycles;
    logic  [1:0][15:0] drain;
    logic  [1:0][15:0] group;
    logic  [1:0][15:0] kes_index;
    logic  [1:0]       kes_send;
    logic  [1:0][15:0] since_read;
    logic  [1:0][15:0] age;
    logic  [1:0][15:0] span;
    logic  [1:0][15:0] in_left;
    logic  [1:0][15:0] out_left;
    iter_t [1:0]       iterations;

    for (genvar lane = 0; lane < 2; lane++) begin : g_lane
      assign step[lane]        = u_dut.g_lane[lane].u_lane.step;
      assign owed[lane]        = u_dut.g_lane[lane].u_lane.owed_r;
      assign enter_owed[lane]  = u_dut.g_lane[lane].u_lane.enter_owed_r;
      assign cut[lane]         = u_dut.g_lane[lane].u_lane.cut_r;
      assign cut_next[lane]    = u_dut.g_lane[lane].u_lane.cut_next_r;
      assign occupied[lane]    = u_dut.g_lane[lane].u_lane.occupied_r;
      assign inner_half[lane]  = u_dut.g_lane[lane].u_lane.inner_half_r;
      assign in_wait[lane]     = u_dut.g_lane[lane].u_lane.u_props.i_in_wait;
      assign in_read[lane]     = u_dut.g_lane[lane].u_lane.u_props.i_in_read;
      assign in_drain[lane]    = u_dut.g_lane[lane].u_lane.u_props.i_in_drain;
      assign kes_read[lane]    = u_dut.g_lane[lane].u_lane.u_props.i_kes_read;
      assign out_wait[lane]    = u_dut.g_lane[lane].u_lane.u_props.i_out_wait;
      assign out_land[lane]    = u_dut.g_lane[lane].u_lane.u_props.i_out_land;
      assign evaluate[lane]    = u_dut.g_lane[lane].u_lane.u_props.i_evaluate;
      assign done[lane]        = u_dut.g_lane[lane].u_lane.u_props.i_done;
      assign since_step[lane]  = u_dut.g_lane[lane].u_lane.u_props.since_step_r;
      assign half_cycles[lane] = u_dut.g_lane[lane].u_lane.u_props.i_half_cycles;
      assign drain[lane]       = u_dut.g_lane[lane].u_lane.u_props.i_drain;
      assign group[lane]       = u_dut.g_lane[lane].u_lane.u_props.i_group;
      assign kes_index[lane]   = u_dut.g_lane[lane].u_lane.u_props.i_kes_index;
      assign kes_send[lane]    = u_dut.g_lane[lane].u_lane.kes_send_r;
      assign since_read[lane]  = u_dut.g_lane[lane].u_lane.u_props.i_since_read;
      assign age[lane]         = 16'(u_dut.u_ctrl.u_props.age_r[lane]);
      assign span[lane]        = 16'(u_env.span_r[lane]);
      assign in_left[lane]     = 16'(u_env.in_left_r[lane]);
      assign out_left[lane]    = 16'(u_env.out_left_r[lane]);
      assign iterations[lane]  = u_dut.g_lane[lane].u_lane.iterations_r;
    end

    zf_sched_bound_props #(
      .OUTER_SPAN  (OUTER_SPAN),
      .XUPD_TAIL   (XUPD_TAIL),
      .XUPD_IN_TAIL(XUPD_IN_TAIL)
    ) u_bound (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_first           (first_r),
      .i_commit          (commit_start),
      .i_word            (16'(u_dut.u_ctrl.word_r)),
      .i_slot_odd        (u_dut.u_ctrl.slot_odd_r),
      .i_boundary        (u_dut.u_ctrl.boundary_r),
      .i_index           (16'(u_env.index_r)),
      .i_whole           (u_env.whole_r),
      .i_hold_wait       (u_dut.u_ctrl.hold_wait_r),
      .i_hold_lane       (u_dut.u_ctrl.hold_lane_r),
      .i_hold_cut        (u_dut.u_ctrl.hold_cut_r),
      .i_enter           (u_dut.u_ctrl.enter_r),
      .i_hold_tracked    (u_dut.u_ctrl.u_props.hold_tracked_r),
      .i_enter_iterations(u_dut.u_ctrl.enter_iterations_r),
      .i_hold_iterations (u_dut.u_ctrl.hold_iterations_r),
      .i_step            (step),
      .i_owed            (owed),
      .i_enter_owed      (enter_owed),
      .i_cut             (cut),
      .i_cut_next        (cut_next),
      .i_occupied        (occupied),
      .i_inner_half      (inner_half),
      .i_stop            (u_dut.lane_stop),
      .i_final_half      (u_dut.lane_final_half),
      .i_iter            (u_dut.lane_iter),
      .i_iterations      (iterations),
      .i_in_wait         (in_wait),
      .i_in_read         (in_read),
      .i_in_drain        (in_drain),
      .i_kes_read        (kes_read),
      .i_out_wait        (out_wait),
      .i_out_land        (out_land),
      .i_evaluate        (evaluate),
      .i_done            (done),
      .i_since_step      (since_step),
      .i_half_cycles     (half_cycles),
      .i_drain           (drain),
      .i_group           (group),
      .i_kes_index       (kes_index),
      .i_kes_send        (kes_send),
      .i_since_read      (since_read),
      .i_tracked         (u_dut.u_ctrl.u_props.tracked_r),
      .i_held            (u_dut.u_ctrl.u_props.held_r),
      .i_retiring        (u_dut.u_ctrl.u_props.retiring_r),
      .i_age             (age),
      .i_active          (u_env.active_r),
      .i_span            (span),
      .i_in_left         (in_left),
      .i_out_left        (out_left)
    );
  end

endmodule
