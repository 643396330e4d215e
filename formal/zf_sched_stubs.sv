// ============================================================================
// zf_sched_stubs.sv
// Free-valued stand-in for the scheduler syndrome bank
// ============================================================================

// The scheduler proofs read this in place of the bank module. The proof
// script sets every undriven net to a free value in each cycle, so each
// head codeword is clean or dirty at will and the zero flag is free. The
// scheduler looks at a head only through its OR, so one free bit per
// codeword covers every head value and keeps the solver's inputs few.

module zf_syn_bank #(
  parameter int NUM_CW = 256,
  parameter int SYN_W  = 40,
  parameter int STEP   = 4
) (
  input  logic                         i_clk,
  input  logic                         i_rst_n,
  input  logic                         i_load,
  input  logic [NUM_CW-1:0][SYN_W-1:0] i_load_syn,
  input  logic                         i_rotate,
  input  logic [NUM_CW-1:0]            i_clear,
  input  logic [NUM_CW-1:0]            i_inc,
  input  logic [NUM_CW-1:0][SYN_W-1:0] i_inc_syn,
  output logic [  STEP-1:0][SYN_W-1:0] o_head,
  output logic                         o_zero
);

  logic [STEP-1:0] dirty;

  for (genvar e = 0; e < STEP; e++) begin : g_head
    assign o_head[e] = SYN_W'(dirty[e]);
  end

endmodule
