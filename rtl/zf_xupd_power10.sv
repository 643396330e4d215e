// ============================================================================
// zf_xupd_power10.sv
// Inner syndrome increment of one position
// ============================================================================

module zf_xupd_power10
  import zf_pkg::*;
  import zf_gf_pow_pkg::*;
(
  input  logic    i_clk,
  input  in_deg_t i_degree,
  output in_syn_t o_inc
);

  localparam int LO_BITS = 5;

  // Squaring is linear, so it is written as a sum of constant columns
  // rather than as a multiplier with equal inputs.
  function automatic gf10_t square(gf10_t value);
    gf10_t result;
    result = '0;
    for (int i = 0; i < IN_M; i++) begin
      if (value[i]) result ^= gf10_alpha(2 * i);
    end
    return result;
  endfunction

  // a^(scale k) for one digit k of the degree, a table of constants
  function automatic gf10_t digit_power(logic [LO_BITS-1:0] digit, int scale);
    gf10_t result;
    result = '0;
    for (int k = 0; k < (1 << LO_BITS); k++) begin
      if (digit == LO_BITS'(k)) result = gf10_alpha(scale * k);
    end
    return result;
  endfunction

  // ==========================================================================
  // Stage 1: gamma = a^D, gamma^3 and gamma^4
  // ==========================================================================

  gf10_t gamma;
  gf10_t gamma_r;
  gf10_t gamma3_r;
  gf10_t gamma4_r;

  assign gamma = gf10_mul(
    digit_power(LO_BITS'(i_degree[IN_M-1:LO_BITS]), 1 << LO_BITS),
    digit_power(i_degree[LO_BITS-1:0], 1)
  );

  always_ff @(posedge i_clk) begin
    gamma_r <= gamma;
    gamma3_r <= gf10_mul(
      digit_power(LO_BITS'(i_degree[IN_M-1:LO_BITS]), 3 << LO_BITS),
      digit_power(i_degree[LO_BITS-1:0], 3)
    );
    gamma4_r <= square(square(gamma));
  end

  // ==========================================================================
  // Stage 2: gamma^5 and gamma^7
  // ==========================================================================

  always_comb begin
    o_inc[0] = gamma_r;
    o_inc[1] = gamma3_r;
    o_inc[2] = gf10_mul(gamma_r, gamma4_r);
    o_inc[3] = gf10_mul(gamma3_r, gamma4_r);
  end

endmodule
