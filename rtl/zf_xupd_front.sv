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
  localparam int PTR_W      = $clog2(SIZE) + 1
) (
  input  logic                                                   i_clk,
  input  logic                                                   i_rst_n,
  // Accepted decodes under the decode rules
  input  logic                                                   i_valid,
  input  lane_t                                                  i_lane,
  input  iter_t                                                  i_iter,
  input  logic        [  TARGET_W-1:0]                           i_cw_base,
  input  logic        [   DECODES-1:0]                           i_dec_valid,
  input  logic        [   DECODES-1:0][  COUNT_W-1:0]            i_dec_count,
  input  logic        [   DECODES-1:0][POSITIONS-1:0][POS_W-1:0] i_dec_pos,
  // Lane placement in the store
  input  macro_t      [           1:0]                           i_base_macro,
  input  macro_row_t  [           1:0]                           i_base_row,
  // Halves of this kind, for results from the next cycle on
  input  logic        [           1:0]                           i_half_start,
  // Accepted crossings, one slot per position
  output logic        [     ITEMS-1:0]                           o_cross_valid,
  output cross_item_t [     ITEMS-1:0]                           o_cross_item,
  // Flip heads of the flip store, one per bank
  output logic        [     BANKS-1:0]                           o_head_valid,
  output flip_req_t   [     BANKS-1:0]                           o_head_item,
  input  logic        [     BANKS-1:0]                           i_head_taken,
  output logic        [     PTR_W-1:0]                           o_fill,
  // Results of the count rules
  output logic        [   DECODES-1:0]                           o_clear_valid,
  output lane_t                                                  o_clear_lane,
  output logic        [   DECODES-1:0][ TARGET_W-1:0]            o_clear_cw,
  output iter_t                                                  o_corr_iter,
  output logic        [ITEM_CNT_W-1:0]                           o_corr_count,
  output logic        [           2:0]                           o_defer_count,
  // Lane activity
  output logic        [           1:0]                           o_busy
);

  localparam int MAP_CW_W = OUTER ? $bits(out_cw_t) : $bits(in_cw_t);
  localparam int MATCH_W = $clog2(POSITIONS + 1);
  localparam int PATTERNS = 1 << (DECODES - 1);
  localparam int ROOM_W = BUDGET_W + 1;
  localparam int CAP_W = $clog2(INNER_CAP + 1);
  localparam int NEED_W = $clog2(ITEMS + 1);
  localparam logic [BUDGET_W-1:0] LIMIT = BUDGET_W'(OUTER ? FLIP_BUDGET_OUT : FLIP_BUDGET_IN);
  localparam logic [GROUP_W-1:0] GROUP_LIMIT = GROUP_W'(OUTER ? GROUP_BUDGET_OUT : GROUP_BUDGET_IN);
  localparam int GROUP_ROOM_W = GROUP_W + 1;

  typedef struct packed {
    logic                valid;
    lane_t               lane;
    iter_t               iter;
    logic                epoch;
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
  // Placement, class and group matches
  // ==========================================================================

  // Same-class and same-group counts are taken here, a stage ahead of the
  // budget, so that the decodes of one result chain through muxes only.

  drain_item_t [ITEMS-1:0]                            place_item;
  logic        [ITEMS-1:0][ MATCH_W-1:0]              own_match;
  logic        [ITEMS-1:0][ DECODES-1:0][MATCH_W-1:0] prior_match;
  logic        [ITEMS-1:0][PATTERNS-1:0][ ROOM_W-1:0] item_used;
  drain_item_t [ITEMS-1:0]                            place_item_r;
  logic        [ITEMS-1:0][ CLASS_W-1:0]              class_r;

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
      place_item[x].crosses        = map_item[x].crosses;
      place_item[x].target         = map_item[x].target;
      place_item[x].degree         = map_item[x].degree;
    end

    for (int x = 0; x < ITEMS; x++) begin
      own_match[x]   = '0;
      prior_match[x] = '0;
      for (int y = 0; y < ITEMS; y++) begin
        if (ctx2_r.item_valid[y] && (map_item[y].class_index == map_item[x].class_index)) begin
          if (y / POSITIONS == x / POSITIONS) begin
            own_match[x] = own_match[x] + 1'b1;
          end else if (y / POSITIONS < x / POSITIONS) begin
            prior_match[x][y/POSITIONS] = prior_match[x][y/POSITIONS] + 1'b1;
          end
        end
      end
    end
  end

  // Positions of the result in the class of item x, up to its own decode,
  // when the earlier decodes of the result are taken as in pattern. Only the
  // patterns of the decodes before the item's own are formed.
  always_comb begin
    item_used = '0;
    for (int x = 0; x < ITEMS; x++) begin
      for (int pattern = 0; pattern < (1 << (x / POSITIONS)); pattern++) begin
        item_used[x][pattern] = ROOM_W'(own_match[x]);
        for (int prior = 0; prior < DECODES - 1; prior++) begin
          if (pattern[prior] && (prior < x / POSITIONS)) begin
            item_used[x][pattern] = item_used[x][pattern] + ROOM_W'(prior_match[x][prior]);
          end
        end
      end
    end
  end

  // Same-group crossings of the result, as for the classes
  logic [ITEMS-1:0][ MATCH_W-1:0]                   own_group_match;
  logic [ITEMS-1:0][ DECODES-1:0][     MATCH_W-1:0] prior_group_match;
  logic [ITEMS-1:0][PATTERNS-1:0][GROUP_ROOM_W-1:0] group_used;
  logic [ITEMS-1:0][         2:0]                   group_r;
  logic [ITEMS-1:0]                                 cross_r;

  always_comb begin
    for (int x = 0; x < ITEMS; x++) begin
      own_group_match[x]   = '0;
      prior_group_match[x] = '0;
      for (int y = 0; y < ITEMS; y++) begin
        if (ctx2_r.item_valid[y] && map_item[y].crosses &&
            (map_item[y].target[GROUP_LSB+:3] == map_item[x].target[GROUP_LSB+:3])) begin
          if (y / POSITIONS == x / POSITIONS) begin
            own_group_match[x] = own_group_match[x] + 1'b1;
          end else if (y / POSITIONS < x / POSITIONS) begin
            prior_group_match[x][y/POSITIONS] = prior_group_match[x][y/POSITIONS] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    group_used = '0;
    for (int x = 0; x < ITEMS; x++) begin
      for (int pattern = 0; pattern < (1 << (x / POSITIONS)); pattern++) begin
        group_used[x][pattern] = GROUP_ROOM_W'(own_group_match[x]);
        for (int prior = 0; prior < DECODES - 1; prior++) begin
          if (pattern[prior] && (prior < x / POSITIONS)) begin
            group_used[x][pattern] = group_used[x][pattern] +
                GROUP_ROOM_W'(prior_group_match[x][prior]);
          end
        end
      end
    end
  end

  // Positions that the half holds after decode e for each pattern of the
  // decodes before it, for the correction cap
  logic [DECODES-1:0][PATTERNS-1:0][NEED_W-1:0] cap_need;
  logic [DECODES-1:0][ MATCH_W-1:0]             dec_items;
  logic [DECODES-1:0][ MATCH_W-1:0]             dec_items_r;

  always_comb begin
    for (int e = 0; e < DECODES; e++) begin
      dec_items[e] = '0;
      for (int k = 0; k < POSITIONS; k++) begin
        dec_items[e] = dec_items[e] + MATCH_W'(ctx2_r.item_valid[e*POSITIONS+k]);
      end
    end
    cap_need = '0;
    for (int e = 0; e < DECODES; e++) begin
      for (int pattern = 0; pattern < (1 << e); pattern++) begin
        cap_need[e][pattern] = NEED_W'(dec_items[e]);
        for (int prior = 0; prior < DECODES - 1; prior++) begin
          if (pattern[prior] && (prior < e)) begin
            cap_need[e][pattern] = cap_need[e][pattern] + NEED_W'(dec_items[prior]);
          end
        end
      end
    end
  end

  // Class and group matches between each item entering the budget stage and
  // each item of the result leaving it, summed by decode of the leaving
  // result
  logic                                         forward_nxt;
  logic [  ITEMS-1:0][DECODES-1:0][MATCH_W-1:0] forward_match;
  logic [  ITEMS-1:0][DECODES-1:0][MATCH_W-1:0] forward_group_match;
  logic [DECODES-1:0][MATCH_W-1:0]              forward_items;

  always_comb begin
    forward_nxt = ctx3_r.valid && (ctx3_r.lane == ctx2_r.lane) && (ctx3_r.epoch == ctx2_r.epoch);
    for (int x = 0; x < ITEMS; x++) begin
      for (int e = 0; e < DECODES; e++) begin
        logic [MATCH_W-1:0] sum;
        logic [MATCH_W-1:0] group_sum;
        sum       = '0;
        group_sum = '0;
        for (int k = 0; k < POSITIONS; k++) begin
          sum = sum + MATCH_W'(ctx3_r.item_valid[e*POSITIONS+k] &&
              (map_item[x].class_index == class_r[e*POSITIONS+k]));
          group_sum = group_sum + MATCH_W'(ctx3_r.item_valid[e*POSITIONS+k] &&
              cross_r[e*POSITIONS+k] &&
              (map_item[x].target[GROUP_LSB+:3] == group_r[e*POSITIONS+k]));
        end
        forward_match[x][e]       = sum;
        forward_group_match[x][e] = group_sum;
      end
    end
    forward_items = dec_items_r;
  end

  always_ff @(posedge i_clk) begin
    place_item_r <= place_item;
    dec_items_r  <= dec_items;
    for (int x = 0; x < ITEMS; x++) begin
      class_r[x] <= map_item[x].class_index;
      group_r[x] <= map_item[x].target[GROUP_LSB+:3];
      cross_r[x] <= map_item[x].crosses;
    end
  end

  // ==========================================================================
  // Count rules
  // ==========================================================================

  localparam int SLACK_W = ROOM_W + 2;
  localparam int CAP_SLACK_W = CAP_W + 1;

  logic [DECODES-1:0]               accept;
  logic [  ITEMS-1:0]               accept_item;
  logic [  ITEMS-1:0][PATTERNS-1:0] item_fits;
  logic [DECODES-1:0][PATTERNS-1:0] cap_fits;

  zf_xupd_budget #(
    .DECODES  (DECODES),
    .POSITIONS(POSITIONS)
  ) u_budget (
    .i_dec_valid(ctx3_r.dec_valid),
    .i_item_fits(item_fits),
    .i_cap_fits (cap_fits),
    .o_accept   (accept)
  );

  // The counters take a result's positions one cycle after its check, which
  // keeps the per-class and per-group sums off the budget path. The next
  // result sees them through a forward. A lane's counters move to a new
  // epoch with the first result that carries it.

  logic                                                 pend_valid_r;
  lane_t                                                pend_lane_r;
  logic                                                 pend_epoch_r;
  logic  [     ITEMS-1:0]                               pend_item_r;
  logic  [     ITEMS-1:0][   CLASS_W-1:0]               pend_class_r;
  logic  [     ITEMS-1:0][           2:0]               pend_group_r;
  logic  [     ITEMS-1:0]                               pend_cross_r;
  logic  [ RX_MACROS-1:0][ITEM_CNT_W-1:0]               pend_add;
  logic  [UPD_GROUPS-1:0][ITEM_CNT_W-1:0]               pend_group_add;
  logic  [     CAP_W-1:0]                               pend_total;
  logic  [           1:0]                               count_epoch_r;
  logic  [           1:0][ RX_MACROS-1:0][BUDGET_W-1:0] count_r;
  logic  [           1:0][UPD_GROUPS-1:0][ GROUP_W-1:0] group_count_r;
  logic  [           1:0][     CAP_W-1:0]               cap_room_r;
  logic  [           1:0]                               count_epoch_nxt;
  logic  [           1:0][ RX_MACROS-1:0][BUDGET_W-1:0] count_nxt;
  logic  [           1:0][UPD_GROUPS-1:0][ GROUP_W-1:0] group_count_nxt;
  logic  [           1:0][     CAP_W-1:0]               cap_room_nxt;
  logic  [   DECODES-1:0]                               pend_accept_r;
  logic  [   DECODES-1:0][   MATCH_W-1:0]               pend_items_r;

  // Class and group sums of each decode of the result in the budget stage,
  // so that its acceptance selects whole sums a cycle later
  logic  [   DECODES-1:0][ RX_MACROS-1:0][ MATCH_W-1:0] dec_add;
  logic  [   DECODES-1:0][UPD_GROUPS-1:0][ MATCH_W-1:0] dec_group_add;
  logic  [   DECODES-1:0][ RX_MACROS-1:0][ MATCH_W-1:0] pend_dec_add_r;
  logic  [   DECODES-1:0][UPD_GROUPS-1:0][ MATCH_W-1:0] pend_dec_group_add_r;
  logic  [     ITEMS-1:0]                               pend_present_r;

  always_comb begin
    for (int e = 0; e < DECODES; e++) begin
      for (int c = 0; c < RX_MACROS; c++) begin
        logic [MATCH_W-1:0] sum;
        sum = '0;
        for (int k = 0; k < POSITIONS; k++) begin
          sum = sum + MATCH_W'(ctx3_r.item_valid[e*POSITIONS+k] &&
              (class_r[e*POSITIONS+k] == CLASS_W'(c)));
        end
        dec_add[e][c] = sum;
      end
      for (int g = 0; g < UPD_GROUPS; g++) begin
        logic [MATCH_W-1:0] sum;
        sum = '0;
        for (int k = 0; k < POSITIONS; k++) begin
          sum = sum + MATCH_W'(ctx3_r.item_valid[e*POSITIONS+k] && cross_r[e*POSITIONS+k] &&
              (group_r[e*POSITIONS+k] == 3'(g)));
        end
        dec_group_add[e][g] = sum;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    pend_dec_add_r       <= dec_add;
    pend_dec_group_add_r <= dec_group_add;
    pend_present_r       <= ctx3_r.item_valid;
  end

  always_comb begin
    pend_add       = '0;
    pend_group_add = '0;
    for (int e = 0; e < DECODES; e++) begin
      if (pend_accept_r[e]) begin
        for (int c = 0; c < RX_MACROS; c++) begin
          pend_add[c] = pend_add[c] + ITEM_CNT_W'(pend_dec_add_r[e][c]);
        end
        for (int g = 0; g < UPD_GROUPS; g++) begin
          pend_group_add[g] = pend_group_add[g] + ITEM_CNT_W'(pend_dec_group_add_r[e][g]);
        end
      end
    end
    pend_total = '0;
    for (int e = 0; e < DECODES; e++) begin
      if (pend_accept_r[e]) pend_total = pend_total + CAP_W'(pend_items_r[e]);
    end
  end

  // A half start marks the lane's counters as belonging to the half that
  // ends. Without it, a half that brings no result would leave counts that
  // the epoch bit takes for those of the half after next.
  always_comb begin
    count_epoch_nxt = count_epoch_r;
    count_nxt       = count_r;
    group_count_nxt = group_count_r;
    cap_room_nxt    = cap_room_r;
    for (int lane = 0; lane < 2; lane++) begin
      if (pend_valid_r && (pend_lane_r == lane_t'(lane))) begin
        if (pend_epoch_r != count_epoch_r[lane]) begin
          count_epoch_nxt[lane] = pend_epoch_r;
          cap_room_nxt[lane]    = CAP_W'(INNER_CAP) - pend_total;
          for (int c = 0; c < RX_MACROS; c++) begin
            count_nxt[lane][c] = BUDGET_W'(pend_add[c]);
          end
          for (int g = 0; g < UPD_GROUPS; g++) begin
            group_count_nxt[lane][g] = GROUP_W'(pend_group_add[g]);
          end
        end else begin
          cap_room_nxt[lane] = cap_room_r[lane] - pend_total;
          for (int c = 0; c < RX_MACROS; c++) begin
            count_nxt[lane][c] = count_r[lane][c] + BUDGET_W'(pend_add[c]);
          end
          for (int g = 0; g < UPD_GROUPS; g++) begin
            group_count_nxt[lane][g] = group_count_r[lane][g] + GROUP_W'(pend_group_add[g]);
          end
        end
      end else if (i_half_start[lane]) begin
        count_epoch_nxt[lane] = lane_epoch_r[lane];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r       <= '0;
      group_count_r <= '0;
      cap_room_r    <= {2{CAP_W'(INNER_CAP)}};
      count_epoch_r <= '0;
    end else begin
      count_r       <= count_nxt;
      group_count_r <= group_count_nxt;
      cap_room_r    <= cap_room_nxt;
      count_epoch_r <= count_epoch_nxt;
    end
  end

  // Room left for each item and pattern once the counters are known, taken
  // a stage ahead of the check. The counters are read as they will stand
  // when the result reaches the check: the registered count, by class decode
  // to keep the unused codes 52..63 out of the arrays, plus the matches of
  // the result that the counters take in this cycle. Only the forward of
  // the result ahead is left for the check itself.
  logic signed [     ITEMS-1:0][PATTERNS-1:0][    SLACK_W-1:0] item_slack;
  logic signed [     ITEMS-1:0][PATTERNS-1:0][    SLACK_W-1:0] item_slack_r;
  logic signed [     ITEMS-1:0][PATTERNS-1:0][    SLACK_W-1:0] group_slack;
  logic signed [     ITEMS-1:0][PATTERNS-1:0][    SLACK_W-1:0] group_slack_r;
  logic signed [   DECODES-1:0][PATTERNS-1:0][CAP_SLACK_W-1:0] cap_slack;
  logic signed [   DECODES-1:0][PATTERNS-1:0][CAP_SLACK_W-1:0] cap_slack_r;
  logic        [     ITEMS-1:0][ DECODES-1:0][    MATCH_W-1:0] forward_match_r;
  logic        [     ITEMS-1:0][ DECODES-1:0][    MATCH_W-1:0] forward_group_match_r;
  logic        [   DECODES-1:0][ MATCH_W-1:0]                  forward_items_r;

  // The lane's counters, and whether the result ahead of the one in this
  // stage lands on them, are taken a cycle early, so that the lane select
  // and its fan-out stay off the room path. The sums below assume that the
  // epoch matches, and the epoch picks them or the bare room last.
  logic        [ RX_MACROS-1:0][BUDGET_W-1:0]                  lane_count_r;
  logic        [UPD_GROUPS-1:0][ GROUP_W-1:0]                  lane_group_count_r;
  logic                                                        pend_hit_r;
  logic                                                        pend_restart_r;

  always_ff @(posedge i_clk) begin
    lane_count_r <= count_nxt[ctx1_r.lane];
    lane_group_count_r <= group_count_nxt[ctx1_r.lane];
    pend_hit_r <= ctx3_r.valid && (ctx3_r.lane == ctx1_r.lane);
    pend_restart_r     <= ctx3_r.valid && (ctx3_r.lane == ctx1_r.lane) &&
        (ctx3_r.epoch != count_epoch_nxt[ctx1_r.lane]);
  end

  always_comb begin
    logic                         epoch_match;
    logic        [  BUDGET_W-1:0] base_count;
    logic        [   GROUP_W-1:0] base_group_count;
    logic        [ITEM_CNT_W-1:0] pend_count;
    logic        [ITEM_CNT_W-1:0] pend_group_count;
    logic        [     CAP_W-1:0] base_cap_room;
    logic        [   MATCH_W-1:0] match;
    logic        [   MATCH_W-1:0] group_match;
    logic signed [   SLACK_W-1:0] counter_room;
    logic signed [   SLACK_W-1:0] group_counter_room;
    epoch_match   = (ctx2_r.epoch == count_epoch_nxt[ctx2_r.lane]);
    base_cap_room = epoch_match ? cap_room_nxt[ctx2_r.lane] : CAP_W'(INNER_CAP);
    item_slack    = '0;
    group_slack   = '0;
    match         = '0;
    group_match   = '0;
    for (int x = 0; x < ITEMS; x++) begin
      base_count       = '0;
      base_group_count = '0;
      pend_count       = '0;
      pend_group_count = '0;
      if (!pend_restart_r) begin
        for (int c = 0; c < RX_MACROS; c++) begin
          base_count = base_count |
              (lane_count_r[c] & {BUDGET_W{map_item[x].class_index == CLASS_W'(c)}});
        end
        base_group_count = lane_group_count_r[map_item[x].target[GROUP_LSB+:3]];
      end
      if (pend_hit_r) begin
        for (int e = 0; e < DECODES; e++) begin
          match       = '0;
          group_match = '0;
          for (int k = 0; k < POSITIONS; k++) begin
            match = match + MATCH_W'(pend_present_r[e*POSITIONS+k] &&
                (pend_class_r[e*POSITIONS+k] == map_item[x].class_index) &&
                (map_item[x].class_index < CLASS_W'(RX_MACROS)));
            group_match = group_match + MATCH_W'(pend_present_r[e*POSITIONS+k] &&
                pend_cross_r[e*POSITIONS+k] &&
                (pend_group_r[e*POSITIONS+k] == map_item[x].target[GROUP_LSB+:3]));
          end
          if (pend_accept_r[e]) begin
            pend_count       = pend_count + ITEM_CNT_W'(match);
            pend_group_count = pend_group_count + ITEM_CNT_W'(group_match);
          end
        end
      end
      counter_room = $signed(SLACK_W'(LIMIT)) - $signed(SLACK_W'(base_count)) -
        $signed(SLACK_W'(pend_count));
      group_counter_room = $signed(SLACK_W'(GROUP_LIMIT)) - $signed(SLACK_W'(base_group_count)) -
        $signed(SLACK_W'(pend_group_count));
      for (int pattern = 0; pattern < (1 << (x / POSITIONS)); pattern++) begin
        item_slack[x][pattern]  = counter_room - $signed(SLACK_W'(item_used[x][pattern]));
        group_slack[x][pattern] = group_counter_room - $signed(SLACK_W'(group_used[x][pattern]));
        if (!epoch_match) begin
          item_slack[x][pattern] = $signed(SLACK_W'(LIMIT)) -
            $signed(SLACK_W'(item_used[x][pattern]));
          group_slack[x][pattern] = $signed(SLACK_W'(GROUP_LIMIT)) -
            $signed(SLACK_W'(group_used[x][pattern]));
        end
      end
    end
    cap_slack = '0;
    for (int e = 0; e < DECODES; e++) begin
      for (int pattern = 0; pattern < (1 << e); pattern++) begin
        cap_slack[e][pattern] = $signed({1'b0, base_cap_room}) -
          $signed(CAP_SLACK_W'(cap_need[e][pattern]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    item_slack_r          <= item_slack;
    group_slack_r         <= group_slack;
    cap_slack_r           <= cap_slack;
    forward_match_r       <= forward_match;
    forward_group_match_r <= forward_group_match;
    forward_items_r       <= forward_items;
  end

  // The check takes its own copy of the acceptance of the result ahead,
  // cleared when that result does not forward, so that the wide fan-out of
  // the pending acceptance stays off the check.
  logic [DECODES-1:0] forward_accept_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      forward_accept_r <= '0;
    end else begin
      forward_accept_r <= forward_nxt ? accept : '0;
    end
  end

  // Item x fits for a pattern of the decodes before it when its class, and
  // its group if it crosses, stay within their limits. The forward counts
  // only the decodes of the result ahead that were accepted.
  always_comb begin
    item_fits = '1;
    for (int x = 0; x < ITEMS; x++) begin
      logic [SLACK_W-1:0] forward_count;
      logic [SLACK_W-1:0] forward_group_count;
      forward_count       = '0;
      forward_group_count = '0;
      for (int e = 0; e < DECODES; e++) begin
        if (forward_accept_r[e]) begin
          forward_count       = forward_count + SLACK_W'(forward_match_r[x][e]);
          forward_group_count = forward_group_count + SLACK_W'(forward_group_match_r[x][e]);
        end
      end
      for (int pattern = 0; pattern < (1 << (x / POSITIONS)); pattern++) begin
        item_fits[x][pattern] = !ctx3_r.item_valid[x] ||
          (($signed(forward_count) <= $signed(item_slack_r[x][pattern])) &&
           (!cross_r[x] || ($signed(forward_group_count) <= $signed(group_slack_r[x][pattern]))));
      end
    end
  end

  always_comb begin
    logic [CAP_SLACK_W-1:0] cap_forward;
    cap_forward = '0;
    for (int e = 0; e < DECODES; e++) begin
      if (forward_accept_r[e]) cap_forward = cap_forward + CAP_SLACK_W'(forward_items_r[e]);
    end
    cap_fits = '1;
    for (int e = 0; e < DECODES; e++) begin
      for (int pattern = 0; pattern < (1 << e); pattern++) begin
        cap_fits[e][pattern] = OUTER || ($signed(cap_forward) <= $signed(cap_slack_r[e][pattern]));
      end
    end
  end

  always_comb begin
    for (int x = 0; x < ITEMS; x++) begin
      accept_item[x] = ctx3_r.item_valid[x] && accept[x/POSITIONS];
    end
  end

  // ==========================================================================
  // Accepted result
  // ==========================================================================

  drain_item_t [  ITEMS-1:0]               pend_data_r;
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
    pend_epoch_r <= ctx3_r.epoch;
    pend_iter_r  <= ctx3_r.iter;
    pend_class_r <= class_r;
    pend_group_r <= group_r;
    pend_cross_r <= cross_r;
    pend_data_r  <= place_item_r;
    pend_defer_r <= ctx3_r.dec_valid & ~accept;
    pend_items_r <= dec_items_r;
    for (int e = 0; e < DECODES; e++) begin
      clear_cw_r[e] <= ctx3_r.cw_base | TARGET_W'(e);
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
      o_cross_valid[x]       = pend_item_r[x] && pend_cross_r[x];
      o_cross_item[x].lane   = pend_lane_r;
      o_cross_item[x].target = pend_data_r[x].target;
      o_cross_item[x].degree = pend_data_r[x].degree;
    end
  end

  // ==========================================================================
  // Flip store
  // ==========================================================================

  // Position i of the store lives in bank i mod BANKS at row i / BANKS, so
  // the accepted positions of a result, packed behind the write pointer,
  // sit in distinct banks. Each bank is read on its own, because a flip may
  // wait for its port or its macro. The pointers count positions modulo
  // twice the store, which need not be a power of two, so that a full store
  // and an empty one differ.

  localparam int BANK_W = $clog2(BANKS);
  localparam int STORE_ROW_W = $clog2(ROWS);
  localparam int RPTR_W = PTR_W - BANK_W;
  localparam int SLOT_W = $clog2(BANKS + ITEMS);
  localparam int SPAN = (BANKS + ITEMS - 2) / BANKS + 1;  // rows that one result can touch
  localparam int WRAP = 2 * SIZE;
  localparam int ROW_WRAP = 2 * ROWS;
  localparam int IN_W = $clog2(ITEMS + 1);

  logic      [ PTR_W-1:0]             write_r;
  logic      [RPTR_W-1:0]             flip_row_r   [BANKS];
  logic      [ PTR_W-1:0]             write_nxt;
  logic      [ ITEMS-1:0][SLOT_W-1:0] slot;
  logic      [  SPAN-1:0][ BANKS-1:0] fill_valid;
  flip_req_t [  SPAN-1:0][ BANKS-1:0] fill_item;
  flip_req_t [ BANKS-1:0][  ROWS-1:0] flip_store_r;
  logic      [ BANKS-1:0][ PTR_W-1:0] ahead;

  function automatic logic [STORE_ROW_W-1:0] store_row(logic [RPTR_W-1:0] row);
    return STORE_ROW_W'((row >= RPTR_W'(ROWS)) ? row - RPTR_W'(ROWS) : row);
  endfunction

  // Write. The positions of a decode are contiguous from its first, so the
  // slot of a position is its decode's offset plus its index, with offsets
  // summed by decode rather than by a prefix over all positions. Slot
  // numbers are unique, so every bank row has one writer.
  always_comb begin
    logic [IN_W-1:0] decode_start;
    decode_start = '0;
    for (int e = 0; e < DECODES; e++) begin
      for (int k = 0; k < POSITIONS; k++) begin
        slot[e*POSITIONS+k] = SLOT_W'(write_r[BANK_W-1:0]) + SLOT_W'(decode_start) + SLOT_W'(k);
      end
      if (pend_accept_r[e]) decode_start = decode_start + IN_W'(pend_items_r[e]);
    end

    fill_valid = '0;
    fill_item  = '0;
    for (int offset = 0; offset < SPAN; offset++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int x = 0; x < ITEMS; x++) begin
          if (pend_item_r[x] && (slot[x] == SLOT_W'(offset * BANKS + bank))) begin
            fill_valid[offset][bank] = 1'b1;
            fill_item[offset][bank]  = fill_item[offset][bank] | pend_data_r[x].flip;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int offset = 0; offset < SPAN; offset++) begin
      logic [STORE_ROW_W:0] row;
      row = (STORE_ROW_W + 1)'(store_row(write_r[PTR_W-1:BANK_W])) + (STORE_ROW_W + 1)'(offset);
      if (row >= (STORE_ROW_W + 1)'(ROWS)) row = row - (STORE_ROW_W + 1)'(ROWS);
      for (int bank = 0; bank < BANKS; bank++) begin
        if (fill_valid[offset][bank]) begin
          flip_store_r[bank][STORE_ROW_W'(row)] <= fill_item[offset][bank];
        end
      end
    end
  end

  always_comb begin
    logic [PTR_W:0] write_sum;
    write_sum = (PTR_W + 1)'(write_r) + (PTR_W + 1)'(pend_total);
    if (write_sum >= (PTR_W + 1)'(WRAP)) write_sum = write_sum - (PTR_W + 1)'(WRAP);
    write_nxt = PTR_W'(write_sum);
  end

  // Flip heads
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      logic [PTR_W-1:0] head;
      head        = {flip_row_r[bank], BANK_W'(bank)};
      ahead[bank] = write_r - head;
      if (write_r < head) ahead[bank] = ahead[bank] + PTR_W'(WRAP);
      o_head_valid[bank] = (ahead[bank] != '0) && (ahead[bank] <= PTR_W'(SIZE));
      o_head_item[bank]  = flip_store_r[bank][store_row(flip_row_r[bank])];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r <= '0;
      for (int bank = 0; bank < BANKS; bank++) flip_row_r[bank] <= '0;
    end else begin
      write_r <= write_nxt;
      for (int bank = 0; bank < BANKS; bank++) begin
        if (i_head_taken[bank]) begin
          flip_row_r[bank] <= (flip_row_r[bank] == RPTR_W'(ROW_WRAP - 1)) ? '0 :
              flip_row_r[bank] + 1'b1;
        end
      end
    end
  end

  // Positions still held, for the fill measurement
  always_comb begin
    o_fill = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (o_head_valid[bank] && (ahead[bank] > o_fill)) o_fill = ahead[bank];
    end
  end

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
  initial begin
    assert (ROWS >= SPAN)
    else $fatal(1, "zf_xupd_front: the store needs at least %0d rows", SPAN);
  end

  a_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) no_overwrite(
    write_nxt, flip_row_r, i_head_taken
  ))
  else $error("zf_xupd_front: a flip store write reached a flip still owed");

  function automatic logic no_overwrite(
    logic [PTR_W-1:0] write_next, logic [RPTR_W-1:0] flip_row[BANKS], logic [BANKS-1:0] taken);
    for (int bank = 0; bank < BANKS; bank++) begin
      int owed;
      owed = ((int'(write_next) + BANKS - 1 - bank) >> BANK_W) - int'(flip_row[bank]) -
          int'(taken[bank]);
      owed = (owed + 2 * ROW_WRAP) % ROW_WRAP;
      if (owed > ROWS) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_count_by_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(pend_item_r) == pend_total)
  else $error("zf_xupd_front: decode counts disagree with the accepted positions");

  a_taken_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_head_taken & ~o_head_valid) == '0)
  else $error("zf_xupd_front: a flip was taken from an empty bank");

  a_budget_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) counts_held(count_r))
  else $error("zf_xupd_front: a class count passed its flip budget");

  function automatic logic counts_held(logic [1:0][RX_MACROS-1:0][BUDGET_W-1:0] count);
    for (int lane = 0; lane < 2; lane++) begin
      for (int c = 0; c < RX_MACROS; c++) begin
        if (count[lane][c] > LIMIT) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_group_budget_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) groups_held(group_count_r))
  else $error("zf_xupd_front: a group count passed its update budget");

  function automatic logic groups_held(logic [1:0][UPD_GROUPS-1:0][GROUP_W-1:0] count);
    for (int lane = 0; lane < 2; lane++) begin
      for (int g = 0; g < UPD_GROUPS; g++) begin
        if (count[lane][g] > GROUP_LIMIT) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_cap_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    OUTER || ((cap_room_r[0] <= CAP_W'(INNER_CAP)) && (cap_room_r[1] <= CAP_W'(INNER_CAP))))
  else $error("zf_xupd_front: an inner half passed its correction cap");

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

  a_accept_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ctx3_r.valid |-> ((accept & ~ctx3_r.dec_valid) == '0))
  else $error("zf_xupd_front: accepted a decode that was not presented");
`endif

endmodule
