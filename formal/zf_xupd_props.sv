// ============================================================================
// zf_xupd_props.sv
// Decode and position conservation at the zf_xupd ports
// ============================================================================

`include "zf_fv_macros.svh"

module zf_xupd_props
  import zf_pkg::*;
#(
  parameter int PORTS     = FLIP_PORTS,
  parameter int INC_PORTS = UPD_GROUPS * GROUP_RATE,
  parameter int IN_CROSS  = INNER_ENGINES * IN_T,
  parameter int OUT_CROSS = OUT_T,
  parameter int QUIET     = 2
) (
  input logic i_clk,
  input logic i_rst_n,

  // Decode results
  input logic                         i_in_valid,
  input logic     [INNER_ENGINES-1:0] i_in_cw_valid,
  input in_tag_t                      i_in_tag,
  input in_dec_t  [INNER_ENGINES-1:0] i_in_dec,
  input logic                         i_out_dec_valid,
  input out_dec_t                     i_out_dec,

  // Effects
  input logic  [INNER_ENGINES-1:0]      i_in_clear_valid,
  input lane_t                          i_in_clear_lane,
  input logic                           i_out_clear_valid,
  input lane_t                          i_out_clear_lane,
  input logic  [        PORTS-1:0]      i_flip_valid,
  input logic  [        PORTS-1:0]      i_flip_ready,
  input logic  [    INC_PORTS-1:0]      i_out_inc_valid,
  input logic  [    INC_PORTS-1:0]      i_in_inc_valid,
  input logic  [     IN_CROSS-1:0]      i_in_cross_valid,
  input logic  [    OUT_CROSS-1:0]      i_out_cross_valid,
  input logic  [              1:0]      i_busy,
  input logic  [     MAX_ITER-1:0][5:0] i_corr_iter,
  input logic  [              5:0]      i_flip_defer
);

  localparam int TOTAL_W = 16;
  localparam int QUIET_W = $clog2(QUIET + 1);

  // ==========================================================================
  // Running totals
  // ==========================================================================

  // A decode counts when its codeword was sent and the decoder accepted it.
  // Clean codewords and rejected decodes count for nothing. A position
  // crosses when it is an inner payload position (degree 40 or more) or an
  // outer payload position (degree 96 or more). A flip counts when it is
  // taken.
  logic [        1:0][TOTAL_W-1:0] decodes_now;
  logic [        1:0][TOTAL_W-1:0] clears_now;
  logic [TOTAL_W-1:0]              positions_now;
  logic [TOTAL_W-1:0]              crossings_now;
  logic [TOTAL_W-1:0]              accepted_now;
  logic [TOTAL_W-1:0]              flips_now;
  logic [TOTAL_W-1:0]              increments_now;
  logic [TOTAL_W-1:0]              sent_now;
  logic                            input_now;

  always_comb begin
    decodes_now    = '0;
    clears_now     = '0;
    positions_now  = '0;
    crossings_now  = '0;
    accepted_now   = '0;
    flips_now      = TOTAL_W'($countones(i_flip_valid & i_flip_ready));
    increments_now = TOTAL_W'($countones(i_out_inc_valid)) + TOTAL_W'($countones(i_in_inc_valid));
    sent_now       = TOTAL_W'($countones({i_in_cross_valid, i_out_cross_valid}));
    input_now      = i_in_valid || i_out_dec_valid;
    for (int e = 0; e < INNER_ENGINES; e++) begin
      if (i_in_valid && i_in_cw_valid[e] && i_in_dec[e].ok) begin
        decodes_now[i_in_tag.lane] += TOTAL_W'(1);
        positions_now += TOTAL_W'(i_in_dec[e].count);
        for (int k = 0; k < IN_T; k++) begin
          if ((3'(k) < i_in_dec[e].count) && (i_in_dec[e].pos[k] >= in_deg_t'(IN_PAR))) begin
            crossings_now += TOTAL_W'(1);
          end
        end
      end
      if (i_in_clear_valid[e]) clears_now[i_in_clear_lane] += TOTAL_W'(1);
    end
    if (i_out_dec_valid) begin
      decodes_now[i_out_dec.lane] += TOTAL_W'(1);
      positions_now += TOTAL_W'(i_out_dec.count);
      for (int k = 0; k < OUT_T; k++) begin
        if ((4'(k) < i_out_dec.count) && (i_out_dec.pos[k] >= out_deg_t'(OUT_PAR))) begin
          crossings_now += TOTAL_W'(1);
        end
      end
    end
    if (i_out_clear_valid) clears_now[i_out_clear_lane] += TOTAL_W'(1);
    for (int iter = 0; iter < MAX_ITER; iter++) accepted_now += TOTAL_W'(i_corr_iter[iter]);
  end

  logic [        1:0][TOTAL_W-1:0] decodes_r;
  logic [        1:0][TOTAL_W-1:0] clears_r;
  logic [TOTAL_W-1:0]              deferred_r;
  logic [TOTAL_W-1:0]              positions_r;
  logic [TOTAL_W-1:0]              crossings_r;
  logic [TOTAL_W-1:0]              accepted_r;
  logic [TOTAL_W-1:0]              flips_r;
  logic [TOTAL_W-1:0]              increments_r;
  logic [TOTAL_W-1:0]              sent_r;
  logic [QUIET_W-1:0]              quiet_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decodes_r    <= '0;
      clears_r     <= '0;
      deferred_r   <= '0;
      positions_r  <= '0;
      crossings_r  <= '0;
      accepted_r   <= '0;
      flips_r      <= '0;
      increments_r <= '0;
      sent_r       <= '0;
      quiet_r      <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        decodes_r[lane] <= decodes_r[lane] + decodes_now[lane];
        clears_r[lane]  <= clears_r[lane] + clears_now[lane];
      end
      deferred_r   <= deferred_r + TOTAL_W'(i_flip_defer);
      positions_r  <= positions_r + positions_now;
      crossings_r  <= crossings_r + crossings_now;
      accepted_r   <= accepted_r + accepted_now;
      flips_r      <= flips_r + flips_now;
      increments_r <= increments_r + increments_now;
      sent_r       <= sent_r + sent_now;
      if (input_now || (i_busy != '0) || (i_flip_valid != '0)) quiet_r <= '0;
      else if (quiet_r != QUIET_W'(QUIET)) quiet_r <= quiet_r + QUIET_W'(1);
    end
  end

  // Totals including the current cycle
  logic [        1:0][TOTAL_W-1:0] decodes;
  logic [        1:0][TOTAL_W-1:0] clears;
  logic [TOTAL_W-1:0]              deferred;
  logic [TOTAL_W-1:0]              positions;
  logic [TOTAL_W-1:0]              crossings;
  logic [TOTAL_W-1:0]              accepted;
  logic [TOTAL_W-1:0]              flips;
  logic [TOTAL_W-1:0]              increments;
  logic [TOTAL_W-1:0]              sent;
  logic                            settled;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      decodes[lane] = decodes_r[lane] + decodes_now[lane];
      clears[lane]  = clears_r[lane] + clears_now[lane];
    end
    deferred = deferred_r + TOTAL_W'(i_flip_defer);
    positions = positions_r + positions_now;
    crossings = crossings_r + crossings_now;
    accepted = accepted_r + accepted_now;
    flips = flips_r + flips_now;
    increments = increments_r + increments_now;
    sent = sent_r + sent_now;
    settled = (quiet_r == QUIET_W'(QUIET)) && !input_now && (i_busy == '0) && (i_flip_valid == '0);
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Nothing leaves that was not accepted
  `ZF_PROPERTY(p_clears_lane0, 1'b1, clears[0] <= decodes[0])
  `ZF_PROPERTY(p_clears_lane1, 1'b1, clears[1] <= decodes[1])
  `ZF_PROPERTY(p_accepted_bound, 1'b1, accepted <= positions)
  `ZF_PROPERTY(p_flips_bound, 1'b1, flips <= positions)

  // Crossings handed to the group ports never outnumber the crossing
  // positions of the decodes. The group port proofs show that each of them
  // leaves at most once, so this carries the increment bound past the depth
  // of the whole-unit check. A proof that defines ZF_MAPS_CUT skips it.
`ifndef ZF_MAPS_CUT
  `ZF_PROPERTY(p_crossings_sent, 1'b1, sent <= crossings)
`endif

  // Once the unit has emptied, every decode was cleared or deferred exactly
  // once, and every accepted position left as exactly one taken flip.
  `ZF_PROPERTY(p_decodes_settled, settled,
               clears[0] + clears[1] + deferred == decodes[0] + decodes[1])
  `ZF_PROPERTY(p_flips_settled, settled, flips == accepted)

  // A proof that defines ZF_GROUPS_CUT skips the increment checks, which
  // the group port proofs carry past its depth. A group port may join two
  // crossings of one codeword into one write, so the increments number at
  // most the crossings and, once the unit has emptied, at most the flips.
`ifndef ZF_GROUPS_CUT
  `ZF_PROPERTY(p_increments_bound, 1'b1, increments <= positions)
`ifndef ZF_MAPS_CUT
  `ZF_PROPERTY(p_increments_crossings, 1'b1, increments <= crossings)
`endif
  `ZF_PROPERTY(p_increments_settled, settled, increments <= flips)
`endif

endmodule
