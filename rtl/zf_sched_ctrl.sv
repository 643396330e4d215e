// ============================================================================
// zf_sched_ctrl.sv
// Slot grid, block admission, holding and block counters
// ============================================================================

module zf_sched_ctrl
  import zf_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Aligned stream and block boundary
  input logic     i_word_valid,
  input logic     i_word_relock,
  input logic     i_blk_valid,
  input logic     i_blk_admit,
  input logic     i_blk_clean,
  input dec_cfg_t i_blk_cfg,
  input rx_addr_t i_blk_base,

  // Lane state
  input logic [1:0]                        i_lane_occupied,
  input logic [1:0]                        i_lane_inner_half,
  input logic [1:0]                        i_lane_final_half,
  input logic [1:0]                        i_lane_last_iter,
  input logic [1:0]                        i_lane_stop,
  input logic [1:0]                        i_lane_cut,
  input logic [1:0]                        i_lane_stepped,
  input logic [1:0]                        i_lane_read_done,
  input logic [1:0]                        i_lane_report,
  input logic [1:0]                        i_lane_report_cut,
  input logic [1:0][ SCHED_IN_COUNT_W-1:0] i_lane_report_inner,
  input logic [1:0][SCHED_OUT_COUNT_W-1:0] i_lane_report_outer,

  // Grid and entry
  output logic           o_slot_end,
  output logic           o_boundary,
  output logic     [1:0] o_slot_inner,
  output logic           o_relock,
  output logic     [1:0] o_enter,
  output iter_t          o_enter_iterations,
  output rx_addr_t       o_enter_base,

  // Bank load in the admission cycle
  output logic [1:0] o_load,

  // Counters
  output logic                         o_blk_decoded,
  output logic                         o_blk_undecoded,
  output logic                         o_blk_cut,
  output logic                         o_blk_clean,
  output logic [ SCHED_IN_COUNT_W-1:0] o_uncorr_inner,
  output logic [SCHED_OUT_COUNT_W-1:0] o_uncorr_outer
);

  localparam int SLOT_W = $clog2(SLOT_WORDS);
  localparam int IN_COUNT_W = SCHED_IN_COUNT_W;
  localparam int OUT_COUNT_W = SCHED_OUT_COUNT_W;

  // ==========================================================================
  // Slot grid
  // ==========================================================================

  logic     [SLOT_W-1:0] word_r;
  logic                  slot_odd_r;
  logic                  boundary_r;
  logic                  hold_wait_r;
  lane_t                 hold_lane_r;
  logic                  hold_cut_r;
  iter_t                 hold_iterations_r;
  rx_addr_t              hold_base_r;
  logic                  running;
  logic                  admit;
  logic                  restart;
  logic                  word_last;
  logic                  slot_end;
  logic                  relock;

  assign running   = |i_lane_occupied || hold_wait_r;
  assign admit     = i_blk_valid && i_blk_admit;
  assign restart   = admit && !running;
  assign word_last = i_word_valid && (word_r == SLOT_W'(SLOT_WORDS - 1));
  assign slot_end  = word_last || restart;
  assign relock    = i_word_valid && i_word_relock;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_r     <= '0;
      slot_odd_r <= 1'b0;
      boundary_r <= 1'b0;
    end else begin
      boundary_r <= slot_end;
      if (restart) begin
        word_r     <= '0;
        slot_odd_r <= 1'b0;
      end else if (i_word_valid) begin
        word_r <= word_last ? '0 : word_r + SLOT_W'(1);
        if (word_last) slot_odd_r <= !slot_odd_r;
      end
    end
  end

  // ==========================================================================
  // Admission
  // ==========================================================================

  // The block enters the lane due for the inner unit in the next slot if
  // that lane runs no block or its last half now. Otherwise it waits one slot
  // for the other lane, whose next half must be its last. Both are decided
  // from the slot of each half, never from an early stop of this slot, so
  // the outcome does not depend on when a half is evaluated.
  //
  // A waiting block's syndromes move into the other lane's banks now. That
  // lane's solver read always ends before the slot end under the lane bound,
  // and the read test below only guards the banks if it did not.
  lane_t due_lane;
  lane_t other_lane;
  logic  due_free;
  logic  other_free;
  logic  hold_free;
  logic  direct;
  logic  wait_slot;
  logic  refused;
  logic  accept;
  iter_t iterations;
  logic  release_hold;
  logic  drop_hold;

  assign due_lane = running ? lane_t'(!slot_odd_r) : lane_t'(0);
  assign other_lane = !due_lane;
  assign due_free = !i_lane_occupied[due_lane] || i_lane_final_half[due_lane] ||
                    i_lane_cut[due_lane];
  assign other_free = (!i_lane_occupied[other_lane] || i_lane_cut[other_lane] ||
                       (i_lane_inner_half[other_lane] && i_lane_last_iter[other_lane])) &&
                      i_lane_read_done[other_lane];
  assign hold_free = !hold_wait_r;
  assign direct = due_free;
  assign wait_slot = !due_free && other_free;
  assign refused = admit && !(slot_end && hold_free && (direct || wait_slot));
  assign accept = admit && !refused;

  assign release_hold = slot_end && hold_wait_r && !(hold_cut_r || relock);
  assign drop_hold = slot_end && hold_wait_r && (hold_cut_r || relock);

  always_comb begin
    iterations = i_blk_cfg.iterations;
    if (iterations == '0) iterations = iter_t'(1);
    if (iterations > iter_t'(MAX_ITER)) iterations = iter_t'(MAX_ITER);
  end

  // Both banks of the chosen lane are free now. The due lane's block, if
  // any, is ending its last outer half. The other lane's block has read its
  // outer bank for the last time and runs a last half that writes neither
  // bank, so a waiting block sits in that lane's banks. A clean block is
  // loaded as well, into a lane that it never enters, which keeps the wide
  // clean test off the path to the bank clock gates.
  always_comb begin
    o_load = '0;
    if (accept) begin
      if (direct) o_load[due_lane] = 1'b1;
      else o_load[other_lane] = 1'b1;
    end
  end

  // ==========================================================================
  // Entry at the boundary
  // ==========================================================================

  logic     [1:0] enter_r;
  iter_t          enter_iterations_r;
  rx_addr_t       enter_base_r;
  logic           clean_r;
  logic           undecoded_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enter_r            <= '0;
      enter_iterations_r <= iter_t'(1);
      enter_base_r       <= '0;
      hold_wait_r        <= 1'b0;
      hold_lane_r        <= 1'b0;
      hold_cut_r         <= 1'b0;
      hold_iterations_r  <= iter_t'(1);
      hold_base_r        <= '0;
      clean_r            <= 1'b0;
      undecoded_r        <= 1'b0;
    end else begin
      enter_r     <= '0;
      clean_r     <= accept && i_blk_clean;
      undecoded_r <= i_blk_valid && !i_blk_admit;

      if (hold_wait_r && relock) hold_cut_r <= 1'b1;

      // Waiting block leaves the holding bank
      if (slot_end && hold_wait_r) begin
        hold_wait_r <= 1'b0;
        hold_cut_r  <= 1'b0;
      end
      if (release_hold) begin
        enter_r[hold_lane_r] <= 1'b1;
        enter_iterations_r   <= hold_iterations_r;
        enter_base_r         <= hold_base_r;
      end

      // New block
      if (accept && !i_blk_clean) begin
        if (direct) begin
          enter_r[due_lane]  <= 1'b1;
          enter_iterations_r <= iterations;
          enter_base_r       <= i_blk_base;
        end else begin
          hold_wait_r       <= 1'b1;
          hold_lane_r       <= other_lane;
          hold_cut_r        <= 1'b0;
          hold_iterations_r <= iterations;
          hold_base_r       <= i_blk_base;
        end
      end
    end
  end

  assign o_slot_end         = slot_end;
  assign o_boundary         = boundary_r;
  assign o_slot_inner[0]    = !slot_odd_r;
  assign o_slot_inner[1]    = slot_odd_r;
  assign o_relock           = relock;
  assign o_enter            = enter_r & {2{boundary_r}};
  assign o_enter_iterations = enter_iterations_r;
  assign o_enter_base       = enter_base_r;

  // ==========================================================================
  // Block counters
  // ==========================================================================

  // Each lane's stop report and a dropped block wait in registers of their
  // own until the count ports are free: lane 0 first, then lane 1, then the
  // dropped block. A source reports at most once a slot, so none is lost.
  logic [1:0]                  pend_r;
  logic [1:0]                  pend_cut_r;
  logic [1:0][ IN_COUNT_W-1:0] pend_inner_r;
  logic [1:0][OUT_COUNT_W-1:0] pend_outer_r;
  logic                        drop_r;
  logic                        drop_pend_r;
  logic [1:0]                  take;
  logic                        take_drop;

  assign take[0]   = pend_r[0];
  assign take[1]   = pend_r[1] && !pend_r[0];
  assign take_drop = drop_pend_r && !(|pend_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r       <= '0;
      pend_cut_r   <= '0;
      pend_inner_r <= '0;
      pend_outer_r <= '0;
      drop_r       <= 1'b0;
      drop_pend_r  <= 1'b0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (i_lane_report[lane]) begin
          pend_r[lane]       <= 1'b1;
          pend_cut_r[lane]   <= i_lane_report_cut[lane];
          pend_inner_r[lane] <= i_lane_report_inner[lane];
          pend_outer_r[lane] <= i_lane_report_outer[lane];
        end else if (take[lane]) begin
          pend_r[lane] <= 1'b0;
        end
      end
      drop_r <= drop_hold || refused;
      if (drop_r) drop_pend_r <= 1'b1;
      else if (take_drop) drop_pend_r <= 1'b0;
    end
  end

  assign o_blk_decoded   = |(take & ~pend_cut_r);
  assign o_blk_cut       = |(take & pend_cut_r) || take_drop;
  assign o_blk_clean     = clean_r;
  assign o_blk_undecoded = undecoded_r;
  assign o_uncorr_inner  = take[0] ? pend_inner_r[0] : (take[1] ? pend_inner_r[1] : '0);
  assign o_uncorr_outer  = take[0] ? pend_outer_r[0] : (take[1] ? pend_outer_r[1] : '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // A block that finds the grid running ends exactly at a slot end.
  a_admit_on_grid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) admit && running |-> word_last);

  a_hold_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) admit |-> hold_free);

  a_admit_has_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) admit |-> direct || wait_slot);

  a_one_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(enter_r));

  // A report never meets an older one of the same source still waiting.
  for (genvar lane = 0; lane < 2; lane++) begin : g_report_check
    a_report_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_lane_report[lane] |-> !pend_r[lane] || take[lane]);
  end

  a_drop_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_r |-> !drop_pend_r || take_drop);

  // Both lanes have taken the step of this slot's boundary at admission.
  a_admit_lane_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) admit && running |-> &i_lane_stepped);

  // A lane that the admission frees by its last half stops at that half.
  a_free_lane_stops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && direct && i_lane_occupied[due_lane] |-> i_lane_stop[due_lane]);

  a_admit_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) admit |-> i_blk_cfg.decode_en);

  a_iterations_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> (i_blk_cfg.iterations >= iter_t'(1)) &&
                 (i_blk_cfg.iterations <= iter_t'(MAX_ITER)));

endmodule
