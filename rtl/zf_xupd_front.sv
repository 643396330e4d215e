// ============================================================================
// zf_xupd_front.sv
// Position map, count rules and flip store
// ============================================================================

module zf_xupd_front
  import zf_pkg::*;
  import zf_xupd_pkg::*;
#(
  parameter  bit OUTER      = 1'b0,
  localparam int DECODES    = OUTER ? 1 : INNER_ENGINES,
  localparam int POSITIONS  = OUTER ? OUT_POS : IN_POS,
  localparam int ITEMS      = DECODES * POSITIONS,
  localparam int POS_W      = OUTER ? $bits(out_deg_t) : $bits(in_deg_t),
  localparam int COUNT_W    = 4,
  localparam int ITEM_CNT_W = $clog2(ITEMS + 1),
  localparam int ROWS       = OUTER ? OUT_QUEUE_ROWS : IN_QUEUE_ROWS,
  localparam int SIZE       = BANKS * ROWS,
  localparam int PTR_W      = $clog2(SIZE) + 1,
  localparam int CAP_W      = $clog2(INNER_CAP + 1)
) (
  input  logic                                                    i_clk,
  input  logic                                                    i_rst_n,
  // Accepted decodes under the decode rules
  input  logic                                                    i_valid,
  input  lane_t                                                   i_lane,
  input  iter_t                                                   i_iter,
  input  logic        [  TARGET_W-1:0]                            i_cw_base,
  input  logic        [   DECODES-1:0]                            i_dec_valid,
  input  logic        [   DECODES-1:0][   COUNT_W-1:0]            i_dec_count,
  input  logic        [   DECODES-1:0][ POSITIONS-1:0][POS_W-1:0] i_dec_pos,
  // Lane placement in the store
  input  macro_t      [           1:0]                            i_base_macro,
  input  macro_row_t  [           1:0]                            i_base_row,
  // Halves of this kind, for results from the next cycle on
  input  logic        [           1:0]                            i_half_start,
  // Block tag of each lane, for results from this cycle on
  input  blk_tag_t    [           1:0]                            i_lane_tag,
  // Accepted crossings, one slot per position
  output logic        [     ITEMS-1:0]                            o_cross_valid,
  output cross_item_t [     ITEMS-1:0]                            o_cross_item,
  output logic        [     ITEMS-1:0][GROUP_RATE-1:0]            o_cross_head,
  // Flip heads of the flip store, one per bank
  output logic        [     BANKS-1:0]                            o_head_valid,
  output flip_req_t   [     BANKS-1:0]                            o_head_item,
  output macro_t      [     BANKS-1:0]                            o_head_macro,
  input  logic        [     BANKS-1:0]                            i_head_taken,
  output logic        [     PTR_W-1:0]                            o_fill,
  // Flips written into the flip store in this cycle, and their block
  output logic        [     CAP_W-1:0]                            o_store_count,
  output blk_tag_t                                                o_store_tag,
  output logic                                                    o_store_full,
  // Results of the count rules
  output logic        [   DECODES-1:0]                            o_clear_valid,
  output lane_t                                                   o_clear_lane,
  output logic        [   DECODES-1:0][  TARGET_W-1:0]            o_clear_cw,
  output iter_t                                                   o_corr_iter,
  output logic        [ITEM_CNT_W-1:0]                            o_corr_count,
  output logic        [           2:0]                            o_defer_count,
  // Lane activity
  output logic        [           1:0]                            o_busy
);

  localparam int MAP_CW_W = OUTER ? $bits(out_cw_t) : $bits(in_cw_t);
  localparam int POWER_W = OUTER ? IN_M : OUT_M;  // field of the crossing codeword
  localparam int NEED_W = $clog2(OUT_POS + 1);  // one width for both front ends
  localparam int MATCH_W = NEED_W;

  typedef struct packed {
    logic                valid;
    lane_t               lane;
    iter_t               iter;
    logic                epoch;
    blk_tag_t            tag;
    logic [TARGET_W-1:0] cw_base;
    logic [DECODES-1:0]  dec_valid;
    logic [ITEMS-1:0]    item_valid;
  } context_t;

  // Group of the crossing codeword: inner codewords 32g to 32g+31, outer
  // codewords with cw mod 8 = g
  localparam int GROUP_LSB = OUTER ? 5 : 0;

  // ==========================================================================
  // Half epochs
  // ==========================================================================

  // Every group carries the epoch of its lane's half, so the budget of a
  // lane restarts with the first group of a new half however the halves
  // meet in the pipeline.

  logic [1:0] lane_epoch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_epoch_r <= '0;
    end else begin
      lane_epoch_r <= lane_epoch_r ^ i_half_start;
    end
  end

  // ==========================================================================
  // Map pipeline
  // ==========================================================================

  context_t              ctx_in;
  context_t              ctx1_r;
  context_t              ctx2_r;
  context_t              ctx3_r;
  map_item_t [ITEMS-1:0] map_item;

  always_comb begin
    ctx_in           = '0;
    ctx_in.valid     = i_valid;
    ctx_in.lane      = i_lane;
    ctx_in.iter      = i_iter;
    ctx_in.epoch     = lane_epoch_r[i_lane];
    ctx_in.tag       = i_lane_tag[i_lane];
    ctx_in.cw_base   = i_cw_base;
    ctx_in.dec_valid = i_dec_valid;
    for (int e = 0; e < DECODES; e++) begin
      for (int k = 0; k < POSITIONS; k++) begin
        ctx_in.item_valid[e*POSITIONS+k] = i_dec_valid[e] && (i_dec_count[e] > COUNT_W'(k));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx1_r <= '0;
      ctx2_r <= '0;
      ctx3_r <= '0;
    end else begin
      ctx1_r <= ctx_in;
      ctx2_r <= ctx1_r;
      ctx3_r <= ctx2_r;
    end
  end

  // The inner base has its two low bits clear, so the engine index is
  // placed there without an adder.
  for (genvar e = 0; e < DECODES; e++) begin : g_decode
    for (genvar k = 0; k < POSITIONS; k++) begin : g_position
      logic [MAP_CW_W-1:0] map_cw;

      assign map_cw = i_cw_base[MAP_CW_W-1:0] | MAP_CW_W'(e);

      zf_xupd_map #(
        .OUTER(OUTER)
      ) u_map (
        .i_clk (i_clk),
        .i_cw  (map_cw),
        .i_pos (i_dec_pos[e][k]),
        .o_item(map_item[e*POSITIONS+k])
      );
    end
  end

  // ==========================================================================
  // Placement
  // ==========================================================================

  drain_item_t [  ITEMS-1:0]              place_item;
  drain_item_t [  ITEMS-1:0]              place_item_r;
  logic        [  ITEMS-1:0]              cross_r;
  logic        [DECODES-1:0][MATCH_W-1:0] dec_items;
  logic        [DECODES-1:0][MATCH_W-1:0] dec_items_r;

  always_comb begin
    for (int x = 0; x < ITEMS; x++) begin
      logic [ CLASS_W:0] macro_sum;
      logic [QROW_W+1:0] row_sum;
      macro_sum = (CLASS_W + 1)'(map_item[x].class_index) +
          (CLASS_W + 1)'(i_base_macro[ctx2_r.lane]);
      row_sum = (QROW_W + 2)'(map_item[x].qrow) + (QROW_W + 2)'(i_base_row[ctx2_r.lane]);
      if (macro_sum >= (CLASS_W + 1)'(RX_MACROS)) begin
        macro_sum = macro_sum - (CLASS_W + 1)'(RX_MACROS);
        row_sum   = row_sum + 1'b1;
      end
      if (row_sum >= (QROW_W + 2)'(STORE_PIECE_ROWS)) begin
        row_sum = row_sum - (QROW_W + 2)'(STORE_PIECE_ROWS);
      end
      place_item[x].lane           = ctx2_r.lane;
      place_item[x].flip.macro     = macro_t'(macro_sum);
      place_item[x].flip.row       = macro_row_t'(row_sum);
      place_item[x].flip.bit_index = map_item[x].bit_index;
      place_item[x].flip.payload   = map_item[x].crosses;
      place_item[x].flip.tag       = '0;  // set at the store from the result's tag
      place_item[x].crosses        = map_item[x].crosses;
      place_item[x].target         = map_item[x].target;
      place_item[x].degree         = map_item[x].degree;
    end
    for (int e = 0; e < DECODES; e++) begin
      dec_items[e] = '0;
      for (int k = 0; k < POSITIONS; k++) begin
        dec_items[e] = dec_items[e] + MATCH_W'(ctx2_r.item_valid[e*POSITIONS+k]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    place_item_r <= place_item;
    dec_items_r  <= dec_items;
    for (int x = 0; x < ITEMS; x++) begin
      cross_r[x] <= map_item[x].crosses;
    end
  end

  // ==========================================================================
  // Count rules
  // ==========================================================================

  logic [DECODES-1:0] accept;
  logic [  ITEMS-1:0] accept_item;

  zf_xupd_rules #(
    .OUTER(OUTER)
  ) u_rules (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_half_start     (i_half_start),
    .i_lane_epoch     (lane_epoch_r),
    .i_next_lane      (ctx2_r.lane),
    .i_next_epoch     (ctx2_r.epoch),
    .i_next_round     (ctx2_r.cw_base[7:5]),
    .i_next_item_valid(ctx2_r.item_valid),
    .i_next_item      (map_item),
    .i_next_items     (dec_items),
    .i_check_valid    (ctx3_r.valid),
    .i_check_lane     (ctx3_r.lane),
    .i_check_epoch    (ctx3_r.epoch),
    .i_check_dec_valid(ctx3_r.dec_valid),
    .i_check_items    (dec_items_r),
    .o_accept         (accept)
  );

  always_comb begin
    for (int x = 0; x < ITEMS; x++) begin
      accept_item[x] = ctx3_r.item_valid[x] && accept[x/POSITIONS];
    end
  end

  // ==========================================================================
  // Accepted result
  // ==========================================================================

  logic                                    pend_valid_r;
  lane_t                                   pend_lane_r;
  blk_tag_t                                pend_tag_r;
  logic        [  ITEMS-1:0]               pend_item_r;
  logic        [  ITEMS-1:0]               pend_cross_r;
  logic        [DECODES-1:0]               pend_accept_r;
  logic        [DECODES-1:0][ MATCH_W-1:0] pend_items_r;
  logic        [  CAP_W-1:0]               pend_total;
  drain_item_t [  ITEMS-1:0]               pend_data_r;
  logic        [  ITEMS-1:0][ POWER_W-1:0] cross_power;
  logic        [  ITEMS-1:0][ POWER_W-1:0] pend_power_r;
  logic        [DECODES-1:0]               clear_valid_r;
  logic        [DECODES-1:0][TARGET_W-1:0] clear_cw_r;
  logic        [DECODES-1:0]               pend_defer_r;
  iter_t                                   pend_iter_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r  <= 1'b0;
      pend_item_r   <= '0;
      pend_accept_r <= '0;
      clear_valid_r <= '0;
    end else begin
      pend_valid_r  <= ctx3_r.valid;
      pend_item_r   <= ctx3_r.valid ? accept_item : '0;
      pend_accept_r <= ctx3_r.valid ? accept : '0;
      clear_valid_r <= ctx3_r.valid ? (ctx3_r.dec_valid & accept) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    pend_lane_r  <= ctx3_r.lane;
    pend_tag_r   <= ctx3_r.tag;
    pend_iter_r  <= ctx3_r.iter;
    pend_cross_r <= cross_r;
    pend_data_r  <= place_item_r;
    pend_power_r <= cross_power;
    pend_defer_r <= ctx3_r.dec_valid & ~accept;
    pend_items_r <= dec_items_r;
    for (int e = 0; e < DECODES; e++) begin
      clear_cw_r[e] <= ctx3_r.cw_base | TARGET_W'(e);
    end
  end

  // The power a^d of each crossing is formed here, where the degree comes
  // from a register and the stage has time to spare, so that the group ports
  // start from it.
  for (genvar x = 0; x < ITEMS; x++) begin : g_alpha
    zf_xupd_alpha #(
      .OUTER_BANK(!OUTER)
    ) u_alpha (
      .i_degree(place_item_r[x].degree[POWER_W-1:0]),
      .o_power (cross_power[x])
    );
  end

  always_comb begin
    pend_total = '0;
    for (int e = 0; e < DECODES; e++) begin
      if (pend_accept_r[e]) pend_total = pend_total + CAP_W'(pend_items_r[e]);
    end
  end

  // ==========================================================================
  // Head flags
  // ==========================================================================

  // A group port takes its next head copies from the crossings of a result
  // by their rank within the group, counted up to GROUP_RATE. The rank
  // depends on which earlier decodes are accepted, so it is counted here for
  // every pattern of earlier acceptances, and the registered acceptances
  // pick one in the next cycle, so the choice adds no load to the end of the
  // in-order chain. The pick in the group ports then starts a few gates
  // behind registers and leaves time for the cube of each head power.
  localparam int PATTERN_W = (DECODES > 1) ? DECODES - 1 : 1;
  localparam int PATTERNS = 1 << (DECODES - 1);
  localparam int HEAD_RANK_W = $clog2(GROUP_RATE + 1);

  typedef logic [PATTERNS-1:0][GROUP_RATE-1:0] head_flag_t;

  logic       [ITEMS-1:0] cross_live;
  head_flag_t [ITEMS-1:0] head_flag;
  head_flag_t [ITEMS-1:0] pend_head_r;

  function automatic logic [HEAD_RANK_W-1:0] rank_add(logic [HEAD_RANK_W-1:0] a,
                                                      logic [HEAD_RANK_W-1:0] b);
    logic [HEAD_RANK_W:0] sum;
    sum = (HEAD_RANK_W + 1)'(a) + (HEAD_RANK_W + 1)'(b);
    return (sum > (HEAD_RANK_W + 1)'(GROUP_RATE)) ? HEAD_RANK_W'(GROUP_RATE) : HEAD_RANK_W'(sum);
  endfunction

  always_comb begin
    for (int x = 0; x < ITEMS; x++) begin
      cross_live[x] = ctx3_r.item_valid[x] && cross_r[x];
    end
  end

  // Crossings of the same group ahead of each slot, by decode
  always_comb begin
    for (int x = 0; x < ITEMS; x++) begin
      logic [    DECODES-1:0][HEAD_RANK_W-1:0] rank_by_decode;
      logic [HEAD_RANK_W-1:0]                  rank;
      rank_by_decode = '0;
      for (int y = 0; y < x; y++) begin
        if (cross_live[y] && (place_item_r[y].target[GROUP_LSB+:3] ==
                              place_item_r[x].target[GROUP_LSB+:3])) begin
          rank_by_decode[y/POSITIONS] = rank_add(rank_by_decode[y/POSITIONS], HEAD_RANK_W'(1));
        end
      end
      for (int p = 0; p < PATTERNS; p++) begin
        rank = rank_by_decode[x/POSITIONS];
        for (int e = 0; e < x / POSITIONS; e++) begin
          if (p[e]) rank = rank_add(rank, rank_by_decode[e]);
        end
        for (int r = 0; r < GROUP_RATE; r++) begin
          head_flag[x][p][r] = cross_live[x] && (p < (1 << (x / POSITIONS))) &&
              (rank == HEAD_RANK_W'(r));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_head_r <= '0;
    end else begin
      pend_head_r <= ctx3_r.valid ? head_flag : '0;
    end
  end

  // Pattern of the earlier acceptances
  always_comb begin
    for (int x = 0; x < ITEMS; x++) begin
      logic [PATTERN_W-1:0] earlier;
      for (int e = 0; e < PATTERN_W; e++) begin
        earlier[e] = (e < x / POSITIONS) && pend_accept_r[e];
      end
      o_cross_head[x] = pend_accept_r[x/POSITIONS] ? pend_head_r[x][earlier] : '0;
    end
  end

  assign o_clear_valid = clear_valid_r;
  assign o_clear_lane  = pend_lane_r;
  assign o_clear_cw    = clear_cw_r;

  // ==========================================================================
  // Accepted crossings
  // ==========================================================================

  always_comb begin
    for (int x = 0; x < ITEMS; x++) begin
      o_cross_valid[x]                   = pend_item_r[x] && pend_cross_r[x];
      o_cross_item[x].lane               = pend_lane_r;
      o_cross_item[x].target             = pend_data_r[x].target;
      o_cross_item[x].power              = '0;
      o_cross_item[x].power[POWER_W-1:0] = pend_power_r[x];
    end
  end

  // ==========================================================================
  // Flip store
  // ==========================================================================

  flip_req_t [ITEMS-1:0] pend_flip;

  always_comb begin
    for (int x = 0; x < ITEMS; x++) begin
      pend_flip[x]     = pend_data_r[x].flip;
      pend_flip[x].tag = pend_tag_r;
    end
  end

  zf_xupd_store #(
    .OUTER(OUTER)
  ) u_store (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_check_items(dec_items_r),
    .i_accept     (pend_accept_r),
    .i_item_valid (pend_item_r),
    .i_item       (pend_flip),
    .i_total      (pend_total),
    .o_head_valid (o_head_valid),
    .o_head_item  (o_head_item),
    .o_head_macro (o_head_macro),
    .i_head_taken (i_head_taken),
    .o_fill       (o_fill),
    .o_full       (o_store_full)
  );

  assign o_store_count = pend_total;
  assign o_store_tag   = pend_tag_r;

  // ==========================================================================
  // Counter events
  // ==========================================================================

  iter_t                  corr_iter_r;
  logic  [ITEM_CNT_W-1:0] corr_count_r;
  logic  [           2:0] defer_count_r;
  logic  [ITEM_CNT_W-1:0] corr_count_nxt;
  logic  [           2:0] defer_count_nxt;

  always_comb begin
    corr_count_nxt  = '0;
    defer_count_nxt = '0;
    for (int x = 0; x < ITEMS; x++) begin
      corr_count_nxt = corr_count_nxt + ITEM_CNT_W'(pend_item_r[x]);
    end
    for (int e = 0; e < DECODES; e++) begin
      defer_count_nxt = defer_count_nxt + 3'(pend_defer_r[e]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_count_r  <= '0;
      defer_count_r <= '0;
    end else begin
      corr_count_r  <= pend_valid_r ? corr_count_nxt : '0;
      defer_count_r <= pend_valid_r ? defer_count_nxt : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    corr_iter_r <= pend_iter_r;
  end

  assign o_corr_iter   = corr_iter_r;
  assign o_corr_count  = corr_count_r;
  assign o_defer_count = defer_count_r;

  // ==========================================================================
  // Lane activity
  // ==========================================================================

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      o_busy[lane] = (ctx1_r.valid && (ctx1_r.lane == lane_t'(lane))) ||
          (ctx2_r.valid && (ctx2_r.lane == lane_t'(lane))) ||
          (ctx3_r.valid && (ctx3_r.lane == lane_t'(lane))) ||
          (pend_valid_r && (pend_lane_r == lane_t'(lane)));
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_count_by_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(pend_item_r) == pend_total)
  else $error("zf_xupd_front: decode counts disagree with the accepted positions");

  a_item_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctx2_r.valid |-> items_in_range(
    ctx2_r.item_valid, map_item
  ))
  else $error("zf_xupd_front: mapped position out of range");

  function automatic logic items_in_range(logic [ITEMS-1:0] valid, map_item_t [ITEMS-1:0] item);
    for (int x = 0; x < ITEMS; x++) begin
      if (!valid[x]) continue;
      if (item[x].class_index >= CLASS_W'(RX_MACROS)) return 1'b0;
      if (item[x].qrow > QROW_W'(BLOCK_WORDS * PIECES / RX_MACROS)) return 1'b0;
      if (item[x].crosses && (OUTER ?
          (item[x].degree < DEGREE_W'(IN_PAYLOAD_DEG)) || (item[x].degree > DEGREE_W'(IN_TOP_DEG)) :
          (item[x].degree < DEGREE_W'(OUT_PAR)) || (item[x].degree > DEGREE_W'(OUT_TOP_DEG)))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  for (genvar x = 0; x < ITEMS; x++) begin : g_power_check
    a_cross_power :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cross_valid[x] |->
      (int'(o_cross_item[x].power) == cross_alpha(
      int'(pend_data_r[x].degree)
    )))
    else $error("zf_xupd_front: crossing %0d carries a wrong power", x);
  end

  function automatic int cross_alpha(int degree);
    return OUTER ? int'(zf_gf_pow_pkg::gf10_alpha(degree)) :
      int'(zf_gf_pow_pkg::gf12_alpha(degree));
  endfunction


  // A head flag of rank r marks an accepted crossing with exactly r
  // accepted crossings of its group ahead of it.
  logic [ITEMS-1:0][GROUP_RATE-1:0] head_expected;

  always_comb begin
    for (int x = 0; x < ITEMS; x++) begin
      int seen;
      seen = 0;
      for (int y = 0; y < x; y++) begin
        if (o_cross_valid[y] && (o_cross_item[y].target[GROUP_LSB+:3] ==
                                 o_cross_item[x].target[GROUP_LSB+:3])) begin
          seen++;
        end
      end
      for (int r = 0; r < GROUP_RATE; r++) begin
        head_expected[x][r] = o_cross_valid[x] && (seen == r);
      end
    end
  end

  a_cross_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cross_head == head_expected)
  else $error("zf_xupd_front: a head flag disagrees with the rank of its crossing");
`endif

endmodule
