// ============================================================================
// zf_sched_stubs.sv
// Free-valued stand-in for the scheduler syndrome bank
// ============================================================================

// The window proof reads this in place of the bank module. Its
// outputs are left undriven and the proof script sets every undriven net to
// a free value in each cycle, so dirty counts and bank heads take any value.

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
endmodule
