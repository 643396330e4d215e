// ============================================================================
// zf_xupd_power12.sv
// Outer syndrome increment of one position
// ============================================================================

module zf_xupd_power12
  import zf_pkg::*;
  import zf_gf_pow_pkg::*;
(
  input  logic     i_clk,
  input  out_deg_t i_degree,
  output out_syn_t o_inc
);

  localparam int LO_BITS = 6;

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

  // a^(scale k) for every value k of one digit of the degree
  typedef gf12_t digit_table_t[1<<LO_BITS];

  function automatic digit_table_t digit_table(int scale);
    digit_table_t values;
    for (int k = 0; k < (1 << LO_BITS); k++) values[k] = gf12_alpha(scale * k);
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
  gf12_t pow_hi_r;
  gf12_t pow_lo_r;
  gf12_t pow3_hi_r;
  gf12_t pow3_lo_r;

  always_ff @(posedge i_clk) begin
    pow_hi_r  <= POW_HI[i_degree[OUT_M-1:LO_BITS]];
    pow_lo_r  <= POW_LO[i_degree[LO_BITS-1:0]];
    pow3_hi_r <= POW3_HI[i_degree[OUT_M-1:LO_BITS]];
    pow3_lo_r <= POW3_LO[i_degree[LO_BITS-1:0]];
  end

  // ==========================================================================
  // beta = a^d, beta^3 and their linear powers
  // ==========================================================================

  // The squares are linear and add only XOR levels, which leaves a single
  // product level behind them.
  gf12_t beta;
  gf12_t beta3;
  gf12_t beta4;
  gf12_t beta8;
  gf12_t beta12;

  assign beta   = gf12_mul(pow_hi_r, pow_lo_r);
  assign beta3  = gf12_mul(pow3_hi_r, pow3_lo_r);
  assign beta4  = square(square(beta));
  assign beta8  = square(beta4);
  assign beta12 = square(square(beta3));

  // ==========================================================================
  // Odd powers up to beta^15
  // ==========================================================================

  always_comb begin
    o_inc[0] = beta;
    o_inc[1] = beta3;
    o_inc[2] = gf12_mul(beta, beta4);
    o_inc[3] = gf12_mul(beta3, beta4);
    o_inc[4] = gf12_mul(beta, beta8);
    o_inc[5] = gf12_mul(beta3, beta8);
    o_inc[6] = gf12_mul(beta, beta12);
    o_inc[7] = gf12_mul(beta3, beta12);
  end

endmodule
