// ============================================================================
// zf_xupd_alpha.sv
// Power a^d of one crossing degree
// ============================================================================

module zf_xupd_alpha
  import zf_pkg::*;
  import zf_gf_pow_pkg::*;
#(
  parameter  bit OUTER_BANK = 1'b1,
  localparam int FIELD_M    = OUTER_BANK ? OUT_M : IN_M
) (
  input  logic [FIELD_M-1:0] i_degree,
  output logic [FIELD_M-1:0] o_power
);

  // The degree is split into a high and a low digit, and a^d is the product
  // of one table entry for each.
  localparam int LO12_BITS = 6;
  localparam int LO10_BITS = 5;

  typedef gf12_t table12_t[1<<LO12_BITS];
  typedef gf10_t table10_t[1<<LO10_BITS];

  // a^(scale k) for every value k of one digit
  function automatic table12_t table12(int scale);
    table12_t values;
    for (int k = 0; k < (1 << LO12_BITS); k++) values[k] = gf12_alpha(scale * k);
    return values;
  endfunction

  function automatic table10_t table10(int scale);
    table10_t values;
    for (int k = 0; k < (1 << LO10_BITS); k++) values[k] = gf10_alpha(scale * k);
    return values;
  endfunction

  localparam table12_t POW12_LO = table12(1);
  localparam table12_t POW12_HI = table12(1 << LO12_BITS);
  localparam table10_t POW10_LO = table10(1);
  localparam table10_t POW10_HI = table10(1 << LO10_BITS);

  if (OUTER_BANK) begin : g_gf12
    assign o_power = gf12_mul(
      POW12_HI[i_degree[FIELD_M-1:LO12_BITS]], POW12_LO[i_degree[LO12_BITS-1:0]]
    );
  end else begin : g_gf10
    assign o_power = gf10_mul(
      POW10_HI[i_degree[FIELD_M-1:LO10_BITS]], POW10_LO[i_degree[LO10_BITS-1:0]]
    );
  end

endmodule
