// ============================================================================
// zf_inner_engine.sv
// One inner BCH(996,956) decode engine
// ============================================================================

module zf_inner_engine
  import zf_pkg::*;
  import zf_gf10_pkg::*;
  import zf_inner_pkg::*;
(
  input  logic    i_clk,
  input  logic    i_rst_n,
  input  in_syn_t i_syn,
  input  logic    i_cw_valid,
  input  logic    i_limit,
  output in_dec_t o_dec
);

  // ==========================================================================
  // Locator
  // ==========================================================================

  // Codeword valid and iteration limit wait beside the BM stages

  localparam int BM_STAGES = 3;

  gf10_t [       IN_T:0] locator;
  len_t                  length;
  logic  [BM_STAGES-1:0] cw_valid_r;
  logic  [BM_STAGES-1:0] limit_r;

  zf_inner_bm u_bm (
    .i_clk    (i_clk),
    .i_syn    (i_syn),
    .o_locator(locator),
    .o_length (length)
  );

  always_ff @(posedge i_clk) begin
    cw_valid_r <= {cw_valid_r[BM_STAGES-2:0], i_cw_valid};
    limit_r    <= {limit_r[BM_STAGES-2:0], i_limit};
  end

  // ==========================================================================
  // Affine equation, solution and roots
  // ==========================================================================

  // Datapath checks wait until reset has flushed the pipeline, because the
  // stage registers carry no reset.
  localparam int FLUSH_W = $clog2(INNER_LATENCY + 1);

  logic [FLUSH_W-1:0] flush_r;
  logic               check_en;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r <= '0;
    end else if (flush_r != FLUSH_W'(INNER_LATENCY)) begin
      flush_r <= flush_r + FLUSH_W'(1);
    end
  end

  assign check_en = i_rst_n && (flush_r == FLUSH_W'(INNER_LATENCY));

  affine_t   affine;
  side_t     prep_side;
  solution_t solution;
  side_t     solve_side;

  zf_inner_prep u_prep (
    .i_clk     (i_clk),
    .i_check_en(check_en),
    .i_locator (locator),
    .i_length  (length),
    .i_cw_valid(cw_valid_r[BM_STAGES-1]),
    .i_limit   (limit_r[BM_STAGES-1]),
    .o_affine  (affine),
    .o_side    (prep_side)
  );

  zf_inner_solve u_solve (
    .i_clk     (i_clk),
    .i_check_en(check_en),
    .i_affine  (affine),
    .i_side    (prep_side),
    .o_solution(solution),
    .o_side    (solve_side)
  );

  zf_inner_roots u_roots (
    .i_clk     (i_clk),
    .i_check_en(check_en),
    .i_solution(solution),
    .i_side    (solve_side),
    .o_dec     (o_dec)
  );

endmodule
