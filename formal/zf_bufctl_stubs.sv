// ============================================================================
// zf_bufctl_stubs.sv
// Free-valued stand-in for the RAM wrapper
// ============================================================================

// The flip path proofs read this in place of the RAM wrapper. Read data is
// left undriven, and the proof script gives it a free value in every cycle,
// since no flip path property depends on the data.

module zf_ram_sp #(
  parameter  int DEPTH  = 256,
  parameter  int WIDTH  = 64,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic              i_clk,
  input  logic              i_en,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [ WIDTH-1:0] i_wdata,
  output logic [ WIDTH-1:0] o_rdata
);

endmodule
