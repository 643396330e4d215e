// ============================================================================
// zf_outer.sv
// Outer BCH(3920,3824) decoder shared by both lanes
// ============================================================================

module zf_outer
  import zf_pkg::*;
  import zf_outer_pkg::*;
#(
  // Cleared only by the unit testbench, which raises the hold on purpose
  parameter bit HOLD_GUARD = 1'b1
) (
  input logic i_clk,
  input logic i_rst_n,

  // Solver feed
  input logic                       i_kes_valid,
  input logic     [   KES_RATE-1:0] i_kes_cw_valid,
  input lane_t                      i_kes_lane,
  input logic     [SCHED_KES_W-1:0] i_kes_index,
  input out_syn_t [   KES_RATE-1:0] i_kes_syn,
  input logic                       i_kes_first,
  input logic                       i_kes_last,

  // Half control
  input logic  i_commit_start,
  input lane_t i_commit_lane,
  input logic  i_discard_valid,
  input lane_t i_discard_lane,

  // Decodes
  input  logic           i_dec_hold,
  output logic           o_dec_valid,
  output out_dec_t       o_dec,
  output logic           o_done,
  output lane_t          o_done_lane,
  output logic     [5:0] o_chien_defer
);

  // ==========================================================================
  // Half state
  // ==========================================================================

  logic  running_r;
  logic  running_nxt;
  logic  done_r;
  logic  stall;
  lane_t lane_r;
  logic  discard;
  logic  finish;
  logic  closed_done;

  // A relock ends a block only at the end of the half it runs, so a cut
  // leaves the delivering lane alone and clears only the other one.
  assign discard = i_discard_valid && !(running_r && i_discard_lane == lane_r)
      && !(i_commit_start && i_discard_lane == i_commit_lane);

  always_comb begin
    running_nxt = running_r;
    if (finish && !stall) running_nxt = 1'b0;
    if (i_commit_start) running_nxt = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      lane_r    <= 1'b0;
    end else begin
      running_r <= running_nxt;
      if (i_commit_start) lane_r <= i_commit_lane;
    end
  end

  // ==========================================================================
  // Decode hold
  // ==========================================================================

  // A hold stops the clock of every stage behind the output. The solver and
  // the buffer writes run on, because their feed cannot be held. The output
  // registers have their own gate, since they keep the last decode and
  // o_done after the half has ended and the stages are free again.
  logic stage_clk;
  logic output_clk;

  assign stall = i_dec_hold && running_r;

  zf_clock_gate u_stage_gate (
    .i_clk(i_clk),
    .i_en (!stall || !i_rst_n),
    .o_clk(stage_clk)
  );

  zf_clock_gate u_output_gate (
    .i_clk(i_clk),
    .i_en (!(i_dec_hold && (running_r || done_r)) || !i_rst_n),
    .o_clk(output_clk)
  );

  // ==========================================================================
  // Key-equation solver
  // ==========================================================================

  logic                               kes_valid;
  logic     [KES_RATE-1:0]            kes_cw_valid;
  lane_t                              kes_lane;
  logic     [  READ_W-1:0]            kes_index;
  logic                               kes_first;
  logic                               kes_last;
  locator_t [KES_RATE-1:0]            kes_lambda;
  logic     [KES_RATE-1:0][LEN_W-1:0] kes_len;

  zf_outer_kes u_kes (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_valid     (i_kes_valid),
    .i_cw_valid  (i_kes_cw_valid),
    .i_lane      (i_kes_lane),
    .i_index     (i_kes_index),
    .i_syn       (i_kes_syn),
    .i_first     (i_kes_first),
    .i_last      (i_kes_last),
    .i_kill_valid(discard),
    .i_kill_lane (i_discard_lane),
    .o_valid     (kes_valid),
    .o_cw_valid  (kes_cw_valid),
    .o_lane      (kes_lane),
    .o_index     (kes_index),
    .o_first     (kes_first),
    .o_last      (kes_last),
    .o_lambda    (kes_lambda),
    .o_len       (kes_len)
  );

  // ==========================================================================
  // Per-lane buffer
  // ==========================================================================

  logic                                  scan_valid;
  out_cw_t                               scan_cw;
  closed_entry_t                         scan_entry;
  logic                                  scan_busy;
  chien_job_t    [1:0][CHIEN_BUDGET-1:0] jobs;
  logic          [1:0][       JOB_W-1:0] job_count;
  logic          [1:0][     DEFER_W-1:0] defer;
  logic          [1:0]                   complete;

  zf_outer_buffer u_buffer (
    .i_clk          (i_clk),
    .i_stage_clk    (stage_clk),
    .i_rst_n        (i_rst_n),
    .i_valid        (kes_valid),
    .i_cw_valid     (kes_cw_valid),
    .i_lane         (kes_lane),
    .i_index        (kes_index),
    .i_first        (kes_first),
    .i_last         (kes_last),
    .i_lambda       (kes_lambda),
    .i_len          (kes_len),
    .i_discard_valid(discard),
    .i_discard_lane (i_discard_lane),
    .i_scan_start   (i_commit_start),
    .i_scan_lane    (i_commit_lane),
    .o_scan_valid   (scan_valid),
    .o_scan_cw      (scan_cw),
    .o_scan_entry   (scan_entry),
    .o_scan_busy    (scan_busy),
    .o_jobs         (jobs),
    .o_job_count    (job_count),
    .o_defer        (defer),
    .o_complete     (complete)
  );

  // ==========================================================================
  // Closed-form solver
  // ==========================================================================

  logic                      closed_valid;
  logic                      closed_accept;
  out_cw_t                   closed_cw;
  logic     [           1:0] closed_count;
  out_deg_t [CLOSED_MAX-1:0] closed_pos;
  logic                      closed_busy;

  zf_outer_closed u_closed (
    .i_clk   (stage_clk),
    .i_rst_n (i_rst_n),
    .i_valid (scan_valid),
    .i_cw    (scan_cw),
    .i_entry (scan_entry),
    .o_valid (closed_valid),
    .o_accept(closed_accept),
    .o_cw    (closed_cw),
    .o_count (closed_count),
    .o_pos   (closed_pos),
    .o_busy  (closed_busy)
  );

  // ==========================================================================
  // Chien search
  // ==========================================================================

  logic       chien_head_valid;
  logic       chien_head_last;
  chien_dec_t chien_head;
  logic       chien_take;
  logic       chien_taken;

  zf_outer_chien u_chien (
    .i_clk          (i_clk),
    .i_stage_clk    (stage_clk),
    .i_rst_n        (i_rst_n),
    .i_start        (i_commit_start),
    .i_lane         (i_commit_lane),
    .i_kill_valid   (discard),
    .i_kill_lane    (i_discard_lane),
    .i_release      (running_r && finish && !stall),
    .i_restart_valid(kes_valid && kes_first),
    .i_restart_lane (kes_lane),
    .i_jobs         (jobs),
    .i_job_count    (job_count),
    .i_complete     (complete),
    .o_head_valid   (chien_head_valid),
    .o_head_last    (chien_head_last),
    .o_head         (chien_head),
    .i_head_take    (chien_take),
    .o_taken        (chien_taken)
  );

  // ==========================================================================
  // Output order
  // ==========================================================================

  // Chien decodes follow every closed-form decode of the half, in job order.
  // A rejected job is taken without a decode.
  logic     dec_valid_nxt;
  out_dec_t dec_nxt;

  // Results that were stored before the commit wait until the closed-form
  // path could have delivered, so no decode leaves earlier than
  // OUTER_FIRST_DEC cycles after the commit.
  localparam int WAIT_W = $clog2(OUTER_FIRST_DEC);

  logic [WAIT_W-1:0] since_commit_r;
  logic              first_due;

  always_ff @(posedge stage_clk) begin
    if (!i_rst_n) begin
      since_commit_r <= '0;
    end else if (i_commit_start) begin
      since_commit_r <= '0;
    end else if (!first_due) begin
      since_commit_r <= since_commit_r + 1'b1;
    end
  end

  assign first_due   = (since_commit_r == WAIT_W'(OUTER_FIRST_DEC - 2));
  assign closed_done = running_r && !scan_busy && !scan_valid && !closed_busy;
  assign chien_take  = closed_done && first_due && chien_head_valid;

  always_comb begin
    dec_valid_nxt = 1'b0;
    dec_nxt       = '0;
    dec_nxt.lane  = lane_r;
    if (running_r && closed_valid && closed_accept) begin
      dec_valid_nxt = 1'b1;
      dec_nxt.cw    = closed_cw;
      dec_nxt.count = 4'(closed_count);
      // Positions past the count read as zero, as for Chien decodes
      for (int i = 0; i < CLOSED_MAX; i++) begin
        if (2'(i) < closed_count) dec_nxt.pos[i] = closed_pos[i];
      end
    end else if (chien_take && chien_head.accept) begin
      dec_valid_nxt = 1'b1;
      dec_nxt.cw    = chien_head.cw;
      dec_nxt.count = chien_head.count;
      dec_nxt.pos   = chien_head.pos;
    end
  end

  // The last Chien decode and o_done leave in the same cycle
  assign finish = closed_done && (chien_taken || (chien_take && chien_head_last)) && !i_commit_start;

  // ==========================================================================
  // Output registers
  // ==========================================================================

  logic                   dec_valid_r;
  out_dec_t               dec_r;
  lane_t                  done_lane_r;
  logic     [        5:0] defer_out_r;
  logic     [DEFER_W-1:0] defer_lane;

  assign defer_lane = defer[lane_r];

  always_ff @(posedge output_clk) begin
    if (!i_rst_n) begin
      dec_valid_r <= 1'b0;
      done_r      <= 1'b0;
      done_lane_r <= 1'b0;
      defer_out_r <= '0;
    end else begin
      dec_valid_r <= dec_valid_nxt;
      done_r      <= running_r && finish;
      done_lane_r <= lane_r;
      defer_out_r <= defer_lane;
    end
  end

  always_ff @(posedge output_clk) begin
    dec_r <= dec_nxt;
  end

  assign o_dec_valid   = dec_valid_r;
  assign o_dec         = dec_r;
  assign o_done        = done_r;
  assign o_done_lane   = done_lane_r;
  assign o_chien_defer = done_r ? defer_out_r : '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [7:0] half_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_cycles_r <= '0;
    end else if (i_commit_start) begin
      half_cycles_r <= '0;
    end else if (running_r && !stall && half_cycles_r != '1) begin
      half_cycles_r <= half_cycles_r + 1'b1;
    end
  end

  // Unused positions are zero
  a_unused_positions_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dec_valid |-> (o_dec.pos >> (OUT_M * o_dec.count)) == '0);

  a_commit_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_start |-> !running_r);

  a_commit_lane_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit_start |-> complete[i_commit_lane]);

  // o_done leaves at most OUTER_DONE_LATENCY cycles after the commit, one
  // cycle after the last running one. Held cycles are not counted, because
  // each of them delays o_done by exactly one cycle.
  a_half_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      running_r |-> half_cycles_r <= 8'(OUTER_DONE_LATENCY - 2));

  // A held decode or done stays on the output unchanged
  a_hold_keeps_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_dec_hold && (o_dec_valid || o_done) |=> $stable(
    {o_dec_valid, o_dec, o_done, o_done_lane, o_chien_defer}
  ));

  // Nothing of a running half moves while it is held
  a_hold_stalls_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && stall |=> running_r && $stable(
    {since_commit_r, closed_valid, scan_valid, scan_busy, chien_head_valid, chien_head, chien_taken}
  ));

  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(closed_valid && running_r && chien_take));

  // The top level ties the hold low. It is kept only as a guard, so it
  // must never be raised there.
  if (HOLD_GUARD) begin : g_hold_guard
    a_hold_guard_never_raised :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_dec_hold);
  end

`endif

endmodule
