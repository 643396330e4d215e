// ============================================================================
// tb_zf_outer.sv
// Unit testbench of the outer decoder
// ============================================================================

module tb_zf_outer;

  import zf_pkg::*;

  import "DPI-C" function void zfm_outer_syndromes(
    input  int        count,
    input  bit [95:0] deg96,
    output bit [95:0] syn96
  );
  import "DPI-C" function int zfm_outer_decode(
    input  bit [95:0] syn96,
    output bit [95:0] pos96,
    output int        count,
    output int        length
  );
  import "DPI-C" function void zfu_outer_locate(
    input  bit [95:0] syn96,
    output int        length,
    output int        degree
  );

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int PASS_HALVES = 42;
  localparam int FULL_RATE_FIRST = 36;  // halves of a pass from here on are all of MODE_DEGREE8
  // The second pass runs the same schedule with random decode holds
  localparam int HALVES = 2 * PASS_HALVES;
  localparam int HOLD_START_PERCENT = 12;
  localparam int HOLD_MAX_CYCLES = 6;
  localparam int MAX_ERRORS = 10;
  // The last solver read comes OUTER_COMMIT_GAP cycles before the commit,
  // the least gap allowed
  localparam int KES_START = SLOT_WORDS - OUTER_COMMIT_GAP - SCHED_KES_READS + 1;
  // A cut in the middle of the feed comes with the read of this codeword
  localparam int DISCARD_CW = 24;
  localparam int WATCHDOG = 2 * (HALVES + 4) * SLOT_WORDS;

  typedef enum int {
    MODE_RANDOM,
    MODE_BUDGET,
    MODE_CLOSED,
    MODE_WORST,
    MODE_SHORTENED,
    MODE_CLEAN,
    MODE_DISCARD_AFTER,
    MODE_DISCARD_DURING,
    MODE_DISCARD_RUNNING,
    MODE_ALL_CHIEN,
    MODE_DEGREE8
  } mode_e;

  // ==========================================================================
  // Clock, reset and device
  // ==========================================================================

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;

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
  logic                       dec_hold;
  logic                       dec_valid;
  out_dec_t                   dec;
  logic                       done;
  lane_t                      done_lane;
  logic     [            5:0] chien_defer;

  always #1 clk = ~clk;

  // The hold is raised on purpose here, so its guard assertion is off
  zf_outer #(
    .HOLD_GUARD(1'b0)
  ) u_dut (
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
    .i_dec_hold     (dec_hold),
    .o_dec_valid    (dec_valid),
    .o_dec          (dec),
    .o_done         (done),
    .o_done_lane    (done_lane),
    .o_chien_defer  (chien_defer)
  );

  // ==========================================================================
  // Half contents and expected results
  // ==========================================================================

  typedef struct {
    out_cw_t cw;
    int      count;
    int      pos[OUT_T];
  } expect_t;

  out_syn_t half_syn      [HALVES] [OUT_CW];
  mode_e    half_mode     [HALVES];
  expect_t  half_expect   [HALVES] [     $];
  int       half_defer    [HALVES];
  int       chien_jobs    [HALVES];
  int       closed_seen;
  int       chien_seen;
  int       deferred_seen;
  int       rejected_seen;

  function automatic int pick_errors(mode_e mode, int cw, ref int chien_quota);
    case (mode)
      MODE_RANDOM, MODE_DISCARD_AFTER, MODE_DISCARD_DURING, MODE_DISCARD_RUNNING:
      return $urandom_range(0, MAX_ERRORS);
      MODE_BUDGET: begin
        if (chien_quota > 0 && $urandom_range(0, 2) != 0) begin
          chien_quota--;
          return $urandom_range(4, 8);
        end
        return $urandom_range(0, 3);
      end
      MODE_CLOSED: return $urandom_range(1, 3);
      MODE_ALL_CHIEN: return $urandom_range(4, 8);
      MODE_DEGREE8: return (cw >= OUT_CW - CHIEN_BUDGET) ? OUT_T : $urandom_range(0, 3);
      MODE_WORST:
      return (cw >= OUT_CW - CHIEN_BUDGET) ? $urandom_range(4, 8) : $urandom_range(1, 3);
      MODE_SHORTENED: return $urandom_range(1, 8);
      default: return 0;
    endcase
  endfunction

  task automatic build_half(int h, mode_e mode);
    int chien_quota;
    int candidates;
    chien_quota   = $urandom_range(17, 16 + 31);
    candidates    = 0;
    half_mode[h]  = mode;
    half_defer[h] = 0;
    chien_jobs[h] = 0;
    half_expect[h].delete();

    for (int cw = 0; cw < OUT_CW; cw++) begin
      int        errors;
      int        degrees[$];
      bit [95:0] syn;
      errors = pick_errors(mode, cw, chien_quota);

      // Distinct degrees, the first one past the code length in shortened mode
      while (degrees.size() < errors) begin
        int degree;
        degree = $urandom_range(0, OUT_N - 1);
        if (mode == MODE_SHORTENED && degrees.size() == 0) degree = $urandom_range(OUT_N, 4094);
        if (!(degree inside {degrees})) degrees.push_back(degree);
      end

      // Syndromes are linear, so larger patterns are added eight at a time
      syn = '0;
      for (int first = 0; first < degrees.size(); first += OUT_T) begin
        bit [95:0] part;
        bit [95:0] packed_degrees;
        int        count;
        packed_degrees = '0;
        count          = 0;
        for (int i = first; i < degrees.size() && i < first + OUT_T; i++) begin
          packed_degrees[12*count+:12] = 12'(degrees[i]);
          count++;
        end
        zfm_outer_syndromes(count, packed_degrees, part);
        syn ^= part;
      end
      half_syn[h][cw] = syn;
    end

    // Expected order is closed-form decodes by index, then Chien decodes by index
    for (int pass = 0; pass < 2; pass++) begin
      for (int cw = 0; cw < OUT_CW; cw++) begin
        int        length;
        int        degree;
        int        accepted;
        int        count;
        int        model_length;
        bit [95:0] pos;
        bit        closed;
        if (half_syn[h][cw] == '0) continue;
        zfu_outer_locate(half_syn[h][cw], length, degree);
        if (length > OUT_T || degree != length) continue;
        closed = (length <= 3);
        if (closed != (pass == 0)) continue;
        if (!closed) begin
          candidates++;
          if (candidates > CHIEN_BUDGET) begin
            half_defer[h]++;
            continue;
          end
          chien_jobs[h]++;
        end
        accepted = zfm_outer_decode(half_syn[h][cw], pos, count, model_length);
        if (model_length != length) $fatal(1, "model length differs between calls");
        if (accepted != 0) begin
          expect_t item;
          item.cw    = out_cw_t'(cw);
          item.count = count;
          for (int i = 0; i < OUT_T; i++) item.pos[i] = int'(pos[12*i+:12]);
          half_expect[h].push_back(item);
        end else begin
          rejected_seen++;
        end
      end
    end
  endtask

  // ==========================================================================
  // Checker counters
  // ==========================================================================

  int    halves_checked = 0;
  int    halves_discarded = 0;
  int    next_item = 0;
  int    done_latency_max = 0;
  int    first_dec_min = 1000;
  int    last_dec_cycle = 0;
  int    degree8_halves = 0;
  int    degree8_last_max = 0;
  int    degree8_done_max = 0;
  int    held_since_commit = 0;
  int    held_total = 0;
  int    held_decodes = 0;
  int    hold_done_max = 0;

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  mode_e schedule              [HALVES];
  int    committed_half = -1;
  int    commit_half = -1;
  int    commit_cycle;
  int    cycle = 0;
  bit    expect_done;

  initial begin
    for (int h = 0; h < HALVES; h++) begin
      case ((h % PASS_HALVES) % 12)
        0:       schedule[h] = MODE_RANDOM;
        1:       schedule[h] = MODE_BUDGET;
        2:       schedule[h] = MODE_WORST;
        3:       schedule[h] = MODE_CLOSED;
        4:       schedule[h] = MODE_RANDOM;
        5:       schedule[h] = MODE_SHORTENED;
        6:       schedule[h] = MODE_DISCARD_AFTER;
        7:       schedule[h] = MODE_BUDGET;
        8:       schedule[h] = MODE_CLEAN;
        9:       schedule[h] = MODE_DISCARD_DURING;
        10:      schedule[h] = MODE_WORST;
        11:      schedule[h] = MODE_DISCARD_RUNNING;
        default: schedule[h] = MODE_RANDOM;
      endcase
      // Every codeword a Chien candidate, 48 deferrals
      if (h % PASS_HALVES == 16) schedule[h] = MODE_ALL_CHIEN;
      // Back-to-back halves of both lanes whose 16 Chien jobs are degree-8
      // locators in the last codewords, the latest that round 0 can start
      if (h % PASS_HALVES >= FULL_RATE_FIRST) schedule[h] = MODE_DEGREE8;
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Decode hold
  // ==========================================================================

  bit held_last = 1'b0;
  int hold_left = 0;

  // Bursts of one to HOLD_MAX_CYCLES held cycles, from the first commit of
  // the second pass on
  function automatic bit draw_hold(int slot);
    if (slot <= PASS_HALVES) return 1'b0;
    if (hold_left == 0 && $urandom_range(0, 99) < HOLD_START_PERCENT) begin
      hold_left = $urandom_range(1, HOLD_MAX_CYCLES);
    end
    if (hold_left == 0) return 1'b0;
    hold_left--;
    return 1'b1;
  endfunction

  task automatic idle_inputs();
    kes_valid     <= 1'b0;
    kes_first     <= 1'b0;
    kes_last      <= 1'b0;
    kes_cw_valid  <= '0;
    commit_start  <= 1'b0;
    discard_valid <= 1'b0;
  endtask

  initial begin
    kes_valid     = 1'b0;
    kes_cw_valid  = '0;
    kes_lane      = 1'b0;
    kes_index     = '0;
    kes_syn       = '0;
    kes_first     = 1'b0;
    kes_last      = 1'b0;
    commit_start  = 1'b0;
    commit_lane   = 1'b0;
    discard_valid = 1'b0;
    discard_lane  = 1'b0;
    dec_hold      = 1'b0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Slot s commits half s-1 and feeds the solver with half s. In the
    // second pass the slot grid stands still for one cycle after each held
    // cycle, as an elastic scheduler would, so a commit or a read can still
    // meet a held cycle.
    for (int slot = 0; slot <= HALVES; slot++) begin
      for (int slot_cycle = 0; slot_cycle < SLOT_WORDS; slot_cycle++) begin
        while (held_last) begin
          idle_inputs();
          held_last = draw_hold(slot);
          dec_hold <= held_last;
          @(posedge clk);
        end
        idle_inputs();
        held_last = draw_hold(slot);
        dec_hold <= held_last;

        if (slot_cycle == 0 && slot >= 1) begin
          int h;
          h = slot - 1;
          if (!(half_mode[h] inside {MODE_DISCARD_AFTER, MODE_DISCARD_DURING})) begin
            commit_start <= 1'b1;
            commit_lane  <= lane_t'(h % 2);
            commit_half = h;
          end
        end

        // A cut of the lane that is delivering leaves its half intact
        if (slot_cycle == 40 && slot >= 1 && half_mode[slot-1] == MODE_DISCARD_RUNNING) begin
          discard_valid <= 1'b1;
          discard_lane  <= lane_t'((slot - 1) % 2);
        end

        if (slot < HALVES) begin
          int read;
          read = slot_cycle - KES_START;
          if (slot_cycle == 0) build_half(slot, schedule[slot]);
          if (read >= 0 && read < SCHED_KES_READS
              && !(half_mode[slot] == MODE_DISCARD_DURING && read >= DISCARD_CW / KES_RATE)) begin
            kes_valid <= 1'b1;
            kes_lane  <= lane_t'(slot % 2);
            kes_index <= SCHED_KES_W'(read);
            kes_first <= (read == 0);
            kes_last  <= (read == SCHED_KES_READS - 1);
            for (int c = 0; c < KES_RATE; c++) begin
              kes_syn[c]      <= half_syn[slot][KES_RATE*read+c];
              kes_cw_valid[c] <= (half_syn[slot][KES_RATE*read+c] != '0);
            end
          end
          if (half_mode[slot] == MODE_DISCARD_DURING && read == DISCARD_CW / KES_RATE) begin
            discard_valid <= 1'b1;
            discard_lane  <= lane_t'(slot % 2);
          end
          if (half_mode[slot] == MODE_DISCARD_AFTER && slot_cycle == SLOT_WORDS - 2) begin
            discard_valid <= 1'b1;
            discard_lane  <= lane_t'(slot % 2);
          end
        end
        @(posedge clk);
      end
    end

    idle_inputs();
    dec_hold <= 1'b0;
    repeat (SLOT_WORDS) @(posedge clk);
    if (halves_checked != HALVES - halves_discarded) begin
      $fatal(1, "checked %0d halves, expected %0d", halves_checked, HALVES - halves_discarded);
    end
    $display("halves %0d, closed-form decodes %0d, Chien decodes %0d, deferrals %0d, rejected %0d",
             halves_checked, closed_seen, chien_seen, deferred_seen, rejected_seen);
    $display("earliest decode %0d and latest done %0d cycles after commit", first_dec_min,
             done_latency_max);
    if (degree8_halves != 2 * (PASS_HALVES - FULL_RATE_FIRST)) begin
      $fatal(1, "%0d full-rate degree-8 halves checked", degree8_halves);
    end
    $display(
      "full rate, 16 degree-8 Chien jobs a half: last root at most %0d and done at most %0d cycles after commit (bound %0d)",
      degree8_last_max, degree8_done_max, OUTER_DONE_LATENCY);
    $display("held cycles %0d, held decodes %0d, latest done %0d unheld cycles after commit",
             held_total, held_decodes, hold_done_max);
    if (held_decodes == 0) $fatal(1, "no decode was held");
    $display("PASS tb_zf_outer");
    $finish;
  end


  // ==========================================================================
  // Checker
  // ==========================================================================


  // A decode or done is taken in a cycle without hold. Latencies count the
  // cycles after the commit that were not held.
  always @(posedge clk) begin
    int since_commit;
    since_commit = cycle - commit_cycle - held_since_commit;
    if (rst_n) begin
      if (dec_hold) held_total++;
      if (dec_hold && dec_valid) held_decodes++;
      if (dec_hold && expect_done && !commit_start) held_since_commit++;

      if (commit_start) begin
        next_item    <= 0;
        commit_cycle <= cycle;
        held_since_commit = 0;
        committed_half <= commit_half;
        if (expect_done) $fatal(1, "commit before the previous half was done");
        expect_done <= 1'b1;
      end

      if (dec_valid && !dec_hold) begin
        expect_t item;
        int      h;
        h = committed_half;
        if (!expect_done || h < 0) $fatal(1, "decode outside a committed half");
        if (next_item >= half_expect[h].size()) begin
          $fatal(1, "half %0d: extra decode of codeword %0d", h, dec.cw);
        end
        item = half_expect[h][next_item];
        if (dec.lane != lane_t'(h % 2) || dec.cw != item.cw || int'(dec.count) != item.count) begin
          $fatal(1, "half %0d item %0d: got lane %0d cw %0d count %0d, expected cw %0d count %0d",
                 h, next_item, dec.lane, dec.cw, dec.count, item.cw, item.count);
        end
        for (int i = 0; i < item.count; i++) begin
          if (int'(dec.pos[i]) != item.pos[i]) begin
            $fatal(1, "half %0d cw %0d: position %0d is %0d, expected %0d", h, item.cw, i,
                   dec.pos[i], item.pos[i]);
          end
        end
        if (item.count > 3) chien_seen++;
        else closed_seen++;
        if (since_commit < first_dec_min) first_dec_min = since_commit;
        last_dec_cycle = since_commit;
        next_item <= next_item + 1;
      end

      if (done && !dec_hold) begin
        int h;
        h = committed_half;
        if (!expect_done) $fatal(1, "done without a committed half");
        if (done_lane != lane_t'(h % 2)) $fatal(1, "half %0d: done on the wrong lane", h);
        // The last decode may leave together with done
        if (next_item + int'(dec_valid) != half_expect[h].size()) begin
          $fatal(1, "half %0d: %0d decodes, expected %0d", h, next_item + int'(dec_valid),
                 half_expect[h].size());
        end
        if (int'(chien_defer) != half_defer[h]) begin
          $fatal(1, "half %0d: %0d deferrals, expected %0d", h, chien_defer, half_defer[h]);
        end
        if (since_commit > OUTER_DONE_LATENCY) begin
          $fatal(1, "half %0d: done %0d unheld cycles after commit, bound %0d", h, since_commit,
                 OUTER_DONE_LATENCY);
        end
        if (h >= PASS_HALVES && since_commit > hold_done_max) hold_done_max = since_commit;
        if (half_mode[h] == MODE_DEGREE8) begin
          if (chien_jobs[h] != CHIEN_BUDGET)
            $fatal(1, "half %0d: %0d Chien jobs", h, chien_jobs[h]);
          degree8_halves++;
          if (last_dec_cycle > degree8_last_max) degree8_last_max = last_dec_cycle;
          if (since_commit > degree8_done_max) degree8_done_max = since_commit;
        end
        if (since_commit > done_latency_max) done_latency_max = since_commit;
        deferred_seen += half_defer[h];
        halves_checked <= halves_checked + 1;
        expect_done    <= 1'b0;
      end
    end
  end

  // Discarded halves are counted from the schedule
  initial begin
    @(posedge rst_n);
    for (int h = 0; h < HALVES; h++) begin
      if (schedule[h] inside {MODE_DISCARD_AFTER, MODE_DISCARD_DURING}) halves_discarded++;
    end
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
  end

endmodule
