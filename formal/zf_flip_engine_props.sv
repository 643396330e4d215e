// ============================================================================
// zf_flip_engine_props.sv
// Queue wait bound of one flip engine
// ============================================================================

`include "zf_fv_macros.svh"

module zf_flip_engine_props
  import zf_pkg::*;
#(
  parameter  int DEPTH      = FLIP_QUEUE_DEPTH,
  parameter  int QUEUE_WAIT = 12,
  localparam int PTR_W      = $clog2(DEPTH)
) (
  input logic           i_clk,
  input logic           i_rst_n,
  input logic           i_push_valid,
  input logic [PTR_W:0] i_head,
  input logic [PTR_W:0] i_tail
);

  localparam int AGE_W = $clog2(QUEUE_WAIT + 1);

  // ==========================================================================
  // Entry ages
  // ==========================================================================

  // An entry is valid while it lies between the head and the tail
  logic [PTR_W:0]              used;
  logic [DEPTH-1:0]            valid;
  logic [DEPTH-1:0]            pushed;
  logic [DEPTH-1:0][AGE_W-1:0] age_r;

  assign used = i_tail - i_head;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      valid[i]  = (PTR_W + 1)'(PTR_W'(i - i_head[PTR_W-1:0])) < used;
      pushed[i] = i_push_valid && (i_tail[PTR_W-1:0] == PTR_W'(i));
    end
  end

  // Cycles since each entry was pushed, saturating at QUEUE_WAIT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (pushed[i] || !valid[i]) age_r[i] <= '0;
        else if (age_r[i] != AGE_W'(QUEUE_WAIT)) age_r[i] <= age_r[i] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  `ZF_PROPERTY(p_queue_used, 1'b1, used <= (PTR_W + 1)'(DEPTH))

  // One push a cycle, so every entry is strictly older than the one behind it
  for (genvar k = 0; k + 1 < DEPTH; k++) begin : g_order
    logic [PTR_W-1:0] ahead;
    logic [PTR_W-1:0] behind;
    assign ahead  = i_head[PTR_W-1:0] + PTR_W'(k);
    assign behind = i_head[PTR_W-1:0] + PTR_W'(k + 1);
    `ZF_PROPERTY(p_queue_order, (PTR_W + 1)'(k + 1) < used, age_r[ahead] > age_r[behind])
  end

  // An entry leaves in the cycle of its pick, or of its merge into a pick on
  // the same piece, and lands two cycles or one cycle later.
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    `ZF_PROPERTY(p_queue_wait, valid[i], age_r[i] < AGE_W'(QUEUE_WAIT))
  end

endmodule
