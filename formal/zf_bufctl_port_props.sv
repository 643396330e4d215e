// ============================================================================
// zf_bufctl_port_props.sv
// Wait bound of the flip ports
// ============================================================================

`include "zf_fv_macros.svh"

module zf_bufctl_port_props
  import zf_pkg::*;
#(
  parameter int PORT_WAIT = 4
) (
  input logic                  i_clk,
  input logic                  i_rst_n,
  input logic [FLIP_PORTS-1:0] i_flip_valid,
  input logic [FLIP_PORTS-1:0] i_flip_ready
);

  localparam int WAIT_W = $clog2(PORT_WAIT + 1);

  // ==========================================================================
  // Port waits
  // ==========================================================================

  // Cycles that the flip on each port has been offered and not taken,
  // saturating at PORT_WAIT
  logic [FLIP_PORTS-1:0][WAIT_W-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      for (int port = 0; port < FLIP_PORTS; port++) begin
        if (!i_flip_valid[port] || i_flip_ready[port]) wait_r[port] <= '0;
        else if (wait_r[port] != WAIT_W'(PORT_WAIT)) wait_r[port] <= wait_r[port] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // A flip offered for PORT_WAIT cycles is taken in the last of them at the
  // latest.
  for (genvar port = 0; port < FLIP_PORTS; port++) begin : g_port
    `ZF_PROPERTY(p_port_wait, i_flip_valid[port], wait_r[port] < WAIT_W'(PORT_WAIT - 1) || i_flip_ready[port])
  end

endmodule
