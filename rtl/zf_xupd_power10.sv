// ============================================================================
// zf_xupd_power10.sv
// Inner syndrome increment of one position
// ============================================================================

module zf_xupd_power10
  import zf_pkg::*;
  import zf_xupd_tables_pkg::*;
(
  input  logic    i_clk,
  input  in_deg_t i_degree,
  output in_syn_t o_inc
);

  // Squaring is linear, so it is written as a sum of constant columns
  // rather than as a multiplier with equal inputs.
  function automatic gf10_t square(gf10_t value);
    gf10_t result;
    result = '0;
    for (int i = 0; i < IN_M; i++) begin
      if (value[i]) result ^= GF10_POW_LO[2*i];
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
    GF10_POW_HI[i_degree[IN_M-1:GF10_LO_BITS]], GF10_POW_LO[i_degree[GF10_LO_BITS-1:0]]
  );

  always_ff @(posedge i_clk) begin
    gamma_r <= gamma;
    gamma3_r <= gf10_mul(
      GF10_POW3_HI[i_degree[IN_M-1:GF10_LO_BITS]], GF10_POW3_LO[i_degree[GF10_LO_BITS-1:0]]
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
