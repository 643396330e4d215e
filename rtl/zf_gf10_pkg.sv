// ============================================================================
// zf_gf10_pkg.sv
// GF(2^10) linear maps, logarithm and log arithmetic
// ============================================================================

package zf_gf10_pkg;

  import zf_pkg::*;
  import zf_gf10_tab_pkg::*;

  localparam int GF5_M = 5;

  typedef logic [IN_M-1:0] gf10_log_t;  // 0..1022
  typedef logic [GF5_M-1:0] gf5_t;

  // ==========================================================================
  // Linear maps
  // ==========================================================================

  function automatic gf10_t gf10_linear(gf10_t a, logic [IN_M-1:0] columns[IN_M]);
    gf10_t result;
    result = '0;
    for (int i = 0; i < IN_M; i++) begin
      if (a[i]) result ^= columns[i];
    end
    return result;
  endfunction

  function automatic gf10_t gf10_square(gf10_t a);
    return gf10_linear(a, GF10_SQR);
  endfunction

  function automatic gf10_t gf10_pow4(gf10_t a);
    return gf10_square(gf10_square(a));
  endfunction

  function automatic gf10_t gf10_root(gf10_t a);
    return gf10_linear(a, GF10_SQRT);
  endfunction

  // ==========================================================================
  // Product
  // ==========================================================================

  // One Karatsuba split into halves of five bits, then the reduction by
  // x^10 + x^3 + 1. It needs about a tenth fewer cells than the schoolbook
  // product.

  function automatic logic [2*GF5_M-2:0] clmul5(logic [GF5_M-1:0] a, logic [GF5_M-1:0] b);
    logic [2*GF5_M-2:0] product;
    product = '0;
    for (int i = 0; i < GF5_M; i++) begin
      if (b[i]) product ^= (2 * GF5_M - 1)'(a) << i;
    end
    return product;
  endfunction

  function automatic gf10_t gf10_product(gf10_t a, gf10_t b);
    logic [2*GF5_M-2:0] low;
    logic [2*GF5_M-2:0] high;
    logic [2*GF5_M-2:0] middle;
    logic [ 2*IN_M-2:0] product;
    low = clmul5(a[GF5_M-1:0], b[GF5_M-1:0]);
    high = clmul5(a[IN_M-1:GF5_M], b[IN_M-1:GF5_M]);
    middle = clmul5(a[GF5_M-1:0] ^ a[IN_M-1:GF5_M], b[GF5_M-1:0] ^ b[IN_M-1:GF5_M]) ^ low ^ high;
    product = (2 * IN_M - 1)'(low) ^ ((2 * IN_M - 1)'(middle) << GF5_M)
            ^ ((2 * IN_M - 1)'(high) << IN_M);
    for (int i = 2 * IN_M - 2; i >= IN_M; i--) begin
      if (product[i]) product ^= (2 * IN_M - 1)'(IN_PRIM) << (i - IN_M);
    end
    return product[IN_M-1:0];
  endfunction

  // ==========================================================================
  // Subfield GF(2^5)
  // ==========================================================================

  function automatic gf5_t gf5_mul(gf5_t a, gf5_t b);
    logic [2*GF5_M-2:0] product;
    product = '0;
    for (int i = 0; i < GF5_M; i++) begin
      if (b[i]) product ^= ({{(GF5_M - 1) {1'b0}}, a} << i);
    end
    for (int i = 2 * GF5_M - 2; i >= GF5_M; i--) begin
      if (product[i]) product ^= ({{(GF5_M - 2) {1'b0}}, GF5_POLY} << (i - GF5_M));
    end
    return product[GF5_M-1:0];
  endfunction

  // ==========================================================================
  // Arithmetic modulo 1023
  // ==========================================================================

  // A logarithm is kept as two parts, each 0..1022, whose sum modulo 1023 is
  // its value. Sums and differences of logarithms are then taken in one
  // carry-save tree and a single carry-propagate add.
  typedef struct packed {
    gf10_log_t coarse;
    gf10_log_t fine;
  } gf10_log_parts_t;

  typedef struct packed {
    gf10_log_t sum;
    gf10_log_t carry;
  } gf10_log_csa_t;

  // One carry-save level. The carry out of bit 9 re-enters at bit 0, because
  // 2^10 is 1 modulo 1023. A negated operand is its complement.
  function automatic gf10_log_csa_t log_csa(gf10_log_t a, gf10_log_t b, gf10_log_t c);
    gf10_log_t carry;
    carry = (a & b) | (a & c) | (b & c);
    return '{sum: a ^ b ^ c, carry: {carry[IN_M-2:0], carry[IN_M-1]}};
  endfunction

  // Two vectors of all ones add to 2046, which wraps to 1023. That value
  // stands for 0, so it is replaced to keep the result in 0..1022. The case
  // is told from the operands, beside the add, to keep the compare off the
  // path of the sum.
  function automatic gf10_log_t log_resolve(gf10_log_csa_t pair);
    gf10_log_t          sum;
    logic      [IN_M:0] wrapped;
    gf10_log_t          result;
    sum     = pair.sum + pair.carry;
    wrapped = {1'b0, pair.sum} + {1'b0, pair.carry} + 11'd1;
    result  = wrapped[IN_M] ? wrapped[IN_M-1:0] : sum;
    return (&pair.sum && &pair.carry) ? '0 : result;
  endfunction

  // ==========================================================================
  // Logarithm
  // ==========================================================================

  // Written as x = xl + xh * a over the subfield with generator g = a^33, so
  // log(x) = 33 log_g(xh) + log(xl / xh + a), or 33 log_g(xl) when xh = 0.
  // The two terms are returned apart. The result for x = 0 is not defined.
  // The change of basis is linear, so callers may take it a stage early.
  function automatic gf10_t gf10_to_subfield(gf10_t x);
    gf10_t coordinates;
    for (int k = 0; k < IN_M; k++) begin
      coordinates[k] = ^(x & GF10_TO_SUB[k]);
    end
    return coordinates;
  endfunction

  function automatic gf10_log_parts_t gf10_log_subfield(gf10_t coordinates);
    gf5_t low;
    gf5_t high;
    gf5_t base;
    gf5_t ratio;
    gf5_t exponent;
    low      = coordinates[GF5_M-1:0];
    high     = coordinates[IN_M-1:GF5_M];
    base     = (high != '0) ? high : low;
    ratio    = gf5_mul(low, GF5_INV[high]);
    exponent = GF5_LOG[base];
    return '{coarse: {exponent, exponent}, fine: (high != '0) ? GF10_LOG_SHIFT[ratio] : '0};
  endfunction

  function automatic gf10_log_parts_t gf10_log_parts(gf10_t x);
    return gf10_log_subfield(gf10_to_subfield(x));
  endfunction

endpackage
