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

  // a^(scale k) for every value k of one digit of the degree
  typedef gf10_t digit_table_t[1<<LO_BITS];

  function automatic digit_table_t digit_table(int scale);
    digit_table_t values;
    for (int k = 0; k < (1 << LO_BITS); k++) values[k] = gf10_alpha(scale * k);
    return values;
  endfunction

  localparam digit_table_t POW_LO = digit_table(1);
  localparam digit_table_t POW_HI = digit_table(1 << LO_BITS);
  localparam digit_table_t POW3_LO = digit_table(3);
  localparam digit_table_t POW3_HI = digit_table(3 << LO_BITS);

  // ==========================================================================
  // Tables
  // ==========================================================================

  // The degree comes from the pick of the next head copy. The table reads
  // finish that cycle and are registered, so the products start from flops.
  gf10_t pow_hi_r;
  gf10_t pow_lo_r;
  gf10_t pow3_hi_r;
  gf10_t pow3_lo_r;

  always_ff @(posedge i_clk) begin
    pow_hi_r  <= POW_HI[i_degree[IN_M-1:LO_BITS]];
    pow_lo_r  <= POW_LO[i_degree[LO_BITS-1:0]];
    pow3_hi_r <= POW3_HI[i_degree[IN_M-1:LO_BITS]];
    pow3_lo_r <= POW3_LO[i_degree[LO_BITS-1:0]];
  end

  // ==========================================================================
  // gamma = a^D, gamma^3 and gamma^4
  // ==========================================================================

  gf10_t gamma;
  gf10_t gamma3;
  gf10_t gamma4;

  assign gamma  = gf10_mul(pow_hi_r, pow_lo_r);
  assign gamma3 = gf10_mul(pow3_hi_r, pow3_lo_r);
  assign gamma4 = square(square(gamma));

  // ==========================================================================
  // gamma^5 and gamma^7
  // ==========================================================================

  always_comb begin
    o_inc[0] = gamma;
    o_inc[1] = gamma3;
    o_inc[2] = gf10_mul(gamma, gamma4);
    o_inc[3] = gf10_mul(gamma3, gamma4);
  end

endmodule
