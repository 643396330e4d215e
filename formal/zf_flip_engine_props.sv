// ============================================================================
// zf_flip_engine_props.sv
// Queue wait bound of one flip engine
// ============================================================================

`include "zf_fv_macros.svh"

module zf_flip_engine_props
  import zf_pkg::*;
#(
  parameter  int DEPTH      = FLIP_QUEUE_DEPTH,
  parameter  int PUSH       = FLIP_PUSH,
  parameter  int QUEUE_WAIT = 12,
  localparam int PTR_W      = $clog2(DEPTH)
) (
  input logic             i_clk,
  input logic             i_rst_n,
  input logic [ PUSH-1:0] i_push_valid,
  input logic [  PTR_W:0] i_head,
  input logic [  PTR_W:0] i_tail,
  input logic [DEPTH-1:0] i_valid
);

  localparam int AGE_W = $clog2(QUEUE_WAIT + 1);

  // ==========================================================================
  // Entry ages
  // ==========================================================================

  // Cycles since each entry was pushed, saturating at QUEUE_WAIT
  logic [DEPTH-1:0][AGE_W-1:0] age_r;
  logic [DEPTH-1:0]            pushed;

  always_comb begin
    pushed = '0;
    for (int i = 0; i < DEPTH; i++) begin
      for (int k = 0; k < PUSH; k++) begin
        if (i_push_valid[k] && (PTR_W'(i_tail + k) == PTR_W'(i))) pushed[i] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (pushed[i] || !i_valid[i]) age_r[i] <= '0;
        else if (age_r[i] != AGE_W'(QUEUE_WAIT)) age_r[i] <= age_r[i] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Entries are held between the head and the tail only, and never more
  // than the depth
  logic [PTR_W:0] used;

  assign used = i_tail - i_head;

  `ZF_PROPERTY(p_queue_used, 1'b1, used <= (PTR_W + 1)'(DEPTH))

  for (genvar i = 0; i < DEPTH; i++) begin : g_held
    `ZF_PROPERTY(p_queue_held, i_valid[i], (PTR_W + 1)'(PTR_W'(i - i_head[PTR_W-1:0])) < used)
  end

  // An entry leaves in the cycle of its pick, or of its merge into a pick on
  // the same piece, and lands two cycles or one cycle later.
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    `ZF_PROPERTY(p_queue_wait, i_valid[i], age_r[i] < AGE_W'(QUEUE_WAIT))
  end

endmodule
