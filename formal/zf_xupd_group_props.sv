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
  input logic                                         i_clk,
  input logic                                         i_rst_n,
  input logic        [        ITEMS-1:0]              i_cross_valid,
  input cross_item_t [        ITEMS-1:0]              i_cross_item,
  input logic        [   GROUP_RATE-1:0]              i_inc_valid,
  input lane_t       [   GROUP_RATE-1:0]              i_inc_lane,
  input logic        [   GROUP_RATE-1:0][INDEX_W-1:0] i_inc_index,
  input logic        [              1:0]              i_busy,
  // Crossing to follow, free in the proof and random in simulation
  input logic                                         i_watch,
  input logic        [$clog2(ITEMS)-1:0]              i_watch_slot
);

  localparam int COUNT_W = $clog2(ITEMS + DEPTH + 4) + 1;
  localparam int QUIET = DEPTH + 3;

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
  // Owed crossings
  // ==========================================================================

  logic [COUNT_W-1:0] owed_r;
  logic [COUNT_W-1:0] leaving;
  logic [COUNT_W-1:0] quiet_r;

  assign leaving = COUNT_W'(i_inc_valid[0]);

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
      if (ahead_r == '0) watching_r <= 1'b0;
      else ahead_r <= ahead_r - COUNT_W'(1);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Nothing leaves that is not owed, the watched crossing leaves with its own
  // lane and codeword, every crossing has left a fixed time after the last
  // arrival, and busy covers every crossing owed.
  `ZF_PROPERTY(p_nothing_extra, 1'b1, leaving <= owed_r)
  `ZF_PROPERTY(p_watched_leaves, watching_r && (leaving != '0) && (ahead_r == '0),
               (i_inc_lane[0] == watch_lane_r) && (i_inc_index[0] == watch_index_r))
  `ZF_PROPERTY(p_watched_owed, watching_r, ahead_r < owed_r)
  `ZF_PROPERTY(p_drained, quiet_r == COUNT_W'(QUIET), owed_r == '0)
  `ZF_PROPERTY(p_busy_owed, owed_r != '0, i_busy != '0)

endmodule
