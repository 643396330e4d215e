// ============================================================================
// zf_xupd_group_props.sv
// Conservation properties of one group port
// ============================================================================

`include "zf_fv_macros.svh"

module zf_xupd_group_props
  import zf_pkg::*;
  import zf_xupd_pkg::*;
#(
  parameter  bit OUTER_BANK = 1'b1,
  parameter  int GROUP      = 0,
  localparam int ITEMS      = OUTER_BANK ? IN_ITEMS : OUT_ITEMS,
  localparam int DEPTH      = OUTER_BANK ? GROUP_BUDGET_IN : GROUP_BUDGET_OUT,
  localparam int INDEX_W    = OUTER_BANK ? OUT_INDEX_W : IN_INDEX_W
) (
  input logic                                            i_clk,
  input logic                                            i_rst_n,
  input logic        [        ITEMS-1:0]                 i_cross_valid,
  input cross_item_t [        ITEMS-1:0]                 i_cross_item,
  input logic        [   GROUP_RATE-1:0]                 i_inc_valid,
  input lane_t       [   GROUP_RATE-1:0]                 i_inc_lane,
  input logic        [   GROUP_RATE-1:0][   INDEX_W-1:0] i_inc_index,
  // Joins of the head copies, a cycle ahead of the port
  input logic        [   GROUP_RATE-1:0][GROUP_RATE-1:0] i_join,
  input logic        [              1:0]                 i_busy,
  // Crossing to follow, free in the proof and random in simulation
  input logic                                            i_watch,
  input logic        [$clog2(ITEMS)-1:0]                 i_watch_slot
);

  localparam int RATE = GROUP_RATE;
  localparam int COUNT_W = $clog2(ITEMS + DEPTH + 4) + 1;
  localparam int QUIET = (DEPTH + RATE - 1) / RATE + 1;

  // ==========================================================================
  // Crossings of the group and their ranks
  // ==========================================================================

  logic [  ITEMS-1:0]              match;
  logic [  ITEMS-1:0][COUNT_W-1:0] rank;
  logic [COUNT_W-1:0]              arrivals;
  logic [  ITEMS-1:0][INDEX_W-1:0] item_index;

  always_comb begin
    arrivals = '0;
    for (int x = 0; x < ITEMS; x++) begin
      if (OUTER_BANK) begin
        match[x]      = i_cross_valid[x] && (i_cross_item[x].target[2:0] == 3'(GROUP));
        item_index[x] = INDEX_W'(i_cross_item[x].target[5:3]);
      end else begin
        match[x]      = i_cross_valid[x] && (i_cross_item[x].target[7:5] == 3'(GROUP));
        item_index[x] = INDEX_W'(i_cross_item[x].target[4:0]);
      end
      rank[x]  = arrivals;
      arrivals = arrivals + COUNT_W'(match[x]);
    end
  end

  // ==========================================================================
  // Leaving crossings
  // ==========================================================================

  // The k-th oldest crossing of a cycle leaves on sub-port k, or, when it
  // joined an earlier crossing of its codeword, on that one's sub-port. The
  // joins are taken from the head copies and delayed to the port here.
  logic [   RATE-1:0][RATE-1:0] join_q;
  logic [   RATE-1:0]           present;
  logic [   RATE-1:0][RATE-1:0] carrier;
  logic [COUNT_W-1:0]           leaving;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) join_q <= '0;
    else join_q <= i_join;
  end

  always_comb begin
    leaving = '0;
    for (int k = 0; k < RATE; k++) begin
      present[k] = i_inc_valid[k] || (join_q[k] != '0);
      carrier[k] = (join_q[k] != '0) ? join_q[k] : RATE'(1 << k);
      leaving    = leaving + COUNT_W'(present[k]);
    end
  end

  // ==========================================================================
  // Owed crossings
  // ==========================================================================

  logic [COUNT_W-1:0] owed_r;
  logic [COUNT_W-1:0] quiet_r;

  // The group budget bounds what a group holds: crossings owed and arriving
  // never pass the FIFO depth.
  `ZF_ASSUME(a_budget_bounds_group, owed_r + arrivals <= COUNT_W'(DEPTH))

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r  <= '0;
      quiet_r <= '0;
    end else begin
      owed_r <= owed_r + arrivals - leaving;
      if (arrivals != '0) quiet_r <= '0;
      else if (quiet_r != COUNT_W'(QUIET)) quiet_r <= quiet_r + COUNT_W'(1);
    end
  end

  // ==========================================================================
  // Watched crossing
  // ==========================================================================

  // One crossing is followed to the port. Crossings of a group leave in
  // arrival order, so it is the one that leaves once all crossings owed ahead
  // of it have left.
  logic                      watching_r;
  logic  [      COUNT_W-1:0] ahead_r;
  lane_t                     watch_lane_r;
  logic  [      INDEX_W-1:0] watch_index_r;
  logic                      watch_start;
  logic                      watch;
  logic  [$clog2(ITEMS)-1:0] watch_slot;

  // The proof picks the crossing through free inputs; simulation picks one
  // at random, since a bind has no free inputs to offer.
`ifdef ZF_FORMAL
  assign watch      = i_watch;
  assign watch_slot = i_watch_slot;
`else
  always @(negedge i_clk) begin
    watch      <= ($urandom_range(0, 3) == 0);
    watch_slot <= $clog2(ITEMS)'($urandom());
  end
`endif

  assign watch_start = i_rst_n && !watching_r && watch && match[watch_slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watching_r <= 1'b0;
      ahead_r    <= '0;
    end else if (watch_start) begin
      watching_r    <= 1'b1;
      ahead_r       <= owed_r - leaving + rank[watch_slot];
      watch_lane_r  <= i_cross_item[watch_slot].lane;
      watch_index_r <= item_index[watch_slot];
    end else if (watching_r && (leaving != '0)) begin
      if (ahead_r < leaving) watching_r <= 1'b0;
      else ahead_r <= ahead_r - leaving;
    end
  end

  // Sub-port that carries the watched crossing when it leaves
  logic                watch_leaves;
  logic  [   RATE-1:0] watch_carrier;
  logic                watch_valid;
  lane_t               watch_port_lane;
  logic  [INDEX_W-1:0] watch_port_index;

  always_comb begin
    watch_leaves     = watching_r && (ahead_r < leaving);
    watch_carrier    = '0;
    watch_valid      = 1'b0;
    watch_port_lane  = '0;
    watch_port_index = '0;
    for (int k = 0; k < RATE; k++) begin
      if (ahead_r == COUNT_W'(k)) watch_carrier = carrier[k];
    end
    for (int j = 0; j < RATE; j++) begin
      if (watch_carrier[j]) begin
        watch_valid      = i_inc_valid[j];
        watch_port_lane  = i_inc_lane[j];
        watch_port_index = i_inc_index[j];
      end
    end
  end

  // Sub-ports of one cycle that name one codeword of one lane
  logic repeated;

  always_comb begin
    repeated = 1'b0;
    for (int k = 1; k < RATE; k++) begin
      for (int j = 0; j < k; j++) begin
        if (i_inc_valid[k] && i_inc_valid[j] && (i_inc_lane[k] == i_inc_lane[j]) &&
            (i_inc_index[k] == i_inc_index[j])) begin
          repeated = 1'b1;
        end
      end
    end
  end

  // Crossings leave oldest first, so the present positions are the lowest
  logic gapped;

  always_comb begin
    gapped = 1'b0;
    for (int k = 1; k < RATE; k++) begin
      if (present[k] && !present[k-1]) gapped = 1'b1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Nothing leaves that is not owed, the watched crossing leaves with its own
  // lane and codeword, every crossing has left a fixed time after the last
  // arrival, and busy covers every crossing owed. A joined crossing leaves
  // on the sub-port of the crossing it joined, and no two sub-ports of a
  // cycle name one codeword of a lane.
  `ZF_PROPERTY(p_nothing_extra, 1'b1, leaving <= owed_r)
  `ZF_PROPERTY(
    p_watched_leaves, watch_leaves,
    watch_valid && (watch_port_lane == watch_lane_r) && (watch_port_index == watch_index_r))
  `ZF_PROPERTY(p_watched_owed, watching_r, ahead_r < owed_r)
  `ZF_PROPERTY(p_drained, quiet_r == COUNT_W'(QUIET), owed_r == '0)
  `ZF_PROPERTY(p_busy_owed, owed_r != '0, i_busy != '0)
  `ZF_PROPERTY(p_sub_ports_distinct, 1'b1, !repeated)
  `ZF_PROPERTY(p_oldest_first, 1'b1, !gapped)

endmodule
