// ============================================================================
// zf_sched_fv_env.sv
// Legal block stream and neighbour stand-ins for zf_sched
// ============================================================================

module zf_sched_fv_env
  import zf_pkg::*;
#(
  parameter int OUTER_SPAN   = OUTER_DONE_LATENCY,
  parameter int OUTER_FLOOR  = OUTER_SPAN,
  parameter int XUPD_TAIL    = XUPD_INC_LATENCY + SCHED_OUT_DRAIN,
  parameter int XUPD_IN_TAIL = 1 + XUPD_INC_LATENCY + SCHED_IN_DRAIN
) (
  input logic i_clk,
  input logic i_rst_n,

  // Free choices
  input logic        i_pick_word,
  input logic        i_pick_relock,
  input logic  [9:0] i_pick_index,
  input logic        i_pick_admit,
  input iter_t       i_pick_iterations,
  input logic        i_pick_dirty,
  input logic        i_pick_done,
  input logic  [1:0] i_pick_busy,

  // Scheduler outputs seen by the stand-ins
  input logic  i_in_valid,
  input lane_t i_in_lane,
  input logic  i_kes_last,
  input lane_t i_kes_lane,
  input logic  i_commit_start,
  input lane_t i_commit_lane,

  // Scheduler inputs
  output logic           o_word_valid,
  output logic           o_word_relock,
  output logic           o_blk_valid,
  output logic           o_blk_admit,
  output dec_cfg_t       o_blk_cfg,
  output logic           o_blk_dirty,
  output logic           o_outer_done,
  output lane_t          o_outer_done_lane,
  output logic     [1:0] o_xupd_busy
);

  localparam int BLOCK_LEN = SLOTS_PER_BLOCK * SLOT_WORDS;
  localparam int INDEX_W = 10;
  localparam bit CREDIT = OUTER_FLOOR < OUTER_SPAN;
  localparam int PAIR_MAX = OUTER_SPAN + OUTER_COMMIT_GAP - OUTER_FLOOR;
  localparam int SPAN_W = $clog2(((CREDIT && PAIR_MAX > OUTER_SPAN) ? PAIR_MAX : OUTER_SPAN) + 1);
  localparam int IN_TAIL = INNER_LATENCY + XUPD_IN_TAIL;
  localparam int IN_QUIET = XUPD_IN_TAIL;
  localparam int TAIL_W = $clog2(IN_TAIL + XUPD_TAIL + 1);

  // ==========================================================================
  // Block grid of the aligned stream
  // ==========================================================================

  // Blocks end every six slots of words within one alignment. A relock word starts a
  // new alignment at any word of the block grid, and a block with a relock
  // among its words is never admitted.
  logic [INDEX_W-1:0] index_r;
  logic [INDEX_W-1:0] index;
  logic [INDEX_W-1:0] relock_index;
  logic               whole_r;
  logic               block_end;

  assign relock_index  = (i_pick_index < INDEX_W'(BLOCK_LEN)) ? i_pick_index : '0;
  assign o_word_valid  = i_pick_word;
  assign o_word_relock = i_pick_word && i_pick_relock;
  assign index         = o_word_relock ? relock_index : index_r;
  assign block_end     = o_word_valid && (index == INDEX_W'(BLOCK_LEN - 1));

  // Out of reset the stream may be anywhere in a block and the block may
  // still be admitted, which covers a reset of the scheduler alone.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r <= relock_index;
      whole_r <= i_pick_admit;
    end else if (o_word_valid) begin
      index_r <= block_end ? '0 : index + INDEX_W'(1);
      if (block_end) whole_r <= 1'b1;
      else if (o_word_relock) whole_r <= 1'b0;
    end
  end

  assign o_blk_valid = block_end;
  assign o_blk_admit = block_end && whole_r && !o_word_relock && i_pick_admit;
  assign o_blk_dirty = i_pick_dirty;

  always_comb begin
    o_blk_cfg.decode_en  = o_blk_admit;
    o_blk_cfg.iterations = i_pick_iterations;
    if (i_pick_iterations == '0) o_blk_cfg.iterations = iter_t'(1);
    if (i_pick_iterations > iter_t'(MAX_ITER)) o_blk_cfg.iterations = iter_t'(MAX_ITER);
  end

  // ==========================================================================
  // Outer decoder stand-in
  // ==========================================================================

  // Done comes from 1 to OUTER_SPAN cycles after the commit of the lane when
  // the lane's last solver pair came OUTER_COMMIT_GAP cycles before the
  // commit. Every cycle of extra gap takes one cycle off the latest done, down
  // to OUTER_FLOOR. The Chien rounds that start before the commit are inside
  // this bound.
  logic  [       1:0]             active_r;
  logic  [       1:0][SPAN_W-1:0] span_r;
  logic  [       1:0][SPAN_W-1:0] latest_r;
  logic  [       1:0][SPAN_W-1:0] since_pair_r;
  logic  [       1:0]             done_lane;
  lane_t                          done_pick;
  logic  [SPAN_W-1:0]             latest;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      done_lane[lane] = active_r[lane] && (i_pick_done || (span_r[lane] == (CREDIT ? latest_r[lane] : SPAN_W'(OUTER_SPAN))));
    end
    done_pick = lane_t'(!done_lane[0]);
  end

  // Latest done of a commit in this cycle
  always_comb begin
    latest = SPAN_W'(OUTER_SPAN);
    if (CREDIT && (since_pair_r[i_commit_lane] > SPAN_W'(OUTER_COMMIT_GAP))) begin
      latest = SPAN_W'(OUTER_SPAN) - (since_pair_r[i_commit_lane] - SPAN_W'(OUTER_COMMIT_GAP));
    end
    if (CREDIT && (since_pair_r[i_commit_lane] == SPAN_W'(PAIR_MAX))) begin
      latest = SPAN_W'(OUTER_FLOOR);
    end
  end

  assign o_outer_done      = |done_lane;
  assign o_outer_done_lane = done_pick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r     <= '0;
      span_r       <= '0;
      latest_r     <= '0;
      since_pair_r <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (active_r[lane]) span_r[lane] <= span_r[lane] + SPAN_W'(1);
        if (!CREDIT || (i_kes_last && (i_kes_lane == lane_t'(lane)))) begin
          since_pair_r[lane] <= '0;
        end else if (since_pair_r[lane] != SPAN_W'(PAIR_MAX)) begin
          since_pair_r[lane] <= since_pair_r[lane] + SPAN_W'(1);
        end
      end
      if (o_outer_done) active_r[done_pick] <= 1'b0;
      if (i_commit_start) begin
        active_r[i_commit_lane] <= 1'b1;
        span_r[i_commit_lane]   <= SPAN_W'(1);
        latest_r[i_commit_lane] <= latest;
      end
    end
  end

  // ==========================================================================
  // Update unit stand-in
  // ==========================================================================

  // Busy may be high while a lane has inner results to come or in flight,
  // up to XUPD_IN_TAIL cycles after its last result, and from a commit up to
  // XUPD_TAIL cycles after its done. Both default to the update unit's
  // increment latency and the drain of a full group budget. Once busy is low
  // after the lane's last result, every update of the lane is out, so it
  // stays low until the lane's next result.
  logic [1:0][TAIL_W-1:0] in_left_r;
  logic [1:0][TAIL_W-1:0] out_left_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_left_r  <= '0;
      out_left_r <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (i_in_valid && (i_in_lane == lane_t'(lane))) begin
          in_left_r[lane] <= TAIL_W'(IN_TAIL);
        end else if (!o_xupd_busy[lane] && (in_left_r[lane] < TAIL_W'(IN_QUIET))) begin
          in_left_r[lane] <= '0;
        end else if (in_left_r[lane] != '0) begin
          in_left_r[lane] <= in_left_r[lane] - TAIL_W'(1);
        end
        if (o_outer_done && (done_pick == lane_t'(lane))) begin
          out_left_r[lane] <= TAIL_W'(XUPD_TAIL);
        end else if (!o_xupd_busy[lane]) begin
          out_left_r[lane] <= '0;
        end else if (out_left_r[lane] != '0) begin
          out_left_r[lane] <= out_left_r[lane] - TAIL_W'(1);
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      o_xupd_busy[lane] = i_pick_busy[lane] &&
          ((in_left_r[lane] != '0) || active_r[lane] || (out_left_r[lane] != '0));
    end
  end

endmodule
