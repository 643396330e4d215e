// ============================================================================
// zf_xupd_rules.sv
// Class, round, group and cap rooms of one front end
// ============================================================================

module zf_xupd_rules
  import zf_pkg::*;
  import zf_xupd_pkg::*;
#(
  parameter  bit OUTER      = 1'b0,
  localparam int DECODES    = OUTER ? 1 : INNER_ENGINES,
  localparam int POSITIONS  = OUTER ? OUT_POS : IN_POS,
  localparam int ITEMS      = DECODES * POSITIONS,
  localparam int NEED_W     = $clog2(OUT_POS + 1),
  localparam int ROUND_ID_W = 3
) (
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,
  // Halves of this kind and the epoch of each lane
  input  logic      [           1:0]             i_half_start,
  input  logic      [           1:0]             i_lane_epoch,
  // Result in the map stage, with its mapped positions
  input  lane_t                                  i_next_lane,
  input  logic                                   i_next_epoch,
  input  logic      [ROUND_ID_W-1:0]             i_next_round,
  input  logic      [     ITEMS-1:0]             i_next_item_valid,
  input  map_item_t [     ITEMS-1:0]             i_next_item,
  input  logic      [   DECODES-1:0][NEED_W-1:0] i_next_items,
  // Result in the check stage
  input  logic                                   i_check_valid,
  input  lane_t                                  i_check_lane,
  input  logic                                   i_check_epoch,
  input  logic      [   DECODES-1:0]             i_check_dec_valid,
  input  logic      [   DECODES-1:0][NEED_W-1:0] i_check_items,
  // Decodes taken in the check stage
  output logic      [   DECODES-1:0]             o_accept
);

  localparam int CAP_W = $clog2(INNER_CAP + 1);
  localparam logic [BUDGET_W-1:0] LIMIT = BUDGET_W'(OUTER ? FLIP_BUDGET_OUT : FLIP_BUDGET_IN);
  localparam logic [GROUP_W-1:0] GROUP_LIMIT = GROUP_W'(OUTER ? GROUP_BUDGET_OUT : GROUP_BUDGET_IN);

  // Group of the crossing codeword: inner codewords 32g to 32g+31, outer
  // codewords with cw mod 8 = g
  localparam int GROUP_LSB = OUTER ? 5 : 0;

  // ==========================================================================
  // Rooms
  // ==========================================================================

  // Each lane keeps the room left in every class for the half and for the
  // round, in every group and under the cap. The decodes of a result are
  // taken in order through their class, group and cap loads, and the room
  // left after the last one is stored in the same cycle, so the next result
  // reads it from registers. No position is compared with another one.

  localparam int ROUND_W = 4;
  localparam logic [ROUND_W-1:0] ROUND_LIMIT = ROUND_W'(OUTER ? FLIP_ROUND_OUT : FLIP_ROUND_IN);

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
          class_need_nxt[e][c] = class_need_nxt[e][c] + NEED_W'(i_next_item_valid[e*POSITIONS+k] &&
                                                                 (i_next_item[e*POSITIONS+k].class_index == CLASS_W'(c)));
        end
        for (int g = 0; g < UPD_GROUPS; g++) begin
          group_need_nxt[e][g] = group_need_nxt[e][g] + NEED_W'(i_next_item_valid[e*POSITIONS+k] &&
                                                                 i_next_item[e*POSITIONS+k].crosses &&
                                                                 (i_next_item[e*POSITIONS+k].target[GROUP_LSB+:3] == 3'(g)));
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
        items_pair_nxt[p] = i_next_items[2*p] + i_next_items[second(p)];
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
    same_lane = i_check_valid && (i_check_lane == i_next_lane);
    if (same_lane) begin
      class_room = end_class_room;
      round_room = end_round_room;
      group_room = end_group_room;
      cap_room   = end_cap_room;
      round_id   = start_round_id_r;
      epoch      = i_check_epoch;
    end else begin
      class_room = class_room_r[i_next_lane];
      round_room = round_room_r[i_next_lane];
      group_room = group_room_r[i_next_lane];
      cap_room   = cap_room_r[i_next_lane];
      round_id   = round_id_r[i_next_lane];
      epoch      = count_epoch_r[i_next_lane];
    end

    // A half start in this cycle marks the rooms with the lane's epoch, as
    // count_epoch_nxt does. Both compares are taken from registers and the
    // start only selects one, because it arrives late at the port and the
    // restart drives every room.
    marked  = !same_lane && i_half_start[i_next_lane];
    restart = marked ? (i_next_epoch != i_lane_epoch[i_next_lane]) : (i_next_epoch != epoch);

    if (OUTER) begin
      round_rule = i_next_item_valid[3];
      if (restart) round_id = '0;
      new_round = round_rule && (round_id[1:0] == 2'd0);
      round_id  = round_rule ? ROUND_ID_W'(round_id[1:0] + 2'd1) : round_id;
    end else begin
      round_rule = 1'b1;
      new_round  = restart || (i_next_round != round_id);
      round_id   = i_next_round;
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
      pair_valid[p][0]          = i_check_dec_valid[2*p];
      pair_valid[p][1]          = (2 * p + 1 < DECODES) && i_check_dec_valid[second(p)];
      pair_load[p].first_class  = class_need[2*p];
      pair_load[p].second_class = class_need[second(p)];
      pair_load[p].joined_class = class_pair[p];
      pair_load[p].first_group  = group_need[2*p];
      pair_load[p].second_group = group_need[second(p)];
      pair_load[p].joined_group = group_pair[p];
      pair_load[p].first_items  = i_check_items[2*p];
      pair_load[p].second_items = i_check_items[second(p)];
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
      if (i_check_valid && (i_check_lane == lane_t'(l))) begin
        count_epoch_nxt[l] = i_check_epoch;
        class_room_nxt[l]  = rooms.class_room;
        round_room_nxt[l]  = rooms.round_room;
        group_room_nxt[l]  = rooms.group_room;
        cap_room_nxt[l]    = rooms.cap_room;
        round_id_nxt[l]    = start_round_id_r;
      end else if (i_half_start[l]) begin
        count_epoch_nxt[l] = i_lane_epoch[l];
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

  assign o_accept = accept;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (PAIRS <= 2)
    else $fatal(1, "zf_xupd_rules: the count rules take at most two pairs of decodes");
  end

  a_budget_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rooms_held(
    class_room_r, round_room_r, group_room_r
  ))
  else $error("zf_xupd_rules: a class, round or group room above its budget");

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
  else $error("zf_xupd_rules: an inner half passed its correction cap");

  a_accept_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_check_valid |-> ((accept & ~i_check_dec_valid) == '0))
  else $error("zf_xupd_rules: accepted a decode that was not presented");
`endif

endmodule
