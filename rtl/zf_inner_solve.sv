// ============================================================================
// zf_inner_solve.sv
// Pipelined GF(2) solver of c4 v^4 + c2 v^2 + c1 v = c0
// ============================================================================

module zf_inner_solve
  import zf_pkg::*;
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

  // Columns handled by each stage. The matrix comes from a register of the
  // equation stage, so the first stage can take two columns. Where PICKED is set for a stage, the stage
  // before it picks the pivot row of its first column and hands it on as a
  // one-hot mark, so that the stage starts with the row additions of that
  // column alone.
  localparam int FIRST_COLUMN[STAGES] = '{0, 2, 5, 7};
  localparam int LAST_COLUMN[STAGES] = '{1, 4, 6, 9};
  localparam bit PICKED[STAGES] = '{0, 1, 0, 1};

  typedef logic [$clog2(N)-1:0] column_t;

  typedef struct packed {
    logic [N-1:0]      pivoted;  // row has become a pivot row
    logic [N-1:0]      pivot;    // column has a pivot
    logic [N-1:0][N:0] row;      // matrix bits and right-hand side
  } state_t;

  // ==========================================================================
  // Elimination step
  // ==========================================================================

  // The pivot row is the lowest row with a one in the column that has not
  // been a pivot yet.
  function automatic logic [N-1:0] pick(logic [N-1:0] pivoted, logic [N-1:0][N:0] row,
                                        column_t column);
    logic [N-1:0] candidate;
    for (int r = 0; r < N; r++) begin
      candidate[r] = !pivoted[r] && row[r][column];
    end
    return candidate & (~candidate + 1'b1);
  endfunction

  function automatic state_t apply(state_t state, column_t column, logic [N-1:0] pivot);
    state_t       next;
    logic   [N:0] live;
    logic   [N:0] pivot_bits;
    next = state;
    live = '0;
    for (int k = 0; k <= N; k++) begin
      live[k] = (k >= int'(column));
    end
    pivot_bits = '0;
    for (int r = 0; r < N; r++) begin
      if (pivot[r]) pivot_bits |= state.row[r] & live;
    end
    for (int r = 0; r < N; r++) begin
      if (state.row[r][column] && !pivot[r]) next.row[r] = state.row[r] ^ pivot_bits;
    end
    next.pivoted       = state.pivoted | pivot;
    next.pivot[column] = (pivot != '0);
    return next;
  endfunction

  function automatic state_t eliminate(state_t state, column_t column);
    return apply(state, column, pick(state.pivoted, state.row, column));
  endfunction

  // ==========================================================================
  // Matrix
  // ==========================================================================

  state_t start;

  always_comb begin
    start = '0;
    for (int j = 0; j < N; j++) begin
      for (int r = 0; r < N; r++) begin
        start.row[r][j] = i_affine.column[j][r];
      end
    end
    for (int r = 0; r < N; r++) begin
      start.row[r][RHS] = i_affine.c0[r];
    end
  end

  // ==========================================================================
  // Stages
  // ==========================================================================

  state_t [  STAGES:0]        state_chain;
  side_t  [  STAGES:0]        side_chain;
  logic   [STAGES-1:0][N-1:0] ahead_chain;

  assign state_chain[0] = start;
  assign side_chain[0]  = i_side;
  assign ahead_chain[0] = '0;

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    state_t stage_next;
    state_t stage_r;
    side_t  side_r;

    always_comb begin
      stage_next = state_chain[s];
      for (int j = FIRST_COLUMN[s]; j <= LAST_COLUMN[s]; j++) begin
        if (PICKED[s] && j == FIRST_COLUMN[s]) begin
          stage_next = apply(stage_next, column_t'(j), ahead_chain[s]);
        end else begin
          stage_next = eliminate(stage_next, column_t'(j));
        end
      end
    end

    always_ff @(posedge i_clk) begin
      stage_r <= stage_next;
      side_r  <= side_chain[s];
    end

    if (s + 1 < STAGES) begin : g_next
      if (PICKED[s+1]) begin : g_ahead
        logic [N-1:0] ahead_r;

        always_ff @(posedge i_clk) begin
          ahead_r <= pick(stage_next.pivoted, stage_next.row, column_t'(LAST_COLUMN[s] + 1));
        end

        assign ahead_chain[s+1] = ahead_r;
      end else begin : g_no_ahead
        assign ahead_chain[s+1] = '0;
      end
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
