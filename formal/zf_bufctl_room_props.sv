// ============================================================================
// zf_bufctl_room_props.sv
// Queue room of the flip ports
// ============================================================================

`include "zf_fv_macros.svh"

module zf_bufctl_room_props
  import zf_pkg::*;
#(
  localparam int FREE_W = $clog2(FLIP_QUEUE_DEPTH + 1)
) (
  input logic                                  i_clk,
  input logic                                  i_rst_n,
  input logic      [FLIP_PORTS-1:0]            i_take,
  input flip_req_t [FLIP_PORTS-1:0]            i_take_item,
  input logic      [ RX_MACROS-1:0][FREE_W-1:0] i_engine_free
);

  // ==========================================================================
  // Flips on their way to each queue
  // ==========================================================================

  logic [RX_MACROS-1:0][FREE_W-1:0] on_way;

  always_comb begin
    on_way = '0;
    for (int port = 0; port < FLIP_PORTS; port++) begin
      for (int macro = 0; macro < RX_MACROS; macro++) begin
        if (i_take[port] && (int'(i_take_item[port].macro) == macro)) begin
          on_way[macro] = on_way[macro] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // The flips taken in the last cycle fit the free entries of their queue
  for (genvar macro = 0; macro < RX_MACROS; macro++) begin : g_room
    `ZF_PROPERTY(p_room, 1'b1, on_way[macro] <= i_engine_free[macro])
  end

endmodule
