// ============================================================================
// zf_outer_kes_step.sv
// One binary inversionless Berlekamp-Massey iteration
// ============================================================================

module zf_outer_kes_step
  import zf_pkg::*;
  import zf_outer_pkg::*;
#(
  parameter int ITER      = 1,
  // Also form the discrepancy of the next iteration
  parameter bit LOOKAHEAD = 1'b0,
  // Take the discrepancy from the previous iteration, in one stage
  parameter bit DELTA_IN  = 1'b0
) (
  input  logic                 i_clk,
  // Early iterations leave the high coefficients unused, and an iteration
  // with its discrepancy given reads no syndromes
  /* verilator lint_off UNUSEDSIGNAL */
  input  locator_t             i_lambda,
  input  gf12_t    [OUT_T-1:0] i_b,
  input  out_syn_t             i_syn,
  input  gf12_t                i_delta,
  /* verilator lint_on UNUSEDSIGNAL */
  input  gf12_t                i_gamma,
  input  logic     [LEN_W-1:0] i_len,
  output locator_t             o_lambda,
  output gf12_t    [OUT_T-1:0] o_b,
  output gf12_t                o_gamma,
  output logic     [LEN_W-1:0] o_len,
  output out_syn_t             o_syn,
  output gf12_t                o_delta
);

  // ==========================================================================
  // Live coefficient ranges
  // ==========================================================================

  // Before iteration r the locator has degree at most 2r-1 and the shifted
  // polynomial at most 2r. Coefficients past those bounds are known zero, so
  // they get neither a multiplier nor a register.
  localparam int LAM_TOP = (2 * ITER - 1 < OUT_T) ? 2 * ITER - 1 : OUT_T;
  localparam int B_TOP = (2 * ITER < OUT_T - 1) ? 2 * ITER : OUT_T - 1;
  localparam int LAM_OUT_TOP = (2 * ITER + 1 < OUT_T) ? 2 * ITER + 1 : OUT_T;
  localparam int B_OUT_TOP = (2 * ITER + 2 < OUT_T - 1) ? 2 * ITER + 2 : OUT_T - 1;
  localparam int SYN_INDEX = 2 * ITER + 1;
  localparam int NEXT_INDEX = SYN_INDEX + 2;
  localparam logic [LEN_W-1:0] LEN_BASE = LEN_W'(SYN_INDEX);
  localparam logic [LEN_W-1:0] LEN_LIMIT = LEN_W'(ITER);

  // ==========================================================================
  // Discrepancy
  // ==========================================================================

  gf12_t                delta_r;
  locator_t             lambda_r;
  gf12_t    [OUT_T-1:0] b_r;
  gf12_t                gamma_r;
  logic     [LEN_W-1:0] len_r;
  out_syn_t             syn_r;

  if (DELTA_IN) begin : g_given
    assign delta_r  = i_delta;
    assign lambda_r = i_lambda;
    assign b_r      = i_b;
    assign gamma_r  = i_gamma;
    assign len_r    = i_len;
    assign syn_r    = i_syn;
  end else begin : g_stage
    gf12_t delta_nxt;

    always_comb begin
      delta_nxt = '0;
      for (int i = 0; i <= LAM_TOP; i++) begin
        delta_nxt ^= gf12_mul_karatsuba(i_lambda[i], syndrome_at(i_syn, SYN_INDEX - i));
      end
    end

    for (genvar i = 0; i <= OUT_T; i++) begin : g_lambda_d
      if (i <= LAM_TOP) begin : g_live
        always_ff @(posedge i_clk) lambda_r[i] <= i_lambda[i];
      end else begin : g_zero
        assign lambda_r[i] = '0;
      end
    end

    for (genvar i = 0; i < OUT_T; i++) begin : g_b_d
      if (i <= B_TOP) begin : g_live
        always_ff @(posedge i_clk) b_r[i] <= i_b[i];
      end else begin : g_zero
        assign b_r[i] = '0;
      end
    end

    always_ff @(posedge i_clk) begin
      delta_r <= delta_nxt;
      gamma_r <= i_gamma;
      len_r   <= i_len;
      syn_r   <= i_syn;
    end
  end

  // ==========================================================================
  // Discrepancy of the next iteration
  // ==========================================================================

  // The next locator is gamma lambda + delta x B, so its discrepancy is
  // gamma A + delta C, with A and C the sums of lambda and x B against the
  // next syndromes. A and C are formed beside this discrepancy and combined
  // beside the update, and the next iteration then needs only its update.
  gf12_t delta_next_q;

  if (LOOKAHEAD) begin : g_lookahead
    gf12_t sum_lambda_nxt;
    gf12_t sum_b_nxt;
    gf12_t sum_lambda_r;
    gf12_t sum_b_r;

    always_comb begin
      sum_lambda_nxt = '0;
      sum_b_nxt      = '0;
      for (int i = 0; i <= LAM_OUT_TOP; i++) begin
        if (i <= LAM_TOP) begin
          sum_lambda_nxt ^= gf12_mul_karatsuba(i_lambda[i], syndrome_at(i_syn, NEXT_INDEX - i));
        end
        if (i >= 1 && i - 1 <= B_TOP) begin
          sum_b_nxt ^= gf12_mul_karatsuba(i_b[i-1], syndrome_at(i_syn, NEXT_INDEX - i));
        end
      end
    end

    always_ff @(posedge i_clk) begin
      sum_lambda_r <= sum_lambda_nxt;
      sum_b_r <= sum_b_nxt;
      delta_next_q <= gf12_mul_karatsuba(
        gamma_r, sum_lambda_r
      ) ^ gf12_mul_karatsuba(
        delta_r, sum_b_r
      );
    end
  end else begin : g_no_lookahead
    assign delta_next_q = '0;
  end

  // ==========================================================================
  // Locator and shift register update
  // ==========================================================================

  logic                 swap;
  locator_t             lambda_nxt;
  /* verilator lint_off UNUSEDSIGNAL */
  gf12_t    [OUT_T-1:0] b_nxt;
  /* verilator lint_on UNUSEDSIGNAL */
  locator_t             lambda_q;
  gf12_t    [OUT_T-1:0] b_q;
  gf12_t                gamma_q;
  logic     [LEN_W-1:0] len_q;
  out_syn_t             syn_q;

  assign swap = (delta_r != '0) && (len_r <= LEN_LIMIT);

  always_comb begin
    lambda_nxt = '0;
    for (int i = 0; i <= LAM_OUT_TOP; i++) begin
      if (i <= LAM_TOP) lambda_nxt[i] ^= gf12_mul_karatsuba(gamma_r, lambda_r[i]);
      if (i >= 1 && i - 1 <= B_TOP) lambda_nxt[i] ^= gf12_mul_karatsuba(delta_r, b_r[i-1]);
    end
  end

  always_comb begin
    b_nxt = '0;
    for (int i = 0; i <= B_OUT_TOP; i++) begin
      if (swap) begin
        if (i >= 1) b_nxt[i] = lambda_r[i-1];
      end else begin
        if (i >= 2) b_nxt[i] = b_r[i-2];
      end
    end
  end

  for (genvar i = 0; i <= OUT_T; i++) begin : g_lambda_u
    if (i <= LAM_OUT_TOP) begin : g_live
      always_ff @(posedge i_clk) lambda_q[i] <= lambda_nxt[i];
    end else begin : g_zero
      assign lambda_q[i] = '0;
    end
  end

  for (genvar i = 0; i < OUT_T; i++) begin : g_b_u
    if (i <= B_OUT_TOP && ITER < OUT_T - 1) begin : g_live
      always_ff @(posedge i_clk) b_q[i] <= b_nxt[i];
    end else begin : g_zero
      assign b_q[i] = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    gamma_q <= swap ? delta_r : gamma_r;
    len_q   <= swap ? LEN_BASE - len_r : len_r;
    syn_q   <= syn_r;
  end

  assign o_lambda = lambda_q;
  assign o_b      = b_q;
  assign o_gamma  = gamma_q;
  assign o_len    = len_q;
  assign o_syn    = syn_q;
  assign o_delta  = delta_next_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  if (ITER < 1 || ITER >= OUT_T) begin : g_iter_check
    $error("zf_outer_kes_step: ITER %0d outside 1..%0d", ITER, OUT_T - 1);
  end

  if (LOOKAHEAD && (DELTA_IN || ITER >= OUT_T - 1)) begin : g_mode_check
    $error("zf_outer_kes_step: look-ahead in iteration %0d", ITER);
  end
`endif

endmodule
