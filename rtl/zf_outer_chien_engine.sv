// ============================================================================
// zf_outer_chien_engine.sv
// One Chien search engine, 128 positions per cycle
// ============================================================================

module zf_outer_chien_engine
  import zf_pkg::*;
  import zf_outer_pkg::*;
  import zf_gf_pow_pkg::*;
  import zf_outer_tables_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Job load at the start of a round
  input logic       i_load,
  input logic       i_job_valid,
  input chien_job_t i_job,

  // Search cycle whose hits are grouped now
  input logic               i_rec_valid,
  input logic [CYCLE_W-1:0] i_rec_cycle,
  input logic               i_rec_first,
  input logic               i_rec_last,

  // Round result taken from the records the cycle after the last update
  input logic i_capture,

  output chien_result_t o_result
);

  localparam int COEFFS = OUT_T;
  localparam int GROUPS_IN = CHIEN_BITS / CHIEN_GROUP;  // 16
  localparam int COMBOS = 1 << CHIEN_GROUP;
  localparam int HALF_W = CHIEN_GROUP / 2;
  localparam int HALF_COMBOS = 1 << HALF_W;


  // ==========================================================================
  // Job and term registers
  // ==========================================================================

  // Term j holds lambda_j * a^(-128 c j) during search cycle c
  gf12_t   [ COEFFS:1] term_r;
  gf12_t   [ COEFFS:1] term_nxt;
  gf12_t               lambda0_r;
  logic                job_valid_r;
  out_cw_t             job_cw_r;
  logic    [LEN_W-1:0] job_len_r;

  always_comb begin
    for (int j = 1; j <= COEFFS; j++) begin
      term_nxt[j] = i_load ? i_job.lambda[j] : gf12_mul(term_r[j], gf12_alpha(-CHIEN_WIDTH * j));
    end
  end

  logic load_clk;

  zf_clock_gate u_load_gate (
    .i_clk(i_clk),
    .i_en (i_load),
    .o_clk(load_clk)
  );

  always_ff @(posedge i_clk) begin
    term_r <= term_nxt;
  end

  always_ff @(posedge load_clk) begin
    lambda0_r <= i_job.lambda[0];
    job_cw_r  <= i_job.cw;
    job_len_r <= i_job.len;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r <= 1'b0;
    end else if (i_load) begin
      job_valid_r <= i_job_valid;
    end
  end

  // ==========================================================================
  // Position network
  // ==========================================================================

  // The 96 term bits are cut into groups of six. Every XOR combination of
  // a group is formed once, and each value bit of each position is the XOR
  // of one combination per group, as picked by CHIEN_ROW. The combinations
  // of each half group are registered with the terms, from their next
  // value, so that the wide fan-out of the first levels starts at a register.
  logic [GROUPS_IN-1:0][1:0][HALF_COMBOS-1:0] half_r;

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS_IN; g++) begin
      for (int h = 0; h < 2; h++) begin
        logic [HALF_W-1:0] bits;
        bits = term_nxt[1+(CHIEN_GROUP*g+HALF_W*h)/OUT_M][(CHIEN_GROUP*g+HALF_W*h)%OUT_M+:HALF_W];
        for (int n = 0; n < HALF_COMBOS; n++) half_r[g][h][n] <= ^(bits & HALF_W'(n));
      end
    end
  end

  gf12_t [CHIEN_WIDTH-1:0] value;
  logic  [CHIEN_WIDTH-1:0] hit_nxt;

  always_comb begin
    logic [COMBOS-1:0] combo[GROUPS_IN];
    for (int g = 0; g < GROUPS_IN; g++) begin
      for (int m = 0; m < COMBOS; m++) begin
        combo[g][m] = half_r[g][0][m%HALF_COMBOS] ^ half_r[g][1][m/HALF_COMBOS];
      end
    end
    for (int k = 0; k < CHIEN_WIDTH; k++) begin
      for (int b = 0; b < OUT_M; b++) begin
        logic [CHIEN_BITS-1:0] row;
        row         = CHIEN_ROW[OUT_M*k+b];
        value[k][b] = lambda0_r[b];
        for (int g = 0; g < GROUPS_IN; g++) begin
          value[k][b] = value[k][b] ^ combo[g][row[CHIEN_GROUP*g+:CHIEN_GROUP]];
        end
      end
      hit_nxt[k] = job_valid_r && (value[k] == '0);
    end
  end

  logic [CHIEN_WIDTH-1:0] hit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r <= '0;
    end else begin
      hit_r <= hit_nxt;
    end
  end

  // ==========================================================================
  // Hit groups
  // ==========================================================================

  // Positions past 3,919 in the last cycle and cycles outside a search are
  // masked here. The groups and their ranks are registered ahead of the
  // record update, which would not fit behind them in one cycle.
  logic [CHIEN_WIDTH-1:0]               hits;
  logic [     GROUPS-1:0]               group_hit;
  logic [     GROUPS-1:0][GROUP_IW-1:0] group_below;

  always_comb begin
    for (int k = 0; k < CHIEN_WIDTH; k++) begin
      hits[k] = hit_r[k] && i_rec_valid && (!i_rec_last || k < CHIEN_LAST_K);
    end
    for (int g = 0; g < GROUPS; g++) group_hit[g] = |hits[GROUP_W*g+:GROUP_W];
    for (int g = 0; g < GROUPS; g++) begin
      group_below[g] = GROUP_IW'($countones(group_hit & ((GROUPS'(1) << g) - 1'b1)));
    end
  end

  logic [CHIEN_WIDTH-1:0]               hit_q;
  logic [     GROUPS-1:0]               group_hit_q;
  logic [     GROUPS-1:0][GROUP_IW-1:0] group_below_q;
  logic [            4:0]               group_total_q;
  logic                                 sel_valid_q;
  logic                                 sel_first_q;
  logic [    CYCLE_W-1:0]               sel_cycle_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_hit_q <= '0;
      sel_valid_q <= 1'b0;
      sel_first_q <= 1'b0;
    end else begin
      group_hit_q <= group_hit;
      sel_valid_q <= i_rec_valid;
      sel_first_q <= i_rec_valid && i_rec_first;
    end
  end

  always_ff @(posedge i_clk) begin
    hit_q         <= hits;
    group_below_q <= group_below;
    group_total_q <= 5'($countones(group_hit));
    sel_cycle_q   <= i_rec_cycle;
  end

  logic [GROUPS-1:0][3:0] group_found;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_found[g] = '0;
      for (int i = 0; i < GROUP_W; i++) group_found[g] += 4'(hit_q[GROUP_W*g+i]);
    end
  end

  // ==========================================================================
  // Root records
  // ==========================================================================

  // Each group of eight positions with a hit takes the next record, in
  // position order. A ninth group means more roots than any accepted degree.
  root_record_t [RECORDS-1:0] records_r;
  root_record_t [RECORDS-1:0] records_nxt;
  logic         [        3:0] used_r;
  logic         [        3:0] used_nxt;
  logic                       overflow_r;
  logic                       overflow_nxt;

  logic         [RECORDS-1:0] record_taken;

  always_comb begin
    logic [3:0] used_base;
    logic [4:0] groups_sum;

    records_nxt  = records_r;
    used_base    = sel_first_q ? '0 : used_r;
    overflow_nxt = sel_first_q ? 1'b0 : overflow_r;

    // Slots of one cycle are distinct, so each record is an AND-OR of the
    // groups rather than a priority chain.
    for (int r = 0; r < RECORDS; r++) begin
      logic         taken;
      root_record_t incoming;
      root_record_t candidate;
      taken    = 1'b0;
      incoming = '0;
      for (int g = 0; g < GROUPS; g++) begin
        candidate.cycle = sel_cycle_q;
        candidate.group = GROUP_IW'(g);
        candidate.mask  = hit_q[GROUP_W*g+:GROUP_W];
        candidate.found = group_found[g];
        if (group_hit_q[g] && 5'(used_base) + 5'(group_below_q[g]) == 5'(r)) begin
          taken    = 1'b1;
          incoming = incoming | candidate;
        end
      end
      record_taken[r] = taken;
      records_nxt[r]  = incoming;
    end
    for (int g = 0; g < GROUPS; g++) begin
      if (group_hit_q[g] && 5'(used_base) + 5'(group_below_q[g]) >= 5'(RECORDS)) begin
        overflow_nxt = 1'b1;
      end
    end

    groups_sum = 5'(used_base) + group_total_q;
    used_nxt   = (groups_sum > 5'(RECORDS)) ? 4'(RECORDS) : groups_sum[3:0];
  end

  // A record is clocked when a group takes it, and every record is clocked
  // in the first update of a round. Records that no group takes then read
  // zero, so the hit sums below need no compare with used_r.
  for (genvar r = 0; r < RECORDS; r++) begin : g_record
    logic         record_clk;
    root_record_t record_r;

    zf_clock_gate u_gate (
      .i_clk(i_clk),
      .i_en (sel_valid_q && (record_taken[r] || sel_first_q)),
      .o_clk(record_clk)
    );

    always_ff @(posedge record_clk) begin
      record_r <= records_nxt[r];
    end

    assign records_r[r] = record_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r     <= '0;
      overflow_r <= 1'b0;
    end else if (sel_valid_q) begin
      used_r     <= used_nxt;
      overflow_r <= overflow_nxt;
    end
  end

  // Hits below each record
  logic [RECORDS-1:0][4:0] record_base;
  logic [        4:0]      record_total;

  always_comb begin
    record_total = '0;
    for (int r = 0; r < RECORDS; r++) record_total = record_total + 5'(records_r[r].found);
    for (int r = 0; r < RECORDS; r++) begin
      record_base[r] = '0;
      for (int b = 0; b < r; b++) record_base[r] = record_base[r] + 5'(records_r[b].found);
    end
  end

  // ==========================================================================
  // Result of the finished job
  // ==========================================================================

  // The next job is loaded before the last hits are recorded, so the job
  // fields are copied at the first record update.
  out_cw_t                   rec_job_cw_r;
  logic          [LEN_W-1:0] rec_job_len_r;
  logic                      rec_job_valid_r;
  chien_result_t             result_r;

  logic                      first_clk;
  logic                      capture_clk;

  zf_clock_gate u_first_gate (
    .i_clk(i_clk),
    .i_en (sel_first_q),
    .o_clk(first_clk)
  );

  zf_clock_gate u_capture_gate (
    .i_clk(i_clk),
    .i_en (i_capture),
    .o_clk(capture_clk)
  );

  always_ff @(posedge first_clk) begin
    rec_job_valid_r <= job_valid_r;
    rec_job_cw_r    <= job_cw_r;
    rec_job_len_r   <= job_len_r;
  end

  always_ff @(posedge capture_clk) begin
    result_r.valid    <= rec_job_valid_r;
    result_r.cw       <= rec_job_cw_r;
    result_r.len      <= rec_job_len_r;
    result_r.used     <= used_r;
    result_r.overflow <= overflow_r;
    result_r.records  <= records_r;
    result_r.base     <= record_base;
    result_r.total    <= record_total;
  end

  assign o_result = result_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_load_has_nonzero_lambda0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load && i_job_valid |-> i_job.lambda[0] != '0);

  a_capture_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_capture |-> !sel_valid_q || sel_first_q);

  a_hits_only_in_search :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
    i_rst_n
  ) && hit_q != '0 |-> sel_valid_q);

  for (genvar r = 0; r < RECORDS; r++) begin : g_record_check
    a_unused_record_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_capture && 4'(r) >= used_r |-> records_r[r] == '0);
  end
`endif

endmodule
