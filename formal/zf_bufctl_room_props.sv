// ============================================================================
// zf_bufctl_room_props.sv
// Engine room of the flip ports
// ============================================================================

`include "zf_fv_macros.svh"

module zf_bufctl_room_props
  import zf_pkg::*;
#(
  localparam int FREE_W   = $clog2(FLIP_QUEUE_DEPTH + 1),
  localparam int ENGINE_W = $clog2(FLIP_ENGINES)
) (
  input logic                                     i_clk,
  input logic                                     i_rst_n,
  input logic      [  FLIP_PORTS-1:0]             i_take,
  input flip_req_t [  FLIP_PORTS-1:0]             i_take_item,
  input logic      [FLIP_ENGINES-1:0][FREE_W-1:0] i_engine_free
);

  // ==========================================================================
  // Flips on their way to each engine
  // ==========================================================================

  logic [FLIP_ENGINES-1:0][FREE_W-1:0] on_way;

  always_comb begin
    on_way = '0;
    for (int port = 0; port < FLIP_PORTS; port++) begin
      for (int engine = 0; engine < FLIP_ENGINES; engine++) begin
        if (i_take[port] && (ENGINE_W'(i_take_item[port].macro) == ENGINE_W'(engine))) begin
          on_way[engine] = on_way[engine] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // The flips taken in the last cycle fit the free entries of their engine
  for (genvar engine = 0; engine < FLIP_ENGINES; engine++) begin : g_room
    `ZF_PROPERTY(p_room, 1'b1, on_way[engine] <= i_engine_free[engine])
  end

endmodule
