// ============================================================================
// zf_xupd_head_props.sv
// Bank head service of the flip choice
// ============================================================================

`include "zf_fv_macros.svh"

module zf_xupd_head_props
  import zf_pkg::*;
  import zf_xupd_pkg::*;
#(
  parameter int TAKE_IN   = 6,
  parameter int TAKE_OUT  = 4,
  parameter int PORT_WAIT = 11
) (
  input logic                        i_clk,
  input logic                        i_rst_n,
  input logic      [     BANKS-1:0] i_in_head_valid,
  input flip_req_t [     BANKS-1:0] i_in_head_item,
  input macro_t    [     BANKS-1:0] i_in_head_macro,
  input logic      [     BANKS-1:0] i_in_head_taken,
  input logic      [     BANKS-1:0] i_out_head_valid,
  input flip_req_t [     BANKS-1:0] i_out_head_item,
  input macro_t    [     BANKS-1:0] i_out_head_macro,
  input logic      [     BANKS-1:0] i_out_head_taken,
  input logic      [FLIP_PORTS-1:0] i_flip_valid,
  input logic      [FLIP_PORTS-1:0] i_flip_ready
);

  localparam int WAIT_W = $clog2(PORT_WAIT + TAKE_IN + TAKE_OUT + 1);

  // ==========================================================================
  // Waits
  // ==========================================================================

  // Cycles that each bank head and each port flip has been offered and not
  // taken, saturating
  logic      [     BANKS-1:0][WAIT_W-1:0] in_wait_r;
  logic      [     BANKS-1:0][WAIT_W-1:0] out_wait_r;
  logic      [FLIP_PORTS-1:0][WAIT_W-1:0] port_wait_r;
  logic      [     BANKS-1:0]             in_held_r;
  logic      [     BANKS-1:0]             out_held_r;
  flip_req_t [     BANKS-1:0]             in_item_r;
  flip_req_t [     BANKS-1:0]             out_item_r;

  function automatic logic [WAIT_W-1:0] step(logic [WAIT_W-1:0] count, logic offered, logic taken);
    if (!offered || taken) return '0;
    return (count == '1) ? count : count + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_wait_r   <= '0;
      out_wait_r  <= '0;
      port_wait_r <= '0;
      in_held_r   <= '0;
      out_held_r  <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        in_wait_r[bank]  <= step(in_wait_r[bank], i_in_head_valid[bank], i_in_head_taken[bank]);
        out_wait_r[bank] <= step(out_wait_r[bank], i_out_head_valid[bank], i_out_head_taken[bank]);
        in_held_r[bank]  <= i_in_head_valid[bank] && !i_in_head_taken[bank];
        out_held_r[bank] <= i_out_head_valid[bank] && !i_out_head_taken[bank];
      end
      for (int port = 0; port < FLIP_PORTS; port++) begin
        port_wait_r[port] <= step(port_wait_r[port], i_flip_valid[port], i_flip_ready[port]);
      end
    end
    in_item_r  <= i_in_head_item;
    out_item_r <= i_out_head_item;
  end

  // ==========================================================================
  // Store and port rules
  // ==========================================================================

  // A bank head stays until it is taken, and its macro register names the
  // macro of the head. A port's flip is taken within PORT_WAIT cycles, which
  // the port proof of zf_bufctl provides.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_rule
    `ZF_ASSUME(a_in_head_held,
               !in_held_r[bank] || (i_in_head_valid[bank] && (i_in_head_item[bank] === in_item_r[bank])))
    `ZF_ASSUME(a_out_head_held,
               !out_held_r[bank] || (i_out_head_valid[bank] && (i_out_head_item[bank] === out_item_r[bank])))
    `ZF_ASSUME(a_in_head_macro,
               !i_in_head_valid[bank] || (i_in_head_macro[bank] == i_in_head_item[bank].macro))
    `ZF_ASSUME(a_out_head_macro,
               !i_out_head_valid[bank] || (i_out_head_macro[bank] == i_out_head_item[bank].macro))
  end

  for (genvar port = 0; port < FLIP_PORTS; port++) begin : g_port_rule
    `ZF_ASSUME(a_port_wait,
               !i_flip_valid[port] || (port_wait_r[port] < WAIT_W'(PORT_WAIT - 1)) || i_flip_ready[port])
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // A head offered for TAKE cycles is taken in the last of them, the service
  // that the flip store proofs assume
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    `ZF_PROPERTY(p_in_head_take, i_in_head_valid[bank] && (in_wait_r[bank] >= WAIT_W'(TAKE_IN - 1)),
                 i_in_head_taken[bank])
    `ZF_PROPERTY(p_out_head_take, i_out_head_valid[bank] && (out_wait_r[bank] >= WAIT_W'(TAKE_OUT - 1)),
                 i_out_head_taken[bank])
  end

endmodule
