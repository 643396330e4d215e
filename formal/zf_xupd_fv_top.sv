// ============================================================================
// zf_xupd_fv_top.sv
// Update conservation proof harness of zf_xupd
// ============================================================================

module zf_xupd_fv_top
  import zf_pkg::*;
  import zf_xupd_pkg::*;
#(
  parameter int OUTER_PER_HALF = OUT_CW,
  parameter int INPUT_CYCLES   = 0,       // cycles with results after the first, 0 for always
  parameter int READY_CYCLES   = 0,       // flip ready free this long after reset, 0 for always
  parameter int POSITIONS      = 0        // positions a decode at most, 0 for the code's t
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

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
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


  // ==========================================================================
  // Drain window
  // ==========================================================================

  // For the drain proof, halves start and results come only in the first
  // INPUT_CYCLES + 1 cycles after reset, and the store is ready for every
  // flip from READY_CYCLES on, so every decode has settled within the proof
  // depth. The first of these cycles can only start halves, because a result
  // needs a half that was open in the cycle before.
  logic [7:0] age_r = '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) age_r <= '0;
    else if (age_r != 8'hFF) age_r <= age_r + 8'd1;
  end

  always_comb begin
    if (i_rst_n && (INPUT_CYCLES != 0) && (age_r > 8'(INPUT_CYCLES))) begin
      assume (!i_in_valid && !i_out_dec_valid && (i_half_start == '0));
    end
    if ((READY_CYCLES != 0) && (age_r >= 8'(READY_CYCLES))) assume (i_flip_ready == '1);
    if (i_rst_n && (POSITIONS != 0)) begin
      for (int e = 0; e < INNER_ENGINES; e++) assume (i_in_dec[e].count <= 3'(POSITIONS));
      assume (i_out_dec.count <= 4'(POSITIONS));
    end
  end

  // ==========================================================================
  // Decoder and scheduler rules
  // ==========================================================================

  // A lane takes results only in a half that the scheduler has started, of
  // the kind of that half, and a half starts only when the updates of both
  // lanes have landed, as at a slot boundary. Decoders
  // never give more positions than t, and a half has at most one result per
  // codeword or group.
  logic     [1:0]      open_r;
  logic     [1:0]      inner_r;
  logic     [1:0]      closed_r;
  logic     [1:0][6:0] groups_r;
  logic     [1:0][6:0] outer_r;
  rx_addr_t [1:0]      base_r;
  iter_t    [1:0]      iter_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r   <= '0;
      inner_r  <= '0;
      closed_r <= '0;
      groups_r <= '0;
      outer_r  <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (i_half_start[lane]) begin
          open_r[lane]   <= 1'b1;
          inner_r[lane]  <= i_half_inner[lane];
          closed_r[lane] <= 1'b0;
          groups_r[lane] <= '0;
          outer_r[lane]  <= '0;
        end else begin
          if (i_in_valid && (i_in_tag.lane == lane_t'(lane))) begin
            groups_r[lane] <= groups_r[lane] + 7'd1;
            if (i_in_tag.last) closed_r[lane] <= 1'b1;
          end
          if (i_out_dec_valid && (i_out_dec.lane == lane_t'(lane))) begin
            outer_r[lane] <= outer_r[lane] + 7'd1;
          end
        end
      end
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (i_half_start[lane]) begin
        base_r[lane] <= i_lane_base[lane];
        iter_r[lane] <= i_lane_iter[lane];
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (i_half_start[lane]) begin
          assume (busy == '0);
          assume (!(i_in_valid && (i_in_tag.lane == lane_t'(lane))));
          assume (!(i_out_dec_valid && (i_out_dec.lane == lane_t'(lane))));
        end else if (open_r[lane]) begin
          assume (i_lane_base[lane] == base_r[lane]);
          assume (i_lane_iter[lane] == iter_r[lane]);
        end
      end
      if (i_in_valid) begin
        assume (open_r[i_in_tag.lane] && inner_r[i_in_tag.lane] && !closed_r[i_in_tag.lane]);
        assume ((i_in_tag.iter >= iter_t'(1)) && (i_in_tag.iter <= iter_t'(MAX_ITER)));
        assume (groups_r[i_in_tag.lane] < 7'(SCHED_GROUPS));
        for (int e = 0; e < INNER_ENGINES; e++) assume (i_in_dec[e].count <= 3'(IN_T));
      end
      if (i_out_dec_valid) begin
        assume (open_r[i_out_dec.lane] && !inner_r[i_out_dec.lane]);
        assume ((i_lane_iter[i_out_dec.lane] >= iter_t'(1)) &&
                (i_lane_iter[i_out_dec.lane] <= iter_t'(MAX_ITER)));
        assume (outer_r[i_out_dec.lane] < 7'(OUTER_PER_HALF));
        assume (i_out_dec.count <= 4'(OUT_T));
      end
      if (i_out_done) begin
        assume (!(i_out_dec_valid && (i_out_dec.lane != i_out_done_lane)));
      end
    end
  end

  // ==========================================================================
  // Drain reach
  // ==========================================================================

  // The drain task must reach a settled cycle after results in every cycle
  // of its window, with flips among them, or its balance properties would
  // hold for want of a result.
  logic [7:0] result_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_cycles_r <= '0;
    end else if ((i_in_valid || i_out_dec_valid) && (result_cycles_r != 8'hFF)) begin
      result_cycles_r <= result_cycles_r + 8'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && (INPUT_CYCLES != 0)) begin
      c_drain_settled :
      cover (u_dut.u_props.settled && (result_cycles_r == 8'(INPUT_CYCLES)) &&
             (u_dut.u_props.flips != '0));
    end
  end

endmodule
