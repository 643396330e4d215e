// ============================================================================
// zf_sched.sv
// Syndrome banks and two-lane decode scheduler
// ============================================================================

module zf_sched
  import zf_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Blocks from zf_rx_map
  input logic                  i_word_valid,
  input logic                  i_word_relock,
  input logic                  i_blk_valid,
  input logic                  i_blk_admit,
  input dec_cfg_t              i_blk_cfg,
  input rx_addr_t              i_blk_base,
  input in_syn_t  [ IN_CW-1:0] i_syn_in,
  input out_syn_t [OUT_CW-1:0] i_syn_out,

  // Inner engines
  output logic                        o_in_valid,
  output logic    [INNER_ENGINES-1:0] o_in_cw_valid,
  output in_tag_t                     o_in_tag,
  output in_syn_t [INNER_ENGINES-1:0] o_in_syn,

  // Outer decoder
  output logic                       o_kes_valid,
  output logic     [   KES_RATE-1:0] o_kes_cw_valid,
  output lane_t                      o_kes_lane,
  output logic     [SCHED_KES_W-1:0] o_kes_index,
  output out_syn_t [   KES_RATE-1:0] o_kes_syn,
  output logic                       o_kes_first,
  output logic                       o_kes_last,
  output logic                       o_commit_start,
  output lane_t                      o_commit_lane,
  output logic                       o_discard_valid,
  output lane_t                      o_discard_lane,
  input  logic                       i_outer_done,
  input  lane_t                      i_outer_done_lane,

  // Updates from zf_xupd
  input logic     [INNER_ENGINES-1:0]                                           i_in_clear_valid,
  input lane_t                                                                  i_in_clear_lane,
  input in_cw_t   [INNER_ENGINES-1:0]                                           i_in_clear_cw,
  input logic                                                                   i_out_clear_valid,
  input lane_t                                                                  i_out_clear_lane,
  input out_cw_t                                                                i_out_clear_cw,
  input logic     [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                           i_out_inc_valid,
  input lane_t    [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                           i_out_inc_lane,
  input logic     [   UPD_GROUPS-1:0][GROUP_RATE-1:0][$clog2(OUT_GROUP_CW)-1:0] i_out_inc_index,
  input out_syn_t [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                           i_out_inc,
  input logic     [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                           i_in_inc_valid,
  input lane_t    [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                           i_in_inc_lane,
  input logic     [   UPD_GROUPS-1:0][GROUP_RATE-1:0][ $clog2(IN_GROUP_CW)-1:0] i_in_inc_index,
  input in_syn_t  [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                           i_in_inc,
  input logic     [              1:0]                                           i_xupd_busy,

  // Lane information for zf_xupd
  output rx_addr_t [1:0] o_lane_base,
  output iter_t    [1:0] o_lane_iter,
  output logic     [1:0] o_half_start,
  output logic     [1:0] o_half_inner,

  // Block counters
  output logic                         o_blk_decoded,
  output logic                         o_blk_undecoded,
  output logic                         o_blk_cut,
  output logic                         o_blk_clean,
  output logic [ SCHED_IN_COUNT_W-1:0] o_uncorr_inner,
  output logic [SCHED_OUT_COUNT_W-1:0] o_uncorr_outer
);

  localparam int IN_COUNT_W = SCHED_IN_COUNT_W;
  localparam int OUT_COUNT_W = SCHED_OUT_COUNT_W;
  localparam int ENGINE_COUNT_W = $clog2(INNER_ENGINES + 1);
  localparam int IN_INDEX_W = $clog2(IN_GROUP_CW);
  localparam int OUT_INDEX_W = $clog2(OUT_GROUP_CW);

  // ==========================================================================
  // Control
  // ==========================================================================

  logic                              blk_clean;
  logic                              slot_end;
  logic                              boundary;
  logic     [1:0]                    slot_inner;
  logic                              relock;
  logic     [1:0]                    enter;
  iter_t                             enter_iterations;
  rx_addr_t                          enter_base;
  logic     [1:0]                    load;

  logic     [1:0]                    lane_in_read;
  logic     [1:0][SCHED_GROUP_W-1:0] lane_group;
  logic     [1:0][SCHED_GROUP_W-1:0] lane_offset;
  logic     [1:0]                    lane_kes_read;
  logic     [1:0]                    lane_kes_send;
  logic     [1:0][  SCHED_KES_W-1:0] lane_kes_index;
  logic     [1:0]                    lane_occupied;
  logic     [1:0]                    lane_inner_half;
  logic     [1:0]                    lane_final_half;
  logic     [1:0]                    lane_last_iter;
  logic     [1:0]                    lane_stop;
  logic     [1:0]                    lane_cut;
  logic     [1:0]                    lane_stepped;
  logic     [1:0]                    lane_read_done;
  iter_t    [1:0]                    lane_iter;
  rx_addr_t [1:0]                    lane_base;
  logic     [1:0]                    lane_half_start;
  logic     [1:0]                    lane_commit;
  logic     [1:0]                    lane_discard;
  logic     [1:0]                    lane_report;
  logic     [1:0]                    lane_report_cut;
  logic     [1:0][   IN_COUNT_W-1:0] lane_report_inner;
  logic     [1:0][  OUT_COUNT_W-1:0] lane_report_outer;

  assign blk_clean = !(|i_syn_in) && !(|i_syn_out);

  zf_sched_ctrl u_ctrl (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_word_valid       (i_word_valid),
    .i_word_relock      (i_word_relock),
    .i_blk_valid        (i_blk_valid),
    .i_blk_admit        (i_blk_admit),
    .i_blk_clean        (blk_clean),
    .i_blk_cfg          (i_blk_cfg),
    .i_blk_base         (i_blk_base),
    .i_lane_occupied    (lane_occupied),
    .i_lane_inner_half  (lane_inner_half),
    .i_lane_final_half  (lane_final_half),
    .i_lane_last_iter   (lane_last_iter),
    .i_lane_stop        (lane_stop),
    .i_lane_cut         (lane_cut),
    .i_lane_stepped     (lane_stepped),
    .i_lane_read_done   (lane_read_done),
    .i_lane_report      (lane_report),
    .i_lane_report_cut  (lane_report_cut),
    .i_lane_report_inner(lane_report_inner),
    .i_lane_report_outer(lane_report_outer),
    .o_slot_end         (slot_end),
    .o_boundary         (boundary),
    .o_slot_inner       (slot_inner),
    .o_relock           (relock),
    .o_enter            (enter),
    .o_enter_iterations (enter_iterations),
    .o_enter_base       (enter_base),
    .o_load             (load),
    .o_blk_decoded      (o_blk_decoded),
    .o_blk_undecoded    (o_blk_undecoded),
    .o_blk_cut          (o_blk_cut),
    .o_blk_clean        (o_blk_clean),
    .o_uncorr_inner     (o_uncorr_inner),
    .o_uncorr_outer     (o_uncorr_outer)
  );

  // ==========================================================================
  // Group ports
  // ==========================================================================

  // Any sub-port of a group can carry any codeword of the group. The
  // sub-ports of one cycle name distinct codewords, so a codeword takes its
  // increment from the sub-port that names it and the others add nothing.
  // The last half of a block takes no increments: its banks are not read
  // again and may already hold the next block.
  logic     [1:0][     IN_CW-1:0]                 in_inc_hit;
  logic     [1:0][    OUT_CW-1:0]                 out_inc_hit;
  in_syn_t  [1:0][     IN_CW-1:0]                 in_inc_syn;
  out_syn_t [1:0][    OUT_CW-1:0]                 out_inc_syn;

  // Increment data of each lane, zero while its sub-port carries nothing for
  // that lane
  in_syn_t  [1:0][UPD_GROUPS-1:0][GROUP_RATE-1:0] in_port_syn;
  out_syn_t [1:0][UPD_GROUPS-1:0][GROUP_RATE-1:0] out_port_syn;
  logic     [1:0][UPD_GROUPS-1:0][GROUP_RATE-1:0] in_port_take;
  logic     [1:0][UPD_GROUPS-1:0][GROUP_RATE-1:0] out_port_take;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int g = 0; g < UPD_GROUPS; g++) begin
        for (int k = 0; k < GROUP_RATE; k++) begin
          in_port_take[lane][g][k] = i_in_inc_valid[g][k]
              && (i_in_inc_lane[g][k] == lane_t'(lane)) && !lane_final_half[lane];
          out_port_take[lane][g][k] = i_out_inc_valid[g][k]
              && (i_out_inc_lane[g][k] == lane_t'(lane));
          in_port_syn[lane][g][k] = in_port_take[lane][g][k] ? i_in_inc[g][k] : '0;
          out_port_syn[lane][g][k] = out_port_take[lane][g][k] ? i_out_inc[g][k] : '0;
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int c = 0; c < IN_CW; c++) begin
        int group;
        group               = c / IN_GROUP_CW;
        in_inc_syn[lane][c] = '0;
        in_inc_hit[lane][c] = 1'b0;
        for (int k = 0; k < GROUP_RATE; k++) begin
          if (in_port_take[lane][group][k]
              && (i_in_inc_index[group][k] == IN_INDEX_W'(c % IN_GROUP_CW))) begin
            in_inc_syn[lane][c] |= in_port_syn[lane][group][k];
            in_inc_hit[lane][c] = 1'b1;
          end
        end
      end
      for (int c = 0; c < OUT_CW; c++) begin
        int group;
        group                = c % UPD_GROUPS;
        out_inc_syn[lane][c] = '0;
        out_inc_hit[lane][c] = 1'b0;
        for (int k = 0; k < GROUP_RATE; k++) begin
          if (out_port_take[lane][group][k]
              && (i_out_inc_index[group][k] == OUT_INDEX_W'(c / UPD_GROUPS))) begin
            out_inc_syn[lane][c] |= out_port_syn[lane][group][k];
            out_inc_hit[lane][c] = 1'b1;
          end
        end
      end
    end
  end

  logic [1:0] in_inc_lane;
  logic [1:0] out_inc_lane;
  logic [1:0] in_clear_lane;
  logic [1:0] out_clear_lane;
  logic [1:0] lane_update;

  always_comb begin
    in_inc_lane  = '0;
    out_inc_lane = '0;
    for (int g = 0; g < UPD_GROUPS; g++) begin
      for (int k = 0; k < GROUP_RATE; k++) begin
        if (i_in_inc_valid[g][k]) in_inc_lane[i_in_inc_lane[g][k]] = 1'b1;
        if (i_out_inc_valid[g][k]) out_inc_lane[i_out_inc_lane[g][k]] = 1'b1;
      end
    end
    in_clear_lane  = '0;
    out_clear_lane = '0;
    if (|i_in_clear_valid) in_clear_lane[i_in_clear_lane] = 1'b1;
    if (i_out_clear_valid) out_clear_lane[i_out_clear_lane] = 1'b1;
    lane_update = in_inc_lane | out_inc_lane | in_clear_lane | out_clear_lane;
  end

  // ==========================================================================
  // Clears
  // ==========================================================================

  // Inner clears name codewords, and the reading bank has moved four places
  // per read step. A last outer half leaves its outer bank alone and counts
  // its solved codewords in the lane.
  logic [         IN_CW-1:0]             in_clear_pos;
  logic [               1:0][ IN_CW-1:0] in_clear;
  logic [               1:0][OUT_CW-1:0] out_clear;
  logic [ENGINE_COUNT_W-1:0]             in_clear_count;

  always_comb begin
    in_clear_pos   = '0;
    in_clear_count = '0;
    for (int e = 0; e < INNER_ENGINES; e++) begin
      if (i_in_clear_valid[e]) begin
        in_clear_pos[i_in_clear_cw[e]-in_cw_t'({lane_offset[i_in_clear_lane], 2'b00})] = 1'b1;
      end
      in_clear_count = in_clear_count + ENGINE_COUNT_W'(i_in_clear_valid[e]);
    end
    for (int lane = 0; lane < 2; lane++) begin
      in_clear[lane]  = (i_in_clear_lane == lane_t'(lane)) ? in_clear_pos : '0;
      out_clear[lane] = '0;
      if (i_out_clear_valid && (i_out_clear_lane == lane_t'(lane)) && !lane_final_half[lane]) begin
        out_clear[lane][i_out_clear_cw] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Lane banks
  // ==========================================================================

  in_syn_t  [1:0][INNER_ENGINES-1:0] in_head;
  out_syn_t [1:0][     KES_RATE-1:0] kes_head;
  logic     [1:0]                    in_zero;
  logic     [1:0]                    out_zero;

  for (genvar lane = 0; lane < 2; lane++) begin : g_bank
    zf_syn_bank #(
      .NUM_CW(IN_CW),
      .SYN_W ($bits(in_syn_t)),
      .STEP  (INNER_ENGINES)
    ) u_inner (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (load[lane]),
      .i_load_syn(i_syn_in),
      .i_rotate  (lane_in_read[lane]),
      .i_clear   (in_clear[lane]),
      .i_inc     (in_inc_hit[lane]),
      .i_inc_syn (in_inc_syn[lane]),
      .o_head    (in_head[lane]),
      .o_zero    (in_zero[lane])
    );

    zf_syn_bank #(
      .NUM_CW(OUT_CW),
      .SYN_W ($bits(out_syn_t)),
      .STEP  (KES_RATE)
    ) u_outer (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (load[lane]),
      .i_load_syn(i_syn_out),
      .i_rotate  (lane_kes_read[lane]),
      .i_clear   (out_clear[lane]),
      .i_inc     (out_inc_hit[lane]),
      .i_inc_syn (out_inc_syn[lane]),
      .o_head    (kes_head[lane]),
      .o_zero    (out_zero[lane])
    );
  end

  // ==========================================================================
  // Inner read port
  // ==========================================================================

  lane_t                        read_lane;
  in_syn_t [ INNER_ENGINES-1:0] read_head;
  logic    [ INNER_ENGINES-1:0] read_dirty;
  logic    [ENGINE_COUNT_W-1:0] read_dirty_count;

  assign read_lane = lane_t'(lane_in_read[1]);
  assign read_head = in_head[read_lane];

  always_comb begin
    read_dirty_count = '0;
    for (int e = 0; e < INNER_ENGINES; e++) begin
      read_dirty[e]    = (|lane_in_read) && (|read_head[e]);
      read_dirty_count = read_dirty_count + ENGINE_COUNT_W'(read_dirty[e]);
    end
  end

  assign o_in_valid     = |lane_in_read;
  assign o_in_cw_valid  = read_dirty;
  assign o_in_tag.lane  = read_lane;
  assign o_in_tag.iter  = lane_iter[read_lane];
  assign o_in_tag.group = lane_group[read_lane];
  assign o_in_tag.last  = (lane_group[read_lane] == SCHED_GROUP_W'(SCHED_GROUPS - 1));
  assign o_in_syn       = read_head;

  // ==========================================================================
  // Outer decoder state
  // ==========================================================================

  // A commit waits for the done of the half that is open, so the two lanes'
  // outer halves never overlap in the decoder.
  logic outer_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outer_open_r <= 1'b0;
    end else if (o_commit_start) begin
      outer_open_r <= 1'b1;
    end else if (i_outer_done) begin
      outer_open_r <= 1'b0;
    end
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================

  lane_t                   kes_lane;
  logic                    kes_send;
  out_syn_t [KES_RATE-1:0] kes_syn;
  logic     [KES_RATE-1:0] kes_dirty;

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    zf_sched_lane u_lane (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_slot_end        (slot_end),
      .i_boundary        (boundary),
      .i_slot_inner      (slot_inner[lane]),
      .i_relock          (relock),
      .i_enter           (enter[lane]),
      .i_enter_iterations(enter_iterations),
      .i_enter_base      (enter_base),
      .i_busy            (i_xupd_busy[lane]),
      .i_update          (lane_update[lane]),
      .i_outer_done      (i_outer_done && (i_outer_done_lane == lane_t'(lane))),
      .i_outer_idle      (!outer_open_r),
      .i_inner_zero      (in_zero[lane]),
      .i_read_dirty      (lane_in_read[lane] ? read_dirty_count : '0),
      .i_in_clears       ((i_in_clear_lane == lane_t'(lane)) ? in_clear_count : '0),
      .i_kes_dirty       (kes_dirty),
      .i_out_clear       (i_out_clear_valid && (i_out_clear_lane == lane_t'(lane))),
      .i_out_clear_cw    (i_out_clear_cw),
      .o_in_read         (lane_in_read[lane]),
      .o_in_group        (lane_group[lane]),
      .o_kes_read        (lane_kes_read[lane]),
      .o_kes_send        (lane_kes_send[lane]),
      .o_kes_index       (lane_kes_index[lane]),
      .o_in_offset       (lane_offset[lane]),
      .o_occupied        (lane_occupied[lane]),
      .o_inner_half      (lane_inner_half[lane]),
      .o_final_half      (lane_final_half[lane]),
      .o_last_iter       (lane_last_iter[lane]),
      .o_stop            (lane_stop[lane]),
      .o_cut             (lane_cut[lane]),
      .o_stepped         (lane_stepped[lane]),
      .o_read_done       (lane_read_done[lane]),
      .o_iter            (lane_iter[lane]),
      .o_base            (lane_base[lane]),
      .o_half_start      (lane_half_start[lane]),
      .o_commit          (lane_commit[lane]),
      .o_discard         (lane_discard[lane]),
      .o_report          (lane_report[lane]),
      .o_report_cut      (lane_report_cut[lane]),
      .o_report_inner    (lane_report_inner[lane]),
      .o_report_outer    (lane_report_outer[lane])
    );
  end

  // ==========================================================================
  // KES read port
  // ==========================================================================

  // The read port comes straight from the bank heads, so the KES read ends
  // as early as possible before the commit at the slot boundary.
  // Each lane's dirty flags are formed ahead of the lane select, so the zero
  // test of a head runs beside the select and not behind it.
  logic [1:0][KES_RATE-1:0] head_dirty;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int c = 0; c < KES_RATE; c++) begin
        head_dirty[lane][c] = |kes_head[lane][c];
      end
    end
  end

  assign kes_lane = lane_t'(lane_kes_read[1]);
  assign kes_send = |(lane_kes_read & lane_kes_send);
  assign kes_syn = kes_head[kes_lane];
  assign kes_dirty = head_dirty[kes_lane];

  assign o_kes_valid = kes_send;
  assign o_kes_cw_valid = kes_dirty & {KES_RATE{kes_send}};
  assign o_kes_lane = kes_lane;
  assign o_kes_index = lane_kes_index[kes_lane];
  assign o_kes_syn = kes_syn;
  assign o_kes_first = kes_send && (lane_kes_index[kes_lane] == '0);
  assign o_kes_last = kes_send && (lane_kes_index[kes_lane] == SCHED_KES_W'(SCHED_KES_READS - 1));

  // ==========================================================================
  // Half control
  // ==========================================================================

  assign o_commit_start = |lane_commit;
  assign o_commit_lane = lane_t'(lane_commit[1]);
  assign o_discard_valid = |lane_discard;
  assign o_discard_lane = lane_t'(lane_discard[1]);
  assign o_lane_base = lane_base;
  assign o_lane_iter = lane_iter;
  assign o_half_start = lane_half_start;
  assign o_half_inner = lane_half_start & slot_inner;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_one_inner_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(lane_in_read));

  a_one_kes_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(lane_kes_read));

  // Increments reach a lane in its inner half (outer syndromes) or its outer
  // half (inner syndromes), clears in the other one.
  a_in_inc_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (in_inc_lane & lane_inner_half & ~lane_final_half) == '0);

  a_out_inc_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (out_inc_lane & ~lane_inner_half) == '0);

  a_in_clear_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (in_clear_lane & ~lane_inner_half) == '0);

  a_out_clear_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (out_clear_lane & lane_inner_half) == '0);

  // The sub-ports of a group name distinct codewords of a lane in a cycle.
  for (genvar g = 0; g < UPD_GROUPS; g++) begin : g_port_check
    for (genvar k = 1; k < GROUP_RATE; k++) begin : g_sub
      for (genvar j = 0; j < k; j++) begin : g_before
        a_in_port_distinct :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            i_in_inc_valid[g][k] && i_in_inc_valid[g][j] && (i_in_inc_lane[g][k] == i_in_inc_lane[g][j])
            |-> i_in_inc_index[g][k] != i_in_inc_index[g][j]);

        a_out_port_distinct :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            i_out_inc_valid[g][k] && i_out_inc_valid[g][j]
            && (i_out_inc_lane[g][k] == i_out_inc_lane[g][j])
            |-> i_out_inc_index[g][k] != i_out_inc_index[g][j]);
      end
    end
  end

  a_no_update_without_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lane_update & ~lane_occupied) == '0);

  // A lane reads its inner bank only with its own updates landed.
  a_inner_read_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
    |lane_in_read
  ) |-> (i_xupd_busy & lane_in_read) == '0);

  // A clean block loads as all-zero banks, seen two cycles on. The reset
  // stands in the antecedent as in the latency checks of the receive path.
  for (genvar lane = 0; lane < 2; lane++) begin : g_load_check
    a_load_clean :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        load[lane] && blk_clean && i_rst_n |=> ##1 in_zero[lane] && out_zero[lane]);
  end

  a_one_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(lane_commit));

  a_commit_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit_start |-> !outer_open_r);

  a_done_after_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_outer_done |-> outer_open_r);

  a_commit_or_discard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_commit_start && o_discard_valid));

endmodule
