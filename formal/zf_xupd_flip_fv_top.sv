// ============================================================================
// zf_xupd_flip_fv_top.sv
// Flip choice proof harness of zf_xupd
// ============================================================================

module zf_xupd_flip_fv_top
  import zf_pkg::*;
  import zf_xupd_pkg::*;
#(
  parameter bit READY = 1'b0  // every port ready in every cycle
) (
  input logic                         i_clk,
  input logic                         i_rst_n,
  input logic                         i_in_valid,
  input logic     [INNER_ENGINES-1:0] i_in_cw_valid,
  input in_tag_t                      i_in_tag,
  input in_dec_t  [INNER_ENGINES-1:0] i_in_dec,
  input logic                         i_out_dec_valid,
  input out_dec_t                     i_out_dec,
  input logic                         i_out_done,
  input lane_t                        i_out_done_lane,
  input rx_addr_t [              1:0] i_lane_base,
  input iter_t    [              1:0] i_lane_iter,
  input logic     [              1:0] i_half_start,
  input logic     [              1:0] i_half_inner,
  input logic     [   FLIP_PORTS-1:0] i_flip_ready
);

  // ==========================================================================
  // Start from reset
  // ==========================================================================

  // The front ends are cut, so their bank heads take any value that the
  // store rules of zf_xupd_head_props allow, and the decoder inputs drive
  // nothing that the check reads.
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    assume (i_rst_n == started_r);
    if (READY) assume (i_flip_ready == '1);
  end

  // ==========================================================================
  // Update unit
  // ==========================================================================

  logic      [INNER_ENGINES-1:0]                                  in_clear_valid;
  lane_t                                                          in_clear_lane;
  in_cw_t    [INNER_ENGINES-1:0]                                  in_clear_cw;
  logic                                                           out_clear_valid;
  lane_t                                                          out_clear_lane;
  out_cw_t                                                        out_clear_cw;
  logic      [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  out_inc_valid;
  lane_t     [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  out_inc_lane;
  logic      [   UPD_GROUPS-1:0][GROUP_RATE-1:0][OUT_INDEX_W-1:0] out_inc_index;
  out_syn_t  [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  out_inc;
  logic      [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  in_inc_valid;
  lane_t     [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  in_inc_lane;
  logic      [   UPD_GROUPS-1:0][GROUP_RATE-1:0][ IN_INDEX_W-1:0] in_inc_index;
  in_syn_t   [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  in_inc;
  logic      [              1:0]                                  busy;
  logic      [   FLIP_PORTS-1:0]                                  flip_valid;
  flip_req_t [   FLIP_PORTS-1:0]                                  flip;
  logic      [     MAX_ITER-1:0][           5:0]                  corr_iter;
  logic      [              5:0]                                  flip_defer;

  zf_xupd u_dut (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_in_valid       (i_in_valid),
    .i_in_cw_valid    (i_in_cw_valid),
    .i_in_tag         (i_in_tag),
    .i_in_dec         (i_in_dec),
    .i_out_dec_valid  (i_out_dec_valid),
    .i_out_dec        (i_out_dec),
    .i_out_done       (i_out_done),
    .i_out_done_lane  (i_out_done_lane),
    .i_lane_base      (i_lane_base),
    .i_lane_iter      (i_lane_iter),
    .i_half_start     (i_half_start),
    .i_half_inner     (i_half_inner),
    .o_in_clear_valid (in_clear_valid),
    .o_in_clear_lane  (in_clear_lane),
    .o_in_clear_cw    (in_clear_cw),
    .o_out_clear_valid(out_clear_valid),
    .o_out_clear_lane (out_clear_lane),
    .o_out_clear_cw   (out_clear_cw),
    .o_out_inc_valid  (out_inc_valid),
    .o_out_inc_lane   (out_inc_lane),
    .o_out_inc_index  (out_inc_index),
    .o_out_inc        (out_inc),
    .o_in_inc_valid   (in_inc_valid),
    .o_in_inc_lane    (in_inc_lane),
    .o_in_inc_index   (in_inc_index),
    .o_in_inc         (in_inc),
    .o_busy           (busy),
    .o_flip_valid     (flip_valid),
    .o_flip           (flip),
    .i_flip_ready     (i_flip_ready),
    .o_corr_iter      (corr_iter),
    .o_flip_defer     (flip_defer)
  );


endmodule
