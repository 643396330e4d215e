// ============================================================================
// zf_gf12_log.sv
// Discrete logarithm in GF(2^12), four stages
// ============================================================================

module zf_gf12_log
  import zf_pkg::*;
  import zf_outer_pkg::*;
  import zf_gf_pow_pkg::*;
  import zf_outer_tables_pkg::*;
(
  input  logic  i_clk,
  input  gf12_t i_value,
  output gf12_t o_log
);

  // The logarithm is taken modulo 63 from x^65, which lies in GF(64), and
  // modulo 65 from x^63, a 65th root of unity. Each part is a small table,
  // and the two are joined by the Chinese remainder theorem.

  // ==========================================================================
  // Powers
  // ==========================================================================

  gf12_t cube_r;
  gf12_t power65_r;

  always_ff @(posedge i_clk) begin
    cube_r    <= gf12_mul_karatsuba(gf12_square(i_value), i_value);
    power65_r <= gf12_mul_karatsuba(gf12_frobenius(gf12_frobenius(i_value, 3), 3), i_value);
  end

  gf12_t cube_q;
  gf12_t power15_q;
  gf12_t power65_q;

  always_ff @(posedge i_clk) begin
    cube_q    <= cube_r;
    power15_q <= gf12_mul_karatsuba(gf12_frobenius(cube_r, 2), cube_r);
    power65_q <= power65_r;
  end

  gf12_t power63_s;
  gf12_t power65_s;

  always_ff @(posedge i_clk) begin
    power63_s <= gf12_mul_karatsuba(gf12_frobenius(power15_q, 2), cube_q);
    power65_s <= power65_q;
  end

  // ==========================================================================
  // Tables and join
  // ==========================================================================

  logic [GF12_LOG63_KEY-1:0] key63;
  logic [GF12_LOG65_KEY-1:0] key65;
  logic [              12:0] sum;

  always_comb begin
    for (int n = 0; n < GF12_LOG63_KEY; n++) key63[n] = power65_s[GF12_LOG63_BITS[n]];
    for (int n = 0; n < GF12_LOG65_KEY; n++) key65[n] = power63_s[GF12_LOG65_BITS[n]];
    sum = {1'b0, GF12_LOG63[key63]} + {1'b0, GF12_LOG65[key65]};
    if (sum >= 13'(GF12_N)) sum = sum - 13'(GF12_N);
  end

  always_ff @(posedge i_clk) begin
    o_log <= sum[11:0];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  if (GF12_LOG63_KEY != 6 || GF12_LOG65_KEY != 9) begin : g_key_check
    $error("zf_gf12_log: table keys of %0d and %0d bits", GF12_LOG63_KEY, GF12_LOG65_KEY);
  end
`endif

endmodule
