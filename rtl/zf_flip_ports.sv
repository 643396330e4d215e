// ============================================================================
// zf_flip_ports.sv
// Flip ports and pushes into the engine queues
// ============================================================================

module zf_flip_ports
  import zf_pkg::*;
#(
  localparam int FREE_W = $clog2(FLIP_QUEUE_DEPTH + 1)
) (
  input  logic                                    i_clk,
  input  logic                                    i_rst_n,
  // Flip requests
  input  logic       [FLIP_PORTS-1:0]             i_flip_valid,
  input  flip_req_t  [FLIP_PORTS-1:0]             i_flip,
  output logic       [FLIP_PORTS-1:0]             o_flip_ready,
  // Engine queues
  input  logic       [ RX_MACROS-1:0][FREE_W-1:0] i_engine_free,
  output logic       [ RX_MACROS-1:0]             o_push_valid,
  output macro_row_t [ RX_MACROS-1:0]             o_push_row,
  output piece_bit_t [ RX_MACROS-1:0]             o_push_bit,
  output logic       [ RX_MACROS-1:0]             o_push_payload,
  output blk_tag_t   [ RX_MACROS-1:0]             o_push_tag,
  // Error event
  output logic                                    o_err_queue_full
);

  localparam int MACRO_CODES = 1 << $bits(macro_t);

  typedef logic [MACRO_CODES-1:0] macro_code_mask_t;

  // ==========================================================================
  // Pushes of registered takes
  // ==========================================================================

  // Every macro has its own engine. A port's flip is taken when the queue of
  // its macro has room and no lower port offers a flip to the same macro.
  // Taken flips are registered and enter their queues in the next cycle, so
  // the room of a queue counts a registered flip that is still on its way.

  logic             [FLIP_PORTS-1:0] flip_ready;
  logic             [FLIP_PORTS-1:0] port_first;
  macro_code_mask_t                  engine_room;
  logic             [ RX_MACROS-1:0] push_valid;
  logic             [ RX_MACROS-1:0] push_full;
  logic             [FLIP_PORTS-1:0] take_r;
  flip_req_t        [FLIP_PORTS-1:0] take_item_r;
  macro_code_mask_t [FLIP_PORTS-1:0] take_onehot;

  always_comb begin
    for (int p = 0; p < FLIP_PORTS; p++) begin
      take_onehot[p]                       = '0;
      take_onehot[p][take_item_r[p].macro] = take_r[p];
    end
  end

  // Room of each queue, and the push of a registered take. Takes of one
  // cycle name distinct macros. Codes past the last macro have no room.
  always_comb begin
    engine_room    = '0;
    push_valid     = '0;
    push_full      = '0;
    o_push_row     = '0;
    o_push_bit     = '0;
    o_push_payload = '0;
    o_push_tag     = '0;
    for (int m = 0; m < RX_MACROS; m++) begin
      for (int p = 0; p < FLIP_PORTS; p++) begin
        if (take_onehot[p][m]) begin
          push_valid[m] = 1'b1;
          o_push_row[m] |= take_item_r[p].row;
          o_push_bit[m] |= take_item_r[p].bit_index;
          o_push_payload[m] |= take_item_r[p].payload;
          o_push_tag[m] |= take_item_r[p].tag;
        end
      end
      engine_room[m] = (i_engine_free[m] > FREE_W'(push_valid[m]));
      push_full[m]   = push_valid[m] && (i_engine_free[m] == '0);
    end
  end

  assign o_push_valid = push_valid;

  // ==========================================================================
  // Ready and take
  // ==========================================================================

  always_comb begin
    for (int p = 0; p < FLIP_PORTS; p++) begin
      port_first[p] = 1'b1;
      for (int q = 0; q < p; q++) begin
        if (i_flip_valid[q] && (i_flip[q].macro == i_flip[p].macro)) port_first[p] = 1'b0;
      end
      flip_ready[p] = i_rst_n && port_first[p] && engine_room[i_flip[p].macro];
    end
  end

  assign o_flip_ready = flip_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_r <= '0;
    end else begin
      take_r <= i_flip_valid & flip_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    take_item_r <= i_flip;
  end

  // ==========================================================================
  // Queue full event
  // ==========================================================================

  logic queue_full_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_full_r <= 1'b0;
    end else begin
      queue_full_r <= |push_full;
    end
  end

  assign o_err_queue_full = queue_full_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_takes_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) takes_distinct(take_onehot))
  else $error("zf_flip_ports: two flips taken for one macro in a cycle");

  function automatic logic takes_distinct(macro_code_mask_t [FLIP_PORTS-1:0] onehot);
    macro_code_mask_t seen;
    seen = '0;
    for (int p = 0; p < FLIP_PORTS; p++) begin
      if ((seen & onehot[p]) != '0) return 1'b0;
      seen |= onehot[p];
    end
    return 1'b1;
  endfunction

  a_flip_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flip_in_range(i_flip_valid, i_flip))
  else $error("zf_flip_ports: flip beyond the store");

  for (genvar p = 0; p < FLIP_PORTS; p++) begin : g_hold_check
    a_flip_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_flip_valid[p] && !o_flip_ready[p]
      |=> i_flip_valid[p] && $stable(
      i_flip[p]
    ))
    else $error("zf_flip_ports: flip withdrawn on port %0d before it was taken", p);
  end

  function automatic logic flip_in_range(logic [FLIP_PORTS-1:0] valid,
                                         flip_req_t [FLIP_PORTS-1:0] req);
    for (int p = 0; p < FLIP_PORTS; p++) begin
      if (valid[p] && ((int'(req[p].macro) >= RX_MACROS) ||
                       (int'(req[p].row) >= RX_DELAY * PIECES / RX_MACROS))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction
`endif

endmodule
