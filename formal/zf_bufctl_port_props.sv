// ============================================================================
// zf_bufctl_port_props.sv
// Room rule and wait bound of the flip ports
// ============================================================================

`include "zf_fv_macros.svh"

module zf_bufctl_port_props
  import zf_pkg::*;
#(
  parameter  int PORT_WAIT = 11,
  parameter  int MACRO     = -1,
  localparam int FREE_W    = $clog2(FLIP_QUEUE_DEPTH + 1)
) (
  input logic                                   i_clk,
  input logic                                   i_rst_n,
  input logic      [FLIP_PORTS-1:0]             i_flip_valid,
  input flip_req_t [FLIP_PORTS-1:0]             i_flip,
  input logic      [FLIP_PORTS-1:0]             i_flip_ready,
  input logic      [FLIP_PORTS-1:0]             i_take,
  input flip_req_t [FLIP_PORTS-1:0]             i_take_item,
  input logic      [ RX_MACROS-1:0][FREE_W-1:0] i_engine_free
);

  localparam int WAIT_W = $clog2(PORT_WAIT + 1);

  // ==========================================================================
  // Queue room of each port
  // ==========================================================================

  // A queue has room when its free entries exceed the flips taken for it in
  // the last cycle, which enter it in this one
  logic [FLIP_PORTS-1:0] room;

  always_comb begin
    for (int port = 0; port < FLIP_PORTS; port++) begin
      logic [FREE_W-1:0] on_way;
      on_way = '0;
      for (int other = 0; other < FLIP_PORTS; other++) begin
        if (i_take[other] && (i_take_item[other].macro == i_flip[port].macro)) begin
          on_way = on_way + 1'b1;
        end
      end
      room[port] = (int'(i_flip[port].macro) < RX_MACROS) &&
          (i_engine_free[i_flip[port].macro] > on_way);
    end
  end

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

  // A flip is taken in every cycle in which its queue has room, and a flip
  // offered for PORT_WAIT cycles is taken in the last of them at the latest.
  // With MACRO set, both are checked for flips to that macro only, for
  // proofs that keep its engine alone.
  for (genvar port = 0; port < FLIP_PORTS; port++) begin : g_port
    logic watched;
    assign watched = i_flip_valid[port] && ((MACRO < 0) || (int'(i_flip[port].macro) == MACRO));
    `ZF_PROPERTY(p_port_room, watched && room[port], i_flip_ready[port])
    `ZF_PROPERTY(p_port_wait, watched, wait_r[port] < WAIT_W'(PORT_WAIT - 1) || i_flip_ready[port])
  end

endmodule
