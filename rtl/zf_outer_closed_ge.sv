// ============================================================================
// zf_outer_closed_ge.sv
// Gaussian elimination stage of the closed-form solver
// ============================================================================

module zf_outer_closed_ge
  import zf_pkg::*;
  import zf_outer_pkg::*;
#(
  parameter int FIRST_BIT = 0,
  parameter int BITS      = 2
) (
  input  logic                 i_clk,
  input  ge_rows_t             i_rows,
  input  logic     [OUT_M-1:0] i_pivoted,
  output ge_rows_t             o_rows,
  output logic     [OUT_M-1:0] o_pivoted
);

  localparam int LOW = FIRST_BIT;
  localparam int HIGH = FIRST_BIT + 1;

  function automatic ge_row_t pick(logic [OUT_M-1:0] select, ge_rows_t rows);
    ge_row_t row;
    row = '0;
    for (int r = 0; r < OUT_M; r++) begin
      if (select[r]) row = row | rows[r];
    end
    return row;
  endfunction

  ge_select_t pivot_select;

  assign pivot_select = ge_select(i_rows, i_pivoted, LOW);

  // ==========================================================================
  // Two pivots
  // ==========================================================================

  // For each of the two image bits, the lowest basis row that has it and is
  // not yet a pivot clears it from every row, the affine row included. A
  // pivot row clears itself as well, because it is never read again. The
  // second pivot is chosen for both values that the first pivot can leave
  // in the second bit, in parallel with the first, and picked afterwards,
  // so that the two eliminations do not run one behind the other.
  logic     [OUT_M-1:0] candidate_low;
  logic     [OUT_M-1:0] select_low;
  logic     [OUT_M-1:0] select_clear;
  logic     [OUT_M-1:0] select_flip;
  logic     [OUT_M-1:0] select_high;
  ge_row_t              pivot_low;
  ge_row_t              raw_clear;
  ge_row_t              raw_flip;
  ge_row_t              high_clear;
  ge_row_t              high_flip;
  ge_row_t              pivot_high;
  logic                 flip;
  ge_rows_t             rows_nxt;

  always_comb begin
    for (int r = 0; r < OUT_M; r++) begin
      candidate_low[r] = !i_pivoted[r] && i_rows[r].image[LOW];
    end
    select_low   = pivot_select.low;
    select_clear = pivot_select.clear;
    select_flip  = pivot_select.flip;
    pivot_low    = pick(select_low, i_rows);
    raw_clear    = pick(select_clear, i_rows);
    raw_flip     = pick(select_flip, i_rows);

    // The first pivot flips the second bit of every row that holds the
    // first bit exactly when it holds the second bit itself. Both second
    // pivots are cleared of the first bit before the flip is known, so the
    // flip only picks one of them.
    flip         = pivot_low.image[HIGH];
    high_clear   = raw_clear ^ ((|(select_clear & candidate_low)) ? pivot_low : '0);
    high_flip    = raw_flip ^ ((|(select_flip & candidate_low)) ? pivot_low : '0);
    select_high  = flip ? select_flip : select_clear;
    pivot_high   = flip ? high_flip : high_clear;

    for (int r = 0; r < GE_ROWS; r++) begin
      logic has_low;
      logic has_high;
      has_low     = i_rows[r].image[LOW];
      has_high    = i_rows[r].image[HIGH] ^ (has_low && flip);
      rows_nxt[r] = i_rows[r] ^ (has_low ? pivot_low : '0) ^ (has_high ? pivot_high : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    o_rows    <= rows_nxt;
    o_pivoted <= i_pivoted | select_low | select_high;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  if (BITS != 2 || FIRST_BIT < 0 || FIRST_BIT + BITS > OUT_M) begin : g_bits_check
    $error("zf_outer_closed_ge: two bits from %0d, got %0d", FIRST_BIT, BITS);
  end
`endif

endmodule
