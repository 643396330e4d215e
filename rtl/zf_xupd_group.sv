// ============================================================================
// zf_xupd_group.sv
// Crossing FIFO and power unit of one group port
// ============================================================================

module zf_xupd_group
  import zf_pkg::*;
  import zf_xupd_pkg::*;
#(
    parameter  bit OUTER_BANK = 1'b1,
    parameter  int GROUP      = 0,
    localparam int ITEMS      = OUTER_BANK ? IN_ITEMS : OUT_ITEMS,
    localparam int DEPTH      = OUTER_BANK ? GROUP_BUDGET_IN : GROUP_BUDGET_OUT,
    localparam int INDEX_W    = OUTER_BANK ? OUT_INDEX_W : IN_INDEX_W,
    localparam int DEG_W      = OUTER_BANK ? $bits(out_deg_t) : $bits(in_deg_t),
    localparam int SYN_W      = OUTER_BANK ? $bits(out_syn_t) : $bits(in_syn_t)
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    // Accepted crossings of one result, any group
    input  logic        [     ITEMS-1:0]             i_cross_valid,
    input  cross_item_t [     ITEMS-1:0]             i_cross_item,
    // Group port
    output logic        [GROUP_RATE-1:0]             o_inc_valid,
    output lane_t       [GROUP_RATE-1:0]             o_inc_lane,
    output logic        [GROUP_RATE-1:0][INDEX_W-1:0] o_inc_index,
    output logic        [GROUP_RATE-1:0][  SYN_W-1:0] o_inc,
    // Lane activity
    output logic        [           1:0]             o_busy
);

  localparam int LEVEL_W = $clog2(DEPTH + 1);
  localparam int RANK_W = $clog2(ITEMS + 1);

  // ==========================================================================
  // Crossings of this group
  // ==========================================================================

  // Inner codewords 32g to 32g+31 take the index from the low bits, outer
  // codewords with cw mod 8 = g from the bits above the group.
  logic [ITEMS-1:0]             match;
  logic [ITEMS-1:0][RANK_W-1:0] rank;
  logic [RANK_W-1:0]            arrivals;

  always_comb begin
    arrivals = '0;
    for (int x = 0; x < ITEMS; x++) begin
      if (OUTER_BANK) begin
        match[x] = i_cross_valid[x] && (i_cross_item[x].target[2:0] == 3'(GROUP));
      end else begin
        match[x] = i_cross_valid[x] && (i_cross_item[x].target[7:5] == 3'(GROUP));
      end
      rank[x]  = arrivals;
      arrivals = arrivals + RANK_W'(match[x]);
    end
  end

  // ==========================================================================
  // FIFO
  // ==========================================================================

  // Entry 0 is the head. The head leaves every cycle in which it is valid,
  // the others move down behind it, and the crossings of the cycle are
  // appended in slot order. The group budget bounds the crossings of a half,
  // and a half drains before the next half of its kind begins, so the FIFO
  // holds the budget.

  logic  [LEVEL_W-1:0]              level_r;
  logic  [LEVEL_W-1:0]              kept;
  logic  [LEVEL_W:0]                level_nxt;
  logic                             pop;
  lane_t [  DEPTH-1:0]              lane_r;
  logic  [  DEPTH-1:0][INDEX_W-1:0] index_r;
  logic  [  DEPTH-1:0][  DEG_W-1:0] degree_r;
  lane_t [  DEPTH-1:0]              lane_nxt;
  logic  [  DEPTH-1:0][INDEX_W-1:0] index_nxt;
  logic  [  DEPTH-1:0][  DEG_W-1:0] degree_nxt;

  assign pop       = (level_r != '0);
  assign kept      = level_r - LEVEL_W'(pop);
  assign level_nxt = (LEVEL_W + 1)'(kept) + (LEVEL_W + 1)'(arrivals);

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      if (LEVEL_W'(e) < kept) begin
        if (pop) begin
          lane_nxt[e]   = lane_r[(e+1)%DEPTH];
          index_nxt[e]  = index_r[(e+1)%DEPTH];
          degree_nxt[e] = degree_r[(e+1)%DEPTH];
        end else begin
          lane_nxt[e]   = lane_r[e];
          index_nxt[e]  = index_r[e];
          degree_nxt[e] = degree_r[e];
        end
      end else begin
        lane_nxt[e]   = '0;
        index_nxt[e]  = '0;
        degree_nxt[e] = '0;
        for (int x = 0; x < ITEMS; x++) begin
          if (match[x] && ((LEVEL_W + 1)'(rank[x]) + (LEVEL_W + 1)'(kept) == (LEVEL_W + 1)'(e))) begin
            lane_nxt[e]  = lane_nxt[e] | i_cross_item[x].lane;
            degree_nxt[e] = degree_nxt[e] | DEG_W'(i_cross_item[x].degree);
            if (OUTER_BANK) begin
              index_nxt[e] = index_nxt[e] | INDEX_W'(i_cross_item[x].target[5:3]);
            end else begin
              index_nxt[e] = index_nxt[e] | INDEX_W'(i_cross_item[x].target[4:0]);
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r <= '0;
    end else begin
      level_r <= LEVEL_W'(level_nxt);
    end
  end

  always_ff @(posedge i_clk) begin
    lane_r   <= lane_nxt;
    index_r  <= index_nxt;
    degree_r <= degree_nxt;
  end

  // ==========================================================================
  // Power unit and port register
  // ==========================================================================

  logic               power_valid_r;
  lane_t              power_lane_r;
  logic [INDEX_W-1:0] power_index_r;
  logic [  SYN_W-1:0] power;
  logic               inc_valid_r;
  lane_t              inc_lane_r;
  logic [INDEX_W-1:0] inc_index_r;
  logic [  SYN_W-1:0] inc_r;

  if (OUTER_BANK) begin : g_power12
    zf_xupd_power12 u_power (
        .i_clk   (i_clk),
        .i_degree(out_deg_t'(degree_r[0])),
        .o_inc   (power)
    );
  end else begin : g_power10
    zf_xupd_power10 u_power (
        .i_clk   (i_clk),
        .i_degree(in_deg_t'(degree_r[0])),
        .o_inc   (power)
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      power_valid_r <= 1'b0;
      inc_valid_r   <= 1'b0;
    end else begin
      power_valid_r <= pop;
      inc_valid_r   <= power_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    power_lane_r  <= lane_r[0];
    power_index_r <= index_r[0];
    inc_lane_r    <= power_lane_r;
    inc_index_r   <= power_index_r;
    inc_r         <= power;
  end

  assign o_inc_valid[0] = inc_valid_r;
  assign o_inc_lane[0]  = inc_lane_r;
  assign o_inc_index[0] = inc_index_r;
  assign o_inc[0]       = inc_r;

  // ==========================================================================
  // Lane activity
  // ==========================================================================

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      o_busy[lane] = (power_valid_r && (power_lane_r == lane_t'(lane))) ||
          (inc_valid_r && (inc_lane_r == lane_t'(lane)));
      for (int e = 0; e < DEPTH; e++) begin
        if ((LEVEL_W'(e) < level_r) && (lane_r[e] == lane_t'(lane))) o_busy[lane] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (GROUP_RATE == 1)
    else $fatal(1, "zf_xupd_group: the group port takes one crossing a cycle");
  end

  a_fifo_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_nxt <= (LEVEL_W + 1)'(DEPTH))
  else $error("zf_xupd_group: group %0d holds more crossings than its budget", GROUP);
`endif

endmodule
