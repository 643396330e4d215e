// ============================================================================
// tb_zf_inner_model.sv
// Inner decoder checked against the reference model
// ============================================================================

module tb_zf_inner_model;
  import zf_pkg::*;

  `include "zf_model_dpi.svh"

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int HALVES = 80;  // 64 groups each
  localparam int RESET_HALF = 41;  // reset in mid-traffic
  localparam int HISTORY = 32;
  localparam int WATCHDOG = 40_000;
  localparam int SHORTENED_TOP = 1023;  // field order, first invalid degree

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic                        clk = 1'b0;
  logic                        rst_n;
  logic                        in_valid;
  logic    [INNER_ENGINES-1:0] in_cw_valid;
  in_tag_t                     in_tag;
  in_syn_t [INNER_ENGINES-1:0] in_syn;
  logic                        out_valid;
  logic    [INNER_ENGINES-1:0] out_cw_valid;
  in_tag_t                     out_tag;
  in_dec_t [INNER_ENGINES-1:0] out_dec;

  always #1 clk = !clk;

  zf_inner u_dut (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_valid   (in_valid),
    .i_cw_valid(in_cw_valid),
    .i_tag     (in_tag),
    .i_syn     (in_syn),
    .o_valid   (out_valid),
    .o_cw_valid(out_cw_valid),
    .o_tag     (out_tag),
    .o_dec     (out_dec)
  );

  // ==========================================================================
  // Expected results by input cycle
  // ==========================================================================

  typedef struct packed {
    logic                           valid;
    logic [INNER_ENGINES-1:0]       cw_valid;
    in_tag_t                        tag;
    in_syn_t [INNER_ENGINES-1:0]    syn;
    logic [INNER_ENGINES-1:0]       ok;
    logic [INNER_ENGINES-1:0][2:0]  count;
    logic [INNER_ENGINES-1:0][39:0] pos;
  } expect_t;

  expect_t history            [      HISTORY];
  int      cycle;
  int      decodes;
  int      accepted;
  int      rejected;
  int      shortened_cases;
  int      shortened_rejected;
  int      parity_cases;
  int      limit_refusals;
  int      by_count           [            7];
  logic    shortened_flag     [INNER_ENGINES];

  // ==========================================================================
  // Error patterns
  // ==========================================================================

  function automatic bit degree_taken(int degrees[$], int degree);
    foreach (degrees[i]) if (degrees[i] == degree) return 1'b1;
    return 1'b0;
  endfunction

  // Kind 0 clean, 1 random 1..6 errors, 2 inner parity errors, 3 shortened
  // range miscorrection, 4 random syndromes
  task automatic make_codeword(output bit cw_valid, output bit [39:0] syn, output bit shortened);
    int kind;
    int errors;
    int degrees[$];
    int degree;
    int pick;
    pick      = $urandom_range(99);
    shortened = 1'b0;
    syn       = '0;
    if (pick < 12) kind = 0;
    else if (pick < 62) kind = 1;
    else if (pick < 74) kind = 2;
    else if (pick < 88) kind = 3;
    else kind = 4;

    case (kind)
      0:       errors = 0;
      1:       errors = $urandom_range(6, 1);
      2, 3:    errors = $urandom_range(4, 1);
      default: errors = 0;
    endcase

    while (degrees.size() < errors) begin
      if (kind == 2 && degrees.size() < 2) degree = $urandom_range(IN_PAR - 1);
      else if (kind == 3 && degrees.size() == 0) degree = $urandom_range(SHORTENED_TOP - 1, IN_N);
      else degree = $urandom_range(IN_N - 1);
      if (!degree_taken(degrees, degree)) degrees.push_back(degree);
    end
    foreach (degrees[i]) zfm_inner_increment(degrees[i], syn);

    if (kind == 4) begin
      syn = 40'({$urandom(), $urandom()});
    end
    if (kind == 3) shortened = 1'b1;
    if (kind == 2) parity_cases++;
    if (kind == 1) by_count[errors]++;
    cw_valid = (syn != '0);
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================

  function automatic bit same_positions(bit [39:0] expected, logic [39:0] got, int count);
    bit found;
    for (int i = 0; i < count; i++) begin
      found = 1'b0;
      for (int k = 0; k < count; k++) if (got[10*k+:10] == expected[10*i+:10]) found = 1'b1;
      if (!found) return 1'b0;
      for (int k = i + 1; k < count; k++) if (got[10*i+:10] == got[10*k+:10]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic check_output(expect_t expected);
    if (out_valid !== expected.valid) begin
      $fatal(1, "cycle %0d: o_valid %b, expected %b (latency %0d)", cycle, out_valid,
             expected.valid, INNER_LATENCY);
    end
    if (!expected.valid) return;
    if (out_cw_valid !== expected.cw_valid) begin
      $fatal(1, "cycle %0d: o_cw_valid %b, expected %b", cycle, out_cw_valid, expected.cw_valid);
    end
    if (out_tag !== expected.tag) begin
      $fatal(1, "cycle %0d: o_tag %h, expected %h", cycle, out_tag, expected.tag);
    end
    for (int e = 0; e < INNER_ENGINES; e++) begin
      if (!expected.cw_valid[e]) continue;
      decodes++;
      if (out_dec[e].ok !== expected.ok[e]) begin
        $fatal(
          1,
          "cycle %0d group %0d engine %0d iter %0d syn %h: ok %b, expected %b (model count %0d pos %h)",
          cycle, expected.tag.group, e, expected.tag.iter, expected.syn[e], out_dec[e].ok,
          expected.ok[e], expected.count[e], expected.pos[e]);
      end
      if (!expected.ok[e]) begin
        rejected++;
        continue;
      end
      accepted++;
      if (out_dec[e].count !== expected.count[e]) begin
        $fatal(1, "cycle %0d group %0d engine %0d iter %0d syn %h: count %0d, expected %0d", cycle,
               expected.tag.group, e, expected.tag.iter, expected.syn[e], out_dec[e].count,
               expected.count[e]);
      end
      if (!same_positions(expected.pos[e], out_dec[e].pos, int'(expected.count[e]))) begin
        $fatal(1, "cycle %0d group %0d engine %0d iter %0d syn %h: positions %h, expected %h",
               cycle, expected.tag.group, e, expected.tag.iter, expected.syn[e], out_dec[e].pos,
               expected.pos[e]);
      end
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic expect_t idle_entry();
    expect_t entry;
    entry = '0;
    return entry;
  endfunction

  task automatic step(expect_t entry);
    @(posedge clk);
    check_output(history[(cycle-INNER_LATENCY)%HISTORY]);
    for (int e = 0; e < INNER_ENGINES; e++) begin
      if (entry.valid && shortened_flag[e] && entry.cw_valid[e]) begin
        shortened_cases++;
        if (!entry.ok[e]) shortened_rejected++;
      end
    end
    cycle++;
    history[cycle%HISTORY] = entry;
    in_valid    <= entry.valid;
    in_cw_valid <= entry.valid ? entry.cw_valid : INNER_ENGINES'($urandom());
    in_tag      <= entry.tag;
    in_syn      <= entry.syn;
  endtask

  task automatic run_half(bit gaps);
    expect_t        entry;
    bit             cw_valid;
    bit      [39:0] syn;
    bit      [39:0] pos;
    int             count;
    bit             lane;
    int             iter;
    lane = 1'($urandom());
    iter = $urandom_range(MAX_ITER, 1);
    for (int group = 0; group < SCHED_GROUPS; group++) begin
      while (gaps && $urandom_range(3) == 0) step(idle_entry());
      entry           = '0;
      entry.valid     = 1'b1;
      entry.tag.lane  = lane;
      entry.tag.iter  = iter_t'(iter);
      entry.tag.group = 6'(group);
      entry.tag.last  = (group == SCHED_GROUPS - 1);
      for (int e = 0; e < INNER_ENGINES; e++) begin
        make_codeword(cw_valid, syn, shortened_flag[e]);
        entry.cw_valid[e] = cw_valid;
        entry.syn[e]      = syn;
        if (cw_valid) begin
          entry.ok[e]    = zfm_inner_decode(syn, iter, pos, count) != 0;
          entry.count[e] = 3'(count);
          entry.pos[e]   = pos;
          if (!entry.ok[e] && iter <= LIMIT_ITERS && zfm_inner_decode(
              syn, LIMIT_ITERS + 1, pos, count
            ) != 0) begin
            limit_refusals++;
          end
        end else begin
          // Clean codewords carry random syndromes that the engine must ignore
          entry.syn[e] = 40'({$urandom(), $urandom()});
        end
      end
      step(entry);
    end
  endtask

  task automatic apply_reset(int cycles);
    rst_n    <= 1'b0;
    in_valid <= 1'b0;
    for (int k = 0; k < cycles; k++) begin
      @(posedge clk);
      cycle++;
      if (k > 0 && out_valid !== 1'b0)
        $fatal(1, "cycle %0d: o_valid %b during reset", cycle, out_valid);
    end
    for (int k = 0; k < HISTORY; k++) history[k] = '0;
    rst_n <= 1'b1;
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================

  initial begin
    cycle = HISTORY;
    for (int k = 0; k < HISTORY; k++) history[k] = '0;
    in_cw_valid = '0;
    in_tag      = '0;
    in_syn      = '0;
    apply_reset(4);

    for (int half = 0; half < HALVES; half++) begin
      if (half == RESET_HALF) begin
        // Reset with groups in flight: none of them may come out
        for (int k = 0; k < INNER_LATENCY / 2; k++) step(idle_entry());
        apply_reset(3);
      end
      run_half(half % 4 == 3);
      for (int k = 0; k < $urandom_range(3); k++) step(idle_entry());
    end
    for (int k = 0; k < INNER_LATENCY + 2; k++) step(idle_entry());

    if (shortened_rejected == 0 || parity_cases == 0 || limit_refusals == 0) begin
      $fatal(
        1, "stimulus missed a case: shortened rejects %0d, parity patterns %0d, limit refusals %0d",
        shortened_rejected, parity_cases, limit_refusals);
    end
    $display("decodes %0d: accepted %0d, rejected %0d", decodes, accepted, rejected);
    $display("shortened-range patterns %0d, rejected %0d; parity patterns %0d", shortened_cases,
             shortened_rejected, parity_cases);
    $display("decodes refused by the iteration limit %0d", limit_refusals);
    $display("random patterns by error count 1..6: %0d %0d %0d %0d %0d %0d", by_count[1],
             by_count[2], by_count[3], by_count[4], by_count[5], by_count[6]);
    $display("PASS tb_zf_inner_model");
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
