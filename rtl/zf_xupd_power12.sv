// ============================================================================
// zf_xupd_power12.sv
// Outer syndrome increment of one position
// ============================================================================

module zf_xupd_power12
  import zf_pkg::*;
  import zf_gf_pow_pkg::*;
(
  input  logic     i_clk,
  input  gf12_t    i_beta,
  output out_syn_t o_inc
);

  // Squaring is linear, so it is written as a sum of constant columns
  // rather than as a multiplier with equal inputs.
  function automatic gf12_t square(gf12_t value);
    gf12_t result;
    result = '0;
    for (int i = 0; i < OUT_M; i++) begin
      if (value[i]) result ^= gf12_alpha(2 * i);
    end
    return result;
  endfunction

  // ==========================================================================
  // beta, beta^3 and their squares
  // ==========================================================================

  // beta = a^d arrives with the pick of the next head copy, formed from the
  // degree by the front end. Its cube is one product behind the pick, and
  // the squares are only XOR levels. All of them are registered, so every
  // odd power below is one product of two registers. Synthesis merges a
  // product of a register with its own square into a quadratic form of high
  // fan-out, which is slower.
  gf12_t beta_r;
  gf12_t beta3_r;
  gf12_t beta4_r;
  gf12_t beta8_r;
  gf12_t beta12_r;
  gf12_t beta3;

  assign beta3 = gf12_mul(i_beta, square(i_beta));

  always_ff @(posedge i_clk) begin
    beta_r   <= i_beta;
    beta3_r  <= beta3;
    beta4_r  <= square(square(i_beta));
    beta8_r  <= square(square(square(i_beta)));
    beta12_r <= square(square(beta3));
  end

  // ==========================================================================
  // Odd powers up to beta^15
  // ==========================================================================

  always_comb begin
    o_inc[0] = beta_r;
    o_inc[1] = beta3_r;
    o_inc[2] = gf12_mul(beta_r, beta4_r);
    o_inc[3] = gf12_mul(beta3_r, beta4_r);
    o_inc[4] = gf12_mul(beta_r, beta8_r);
    o_inc[5] = gf12_mul(beta3_r, beta8_r);
    o_inc[6] = gf12_mul(beta_r, beta12_r);
    o_inc[7] = gf12_mul(beta3_r, beta12_r);
  end

endmodule
