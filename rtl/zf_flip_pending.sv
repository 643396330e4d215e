// ============================================================================
// zf_flip_pending.sv
// Pending flips per block tag and the late check
// ============================================================================

module zf_flip_pending
  import zf_pkg::*;
(
  input  logic                                        i_clk,
  input  logic                                        i_rst_n,
  // Accepted flips and block tags
  input  logic     [ BLK_TAGS-1:0][FLIP_ACCEPT_W-1:0] i_flip_accept,
  input  logic                                        i_tag_arm,
  input  blk_tag_t                                    i_tag_arm_tag,
  input  rx_addr_t                                    i_tag_arm_base,
  // Landings of the engines
  input  logic     [RX_MACROS-1:0]                    i_land,
  input  logic     [RX_MACROS-1:0]                    i_land_two,
  input  blk_tag_t [RX_MACROS-1:0]                    i_land_tag,
  // Word presented to the store, whose old word is read two cycles later
  input  logic                                        i_read_ahead,
  input  rx_addr_t                                    i_read_addr,
  // Error event
  output logic                                        o_err_flip_late
);

  // A tag's pending flips sit in the flip stores (592 positions), the take
  // registers (8), the queues (208) and the engine operations (104).
  localparam int PENDING_W = 10;
  localparam int DOWN_W = $clog2(2 * RX_MACROS + 1);
  localparam int SUM_W = PENDING_W + 2;

  typedef logic [PENDING_W-1:0] pending_t;
  typedef logic [DOWN_W-1:0] down_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [BLK_TAGS-1:0] tag_mask_t;

  // ==========================================================================
  // Input registers
  // ==========================================================================

  logic      [BLK_TAGS-1:0][FLIP_ACCEPT_W-1:0] accept_r;
  logic                                        arm_r;
  blk_tag_t                                    arm_tag_r;
  rx_addr_t                                    arm_base_r;
  tag_mask_t                                   arm_onehot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_r <= '0;
      arm_r    <= 1'b0;
    end else begin
      accept_r <= i_flip_accept;
      arm_r    <= i_tag_arm;
    end
  end

  always_ff @(posedge i_clk) begin
    arm_tag_r  <= i_tag_arm_tag;
    arm_base_r <= i_tag_arm_base;
  end

  always_comb begin
    arm_onehot            = '0;
    arm_onehot[arm_tag_r] = arm_r;
  end

  // ==========================================================================
  // Landings by tag
  // ==========================================================================

  // The landings of a cycle are summed into a register, so that a landing
  // reaches its count two cycles after its write. Each sum is a balanced
  // tree over the macros, held as a heap with the macros at its leaves.
  localparam int LEAVES = 1 << $clog2(RX_MACROS);

  down_t [BLK_TAGS-1:0] down_r;
  down_t [BLK_TAGS-1:0] down_nxt;

  always_comb begin
    down_t [2*LEAVES-1:1] node;
    for (int t = 0; t < BLK_TAGS; t++) begin
      node = '0;
      for (int m = 0; m < RX_MACROS; m++) begin
        if (i_land[m] && (i_land_tag[m] == blk_tag_t'(t))) begin
          node[LEAVES+m] = DOWN_W'(1) + DOWN_W'(i_land_two[m]);
        end
      end
      for (int n = LEAVES - 1; n >= 1; n--) begin
        node[n] = node[2*n] + node[2*n+1];
      end
      down_nxt[t] = node[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      down_r <= '0;
    end else begin
      down_r <= down_nxt;
    end
  end

  // ==========================================================================
  // Pending counts
  // ==========================================================================

  // An arm starts its tag from the flips accepted with it. The count of the
  // tag's previous block is dropped, so that a flip lost ahead of the
  // engines marks only its own block late. A landing that would take a count
  // below zero leaves it at zero.
  pending_t [BLK_TAGS-1:0] pending_r;
  pending_t [BLK_TAGS-1:0] pending_nxt;
  sum_t     [BLK_TAGS-1:0] pending_sum;

  always_comb begin
    for (int t = 0; t < BLK_TAGS; t++) begin
      pending_sum[t] = sum_t'({1'b0, pending_r[t]}) + sum_t'({1'b0, accept_r[t]}) -
          sum_t'({1'b0, down_r[t]});
      if (arm_onehot[t]) begin
        pending_nxt[t] = pending_t'(accept_r[t]);
      end else if (pending_sum[t] < 0) begin
        pending_nxt[t] = '0;
      end else begin
        pending_nxt[t] = pending_t'(pending_sum[t]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= pending_nxt;
    end
  end

  // ==========================================================================
  // Armed bases and the check
  // ==========================================================================

  // The base is compared with the word presented two cycles before its read.
  // The match is checked two cycles after the read, against counts that hold
  // every landing up to the cycle before the read and none from the read on.
  rx_addr_t  [BLK_TAGS-1:0] base_r;
  tag_mask_t                armed_r;
  tag_mask_t                match;
  tag_mask_t                match_r;
  tag_mask_t                read_r;
  tag_mask_t                check_r;
  tag_mask_t                pending_any;
  logic                     flip_late_r;

  always_comb begin
    for (int t = 0; t < BLK_TAGS; t++) begin
      match[t]       = i_read_ahead && armed_r[t] && (i_read_addr == base_r[t]);
      pending_any[t] = (pending_r[t] != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r     <= '0;
      match_r     <= '0;
      read_r      <= '0;
      check_r     <= '0;
      flip_late_r <= 1'b0;
    end else begin
      armed_r     <= arm_onehot | (armed_r & ~match);
      match_r     <= match;
      read_r      <= match_r;
      check_r     <= read_r;
      flip_late_r <= ((check_r & pending_any) != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < BLK_TAGS; t++) begin
      if (arm_onehot[t]) base_r[t] <= arm_base_r;
    end
  end

  assign o_err_flip_late = flip_late_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    a_down_width :
    assert (2 * RX_MACROS < (1 << DOWN_W))
    else $fatal(1, "zf_flip_pending: the landing sum cannot hold two landings per macro");
  end

  a_arm_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tag_arm |-> !$isunknown(
    {i_tag_arm_tag, i_tag_arm_base}
  ) && (int'(i_tag_arm_base) < RX_DELAY))
  else $error("zf_flip_pending: tag armed with an unknown base or one beyond the store");

  // Blocks are read 2,652 words after their first word and admitted at least
  // 816 words apart, so a tag comes back only after its last block was read.
  a_tag_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arm_r |-> !armed_r[arm_tag_r])
  else $error("zf_flip_pending: tag %0d armed again before its block was read", arm_tag_r);

  a_bases_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(match) <= 1)
  else $error("zf_flip_pending: two armed tags share a base");

  for (genvar t = 0; t < BLK_TAGS; t++) begin : g_count_check
    a_no_landing_ahead :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !arm_onehot[t] |-> pending_sum[t] >= 0)
    else $error("zf_flip_pending: tag %0d landed more flips than were accepted", t);

    a_pending_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_sum[t] < (1 << PENDING_W))
    else $error("zf_flip_pending: tag %0d holds more pending flips than its count", t);
  end
`endif

endmodule
