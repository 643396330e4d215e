// ============================================================================
// zf_inner_solve.sv
// Pipelined GF(2) solver of c4 v^4 + c2 v^2 + c1 v = c0
// ============================================================================

module zf_inner_solve
  import zf_pkg::*;
  import zf_gf10_tab_pkg::*;
  import zf_inner_pkg::*;
(
  input  logic      i_clk,
  input  logic      i_check_en,
  input  affine_t   i_affine,
  input  side_t     i_side,
  output solution_t o_solution,
  output side_t     o_side
);

  // The map v -> c4 v^4 + c2 v^2 + c1 v is GF(2)-linear. Column j of its
  // matrix is the image of a^j and row r is bit r of the equation.
  // Gauss-Jordan elimination takes one column per step.
  //
  // A row that has not become a pivot is zero in every column already done,
  // so the pivot row of column j is zero left of j. Only bits j and up (and
  // the right-hand side) change in step j, and the done columns keep their
  // final values. A done pivot column is the one-hot mark of its pivot row,
  // so it needs no separate row index.

  localparam int N = IN_M;
  localparam int STAGES = 4;
  localparam int RHS = N;

  // Columns handled by each stage. The first stage also builds the matrix and
  // the solution set is read out behind the last, so both take two columns.
  localparam int FIRST_COLUMN[STAGES] = '{0, 2, 5, 8};
  localparam int LAST_COLUMN[STAGES] = '{1, 4, 7, 9};

  typedef logic [$clog2(N)-1:0] column_t;

  typedef struct packed {
    logic [N-1:0]      pivoted;  // row has become a pivot row
    logic [N-1:0]      pivot;    // column has a pivot
    logic [N-1:0][N:0] row;      // matrix bits and right-hand side
  } state_t;

  // ==========================================================================
  // Elimination step
  // ==========================================================================

  function automatic state_t eliminate(state_t state, column_t column);
    state_t         next;
    logic   [N-1:0] candidate;
    logic   [N-1:0] pivot;
    logic   [  N:0] live;
    logic   [  N:0] pivot_bits;
    next = state;
    live = '0;
    for (int k = 0; k <= N; k++) begin
      live[k] = (k >= int'(column));
    end
    for (int r = 0; r < N; r++) begin
      candidate[r] = !state.pivoted[r] && state.row[r][column];
    end
    pivot      = candidate & (~candidate + 1'b1);
    pivot_bits = '0;
    for (int r = 0; r < N; r++) begin
      if (pivot[r]) pivot_bits |= state.row[r] & live;
    end
    for (int r = 0; r < N; r++) begin
      if (state.row[r][column] && !pivot[r]) next.row[r] = state.row[r] ^ pivot_bits;
    end
    next.pivoted       = state.pivoted | pivot;
    next.pivot[column] = (candidate != '0);
    return next;
  endfunction

  // ==========================================================================
  // Matrix
  // ==========================================================================

  state_t start;
  gf10_t  image;

  always_comb begin
    start = '0;
    for (int j = 0; j < N; j++) begin
      image = gf10_mul(i_affine.c4, GF10_POWER[4*j]) ^ gf10_mul(i_affine.c2, GF10_POWER[2*j]) ^
        gf10_mul(i_affine.c1, GF10_POWER[j]);
      for (int r = 0; r < N; r++) begin
        start.row[r][j] = image[r];
      end
    end
    for (int r = 0; r < N; r++) begin
      start.row[r][RHS] = i_affine.c0[r];
    end
  end

  // ==========================================================================
  // Stages
  // ==========================================================================

  state_t [STAGES:0] state_chain;
  side_t  [STAGES:0] side_chain;

  assign state_chain[0] = start;
  assign side_chain[0]  = i_side;

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    state_t stage_next;
    state_t stage_r;
    side_t  side_r;

    always_comb begin
      stage_next = state_chain[s];
      for (int j = FIRST_COLUMN[s]; j <= LAST_COLUMN[s]; j++) begin
        stage_next = eliminate(stage_next, column_t'(j));
      end
    end

    always_ff @(posedge i_clk) begin
      stage_r <= stage_next;
      side_r  <= side_chain[s];
    end

    assign state_chain[s+1] = stage_r;
    assign side_chain[s+1]  = side_r;
  end

  // ==========================================================================
  // Solution set
  // ==========================================================================

  // Free variables are zero in the particular solution. A kernel vector has
  // a one at its free column and, at each pivot column, the bit that the
  // pivot row holds in that free column. The equation has degree 4 at most
  // and is never zero, so there are at most two free columns.

  state_t            final_state;
  logic      [N-1:0] free;
  logic      [N-1:0] free_first;
  logic      [N-1:0] free_later;
  logic      [N-1:0] free_second;
  logic      [N-1:0] first_bits;
  logic      [N-1:0] second_bits;
  solution_t         solution;

  always_comb begin
    final_state = state_chain[STAGES];
    for (int j = 0; j < N; j++) begin
      free[j] = !final_state.pivot[j];
    end
    free_first  = free & (~free + 1'b1);
    free_later  = free & ~free_first;
    free_second = free_later & (~free_later + 1'b1);

    // Bits of the two free columns, by row
    for (int r = 0; r < N; r++) begin
      first_bits[r]  = |(final_state.row[r][N-1:0] & free_first);
      second_bits[r] = |(final_state.row[r][N-1:0] & free_second);
    end

    solution.consistent = 1'b1;
    for (int r = 0; r < N; r++) begin
      if (!final_state.pivoted[r] && final_state.row[r][RHS]) solution.consistent = 1'b0;
    end
    for (int j = 0; j < N; j++) begin
      solution.x0[j] = 1'b0;
      solution.k1[j] = free_first[j];
      solution.k2[j] = free_second[j];
      for (int r = 0; r < N; r++) begin
        if (final_state.pivot[j] && final_state.row[r][j]) begin
          solution.x0[j] |= final_state.row[r][RHS];
          solution.k1[j] |= first_bits[r];
          solution.k2[j] |= second_bits[r];
        end
      end
    end
    if (free_second != '0) begin
      solution.free = free_t'(2);
    end else if (free_first != '0) begin
      solution.free = free_t'(1);
    end else begin
      solution.free = free_t'(0);
    end
  end

  assign o_solution = solution;
  assign o_side     = side_chain[STAGES];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Rows that never became pivots must have no matrix bit left
  for (genvar r = 0; r < N; r++) begin : g_check
    a_free_rows_cleared :
    assert property (@(posedge i_clk) disable iff (!i_check_en)
        o_side.cw_valid && !final_state.pivoted[r] |-> final_state.row[r][N-1:0] == '0);
  end
`endif

endmodule
