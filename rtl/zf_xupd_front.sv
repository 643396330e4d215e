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
  localparam int CAP_W = $clog2(INNER_CAP + 1);
  localparam logic [BUDGET_W-1:0] LIMIT = BUDGET_W'(OUTER ? FLIP_BUDGET_OUT : FLIP_BUDGET_IN);
  localparam logic [GROUP_W-1:0] GROUP_LIMIT = GROUP_W'(OUTER ? GROUP_BUDGET_OUT : GROUP_BUDGET_IN);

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

  // Each lane keeps the room left in every class for the half and for the
  // round, in every group and under the cap. The decodes of a result are
  // taken in order through their class, group and cap loads, and the room
  // left after the last one is stored in the same cycle, so the next result
  // reads it from registers. No position is compared with another one.

  localparam int ROUND_W = 4;
  localparam logic [ROUND_W-1:0] ROUND_LIMIT = ROUND_W'(OUTER ? FLIP_ROUND_OUT : FLIP_ROUND_IN);
  localparam int ROUND_ID_W = 3;

  typedef logic [RX_MACROS-1:0][BUDGET_W-1:0] class_room_t;
  typedef logic [RX_MACROS-1:0][ROUND_W-1:0] round_room_t;
  typedef logic [UPD_GROUPS-1:0][GROUP_W-1:0] group_room_t;

  logic        [1:0]                 count_epoch_r;
  class_room_t [1:0]                 class_room_r;
  round_room_t [1:0]                 round_room_r;
  group_room_t [1:0]                 group_room_r;
  logic        [1:0][     CAP_W-1:0] cap_room_r;
  logic        [1:0][ROUND_ID_W-1:0] round_id_r;
  logic        [1:0]                 count_epoch_nxt;
  class_room_t [1:0]                 class_room_nxt;
  round_room_t [1:0]                 round_room_nxt;
  group_room_t [1:0]                 group_room_nxt;
  logic        [1:0][     CAP_W-1:0] cap_room_nxt;
  logic        [1:0][ROUND_ID_W-1:0] round_id_nxt;

  // Decodes are checked in pairs, with the outcome of one decode after the
  // other. The second decode of a pair is compared with its own load and with
  // the load of the whole pair, and the first decode picks the answer.
  localparam int PAIRS = (DECODES + 1) / 2;

  // Second decode of a pair, the first one where the pair has one decode
  function automatic int second(int pair);
    return (2 * pair + 1 < DECODES) ? 2 * pair + 1 : 2 * pair;
  endfunction

  typedef logic [RX_MACROS-1:0][NEED_W-1:0] class_need_t;
  typedef logic [UPD_GROUPS-1:0][NEED_W-1:0] group_need_t;

  logic        [DECODES-1:0]             accept;
  logic        [  ITEMS-1:0]             accept_item;
  class_need_t [DECODES-1:0]             class_need;
  group_need_t [DECODES-1:0]             group_need;
  class_need_t [DECODES-1:0]             class_need_nxt;
  group_need_t [DECODES-1:0]             group_need_nxt;
  class_need_t [  PAIRS-1:0]             class_pair;
  group_need_t [  PAIRS-1:0]             group_pair;
  logic        [  PAIRS-1:0][NEED_W-1:0] items_pair;
  class_need_t [  PAIRS-1:0]             class_pair_nxt;
  group_need_t [  PAIRS-1:0]             group_pair_nxt;
  logic        [  PAIRS-1:0][NEED_W-1:0] items_pair_nxt;

  // Loads of each decode and of each pair by class and by group, a stage
  // ahead of the check so that the in-order chain starts from registers
  always_comb begin
    class_need_nxt = '0;
    group_need_nxt = '0;
    for (int e = 0; e < DECODES; e++) begin
      for (int k = 0; k < POSITIONS; k++) begin
        for (int c = 0; c < RX_MACROS; c++) begin
          class_need_nxt[e][c] = class_need_nxt[e][c] + NEED_W'(ctx2_r.item_valid[e*POSITIONS+k] &&
                                                                 (map_item[e*POSITIONS+k].class_index == CLASS_W'(c)));
        end
        for (int g = 0; g < UPD_GROUPS; g++) begin
          group_need_nxt[e][g] = group_need_nxt[e][g] + NEED_W'(ctx2_r.item_valid[e*POSITIONS+k] &&
                                                                 map_item[e*POSITIONS+k].crosses &&
                                                                 (map_item[e*POSITIONS+k].target[GROUP_LSB+:3] == 3'(g)));
        end
      end
    end

    class_pair_nxt = '0;
    group_pair_nxt = '0;
    items_pair_nxt = '0;
    for (int p = 0; p < PAIRS; p++) begin
      if (2 * p + 1 < DECODES) begin
        for (int c = 0; c < RX_MACROS; c++) begin
          class_pair_nxt[p][c] = class_need_nxt[2*p][c] + class_need_nxt[second(p)][c];
        end
        for (int g = 0; g < UPD_GROUPS; g++) begin
          group_pair_nxt[p][g] = group_need_nxt[2*p][g] + group_need_nxt[second(p)][g];
        end
        items_pair_nxt[p] = dec_items[2*p] + dec_items[second(p)];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    class_need <= class_need_nxt;
    group_need <= group_need_nxt;
    class_pair <= class_pair_nxt;
    group_pair <= group_pair_nxt;
    items_pair <= items_pair_nxt;
  end

  // A lane restarts its rooms with the first result of a new epoch. A half
  // start marks the lane's rooms as those of the half that ends, since a half
  // that brings no result would otherwise leave rooms that the epoch bit of
  // the half after next takes for its own.
  //
  // Inner rounds are the codeword index over 32. An outer round starts with
  // every fourth decode of four or more positions, which are the Chien
  // decodes, and the round id then counts them modulo four.
  //
  // The rooms that a result starts from are chosen a cycle ahead, from the
  // rooms left by the result in the check when both are of one lane, so the
  // lane select, the restart and the new round stay off the in-order chain.

  class_room_t                  start_class_room_r;
  round_room_t                  start_round_room_r;
  group_room_t                  start_group_room_r;
  logic        [     CAP_W-1:0] start_cap_room_r;
  logic        [ROUND_ID_W-1:0] start_round_id_r;
  logic                         start_round_rule_r;
  class_room_t                  start_class_room_nxt;
  round_room_t                  start_round_room_nxt;
  group_room_t                  start_group_room_nxt;
  logic        [     CAP_W-1:0] start_cap_room_nxt;
  logic        [ROUND_ID_W-1:0] start_round_id_nxt;
  logic                         start_round_rule_nxt;
  class_room_t                  end_class_room;
  round_room_t                  end_round_room;
  group_room_t                  end_group_room;
  logic        [     CAP_W-1:0] end_cap_room;

  always_comb begin
    class_room_t                  class_room;
    round_room_t                  round_room;
    group_room_t                  group_room;
    logic        [     CAP_W-1:0] cap_room;
    logic        [ROUND_ID_W-1:0] round_id;
    logic                         same_lane;
    logic                         marked;
    logic                         epoch;
    logic                         restart;
    logic                         new_round;
    logic                         round_rule;
    same_lane = ctx3_r.valid && (ctx3_r.lane == ctx2_r.lane);
    if (same_lane) begin
      class_room = end_class_room;
      round_room = end_round_room;
      group_room = end_group_room;
      cap_room   = end_cap_room;
      round_id   = start_round_id_r;
      epoch      = ctx3_r.epoch;
    end else begin
      class_room = class_room_r[ctx2_r.lane];
      round_room = round_room_r[ctx2_r.lane];
      group_room = group_room_r[ctx2_r.lane];
      cap_room   = cap_room_r[ctx2_r.lane];
      round_id   = round_id_r[ctx2_r.lane];
      epoch      = count_epoch_r[ctx2_r.lane];
    end

    // A half start in this cycle marks the rooms with the lane's epoch, as
    // count_epoch_nxt does. Both compares are taken from registers and the
    // start only selects one, because it arrives late at the port and the
    // restart drives every room.
    marked  = !same_lane && i_half_start[ctx2_r.lane];
    restart = marked ? (ctx2_r.epoch != lane_epoch_r[ctx2_r.lane]) : (ctx2_r.epoch != epoch);

    if (OUTER) begin
      round_rule = ctx2_r.item_valid[3];
      if (restart) round_id = '0;
      new_round = round_rule && (round_id[1:0] == 2'd0);
      round_id  = round_rule ? ROUND_ID_W'(round_id[1:0] + 2'd1) : round_id;
    end else begin
      round_rule = 1'b1;
      new_round  = restart || (ctx2_r.cw_base[7:5] != round_id);
      round_id   = ctx2_r.cw_base[7:5];
    end
    if (restart) begin
      class_room = {RX_MACROS{LIMIT}};
      group_room = {UPD_GROUPS{GROUP_LIMIT}};
      cap_room   = CAP_W'(INNER_CAP);
    end
    if (new_round) round_room = {RX_MACROS{ROUND_LIMIT}};
    start_class_room_nxt = class_room;
    start_round_room_nxt = round_room;
    start_group_room_nxt = group_room;
    start_cap_room_nxt   = cap_room;
    start_round_id_nxt   = round_id;
    start_round_rule_nxt = round_rule;
  end

  always_ff @(posedge i_clk) begin
    start_class_room_r <= start_class_room_nxt;
    start_round_room_r <= start_round_room_nxt;
    start_group_room_r <= start_group_room_nxt;
    start_cap_room_r   <= start_cap_room_nxt;
    start_round_id_r   <= start_round_id_nxt;
    start_round_rule_r <= start_round_rule_nxt;
  end

  typedef struct packed {
    class_room_t      class_room;
    round_room_t      round_room;
    group_room_t      group_room;
    logic [CAP_W-1:0] cap_room;
  } rooms_t;

  // A load fits when every class, round, group and cap room holds it
  function automatic logic fits(logic valid, class_need_t class_load, group_need_t group_load,
                                logic [NEED_W-1:0] items, logic round_rule, rooms_t rooms);
    logic result;
    result = valid && (OUTER || (CAP_W'(items) <= rooms.cap_room));
    for (int c = 0; c < RX_MACROS; c++) begin
      if (BUDGET_W'(class_load[c]) > rooms.class_room[c]) result = 1'b0;
      if (round_rule && ((ROUND_W + 1)'(class_load[c]) > (ROUND_W + 1)'(rooms.round_room[c]))) begin
        result = 1'b0;
      end
    end
    for (int g = 0; g < UPD_GROUPS; g++) begin
      if (GROUP_W'(group_load[g]) > rooms.group_room[g]) result = 1'b0;
    end
    return result;
  endfunction

  // Rooms left once a load is taken
  function automatic rooms_t take(class_need_t class_load, group_need_t group_load,
                                  logic [NEED_W-1:0] items, logic round_rule, rooms_t rooms);
    rooms_t result;
    result          = rooms;
    result.cap_room = rooms.cap_room - CAP_W'(items);
    for (int c = 0; c < RX_MACROS; c++) begin
      result.class_room[c] = rooms.class_room[c] - BUDGET_W'(class_load[c]);
      if (round_rule) result.round_room[c] = rooms.round_room[c] - class_load[c];
    end
    for (int g = 0; g < UPD_GROUPS; g++) begin
      result.group_room[g] = rooms.group_room[g] - GROUP_W'(group_load[g]);
    end
    return result;
  endfunction

  // Loads of a pair: each decode alone and both together
  typedef struct packed {
    class_need_t       first_class;
    class_need_t       second_class;
    class_need_t       joined_class;
    group_need_t       first_group;
    group_need_t       second_group;
    group_need_t       joined_group;
    logic [NEED_W-1:0] first_items;
    logic [NEED_W-1:0] second_items;
    logic [NEED_W-1:0] joined_items;
  } pair_load_t;

  // Outcome of a pair, {second accepted, first accepted}
  function automatic logic [1:0] pair_outcome(pair_load_t load, logic [1:0] valid, logic round_rule,
                                              rooms_t rooms);
    logic first_fits;
    logic second_fits;
    first_fits =
      fits(valid[0], load.first_class, load.first_group, load.first_items, round_rule, rooms);
    if (first_fits) begin
      second_fits =
        fits(valid[1], load.joined_class, load.joined_group, load.joined_items, round_rule, rooms);
    end else begin
      second_fits =
        fits(valid[1], load.second_class, load.second_group, load.second_items, round_rule, rooms);
    end
    return {second_fits, first_fits};
  endfunction

  // Rooms left by a pair for a given outcome
  function automatic rooms_t pair_left(pair_load_t load, logic [1:0] outcome, logic round_rule,
                                       rooms_t rooms);
    case (outcome)
      2'b11: begin
        return take(load.joined_class, load.joined_group, load.joined_items, round_rule, rooms);
      end
      2'b01: begin
        return take(load.first_class, load.first_group, load.first_items, round_rule, rooms);
      end
      2'b10: begin
        return take(load.second_class, load.second_group, load.second_items, round_rule, rooms);
      end
      default: begin
        return rooms;
      end
    endcase
  endfunction

  pair_load_t [PAIRS-1:0]      pair_load;
  logic       [PAIRS-1:0][1:0] pair_valid;

  always_comb begin
    for (int p = 0; p < PAIRS; p++) begin
      pair_valid[p][0]          = ctx3_r.dec_valid[2*p];
      pair_valid[p][1]          = (2 * p + 1 < DECODES) && ctx3_r.dec_valid[second(p)];
      pair_load[p].first_class  = class_need[2*p];
      pair_load[p].second_class = class_need[second(p)];
      pair_load[p].joined_class = class_pair[p];
      pair_load[p].first_group  = group_need[2*p];
      pair_load[p].second_group = group_need[second(p)];
      pair_load[p].joined_group = group_pair[p];
      pair_load[p].first_items  = dec_items_r[2*p];
      pair_load[p].second_items = dec_items_r[second(p)];
      pair_load[p].joined_items = items_pair[p];
    end
  end

  // The first pair is checked against the starting rooms, and the second
  // against each of the four rooms that the first can leave, so the outcome
  // of the first pair only selects. The rooms left are formed beside the
  // compares. Two pairs cover the four inner decodes.
  rooms_t [PAIRS-1:0][3:0]      pair_rooms;
  logic   [PAIRS-1:0][3:0][1:0] pair_choice;
  logic   [      1:0]           first_outcome;
  logic   [      1:0]           last_outcome;

  always_comb begin
    rooms_t rooms;

    count_epoch_nxt  = count_epoch_r;
    class_room_nxt   = class_room_r;
    round_room_nxt   = round_room_r;
    group_room_nxt   = group_room_r;
    cap_room_nxt     = cap_room_r;
    round_id_nxt     = round_id_r;

    rooms.class_room = start_class_room_r;
    rooms.round_room = start_round_room_r;
    rooms.group_room = start_group_room_r;
    rooms.cap_room   = start_cap_room_r;

    for (int p = 0; p < PAIRS; p++) begin
      for (int o = 0; o < 4; o++) begin
        if (p == 0) begin
          pair_rooms[p][o]  = rooms;
          pair_choice[p][o] = pair_outcome(pair_load[p], pair_valid[p], start_round_rule_r, rooms);
        end else begin
          pair_rooms[p][o] =
            pair_left(pair_load[p-1], 2'(o), start_round_rule_r, pair_rooms[p-1][o]);
          pair_choice[p][o] =
            pair_outcome(pair_load[p], pair_valid[p], start_round_rule_r, pair_rooms[p][o]);
        end
      end
    end

    // With one pair every choice of the last pair is the same
    first_outcome = pair_choice[0][0];
    last_outcome = pair_choice[PAIRS-1][first_outcome];
    rooms = pair_left(pair_load[PAIRS-1], last_outcome, start_round_rule_r,
                      pair_rooms[PAIRS-1][first_outcome]);

    accept = '0;
    accept[0] = first_outcome[0];
    accept[2*(PAIRS-1)] = last_outcome[0];
    if (DECODES > 1) begin
      accept[second(0)]       = first_outcome[1];
      accept[second(PAIRS-1)] = last_outcome[1];
    end

    end_class_room = rooms.class_room;
    end_round_room = rooms.round_room;
    end_group_room = rooms.group_room;
    end_cap_room   = rooms.cap_room;

    for (int l = 0; l < 2; l++) begin
      if (ctx3_r.valid && (ctx3_r.lane == lane_t'(l))) begin
        count_epoch_nxt[l] = ctx3_r.epoch;
        class_room_nxt[l]  = rooms.class_room;
        round_room_nxt[l]  = rooms.round_room;
        group_room_nxt[l]  = rooms.group_room;
        cap_room_nxt[l]    = rooms.cap_room;
        round_id_nxt[l]    = start_round_id_r;
      end else if (i_half_start[l]) begin
        count_epoch_nxt[l] = lane_epoch_r[l];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_epoch_r <= '0;
      class_room_r  <= {2 * RX_MACROS{LIMIT}};
      round_room_r  <= {2 * RX_MACROS{ROUND_LIMIT}};
      group_room_r  <= {2 * UPD_GROUPS{GROUP_LIMIT}};
      cap_room_r    <= {2{CAP_W'(INNER_CAP)}};
      round_id_r    <= '0;
    end else begin
      count_epoch_r <= count_epoch_nxt;
      class_room_r  <= class_room_nxt;
      round_room_r  <= round_room_nxt;
      group_room_r  <= group_room_nxt;
      cap_room_r    <= cap_room_nxt;
      round_id_r    <= round_id_nxt;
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

  logic                                    pend_valid_r;
  lane_t                                   pend_lane_r;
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

  // Position i of the store lives in bank i mod BANKS at row i / BANKS, so
  // the accepted positions of a result, packed behind the write pointer,
  // sit in distinct banks. Each bank is read on its own, because a flip may
  // wait for its port or its macro. The pointers count positions modulo
  // twice the store, which need not be a power of two, so that a full store
  // and an empty one differ. Each bank also keeps its head row within the
  // store, so the head is read without a wrap on the read path.

  localparam int BANK_W = $clog2(BANKS);
  localparam int STORE_ROW_W = $clog2(ROWS);
  localparam int RPTR_W = PTR_W - BANK_W;
  localparam int SLOT_W = $clog2(BANKS + ITEMS);
  localparam int SPAN = (BANKS + ITEMS - 2) / BANKS + 1;  // rows that one result can touch
  localparam int WRAP = 2 * SIZE;
  localparam int ROW_WRAP = 2 * ROWS;
  localparam int IN_W = $clog2(ITEMS + 1);

  logic      [      PTR_W-1:0]                  write_r;
  logic      [     RPTR_W-1:0]                  flip_row_r     [BANKS];
  logic      [STORE_ROW_W-1:0]                  head_row_r     [BANKS];
  logic      [      PTR_W-1:0]                  write_nxt;
  logic      [      ITEMS-1:0][     SLOT_W-1:0] slot;
  logic      [       SPAN-1:0][      BANKS-1:0] fill_valid;
  flip_req_t [       SPAN-1:0][      BANKS-1:0] fill_item;
  flip_req_t [      BANKS-1:0][       ROWS-1:0] flip_store_r;
  logic      [      BANKS-1:0][      PTR_W-1:0] ahead;
  logic      [       SPAN-1:0][STORE_ROW_W-1:0] fill_row;
  macro_t    [      BANKS-1:0]                  head_macro_nxt;
  macro_t    [      BANKS-1:0]                  head_macro_r;

  function automatic logic [STORE_ROW_W-1:0] store_row(logic [RPTR_W-1:0] row);
    return STORE_ROW_W'((row >= RPTR_W'(ROWS)) ? row - RPTR_W'(ROWS) : row);
  endfunction

  // Offset of each decode behind the write pointer, for every pattern of
  // earlier acceptances. It is summed in the check stage, so that the slots
  // of the writes follow the registered acceptances through one select.
  logic [DECODES-1:0][PATTERNS-1:0][IN_W-1:0] start_offset;
  logic [DECODES-1:0][PATTERNS-1:0][IN_W-1:0] pend_start_r;

  always_comb begin
    for (int e = 0; e < DECODES; e++) begin
      for (int p = 0; p < PATTERNS; p++) begin
        start_offset[e][p] = '0;
        for (int j = 0; j < e; j++) begin
          if (p[j]) start_offset[e][p] = start_offset[e][p] + IN_W'(dec_items_r[j]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    pend_start_r <= start_offset;
  end

  // Write. The positions of a decode are contiguous from its first, so the
  // slot of a position is its decode's offset plus its index. Slot numbers
  // are unique, so every bank row has one writer.
  always_comb begin
    for (int e = 0; e < DECODES; e++) begin
      logic [PATTERN_W-1:0] earlier;
      for (int j = 0; j < PATTERN_W; j++) begin
        earlier[j] = (j < e) && pend_accept_r[j];
      end
      for (int k = 0; k < POSITIONS; k++) begin
        slot[e*POSITIONS+k] = SLOT_W'(write_r[BANK_W-1:0]) + SLOT_W'(pend_start_r[e][earlier]) +
            SLOT_W'(k);
      end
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

  always_comb begin
    for (int offset = 0; offset < SPAN; offset++) begin
      logic [STORE_ROW_W:0] row;
      row = (STORE_ROW_W + 1)'(store_row(write_r[PTR_W-1:BANK_W])) + (STORE_ROW_W + 1)'(offset);
      if (row >= (STORE_ROW_W + 1)'(ROWS)) row = row - (STORE_ROW_W + 1)'(ROWS);
      fill_row[offset] = STORE_ROW_W'(row);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int offset = 0; offset < SPAN; offset++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (fill_valid[offset][bank]) begin
          flip_store_r[bank][fill_row[offset]] <= fill_item[offset][bank];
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
      o_head_item[bank]  = '0;
      for (int row = 0; row < ROWS; row++) begin
        if (head_row_r[bank] == STORE_ROW_W'(row)) o_head_item[bank] = flip_store_r[bank][row];
      end
    end
  end

  // The macro of each head is also kept in a register of its own, so that
  // the flip choice starts its macro compares from registers. It follows
  // the row that the head has after this cycle's take, with this cycle's
  // writes into that row, and the take only picks one of two.
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      logic   [STORE_ROW_W-1:0] next_row;
      macro_t                   stay_macro;
      macro_t                   step_macro;
      next_row   = (head_row_r[bank] == STORE_ROW_W'(ROWS - 1)) ? '0 : head_row_r[bank] + 1'b1;
      stay_macro = '0;
      step_macro = '0;
      for (int row = 0; row < ROWS; row++) begin
        if (head_row_r[bank] == STORE_ROW_W'(row)) stay_macro = flip_store_r[bank][row].macro;
        if (next_row == STORE_ROW_W'(row)) step_macro = flip_store_r[bank][row].macro;
      end
      for (int offset = 0; offset < SPAN; offset++) begin
        if (fill_valid[offset][bank] && (fill_row[offset] == head_row_r[bank])) begin
          stay_macro = fill_item[offset][bank].macro;
        end
        if (fill_valid[offset][bank] && (fill_row[offset] == next_row)) begin
          step_macro = fill_item[offset][bank].macro;
        end
      end
      head_macro_nxt[bank] = i_head_taken[bank] ? step_macro : stay_macro;
    end
  end

  assign o_head_macro = head_macro_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r      <= '0;
      head_macro_r <= '0;
      for (int bank = 0; bank < BANKS; bank++) begin
        flip_row_r[bank] <= '0;
        head_row_r[bank] <= '0;
      end
    end else begin
      write_r      <= write_nxt;
      head_macro_r <= head_macro_nxt;
      for (int bank = 0; bank < BANKS; bank++) begin
        if (i_head_taken[bank]) begin
          flip_row_r[bank] <= (flip_row_r[bank] == RPTR_W'(ROW_WRAP - 1)) ? '0 :
              flip_row_r[bank] + 1'b1;
          head_row_r[bank] <= (head_row_r[bank] == STORE_ROW_W'(ROWS - 1)) ? '0 :
              head_row_r[bank] + 1'b1;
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
    assert (PAIRS <= 2)
    else $fatal(1, "zf_xupd_front: the count rules take at most two pairs of decodes");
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

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_head_row
    a_head_row :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) head_row_r[bank] == store_row(
      flip_row_r[bank]
    ))
    else $error("zf_xupd_front: head row of bank %0d differs from its pointer", bank);
  end

  a_count_by_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(pend_item_r) == pend_total)
  else $error("zf_xupd_front: decode counts disagree with the accepted positions");

  a_taken_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_head_taken & ~o_head_valid) == '0)
  else $error("zf_xupd_front: a flip was taken from an empty bank");

  a_budget_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rooms_held(
    class_room_r, round_room_r, group_room_r
  ))
  else $error("zf_xupd_front: a class, round or group room above its budget");

  function automatic logic rooms_held(class_room_t [1:0] class_room, round_room_t [1:0] round_room,
                                      group_room_t [1:0] group_room);
    for (int lane = 0; lane < 2; lane++) begin
      for (int c = 0; c < RX_MACROS; c++) begin
        if (class_room[lane][c] > LIMIT) return 1'b0;
        if (!OUTER && (round_room[lane][c] > ROUND_LIMIT)) return 1'b0;
      end
      for (int g = 0; g < UPD_GROUPS; g++) begin
        if (group_room[lane][g] > GROUP_LIMIT) return 1'b0;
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

  a_accept_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ctx3_r.valid |-> ((accept & ~ctx3_r.dec_valid) == '0))
  else $error("zf_xupd_front: accepted a decode that was not presented");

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

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_head_macro_check
    a_head_macro :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_head_valid[bank] |->
      (o_head_macro[bank] == o_head_item[bank].macro))
    else $error("zf_xupd_front: macro register of flip head %0d is stale", bank);
  end

  a_cross_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cross_head == head_expected)
  else $error("zf_xupd_front: a head flag disagrees with the rank of its crossing");
`endif

endmodule
