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
  input  logic                                      i_clk,
  input  logic                                      i_rst_n,
  // Accepted crossings of one result, any group
  input  logic        [     ITEMS-1:0]              i_cross_valid,
  input  cross_item_t [     ITEMS-1:0]              i_cross_item,
  // Group port
  output logic        [GROUP_RATE-1:0]              o_inc_valid,
  output lane_t       [GROUP_RATE-1:0]              o_inc_lane,
  output logic        [GROUP_RATE-1:0][INDEX_W-1:0] o_inc_index,
  output logic        [GROUP_RATE-1:0][  SYN_W-1:0] o_inc,
  // Lane activity
  output logic        [           1:0]              o_busy
);

  localparam int LEVEL_W = $clog2(DEPTH + 1);
  localparam int RANK_W = $clog2(ITEMS + 1);

  // ==========================================================================
  // Crossings of this group
  // ==========================================================================

  // Inner codewords 32g to 32g+31 take the index from the low bits, outer
  // codewords with cw mod 8 = g from the bits above the group.
  logic [ ITEMS-1:0]             match;
  logic [ ITEMS-1:0][RANK_W-1:0] rank;
  logic [RANK_W-1:0]             arrivals;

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

  // A ring of DEPTH entries. The head leaves in every cycle in which it is
  // valid, and the crossings of the cycle are written behind the tail in
  // slot order, each entry by at most one of them. The group budget bounds
  // the crossings of a half, and a half drains before the next half of its
  // kind begins, so the ring holds the budget.

  localparam int PTR_W = $clog2(DEPTH);
  localparam int SUM_W = PTR_W + 1;

  logic  [  PTR_W-1:0]              read_r;
  logic  [  PTR_W-1:0]              write_r;
  logic  [LEVEL_W-1:0]              level_r;
  logic  [  DEPTH-1:0]              valid_r;
  logic  [  LEVEL_W:0]              level_nxt;
  logic                             pop;
  logic  [  ITEMS-1:0][  PTR_W-1:0] slot;
  logic  [  DEPTH-1:0]              written;
  lane_t [  DEPTH-1:0]              lane_r;
  logic  [  DEPTH-1:0][INDEX_W-1:0] index_r;
  logic  [  DEPTH-1:0][  DEG_W-1:0] degree_r;
  lane_t [  DEPTH-1:0]              lane_nxt;
  logic  [  DEPTH-1:0][INDEX_W-1:0] index_nxt;
  logic  [  DEPTH-1:0][  DEG_W-1:0] degree_nxt;

  function automatic logic [PTR_W-1:0] ring_add(logic [PTR_W-1:0] base, logic [RANK_W-1:0] step);
    logic [SUM_W+RANK_W-1:0] sum;
    sum = (SUM_W + RANK_W)'(base) + (SUM_W + RANK_W)'(step);
    if (sum >= (SUM_W + RANK_W)'(DEPTH)) sum = sum - (SUM_W + RANK_W)'(DEPTH);
    return PTR_W'(sum);
  endfunction

  assign pop       = (level_r != '0);
  assign level_nxt = (LEVEL_W + 1)'(level_r) - (LEVEL_W + 1)'(pop) + (LEVEL_W + 1)'(arrivals);

  always_comb begin
    for (int x = 0; x < ITEMS; x++) begin
      slot[x] = ring_add(write_r, rank[x]);
    end
    written    = '0;
    lane_nxt   = '0;
    index_nxt  = '0;
    degree_nxt = '0;
    for (int e = 0; e < DEPTH; e++) begin
      for (int x = 0; x < ITEMS; x++) begin
        if (match[x] && (slot[x] == PTR_W'(e))) begin
          written[e]    = 1'b1;
          lane_nxt[e]   = lane_nxt[e] | i_cross_item[x].lane;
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r  <= '0;
      write_r <= '0;
      level_r <= '0;
      valid_r <= '0;
    end else begin
      read_r  <= pop ? ring_add(read_r, RANK_W'(1)) : read_r;
      write_r <= ring_add(write_r, arrivals);
      level_r <= LEVEL_W'(level_nxt);
      for (int e = 0; e < DEPTH; e++) begin
        if (written[e]) begin
          valid_r[e] <= 1'b1;
        end else if (pop && (read_r == PTR_W'(e))) begin
          valid_r[e] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (written[e]) begin
        lane_r[e]   <= lane_nxt[e];
        index_r[e]  <= index_nxt[e];
        degree_r[e] <= degree_nxt[e];
      end
    end
  end

  // Head copy. The head is also kept in a register of its own, so the power
  // unit starts from a flop rather than from the ring read. It takes the
  // stored entry behind the head, or, when none is left, the first crossing
  // of the cycle, found by a priority pick rather than through the slots.
  logic  [  PTR_W-1:0] next_read;
  logic                stored_behind;
  lane_t               first_lane;
  logic  [INDEX_W-1:0] first_index;
  logic  [  DEG_W-1:0] first_degree;
  lane_t               head_lane_r;
  logic  [INDEX_W-1:0] head_index_r;
  logic  [  DEG_W-1:0] head_degree_r;

  assign next_read     = pop ? ring_add(read_r, RANK_W'(1)) : read_r;
  assign stored_behind = (level_r > LEVEL_W'(1));

  always_comb begin
    logic seen;
    seen         = 1'b0;
    first_lane   = '0;
    first_index  = '0;
    first_degree = '0;
    for (int x = 0; x < ITEMS; x++) begin
      if (match[x] && !seen) begin
        first_lane   = i_cross_item[x].lane;
        first_degree = DEG_W'(i_cross_item[x].degree);
        if (OUTER_BANK) first_index = INDEX_W'(i_cross_item[x].target[5:3]);
        else first_index = INDEX_W'(i_cross_item[x].target[4:0]);
      end
      seen = seen || match[x];
    end
  end

  always_ff @(posedge i_clk) begin
    if (stored_behind) begin
      head_lane_r   <= lane_r[next_read];
      head_index_r  <= index_r[next_read];
      head_degree_r <= degree_r[next_read];
    end else begin
      head_lane_r   <= first_lane;
      head_index_r  <= first_index;
      head_degree_r <= first_degree;
    end
  end

  // ==========================================================================
  // Power unit and port register
  // ==========================================================================

  logic                power_valid_r;
  lane_t               power_lane_r;
  logic  [INDEX_W-1:0] power_index_r;
  logic  [  SYN_W-1:0] power;
  logic                inc_valid_r;
  lane_t               inc_lane_r;
  logic  [INDEX_W-1:0] inc_index_r;
  logic  [  SYN_W-1:0] inc_r;

  if (OUTER_BANK) begin : g_power12
    zf_xupd_power12 u_power (
      .i_clk   (i_clk),
      .i_degree(out_deg_t'(head_degree_r)),
      .o_inc   (power)
    );
  end else begin : g_power10
    zf_xupd_power10 u_power (
      .i_clk   (i_clk),
      .i_degree(in_deg_t'(head_degree_r)),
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
    power_lane_r  <= head_lane_r;
    power_index_r <= head_index_r;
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
        if (valid_r[e] && (lane_r[e] == lane_t'(lane))) o_busy[lane] = 1'b1;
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

  a_valid_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(valid_r) == level_r)
  else $error("zf_xupd_group: entry valid bits disagree with the level");

  a_head_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (level_r != '0) |->
    ((head_lane_r == lane_r[read_r]) && (head_index_r == index_r[read_r]) &&
     (head_degree_r == degree_r[read_r])))
  else $error("zf_xupd_group: head copy differs from the head entry");

  a_fifo_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_nxt <= (LEVEL_W + 1)'(DEPTH))
  else $error("zf_xupd_group: group %0d holds more crossings than its budget", GROUP);
`endif

endmodule
