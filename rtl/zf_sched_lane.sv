// ============================================================================
// zf_sched_lane.sv
// Half sequencer and block state of one lane
// ============================================================================

module zf_sched_lane
  import zf_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Slot grid
  input logic i_slot_end,
  input logic i_boundary,
  input logic i_slot_inner,
  input logic i_relock,

  // Block entry at a boundary
  input logic     i_enter,
  input iter_t    i_enter_iterations,
  input rx_addr_t i_enter_base,

  // Landing and outer decoder
  input logic i_busy,
  input logic i_update,
  input logic i_outer_done,
  input logic i_outer_idle,

  // Bank state
  input logic                                  i_inner_zero,
  input logic    [$clog2(INNER_ENGINES+1)-1:0] i_read_dirty,
  input logic    [$clog2(INNER_ENGINES+1)-1:0] i_in_clears,
  input logic    [               KES_RATE-1:0] i_kes_dirty,
  input logic                                  i_out_clear,
  input out_cw_t                               i_out_clear_cw,

  // Reads
  output logic                     o_in_read,
  output logic [SCHED_GROUP_W-1:0] o_in_group,
  output logic                     o_kes_read,
  output logic                     o_kes_send,
  output logic [  SCHED_KES_W-1:0] o_kes_index,
  output logic [SCHED_GROUP_W-1:0] o_in_offset,

  // Block state
  output logic     o_occupied,
  output logic     o_inner_half,
  output logic     o_final_half,
  output logic     o_last_iter,
  output logic     o_stop,
  output logic     o_cut,
  output logic     o_stepped,
  output logic     o_read_done,
  output iter_t    o_iter,
  output rx_addr_t o_base,

  // Step pulses
  output logic                         o_half_start,
  output logic                         o_commit,
  output logic                         o_discard,
  output logic                         o_report,
  output logic                         o_report_cut,
  output logic [ SCHED_IN_COUNT_W-1:0] o_report_inner,
  output logic [SCHED_OUT_COUNT_W-1:0] o_report_outer
);

  localparam int IN_COUNT_W = SCHED_IN_COUNT_W;
  localparam int OUT_COUNT_W = SCHED_OUT_COUNT_W;
  localparam int DRAIN_W = $clog2(INNER_LATENCY + 2);
  localparam int WAIT_W = 2;
  localparam int GAP_W = $clog2(OUTER_COMMIT_GAP + 1);
  localparam int HALF_LIMIT = 2 * SCHED_OUTER_BOUND;
  localparam int HALF_W = $clog2(HALF_LIMIT + 1);
  localparam logic [SCHED_GROUP_W-1:0] LAST_GROUP = SCHED_GROUP_W'(SCHED_GROUPS - 1);
  localparam logic [SCHED_KES_W-1:0] LAST_READ = SCHED_KES_W'(SCHED_KES_READS - 1);

  typedef enum logic [3:0] {
    PH_IDLE,
    PH_IN_WAIT,
    PH_IN_READ,
    PH_IN_DRAIN,
    PH_KES_READ,
    PH_OUT_WAIT,
    PH_OUT_LAND,
    PH_EVAL,
    PH_DONE
  } phase_t;

  // ==========================================================================
  // State
  // ==========================================================================

  phase_t                       phase_r;
  phase_t                       phase_nxt;
  logic                         occupied_r;
  logic                         inner_half_r;
  iter_t                        iter_r;
  iter_t                        iterations_r;
  rx_addr_t                     base_r;
  logic                         owed_r;
  logic                         enter_owed_r;
  logic                         cut_r;
  logic                         cut_next_r;
  logic                         kes_send_r;
  logic                         stop_r;
  logic     [SCHED_GROUP_W-1:0] group_r;
  logic     [  SCHED_KES_W-1:0] kes_index_r;
  logic     [SCHED_GROUP_W-1:0] in_offset_r;
  logic     [      DRAIN_W-1:0] drain_r;
  logic     [       WAIT_W-1:0] wait_r;
  logic     [        GAP_W-1:0] since_read_r;
  logic     [       OUT_CW-1:0] pending_r;
  logic     [       OUT_CW-1:0] solved_r;
  logic     [   IN_COUNT_W-1:0] count_inner_r;
  logic     [   IN_COUNT_W-1:0] live_inner_r;
  logic     [  OUT_COUNT_W-1:0] count_outer_r;

  logic                         landed;
  logic                         final_half;
  logic                         relock_now;
  logic                         relock_next;
  logic                         retire;
  logic                         enter;
  logic                         stays;
  logic                         commit_due;
  logic                         gap_kept;
  logic                         resting;
  logic                         settled;
  logic                         evaluated;
  logic                         eval_clean;
  logic                         stop_known;
  logic                         step;
  logic                         in_last;
  logic                         kes_last;
  logic     [  OUT_COUNT_W-1:0] unsolved_sum;
  logic                         clean;

  assign landed      = !i_busy && !i_update;
  assign final_half  = occupied_r && !inner_half_r && (iter_r == iterations_r);
  assign in_last     = (phase_r == PH_IN_READ) && (group_r == LAST_GROUP);
  assign kes_last    = (phase_r == PH_KES_READ) && (kes_index_r == LAST_READ);
  assign clean       = !final_half && i_inner_zero && (unsolved_sum == '0);
  assign evaluated   = (phase_r == PH_EVAL) || (phase_r == PH_DONE);
  assign eval_clean  = (phase_r == PH_EVAL) && clean;
  assign stop_known  = stop_r || cut_r || relock_now || final_half || eval_clean;

  // A relock word belongs to the half that is due in its slot. From the
  // boundary cycle until an owed step it belongs to the next half.
  assign relock_now  = i_relock && !i_boundary && !owed_r;
  assign relock_next = i_relock && (i_boundary || owed_r);

  // ==========================================================================
  // Lane step
  // ==========================================================================

  // The boundary's step waits for the half to be evaluated, and an inner
  // half that goes on also waits for the commit gap and an idle outer
  // decoder. The step then comes in the first cycle in which all hold.
  assign retire      = occupied_r && (stop_r || cut_r);
  assign enter       = (i_boundary && i_enter) || (owed_r && enter_owed_r);
  assign stays       = enter || (occupied_r && !retire);
  assign commit_due  = occupied_r && inner_half_r && !retire;
  assign gap_kept    = since_read_r == GAP_W'(OUTER_COMMIT_GAP);
  assign resting     = (phase_r == PH_IDLE) || (phase_r == PH_DONE);
  assign settled     = resting && (!commit_due || (gap_kept && i_outer_idle));
  assign step        = settled && (i_boundary || owed_r);

  // ==========================================================================
  // Phase within the half
  // ==========================================================================

  always_comb begin
    phase_nxt = phase_r;
    case (phase_r)
      PH_IN_WAIT:  if (landed) phase_nxt = PH_IN_READ;
      PH_IN_READ:  if (in_last) phase_nxt = PH_IN_DRAIN;
      PH_IN_DRAIN: if (drain_r == '0 && landed) phase_nxt = PH_KES_READ;
      PH_KES_READ: if (kes_last) phase_nxt = PH_EVAL;
      PH_OUT_WAIT: if (i_outer_done) phase_nxt = PH_OUT_LAND;
      PH_OUT_LAND: if (wait_r == '0 && landed) phase_nxt = PH_EVAL;
      PH_EVAL:     phase_nxt = PH_DONE;
      default:     phase_nxt = phase_r;
    endcase
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r       <= PH_IDLE;
      occupied_r    <= 1'b0;
      inner_half_r  <= 1'b0;
      iter_r        <= iter_t'(1);
      iterations_r  <= iter_t'(1);
      base_r        <= '0;
      owed_r        <= 1'b0;
      enter_owed_r  <= 1'b0;
      cut_r         <= 1'b0;
      cut_next_r    <= 1'b0;
      kes_send_r    <= 1'b0;
      stop_r        <= 1'b0;
      group_r       <= '0;
      kes_index_r   <= '0;
      in_offset_r   <= '0;
      drain_r       <= '0;
      wait_r        <= '0;
      since_read_r  <= '0;
      count_inner_r <= '0;
      live_inner_r  <= '0;
      count_outer_r <= '0;
    end else if (step) begin
      // Retire, enter, advance
      owed_r       <= 1'b0;
      enter_owed_r <= 1'b0;
      cut_r        <= stays && (cut_next_r || i_relock);
      cut_next_r   <= 1'b0;
      kes_send_r   <= 1'b0;
      stop_r       <= 1'b0;
      group_r      <= '0;
      kes_index_r  <= '0;
      since_read_r <= '0;
      if (enter) begin
        occupied_r   <= 1'b1;
        iter_r       <= iter_t'(1);
        iterations_r <= i_enter_iterations;
        base_r       <= i_enter_base;
      end else if (retire) begin
        occupied_r <= 1'b0;
      end else if (occupied_r && !inner_half_r) begin
        iter_r <= iter_r + iter_t'(1);
      end
      inner_half_r <= i_slot_inner;
      if (stays) begin
        phase_r <= i_slot_inner ? PH_IN_WAIT : PH_OUT_WAIT;
      end else begin
        phase_r <= PH_IDLE;
      end
    end else begin
      phase_r <= phase_nxt;

      // Boundary owed by a half still open
      if (i_boundary) begin
        owed_r       <= 1'b1;
        enter_owed_r <= i_enter;
      end
      if (occupied_r && relock_now) cut_r <= 1'b1;
      if (relock_next) cut_next_r <= 1'b1;

      // Inner read
      if (phase_r == PH_IN_READ) begin
        group_r     <= group_r + SCHED_GROUP_W'(1);
        in_offset_r <= in_offset_r + SCHED_GROUP_W'(1);
        if (in_last) begin
          drain_r <= DRAIN_W'(INNER_LATENCY);
        end
      end else if (phase_r == PH_IN_DRAIN && drain_r != '0) begin
        drain_r <= drain_r - DRAIN_W'(1);
      end

      // KES read, sent only while the block has an outer half to come
      if (phase_r == PH_IN_DRAIN && phase_nxt == PH_KES_READ) begin
        kes_send_r <= !(cut_r || relock_now);
      end
      if (phase_r == PH_KES_READ) begin
        kes_index_r <= kes_index_r + SCHED_KES_W'(1);
      end

      // Age of the last solver read, for the commit gap
      if (kes_last && kes_send_r) begin
        since_read_r <= GAP_W'(1);
      end else if (since_read_r != '0 && !gap_kept) begin
        since_read_r <= since_read_r + GAP_W'(1);
      end

      // Outer landing
      if (phase_r == PH_OUT_WAIT) begin
        wait_r <= WAIT_W'(SCHED_DONE_WAIT - 1);
      end else if (phase_r == PH_OUT_LAND && wait_r != '0) begin
        wait_r <= wait_r - WAIT_W'(1);
      end

      // Inner codewords not clean: those read dirty less those cleared
      if (phase_r == PH_IN_WAIT) begin
        live_inner_r <= '0;
      end else if (inner_half_r) begin
        live_inner_r <= live_inner_r + IN_COUNT_W'(i_read_dirty) - IN_COUNT_W'(i_in_clears);
      end

      // One cycle after landing the registered zero flag is final. The final
      // half keeps the inner count of the last inner half, because its bank
      // may already hold the next block.
      if (phase_r == PH_EVAL) begin
        stop_r        <= cut_r || relock_now || final_half || clean;
        count_outer_r <= unsolved_sum;
        if (clean) begin
          count_inner_r <= '0;
        end else if (inner_half_r) begin
          count_inner_r <= live_inner_r;
        end
      end
    end
  end

  // ==========================================================================
  // Half length
  // ==========================================================================

  // Cycles from the step to the evaluation, the evaluation cycle included,
  // held once the half is done
  logic [HALF_W-1:0] half_cycles_r;
  logic              half_open;
  logic              half_in_bound;

  assign half_open = (phase_r != PH_IDLE) && (phase_r != PH_DONE);
  assign half_in_bound = half_cycles_r <= HALF_W'(inner_half_r ? SCHED_INNER_BOUND : SCHED_OUTER_BOUND);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_cycles_r <= '0;
    end else if (step) begin
      half_cycles_r <= HALF_W'(1);
    end else if (half_open && (half_cycles_r != HALF_W'(HALF_LIMIT))) begin
      half_cycles_r <= half_cycles_r + HALF_W'(1);
    end
  end

  // ==========================================================================
  // Outer codewords not clean
  // ==========================================================================

  // Pending marks the codewords that the KES saw dirty, solved those that an
  // accepted decode cleared since. Their difference is the outer count, also
  // in a final half where the bank itself is no longer written.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      solved_r  <= '0;
    end else begin
      if (phase_r == PH_KES_READ) begin
        for (int c = 0; c < KES_RATE; c++) begin
          pending_r[KES_RATE*kes_index_r+c] <= i_kes_dirty[c];
        end
        solved_r <= '0;
      end else if (i_out_clear) begin
        solved_r[i_out_clear_cw] <= 1'b1;
      end
    end
  end

  always_comb begin
    unsolved_sum = '0;
    for (int c = 0; c < OUT_CW; c++) begin
      unsolved_sum = unsolved_sum + OUT_COUNT_W'(pending_r[c] && !solved_r[c]);
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_in_read      = (phase_r == PH_IN_READ);
  assign o_in_group     = group_r;
  assign o_in_offset    = in_offset_r;
  assign o_kes_read     = (phase_r == PH_KES_READ);
  assign o_kes_send     = kes_send_r;
  assign o_kes_index    = kes_index_r;
  assign o_occupied     = occupied_r;
  assign o_inner_half   = inner_half_r;
  assign o_final_half   = final_half;
  assign o_last_iter    = occupied_r && (iter_r == iterations_r);
  assign o_stop         = occupied_r && stop_known;
  assign o_cut          = occupied_r && (cut_r || relock_now);
  assign o_stepped      = !owed_r;
  assign o_read_done    = !occupied_r || !inner_half_r || evaluated;
  assign o_iter         = iter_r;
  assign o_base         = base_r;

  assign o_half_start   = step && stays;
  assign o_commit       = step && commit_due && !enter;
  assign o_discard      = step && retire && kes_send_r;
  assign o_report       = step && retire;
  assign o_report_cut   = cut_r;
  assign o_report_inner = count_inner_r;
  assign o_report_outer = count_outer_r;


`ifndef SYNTHESIS
  // Lateness of the lane step
  // Cycles from a boundary to the step that it owes, the most since reset,
  // read by the top-level testbench for its stress report.
  int unsigned step_late_cycles;
  int unsigned step_late_max;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_late_cycles <= 0;
      step_late_max    <= 0;
    end else if (owed_r) begin
      step_late_cycles <= step_late_cycles + 1;
      if (step_late_cycles + 1 > step_late_max) step_late_max <= step_late_cycles + 1;
    end else begin
      step_late_cycles <= 0;
    end
  end
`endif

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // An open half may run past its slot, but its step comes before the end
  // of the next slot.
  a_late_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_end |-> !owed_r);

  // Every half ends within the bound of its kind.
  a_half_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (phase_r == PH_EVAL) |-> half_in_bound);

  // A commit keeps the outer decoder's gap after the last solver read.
  a_commit_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_commit |-> gap_kept && kes_send_r && i_outer_idle);

  a_no_boundary_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_r |-> !i_boundary);

  // The inner count never runs below zero.
  a_live_inner_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inner_half_r |-> live_inner_r + IN_COUNT_W'(i_read_dirty) >= IN_COUNT_W'(i_in_clears));

  // A lane takes a new block only when its previous one leaves or it is empty,
  // and always for an inner half.
  a_enter_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step && enter |-> (!occupied_r || retire) && i_slot_inner);

  a_inner_read_landed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (phase_r == PH_IN_WAIT) && (phase_nxt == PH_IN_READ) |-> !i_busy && !i_update);

  a_no_update_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !occupied_r |-> !i_update && !i_out_clear);

  a_iterations_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step && enter |-> (i_enter_iterations >= iter_t'(1)) &&
                        (i_enter_iterations <= iter_t'(MAX_ITER)));

  a_read_offset_home :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (phase_r == PH_IN_WAIT) |-> (in_offset_r == '0));

endmodule
