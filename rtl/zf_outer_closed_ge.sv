// ============================================================================
// zf_outer_closed_ge.sv
// Gaussian elimination stage of the closed-form solver
// ============================================================================

module zf_outer_closed_ge
  import zf_pkg::*;
  import zf_outer_pkg::*;
#(
  parameter int FIRST_BIT = 0,
  parameter int BITS      = 3
) (
  input  logic                 i_clk,
  input  ge_rows_t             i_rows,
  input  logic     [OUT_M-1:0] i_pivoted,
  output ge_rows_t             o_rows,
  output logic     [OUT_M-1:0] o_pivoted
);

  ge_rows_t             rows_nxt;
  logic     [OUT_M-1:0] pivoted_nxt;

  // Per image bit, the lowest basis row that has it and is not yet a pivot
  // clears that bit from every row, the affine row included.
  always_comb begin
    rows_nxt    = i_rows;
    pivoted_nxt = i_pivoted;
    for (int b = FIRST_BIT; b < FIRST_BIT + BITS; b++) begin
      logic  [OUT_M-1:0] candidate;
      logic  [OUT_M-1:0] select;
      gf12_t             pivot_image;
      gf12_t             pivot_tag;
      for (int r = 0; r < OUT_M; r++) begin
        candidate[r] = !pivoted_nxt[r] && rows_nxt[r].image[b];
      end
      for (int r = 0; r < OUT_M; r++) begin
        select[r] = candidate[r] && !(|(candidate & ((OUT_M'(1) << r) - 1'b1)));
      end
      pivot_image = '0;
      pivot_tag   = '0;
      for (int r = 0; r < OUT_M; r++) begin
        if (select[r]) begin
          pivot_image = pivot_image | rows_nxt[r].image;
          pivot_tag   = pivot_tag | rows_nxt[r].tag;
        end
      end
      // The pivot row clears itself as well. Its content is never read
      // again, and leaving it out would put the select on this path.
      for (int r = 0; r < GE_ROWS; r++) begin
        if (rows_nxt[r].image[b]) begin
          rows_nxt[r].image = rows_nxt[r].image ^ pivot_image;
          rows_nxt[r].tag   = rows_nxt[r].tag ^ pivot_tag;
        end
      end
      pivoted_nxt = pivoted_nxt | select;
    end
  end

  always_ff @(posedge i_clk) begin
    o_rows    <= rows_nxt;
    o_pivoted <= pivoted_nxt;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  if (FIRST_BIT < 0 || FIRST_BIT + BITS > OUT_M) begin : g_bits_check
    $error("zf_outer_closed_ge: bits %0d..%0d outside the field", FIRST_BIT, FIRST_BIT + BITS - 1);
  end
`endif

endmodule
