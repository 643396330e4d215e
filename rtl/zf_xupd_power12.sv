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
  // Stage 1: beta = a^d, beta^3 and their linear powers
  // ==========================================================================

  // beta and beta^3 come from split tables on the high and low digits of
  // the degree, so no product of this stage waits for another. The squares
  // are taken here as well, which leaves a single product level ahead of the
  // merge.
  gf12_t beta;
  gf12_t beta3;
  gf12_t beta_r;
  gf12_t beta3_r;
  gf12_t beta4_r;
  gf12_t beta8_r;
  gf12_t beta12_r;

  assign beta  = gf12_mul(POW_HI[i_degree[OUT_M-1:LO_BITS]], POW_LO[i_degree[LO_BITS-1:0]]);
  assign beta3 = gf12_mul(POW3_HI[i_degree[OUT_M-1:LO_BITS]], POW3_LO[i_degree[LO_BITS-1:0]]);

  always_ff @(posedge i_clk) begin
    beta_r   <= beta;
    beta3_r  <= beta3;
    beta4_r  <= square(square(beta));
    beta8_r  <= square(square(square(beta)));
    beta12_r <= square(square(beta3));
  end

  // ==========================================================================
  // Stage 2: odd powers up to beta^15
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
