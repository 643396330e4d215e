// ============================================================================
// zf_xupd_power10.sv
// Inner syndrome increment of one position
// ============================================================================

module zf_xupd_power10
  import zf_pkg::*;
  import zf_gf_pow_pkg::*;
(
  input  logic    i_clk,
  input  gf10_t   i_gamma,
  output in_syn_t o_inc
);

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

  // ==========================================================================
  // gamma, gamma^3 and gamma^4
  // ==========================================================================

  // gamma = a^D arrives with the pick of the next head copy, formed from the
  // degree by the front end. Its cube and its fourth power are registered
  // beside it, so each odd power below is one product of two registers.
  gf10_t gamma_r;
  gf10_t gamma3_r;
  gf10_t gamma4_r;

  always_ff @(posedge i_clk) begin
    gamma_r  <= i_gamma;
    gamma3_r <= gf10_mul(i_gamma, square(i_gamma));
    gamma4_r <= square(square(i_gamma));
  end

  // ==========================================================================
  // gamma^5 and gamma^7
  // ==========================================================================

  always_comb begin
    o_inc[0] = gamma_r;
    o_inc[1] = gamma3_r;
    o_inc[2] = gf10_mul(gamma_r, gamma4_r);
    o_inc[3] = gf10_mul(gamma3_r, gamma4_r);
  end

endmodule
