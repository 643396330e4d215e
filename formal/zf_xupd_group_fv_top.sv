// ============================================================================
// zf_xupd_group_fv_top.sv
// Conservation proof harness of one group port
// ============================================================================

module zf_xupd_group_fv_top
  import zf_pkg::*;
  import zf_xupd_pkg::*;
#(
  parameter  bit OUTER_BANK = 1'b1,
  localparam int ITEMS      = OUTER_BANK ? IN_ITEMS : OUT_ITEMS,
  localparam int INDEX_W    = OUTER_BANK ? OUT_INDEX_W : IN_INDEX_W,
  localparam int SYN_W      = OUTER_BANK ? $bits(out_syn_t) : $bits(in_syn_t)
) (
  input logic                            i_clk,
  input logic                            i_rst_n,
  input logic        [        ITEMS-1:0] i_cross_valid,
  input cross_item_t [        ITEMS-1:0] i_cross_item,
  input logic                            i_watch,
  input logic        [$clog2(ITEMS)-1:0] i_watch_slot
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
  // Group port of group 0 and its properties
  // ==========================================================================

  // Head flags as the front end forms them: each valid crossing is marked
  // with the number of valid crossings of its group ahead of it.
  localparam int AHEAD_W = $clog2(ITEMS + 1);

  logic [ITEMS-1:0][GROUP_RATE-1:0] cross_head;

  function automatic logic [2:0] group_of(cross_item_t item);
    return OUTER_BANK ? item.target[2:0] : item.target[7:5];
  endfunction

  always_comb begin
    for (int x = 0; x < ITEMS; x++) begin
      logic [AHEAD_W-1:0] ahead;
      ahead = '0;
      for (int y = 0; y < x; y++) begin
        if (i_cross_valid[y] && (group_of(i_cross_item[y]) == group_of(i_cross_item[x]))) begin
          ahead = ahead + 1'b1;
        end
      end
      for (int r = 0; r < GROUP_RATE; r++) begin
        cross_head[x][r] = i_cross_valid[x] && (ahead == AHEAD_W'(r));
      end
    end
  end

  logic  [GROUP_RATE-1:0]              inc_valid;
  lane_t [GROUP_RATE-1:0]              inc_lane;
  logic  [GROUP_RATE-1:0][INDEX_W-1:0] inc_index;
  logic  [GROUP_RATE-1:0][  SYN_W-1:0] inc;
  logic  [           1:0]              busy;

  zf_xupd_group #(
    .OUTER_BANK(OUTER_BANK),
    .GROUP     (0)
  ) u_group (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_cross_valid(i_cross_valid),
    .i_cross_item (i_cross_item),
    .i_cross_head (cross_head),
    .o_inc_valid  (inc_valid),
    .o_inc_lane   (inc_lane),
    .o_inc_index  (inc_index),
    .o_inc        (inc),
    .o_busy       (busy)
  );

  zf_xupd_group_props #(
    .OUTER_BANK(OUTER_BANK),
    .GROUP     (0)
  ) u_props (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_cross_valid(i_cross_valid),
    .i_cross_item (i_cross_item),
    .i_inc_valid  (inc_valid),
    .i_inc_lane   (inc_lane),
    .i_inc_index  (inc_index),
    .i_join       (u_group.head_join),
    .i_busy       (busy),
    .i_watch      (i_watch),
    .i_watch_slot (i_watch_slot)
  );

endmodule
