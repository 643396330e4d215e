// ============================================================================
// zf_outer_kes.sv
// Outer key-equation solver, KES_RATE codewords per cycle
// ============================================================================

module zf_outer_kes
  import zf_pkg::*;
  import zf_outer_pkg::*;
(
  input  logic                               i_clk,
  input  logic                               i_rst_n,
  input  logic                               i_valid,
  input  logic     [KES_RATE-1:0]            i_cw_valid,
  input  lane_t                              i_lane,
  input  logic     [  READ_W-1:0]            i_index,
  input  out_syn_t [KES_RATE-1:0]            i_syn,
  input  logic                               i_first,
  input  logic                               i_last,
  input  logic                               i_kill_valid,
  input  lane_t                              i_kill_lane,
  output logic                               o_valid,
  output logic     [KES_RATE-1:0]            o_cw_valid,
  output lane_t                              o_lane,
  output logic     [  READ_W-1:0]            o_index,
  output logic                               o_first,
  output logic                               o_last,
  output locator_t [KES_RATE-1:0]            o_lambda,
  output logic     [KES_RATE-1:0][LEN_W-1:0] o_len
);

  localparam int STEPS = OUT_T - 1;  // iterations 1..7
  localparam int LATENCY = 2 * STEPS - 1;  // 13, the last iteration in one stage

  // ==========================================================================
  // Control pipeline
  // ==========================================================================

  typedef struct packed {
    logic                valid;
    logic [KES_RATE-1:0] cw_valid;
    lane_t               lane;
    logic [READ_W-1:0]   index;
    logic                first;
    logic                last;
  } kes_meta_t;

  kes_meta_t               meta_in;
  kes_meta_t [LATENCY-1:0] meta_r;

  assign meta_in = '{
      valid: i_valid,
      cw_valid: i_valid ? i_cw_valid : '0,
      lane: i_lane,
      index: i_index,
      first: i_valid & i_first,
      last: i_valid & i_last
    };

  // A relock cut of a lane removes its reads still in flight
  function automatic kes_meta_t kill(kes_meta_t meta);
    kes_meta_t result;
    result = meta;
    if (i_kill_valid && meta.lane == i_kill_lane) begin
      result.valid    = 1'b0;
      result.cw_valid = '0;
      result.first    = 1'b0;
      result.last     = 1'b0;
    end
    return result;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_r <= '0;
    end else begin
      meta_r[0] <= kill(meta_in);
      for (int s = 1; s < LATENCY; s++) meta_r[s] <= kill(meta_r[s-1]);
    end
  end

  // ==========================================================================
  // Codeword paths
  // ==========================================================================

  for (genvar c = 0; c < KES_RATE; c++) begin : g_path

    locator_t             lambda_s   [STEPS+1];
    gf12_t    [OUT_T-1:0] b_s        [STEPS+1];
    gf12_t                gamma_s    [STEPS+1];
    logic     [LEN_W-1:0] len_s      [STEPS+1];
    out_syn_t             syn_s      [STEPS+1];
    gf12_t                delta_s    [STEPS+1];

    // Iteration 0 needs no multiplier, the locator becomes 1 + S1 x. It is
    // left unregistered and feeds the discrepancy of iteration 1 straight
    // from the port, which saves a cycle of solver latency. That stage then
    // holds a single product, S1 S1^2, behind the input delay.
    logic                 s1_nonzero;
    assign s1_nonzero = (i_syn[c][0] != '0);

    always_comb begin
      lambda_s[0]    = '0;
      lambda_s[0][0] = gf12_t'(1);
      lambda_s[0][1] = i_syn[c][0];
      b_s[0]         = '0;
      b_s[0][1]      = s1_nonzero ? gf12_t'(1) : '0;
      b_s[0][2]      = s1_nonzero ? '0 : gf12_t'(1);
      gamma_s[0]     = s1_nonzero ? i_syn[c][0] : gf12_t'(1);
      len_s[0]       = s1_nonzero ? LEN_W'(1) : '0;
      syn_s[0]       = i_syn[c];
      delta_s[0]     = '0;
    end

    for (genvar r = 1; r <= STEPS; r++) begin : g_step
      zf_outer_kes_step #(
        .ITER     (r),
        .LOOKAHEAD(r == STEPS - 1),
        .DELTA_IN (r == STEPS)
      ) u_step (
        .i_clk   (i_clk),
        .i_lambda(lambda_s[r-1]),
        .i_b     (b_s[r-1]),
        .i_syn   (syn_s[r-1]),
        .i_delta (delta_s[r-1]),
        .i_gamma (gamma_s[r-1]),
        .i_len   (len_s[r-1]),
        .o_lambda(lambda_s[r]),
        .o_b     (b_s[r]),
        .o_gamma (gamma_s[r]),
        .o_len   (len_s[r]),
        .o_syn   (syn_s[r]),
        .o_delta (delta_s[r])
      );
    end

    assign o_lambda[c] = lambda_s[STEPS];
    assign o_len[c]    = len_s[STEPS];

  end

  assign o_valid    = meta_r[LATENCY-1].valid;
  assign o_cw_valid = meta_r[LATENCY-1].cw_valid;
  assign o_lane     = meta_r[LATENCY-1].lane;
  assign o_index    = meta_r[LATENCY-1].index;
  assign o_first    = meta_r[LATENCY-1].first;
  assign o_last     = meta_r[LATENCY-1].last;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Reads of one half arrive in increasing order
  logic [READ_W-1:0] last_index_r;
  logic              in_half_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_index_r <= '0;
      in_half_r    <= 1'b0;
    end else if (i_valid) begin
      last_index_r <= i_index;
      in_half_r    <= !i_last;
    end
  end

  a_read_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !i_first && in_half_r |-> i_index > last_index_r);

  a_first_starts_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !in_half_r |-> i_first);

  // The scale factor of the locator is a product of nonzero discrepancies
  for (genvar c = 0; c < KES_RATE; c++) begin : g_check
    a_lambda0_nonzero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_cw_valid[c] |-> o_lambda[c][0] != '0);
  end
`endif

endmodule
