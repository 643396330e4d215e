// ============================================================================
// zf_inner_step.sv
// Column step control of one inner encoder half
// ============================================================================

module zf_inner_step #(
  parameter int COL_W = 10
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic             i_valid,
  input  logic             i_blk_start,
  input  logic [COL_W-1:0] i_column,
  input  logic [      1:0] i_phase,
  output logic             o_clear,
  output logic             o_step1,
  output logic             o_step2,
  output logic [      1:0] o_phase,
  output logic [      7:0] o_base
);

  // ==========================================================================
  // Step from the last payload column
  // ==========================================================================

  logic [COL_W-1:0] step;
  logic [COL_W-1:0] col_last_r;

  assign step = i_column - col_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_last_r <= '0;
      o_clear    <= 1'b0;
      o_step1    <= 1'b0;
      o_step2    <= 1'b0;
    end else begin
      if (i_valid) col_last_r <= i_column;
      o_clear <= i_valid && i_blk_start;
      o_step1 <= i_valid && !i_blk_start && (step == COL_W'(1));
      o_step2 <= i_valid && !i_blk_start && (step == COL_W'(2));
    end
  end

  // ==========================================================================
  // Word placement
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    o_phase <= i_phase;
    o_base  <= i_column[7:0];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // A payload word starts one or two columns after the previous one
  a_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && !i_blk_start) |-> (step == COL_W'(1) || step == COL_W'(2)))
  else $error("zf_inner_step: column step %0d", step);

  a_one_action :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({o_clear, o_step1, o_step2}));

endmodule
