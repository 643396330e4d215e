// ============================================================================
// tb_zf_outer_model.sv
// Outer decoder halves checked against the reference model
// ============================================================================

module tb_zf_outer_model;
  import zf_pkg::*;

  `include "zf_model_dpi.svh"

  import "DPI-C" function int zf_tb_outer_locate(
    input  bit [95:0] syn96,
    output int        length
  );

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int SLOTS = 96;
  localparam int FEED_LAST = SLOT_WORDS - OUTER_COMMIT_GAP - 1;  // last read offset in a slot
  localparam int FIELD_ORDER = 4095;
  localparam int WATCHDOG = (SLOTS + 4) * SLOT_WORDS + 200;

  // Half profiles
  localparam int PROFILE_MIXED = 0;
  localparam int PROFILE_BUDGET = 1;
  localparam int PROFILE_SPARSE = 2;
  localparam int PROFILE_LATE = 3;
  localparam int PROFILE_CLEAN = 4;
  localparam int PROFILE_CLOSED = 5;
  localparam int PROFILES = 6;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic                       clk = 1'b0;
  logic                       rst_n;
  logic                       kes_valid;
  logic     [   KES_RATE-1:0] kes_cw_valid;
  lane_t                      kes_lane;
  logic     [SCHED_KES_W-1:0] kes_index;
  out_syn_t [   KES_RATE-1:0] kes_syn;
  logic                       kes_first;
  logic                       kes_last;
  logic                       commit_start;
  lane_t                      commit_lane;
  logic                       discard_valid;
  lane_t                      discard_lane;
  logic                       dec_valid;
  out_dec_t                   dec;
  logic                       done;
  lane_t                      done_lane;
  logic     [            5:0] chien_defer;

  always #1 clk = !clk;

  zf_outer u_dut (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_kes_valid    (kes_valid),
    .i_kes_cw_valid (kes_cw_valid),
    .i_kes_lane     (kes_lane),
    .i_kes_index    (kes_index),
    .i_kes_syn      (kes_syn),
    .i_kes_first    (kes_first),
    .i_kes_last     (kes_last),
    .i_commit_start (commit_start),
    .i_commit_lane  (commit_lane),
    .i_discard_valid(discard_valid),
    .i_discard_lane (discard_lane),
    .i_dec_hold     (1'b0),
    .o_dec_valid    (dec_valid),
    .o_dec          (dec),
    .o_done         (done),
    .o_done_lane    (done_lane),
    .o_chien_defer  (chien_defer)
  );

  // ==========================================================================
  // Half contents and expected results
  // ==========================================================================

  typedef struct packed {
    logic [5:0]  cw;
    logic [3:0]  count;
    logic [95:0] pos;
  } result_t;

  // Per lane: syndromes of the half being fed, and its expected stream
  bit      [95:0] half_syn         [ 2] [OUT_CW];
  result_t        half_expect      [ 2] [     $];
  int             half_defer       [ 2];

  // Stream of the committed half
  result_t        active_expect    [ $];
  int             active_defer;
  bit             active;
  lane_t          active_lane;
  int             active_start;

  int             cycle;
  int             commits;
  int             dones;
  int             discards;
  int             decodes_seen;
  int             chien_seen;
  int             max_done_cycles;
  int             min_first_cycles;
  int             defer_halves;
  int             shortened_cases;
  int             by_errors        [11];

  // ==========================================================================
  // Error patterns
  // ==========================================================================

  function automatic bit degree_taken(int degrees[$], int degree);
    foreach (degrees[i]) if (degrees[i] == degree) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit [95:0] pattern(int errors, bit shortened);
    int        degrees[$];
    int        degree;
    bit [95:0] syn;
    syn = '0;
    while (degrees.size() < errors) begin
      if (shortened && degrees.size() == 0) degree = $urandom_range(FIELD_ORDER - 1, OUT_N);
      else if ($urandom_range(9) == 0) degree = $urandom_range(OUT_PAR - 1);
      else degree = $urandom_range(OUT_N - 1);
      if (!degree_taken(degrees, degree)) degrees.push_back(degree);
    end
    foreach (degrees[i]) zfm_outer_increment(degrees[i], syn);
    return syn;
  endfunction

  function automatic int mixed_errors();
    int pick;
    pick = $urandom_range(99);
    if (pick < 25) return 0;
    if (pick < 50) return $urandom_range(3, 1);
    if (pick < 80) return $urandom_range(8, 4);
    return $urandom_range(10, 9);
  endfunction

  task automatic make_half(lane_t lane, int profile);
    int errors;
    bit shortened;
    for (int cw = 0; cw < OUT_CW; cw++) begin
      shortened = 1'b0;
      case (profile)
        PROFILE_MIXED: begin
          errors = mixed_errors();
          if (errors > 0 && errors <= 8 && $urandom_range(9) == 0) shortened = 1'b1;
        end
        PROFILE_BUDGET:
        errors = ($urandom_range(99) < 55) ? $urandom_range(8, 4) : $urandom_range(3);
        PROFILE_SPARSE: errors = ($urandom_range(99) < 80) ? 0 : $urandom_range(3, 1);
        PROFILE_LATE:
        errors = (cw >= OUT_CW - CHIEN_BUDGET) ? $urandom_range(8, 4) : $urandom_range(3, 1);
        PROFILE_CLOSED: errors = $urandom_range(3, 1);
        default: errors = 0;
      endcase
      if (shortened) shortened_cases++;
      by_errors[errors]++;
      half_syn[lane][cw] = pattern(errors, shortened);
    end
  endtask

  // Expected stream: closed-form decodes by index, then the budgeted Chien
  // decodes by index
  task automatic expect_half(lane_t lane);
    bit      [95:0] pos;
    int             count;
    int             length;
    int             degree;
    bit             accepted;
    int             searches;
    result_t        closed   [$];
    result_t        searched [$];
    result_t        entry;
    searches         = 0;
    half_defer[lane] = 0;
    for (int cw = 0; cw < OUT_CW; cw++) begin
      if (half_syn[lane][cw] == '0) continue;
      accepted    = zfm_outer_decode(half_syn[lane][cw], pos, count, length) != 0;
      degree      = zf_tb_outer_locate(half_syn[lane][cw], length);
      entry.cw    = 6'(cw);
      entry.count = 4'(count);
      entry.pos   = pos;
      if (length > OUT_T || degree != length) continue;
      if (length <= 3) begin
        if (accepted) closed.push_back(entry);
      end else begin
        if (searches < CHIEN_BUDGET) begin
          searches++;
          if (accepted) searched.push_back(entry);
        end else begin
          half_defer[lane]++;
        end
      end
    end
    half_expect[lane] = {closed, searched};
  endtask

  // ==========================================================================
  // Output monitor
  // ==========================================================================

  function automatic bit same_positions(logic [95:0] expected, logic [95:0] got, int count);
    bit found;
    for (int i = 0; i < count; i++) begin
      found = 1'b0;
      for (int k = 0; k < count; k++) if (got[12*k+:12] == expected[12*i+:12]) found = 1'b1;
      if (!found) return 1'b0;
      for (int k = i + 1; k < count; k++) if (got[12*i+:12] == got[12*k+:12]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic monitor();
    result_t expected;
    if (dec_valid === 1'b1) begin
      if (!active)
        $fatal(
          1, "cycle %0d: decode of lane %0d cw %0d with no committed half", cycle, dec.lane, dec.cw
        );
      if (dec.lane !== active_lane) begin
        $fatal(1, "cycle %0d: decode of lane %0d, committed lane %0d", cycle, dec.lane,
               active_lane);
      end
      if (active_expect.size() == 0) begin
        $fatal(1, "cycle %0d: extra decode lane %0d cw %0d count %0d", cycle, dec.lane, dec.cw,
               dec.count);
      end
      expected = active_expect.pop_front();
      if (dec.cw !== expected.cw || dec.count !== expected.count || !same_positions(
          expected.pos, dec.pos, int'(expected.count)
        )) begin
        $fatal(
          1,
          "cycle %0d lane %0d: decode cw %0d count %0d pos %h, expected cw %0d count %0d pos %h (syn %h)",
          cycle, dec.lane, dec.cw, dec.count, dec.pos, expected.cw, expected.count, expected.pos,
          half_syn[active_lane][expected.cw]);
      end
      if (expected.count >= 4) chien_seen++;
      decodes_seen++;
      if (cycle - active_start < min_first_cycles) min_first_cycles = cycle - active_start;
    end
    if (done === 1'b1) begin
      if (!active) $fatal(1, "cycle %0d: done with no committed half", cycle);
      if (done_lane !== active_lane) begin
        $fatal(1, "cycle %0d: done lane %0d, committed %0d", cycle, done_lane, active_lane);
      end
      if (active_expect.size() != 0) begin
        $fatal(1, "cycle %0d lane %0d: done with %0d decodes missing, next cw %0d", cycle,
               active_lane, active_expect.size(), active_expect[0].cw);
      end
      if (chien_defer !== 6'(active_defer)) begin
        $fatal(1, "cycle %0d lane %0d: chien_defer %0d, expected %0d", cycle, active_lane,
               chien_defer, active_defer);
      end
      if (cycle - active_start >= SLOT_WORDS) begin
        $fatal(1, "cycle %0d lane %0d: done %0d cycles after commit start", cycle, active_lane,
               cycle - active_start);
      end
      if (cycle - active_start > max_done_cycles) max_done_cycles = cycle - active_start;
      if (active_defer > 0) defer_halves++;
      dones++;
      active = 1'b0;
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  task automatic idle_inputs();
    kes_valid     = 1'b0;
    kes_cw_valid  = '0;
    kes_first     = 1'b0;
    kes_last      = 1'b0;
    commit_start  = 1'b0;
    discard_valid = 1'b0;
  endtask

  bit drove_commit;

  // One cycle: check the outputs of the cycle that ends, then drive the next
  task automatic tick();
    @(posedge clk);
    monitor();
    if (drove_commit) begin
      if (active) begin
        $fatal(1, "cycle %0d: commit start of lane %0d while lane %0d is still active", cycle,
               commit_lane, active_lane);
      end
      active        = 1'b1;
      active_lane   = commit_lane;
      active_start  = cycle;
      active_expect = half_expect[commit_lane];
      active_defer  = half_defer[commit_lane];
      commits++;
    end
    cycle++;
    drove_commit = 1'b0;
    @(negedge clk);
    idle_inputs();
  endtask

  task automatic drive_read(lane_t lane, int read);
    bit [95:0] syn;
    kes_valid = 1'b1;
    kes_lane  = lane;
    kes_index = SCHED_KES_W'(read);
    kes_first = (read == 0);
    kes_last  = (read == SCHED_KES_READS - 1);
    for (int c = 0; c < KES_RATE; c++) begin
      syn             = half_syn[lane][KES_RATE*read+c];
      kes_cw_valid[c] = (syn != '0);
      // Clean codewords carry random syndromes that must be ignored
      kes_syn[c]      = (syn != '0) ? syn : {$urandom(), $urandom(), $urandom()};
    end
  endtask

  // Slot s commits lane s mod 2 and feeds the solver with the other lane
  task automatic run_slots();
    bit    fed              [2];
    bit    cut              [2];
    bit    early            [2];
    int    feed_start;
    int    read;
    int    discard_at;
    bit    gaps;
    bit    boundary_commit;
    bit    boundary_discard;
    lane_t commit;
    lane_t feed;
    int    profile;
    fed   = '{1'b0, 1'b0};
    cut   = '{1'b0, 1'b0};
    early = '{1'b0, 1'b0};
    for (int slot = 0; slot <= SLOTS; slot++) begin
      commit           = lane_t'(slot % 2);
      feed             = lane_t'((slot + 1) % 2);
      boundary_commit  = fed[commit] && !cut[commit];
      boundary_discard = fed[commit] && cut[commit] && !early[commit];
      fed[commit]      = 1'b0;

      // Next half of the feed lane, cut at the slot boundary or after its feed
      gaps             = (slot % 5 == 4);
      feed_start       = gaps ? $urandom_range(20) : $urandom_range(FEED_LAST - (SCHED_KES_READS - 1));
      discard_at       = -1;
      if (slot < SLOTS) begin
        profile = (slot < 2 * PROFILES) ? slot / 2 : $urandom_range(PROFILES - 1);
        make_half(feed, profile);
        expect_half(feed);
        cut[feed]   = (slot % 7 == 5) || (slot % 11 == 8);
        early[feed] = cut[feed] && (slot % 2 == 0);
        if (early[feed]) discard_at = FEED_LAST + 1 + $urandom_range(SLOT_WORDS - FEED_LAST - 2);
      end

      read = 0;
      for (int k = 0; k < SLOT_WORDS; k++) begin
        if (k == 0 && boundary_commit) begin
          commit_start = 1'b1;
          commit_lane  = commit;
          drove_commit = 1'b1;
        end
        if (k == 0 && boundary_discard) begin
          discard_valid = 1'b1;
          discard_lane  = commit;
          discards++;
        end
        if (slot < SLOTS && read < SCHED_KES_READS && k >= feed_start && !(gaps && $urandom_range(
            2
          ) == 0 && FEED_LAST - k + 1 > SCHED_KES_READS - read)) begin
          drive_read(feed, read);
          read++;
        end
        if (k == discard_at) begin
          discard_valid = 1'b1;
          discard_lane  = feed;
          discards++;
        end
        tick();
      end
      if (slot < SLOTS) begin
        if (read != SCHED_KES_READS)
          $fatal(1, "testbench fed only %0d reads in slot %0d", read, slot);
        fed[feed] = 1'b1;
      end
    end
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================

  initial begin
    string errors_line;
    cycle            = 0;
    active           = 1'b0;
    drove_commit     = 1'b0;
    max_done_cycles  = 0;
    min_first_cycles = SLOT_WORDS;
    rst_n            = 1'b0;
    kes_lane         = '0;
    kes_index        = '0;
    kes_syn          = '0;
    commit_lane      = '0;
    discard_lane     = '0;
    idle_inputs();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    run_slots();
    repeat (SLOT_WORDS) tick();

    if (active) $fatal(1, "lane %0d never signalled done", active_lane);
    if (commits != dones) $fatal(1, "%0d commits, %0d done pulses", commits, dones);
    if (chien_seen == 0 || defer_halves == 0 || discards == 0) begin
      $fatal(1,
             "stimulus missed a case: %0d Chien decodes, %0d halves with deferrals, %0d discards",
             chien_seen, defer_halves, discards);
    end
    $display(
      "halves committed %0d (%0d with Chien deferrals), discarded %0d, decodes %0d (Chien %0d)",
      commits, defer_halves, discards, decodes_seen, chien_seen);
    $display(
      "done at most %0d cycles after commit start, first decode at least %0d cycles after it",
      max_done_cycles, min_first_cycles);
    errors_line = "";
    foreach (by_errors[i]) errors_line = {errors_line, $sformatf(" %0d", by_errors[i])};
    $display("codewords by error count 0..10:%s, shortened-range patterns %0d", errors_line,
             shortened_cases);
    $display("PASS tb_zf_outer_model");
    $finish;
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

endmodule
