// ============================================================================
// tb_zf_xupd_model.sv
// Crossing update unit checked against the reference model
// ============================================================================

module tb_zf_xupd_model;
  import zf_pkg::*;
  import zf_xupd_pkg::*;

  `include "zf_model_dpi.svh"

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int SLOTS = 60;
  localparam int CAP_SLOTS = 6;  // directed halves after the random ones
  localparam int QUIET_EVERY = 6;  // slots between counter checks
  localparam int QUIET_CYCLES = 40;
  localparam int DRAIN_LIMIT = 2000;  // cycles for a lane to go idle
  localparam int WATCHDOG = (SLOTS + CAP_SLOTS) * (DRAIN_LIMIT + 400);
  localparam int BASE_SPAN = RX_DELAY - 2 * BLOCK_WORDS;
  localparam int IN_DEC_W = $bits(in_dec_t);
  localparam int OUT_DEC_W = $bits(out_dec_t);

  // Half profiles
  localparam int PROFILE_RANDOM = 0;
  localparam int PROFILE_CLUSTER = 1;
  localparam int PROFILE_FULL = 2;  // every codeword, most positions allowed
  localparam int PROFILE_SPARSE = 3;
  localparam int PROFILE_SPLIT = 4;  // cap crossed inside one group
  localparam int PROFILE_EXACT = 5;  // cap reached at a group end
  localparam int FULL_SLOTS = 4;

  localparam int LIGHT_PROFILES[3] = '{PROFILE_RANDOM, PROFILE_CLUSTER, PROFILE_SPARSE};
  localparam int CAP_PROFILES[CAP_SLOTS] = '{
    PROFILE_SPLIT,
    PROFILE_EXACT,
    PROFILE_RANDOM,
    PROFILE_SPARSE,
    PROFILE_EXACT,
    PROFILE_SPLIT
  };

  // Positions of the group that crosses the cap from INNER_CAP - 3
  localparam int SPLIT_COUNTS[INNER_ENGINES] = '{2, 3, 1, 1};
  localparam int SPLIT_DEFERRED = 2;

  // Parity degrees of the cap halves. Neighbouring codewords put their 40
  // parity bits side by side, so a 64-bit piece can hold three of them and
  // more than a round budget of flips. Degrees 12 to 27 keep each codeword to
  // 16 bits in the middle of its span, two codewords a piece at most.
  localparam int CAP_DEGREE_LOW = 12;
  localparam int CAP_DEGREE_HIGH = 27;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic                                                           clk = 1'b0;
  logic                                                           rst_n;
  logic                                                           in_valid;
  logic      [INNER_ENGINES-1:0]                                  in_cw_valid;
  in_tag_t                                                        in_tag;
  in_dec_t   [INNER_ENGINES-1:0]                                  in_dec;
  logic                                                           out_dec_valid;
  out_dec_t                                                       out_dec;
  logic                                                           out_done;
  lane_t                                                          out_done_lane;
  rx_addr_t  [              1:0]                                  lane_base;
  iter_t     [              1:0]                                  lane_iter;
  logic      [              1:0]                                  half_start;
  logic      [              1:0]                                  half_inner;
  logic      [INNER_ENGINES-1:0]                                  in_clear_valid;
  lane_t                                                          in_clear_lane;
  in_cw_t    [INNER_ENGINES-1:0]                                  in_clear_cw;
  logic                                                           out_clear_valid;
  lane_t                                                          out_clear_lane;
  out_cw_t                                                        out_clear_cw;
  logic      [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  out_inc_valid;
  lane_t     [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  out_inc_lane;
  logic      [   UPD_GROUPS-1:0][GROUP_RATE-1:0][OUT_INDEX_W-1:0] out_inc_index;
  out_syn_t  [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  out_inc;
  logic      [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  in_inc_valid;
  lane_t     [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  in_inc_lane;
  logic      [   UPD_GROUPS-1:0][GROUP_RATE-1:0][ IN_INDEX_W-1:0] in_inc_index;
  in_syn_t   [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  in_inc;
  logic      [              1:0]                                  busy;
  logic      [   FLIP_PORTS-1:0]                                  flip_valid;
  flip_req_t [   FLIP_PORTS-1:0]                                  flip;
  logic      [   FLIP_PORTS-1:0]                                  flip_ready;
  logic      [     MAX_ITER-1:0][           5:0]                  corr_iter;
  logic      [              5:0]                                  flip_defer;

  always #1 clk = !clk;

  zf_xupd u_dut (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_in_valid       (in_valid),
    .i_in_cw_valid    (in_cw_valid),
    .i_in_tag         (in_tag),
    .i_in_dec         (in_dec),
    .i_out_dec_valid  (out_dec_valid),
    .i_out_dec        (out_dec),
    .i_out_done       (out_done),
    .i_out_done_lane  (out_done_lane),
    .i_lane_base      (lane_base),
    .i_lane_iter      (lane_iter),
    .i_half_start     (half_start),
    .i_half_inner     (half_inner),
    .o_in_clear_valid (in_clear_valid),
    .o_in_clear_lane  (in_clear_lane),
    .o_in_clear_cw    (in_clear_cw),
    .o_out_clear_valid(out_clear_valid),
    .o_out_clear_lane (out_clear_lane),
    .o_out_clear_cw   (out_clear_cw),
    .o_out_inc_valid  (out_inc_valid),
    .o_out_inc_lane   (out_inc_lane),
    .o_out_inc_index  (out_inc_index),
    .o_out_inc        (out_inc),
    .o_in_inc_valid   (in_inc_valid),
    .o_in_inc_lane    (in_inc_lane),
    .o_in_inc_index   (in_inc_index),
    .o_in_inc         (in_inc),
    .o_busy           (busy),
    .o_flip_valid     (flip_valid),
    .o_flip           (flip),
    .i_flip_ready     (flip_ready),
    .o_corr_iter      (corr_iter),
    .o_flip_defer     (flip_defer)
  );

  // ==========================================================================
  // Reference state
  // ==========================================================================

  typedef struct packed {
    logic [INNER_ENGINES-1:0]    cw_valid;
    in_tag_t                     tag;
    in_dec_t [INNER_ENGINES-1:0] dec;
  } in_group_t;

  // Lane settings as driven
  int               base             [       2];
  int               iteration        [       2];
  int               class_count      [       2]                                      [ RX_MACROS];
  int               round_count      [       2]                                      [ RX_MACROS];
  int               round_of_lane    [       2];
  int               chien_seen       [       2];
  int               group_count      [       2]                                      [UPD_GROUPS];
  int               half_bits        [       2];  // corrected bits of the inner half

  // Pending effects, added when a result is driven and removed when seen
  int               pending_flip     [int];
  int               flip_owner       [int];
  int               pending_in_clear [int];
  int               pending_out_clear[int];
  bit        [95:0] out_residue      [       2]                                      [    OUT_CW];
  bit        [39:0] in_residue       [       2]                                      [     IN_CW];
  int               lane_flips       [       2];
  int               lane_clears      [       2];

  // Counter totals
  longint           expect_corr      [MAX_ITER];
  longint           seen_corr        [MAX_ITER];
  longint           expect_defer;
  longint           seen_defer;

  // Busy check
  int               busy_lag;
  bit               delay_group      [       $];
  in_group_t        delay_group_data [       $];
  bit               delay_outer      [       $];
  out_dec_t         delay_outer_data [       $];
  int               busy_violations;
  string            first_violation;

  // Inputs of the cycle being driven
  bit               drove_group;
  in_group_t        driven_group;
  bit               drove_outer;
  out_dec_t         driven_outer;

  int               cycle;
  int               half_begin;
  int               max_drain;
  int               flips_seen;
  int               out_incs_seen;
  int               in_incs_seen;
  int               clears_seen;
  int               inner_decodes;
  int               outer_decodes;
  int               deferred_inner;
  int               deferred_outer;
  int               cap_defers;
  int               group_defers;

  // ==========================================================================
  // Reference effects of one accepted decode
  // ==========================================================================

  function automatic int flip_key(int lane, int row, int p, output int cls);
    int word_in_block;
    int piece;
    int piece_bit;
    int address;
    int macro;
    int macro_row;
    cls       = zfm_macro_class(row, p, word_in_block, piece, piece_bit);
    address   = (base[lane] + word_in_block) % RX_DELAY;
    macro     = (cls + 5 * base[lane]) % RX_MACROS;
    macro_row = (5 * address + piece) / RX_MACROS;
    if (macro != (5 * address + piece) % RX_MACROS)
      $fatal(1, "testbench: macro rotation disagrees");
    return (macro << 14) | (macro_row << 6) | piece_bit;
  endfunction

  // Applies the correction cap, the flip budgets of the half and the round
  // and the group budget in decode order; true when accepted
  function automatic bit add_decode(int lane, bit inner, int cw, int count, int degrees[8]);
    int        rows          [         8];
    int        ps            [         8];
    int        crosses       [         8];
    int        targets       [         8];
    int        target_degrees[         8];
    int        keys          [         8];
    int        classes       [         8];
    int        need          [ RX_MACROS];
    int        group_need    [UPD_GROUPS];
    int        limit;
    int        round_limit;
    int        round;
    int        group_limit;
    bit [95:0] out_syn;
    bit [39:0] in_syn;
    limit       = inner ? FLIP_BUDGET_IN : FLIP_BUDGET_OUT;
    round_limit = inner ? FLIP_ROUND_IN : FLIP_ROUND_OUT;
    group_limit = inner ? GROUP_BUDGET_IN : GROUP_BUDGET_OUT;
    foreach (need[c]) need[c] = 0;
    foreach (group_need[g]) group_need[g] = 0;
    for (int k = 0; k < count; k++) begin
      if (inner)
        crosses[k] = zfm_map_inner(cw, degrees[k], rows[k], ps[k], targets[k], target_degrees[k]);
      else
        crosses[k] = zfm_map_outer(cw, degrees[k], rows[k], ps[k], targets[k], target_degrees[k]);
      keys[k] = flip_key(lane, rows[k], ps[k], classes[k]) | ((crosses[k] != 0) ? (1 << 20) : 0);
      need[classes[k]]++;
      if (crosses[k] != 0) group_need[inner?targets[k]%UPD_GROUPS : targets[k]/IN_GROUP_CW]++;
    end

    // Rounds: 32 inner codewords, or four outer decodes of four or more
    // positions. A new round restarts its counts whether or not the decode
    // is taken, and other outer decodes are outside the rounds.
    round = -1;
    if (inner) round = cw / 32;
    else if (count >= 4) round = chien_seen[lane]++ / 4;
    if (round >= 0 && round != round_of_lane[lane]) begin
      for (int c = 0; c < RX_MACROS; c++) round_count[lane][c] = 0;
      round_of_lane[lane] = round;
    end

    // Correction cap, inner halves only
    if (inner && half_bits[lane] + count > INNER_CAP) begin
      expect_defer++;
      cap_defers++;
      return 1'b0;
    end

    // Flip budget
    for (int c = 0; c < RX_MACROS; c++) begin
      if (need[c] != 0 && (class_count[lane][c] + need[c] > limit ||
                           (round >= 0 && round_count[lane][c] + need[c] > round_limit))) begin
        expect_defer++;
        return 1'b0;
      end
    end

    // Group budget
    for (int g = 0; g < UPD_GROUPS; g++) begin
      if (group_need[g] != 0 && group_count[lane][g] + group_need[g] > group_limit) begin
        expect_defer++;
        group_defers++;
        return 1'b0;
      end
    end

    for (int c = 0; c < RX_MACROS; c++) class_count[lane][c] += need[c];
    if (round >= 0) for (int c = 0; c < RX_MACROS; c++) round_count[lane][c] += need[c];
    for (int g = 0; g < UPD_GROUPS; g++) group_count[lane][g] += group_need[g];
    if (inner) begin
      half_bits[lane] += count;
      pending_in_clear[(lane<<8)|cw]++;
    end else begin
      pending_out_clear[(lane<<8)|cw]++;
    end
    lane_clears[lane]++;
    for (int k = 0; k < count; k++) begin
      if (pending_flip.exists(
          keys[k]
        ) && pending_flip[keys[k]] != 0 && flip_owner[keys[k]] != lane) begin
        $fatal(1, "testbench: lanes share a store bit");
      end
      pending_flip[keys[k]]++;
      flip_owner[keys[k]] = lane;
      lane_flips[lane]++;
      if (crosses[k] != 0) begin
        if (inner) begin
          out_syn = out_residue[lane][targets[k]];
          zfm_outer_increment(target_degrees[k], out_syn);
          out_residue[lane][targets[k]] = out_syn;
        end else begin
          in_syn = in_residue[lane][targets[k]];
          zfm_inner_increment(target_degrees[k], in_syn);
          in_residue[lane][targets[k]] = in_syn;
        end
      end
    end
    expect_corr[iteration[lane]-1] += count;
    return 1'b1;
  endfunction

  function automatic void add_inputs();
    int degrees[8];
    if (drove_group) begin
      for (int e = 0; e < INNER_ENGINES; e++) begin
        if (!driven_group.cw_valid[e] || !driven_group.dec[e].ok) continue;
        foreach (degrees[k]) degrees[k] = (k < IN_T) ? int'(driven_group.dec[e].pos[k]) : 0;
        inner_decodes++;
        if (!add_decode(
            driven_group.tag.lane,
            1'b1,
            4 * driven_group.tag.group + e,
            int'(driven_group.dec[e].count),
            degrees
          )) begin
          deferred_inner++;
        end
      end
    end
    if (drove_outer) begin
      foreach (degrees[k]) degrees[k] = int'(driven_outer.pos[k]);
      outer_decodes++;
      if (!add_decode(
          driven_outer.lane, 1'b0, driven_outer.cw, int'(driven_outer.count), degrees
        )) begin
        deferred_outer++;
      end
    end
  endfunction

  // Busy covers the syndrome side only: clears and increments
  function automatic int pending_of(int lane);
    int total;
    total = lane_clears[lane];
    for (int cw = 0; cw < OUT_CW; cw++) if (out_residue[lane][cw] != '0) total++;
    for (int cw = 0; cw < IN_CW; cw++) if (in_residue[lane][cw] != '0) total++;
    return total;
  endfunction

  // ==========================================================================
  // Outputs of one cycle
  // ==========================================================================

  function automatic void take_outputs();
    int key;
    int lane;
    bit macro_used[RX_MACROS];

    // Flips, distinct macros
    foreach (macro_used[m]) macro_used[m] = 1'b0;
    for (int k = 0; k < FLIP_PORTS; k++) begin
      if (flip_valid[k] !== 1'b1) continue;
      if (macro_used[flip[k].macro])
        $fatal(1, "cycle %0d: two flips to macro %0d", cycle, flip[k].macro);
      macro_used[flip[k].macro] = 1'b1;
      if (flip_ready[k] !== 1'b1) continue;
      key = (int'(flip[k].payload) << 20) | (int'(flip[k].macro) << 14) | (int'(flip[k].row) << 6) |
          int'(flip[k].bit_index);
      if (!pending_flip.exists(key) || pending_flip[key] == 0) begin
        $fatal(
          1,
          "cycle %0d: flip port %0d macro %0d row %0d bit %0d not expected (lost map or duplicate)",
          cycle, k, flip[k].macro, flip[k].row, flip[k].bit_index);
      end
      pending_flip[key]--;
      lane_flips[flip_owner[key]]--;
      flips_seen++;
    end

    // Clears
    for (int e = 0; e < INNER_ENGINES; e++) begin
      if (in_clear_valid[e] !== 1'b1) continue;
      key = (int'(in_clear_lane) << 8) | int'(in_clear_cw[e]);
      if (!pending_in_clear.exists(key) || pending_in_clear[key] == 0) begin
        $fatal(1, "cycle %0d: inner clear lane %0d cw %0d not expected", cycle, in_clear_lane,
               in_clear_cw[e]);
      end
      pending_in_clear[key]--;
      lane_clears[in_clear_lane]--;
      clears_seen++;
    end
    if (out_clear_valid === 1'b1) begin
      key = (int'(out_clear_lane) << 8) | int'(out_clear_cw);
      if (!pending_out_clear.exists(key) || pending_out_clear[key] == 0) begin
        $fatal(1, "cycle %0d: outer clear lane %0d cw %0d not expected", cycle, out_clear_lane,
               out_clear_cw);
      end
      pending_out_clear[key]--;
      lane_clears[out_clear_lane]--;
      clears_seen++;
    end

    // Increments, one port per group. The sub-ports of a cycle name
    // distinct codewords of a lane.
    for (int g = 0; g < UPD_GROUPS; g++) begin
      for (int k = 1; k < GROUP_RATE; k++) begin
        for (int j = 0; j < k; j++) begin
          if (out_inc_valid[g][k] === 1'b1 && out_inc_valid[g][j] === 1'b1 &&
              out_inc_lane[g][k] == out_inc_lane[g][j] && out_inc_index[g][k] == out_inc_index[g][j]) begin
            $fatal(1, "cycle %0d: outer group %0d sub-ports %0d and %0d name one codeword", cycle,
                   g, j, k);
          end
          if (in_inc_valid[g][k] === 1'b1 && in_inc_valid[g][j] === 1'b1 &&
              in_inc_lane[g][k] == in_inc_lane[g][j] && in_inc_index[g][k] == in_inc_index[g][j]) begin
            $fatal(1, "cycle %0d: inner group %0d sub-ports %0d and %0d name one codeword", cycle,
                   g, j, k);
          end
        end
      end
      for (int k = 0; k < GROUP_RATE; k++) begin
        if (out_inc_valid[g][k] === 1'b1) begin
          int cw;
          cw   = int'({out_inc_index[g][k], 3'(g)});
          lane = out_inc_lane[g][k];
          if (out_residue[lane][cw] == '0) begin
            $fatal(1, "cycle %0d: outer increment lane %0d cw %0d %h with none pending", cycle,
                   lane, cw, out_inc[g][k]);
          end
          out_residue[lane][cw] ^= out_inc[g][k];
          out_incs_seen++;
        end
        if (in_inc_valid[g][k] === 1'b1) begin
          int cw;
          cw   = int'({3'(g), in_inc_index[g][k]});
          lane = in_inc_lane[g][k];
          if (in_residue[lane][cw] == '0) begin
            $fatal(1, "cycle %0d: inner increment lane %0d cw %0d %h with none pending", cycle,
                   lane, cw, in_inc[g][k]);
          end
          in_residue[lane][cw] ^= in_inc[g][k];
          in_incs_seen++;
        end
      end
    end

    // Counters
    for (int i = 0; i < MAX_ITER; i++) seen_corr[i] += corr_iter[i];
    seen_defer += flip_defer;
  endfunction

  // ==========================================================================
  // Cycle
  // ==========================================================================

  task automatic idle_inputs();
    for (int k = 0; k < FLIP_PORTS; k++) flip_ready[k] = ($urandom_range(99) < 75);
    in_valid      = 1'b0;
    in_cw_valid   = INNER_ENGINES'($urandom());
    out_dec_valid = 1'b0;
    out_done      = 1'b0;
    half_start    = '0;
  endtask

  // A result counts against a low busy from busy_lag cycles after it was
  // presented. The default of one follows the interface, which has zf_sched
  // read busy one cycle after zf_outer reports its last decode.
  function automatic void add_delayed();
    delay_group.push_back(drove_group);
    delay_group_data.push_back(driven_group);
    delay_outer.push_back(drove_outer);
    delay_outer_data.push_back(driven_outer);
    while (delay_group.size() >= busy_lag) begin
      drove_group  = delay_group.pop_front();
      driven_group = delay_group_data.pop_front();
      drove_outer  = delay_outer.pop_front();
      driven_outer = delay_outer_data.pop_front();
      add_inputs();
    end
  endfunction

  function automatic bit settled();
    return delay_group.size() == 0 || (delay_group.sum() with (int'(item)) == 0 &&
                                       delay_outer.sum() with (int'(item)) == 0);
  endfunction

  // Outputs of the ending cycle count as delivered before busy is read;
  // results driven in that cycle are added after the busy check.
  task automatic tick();
    @(posedge clk);
    take_outputs();
    for (int lane = 0; lane < 2; lane++) begin
      if (busy[lane] === 1'b0 && pending_of(lane) != 0) begin
        busy_violations++;
        if (busy_violations == 1) begin
          first_violation = $sformatf(
            "cycle %0d: busy[%0d] low with %0d clears and %0d increments of the lane pending",
            cycle,
            lane,
            lane_clears[lane],
            pending_of(
              lane
            ) - lane_clears[lane]
          );
          $display("%s", first_violation);
        end
      end
    end
    add_delayed();
    drove_group = 1'b0;
    drove_outer = 1'b0;
    cycle++;
    @(negedge clk);
    idle_inputs();
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic bit taken(int degrees[8], int used, int degree);
    for (int k = 0; k < used; k++) if (degrees[k] == degree) return 1'b1;
    return 1'b0;
  endfunction

  // Degree sets of a half: narrow ranges crowd a few macro classes
  int cluster_degrees[$];

  function automatic int pick_degree(bit inner, int profile);
    if (profile == PROFILE_CLUSTER)
      return cluster_degrees[$urandom_range(cluster_degrees.size()-1)];
    if (inner)
      return ($urandom_range(9) == 0) ? $urandom_range(IN_PAR - 1) : $urandom_range(IN_N - 1);
    return ($urandom_range(9) == 0) ? $urandom_range(OUT_PAR - 1) : $urandom_range(OUT_N - 1);
  endfunction

  // The inner degrees of a cluster are distinct, or a decode that needs as
  // many positions as the cluster holds would draw for ever.
  function automatic void make_cluster(bit inner);
    int centre;
    int size;
    int degree;
    cluster_degrees.delete();
    if (inner) begin
      size = $urandom_range(5, 4);
      while (cluster_degrees.size() < size) begin
        degree = $urandom_range(IN_N - 1, IN_PAR);
        if (!(degree inside {cluster_degrees})) cluster_degrees.push_back(degree);
      end
    end else begin
      centre = $urandom_range(OUT_N - 9, 0);
      for (int k = 0; k < 8; k++) cluster_degrees.push_back(centre + k);
    end
  endfunction

  function automatic in_group_t make_group(int lane, int group, int profile, bit last);
    in_group_t entry;
    int        degrees       [8];
    int        count;
    int        degree;
    int        valid_percent;
    int        max_count;
    entry           = '0;
    entry.tag.lane  = lane_t'(lane);
    entry.tag.iter  = iter_t'(iteration[lane]);
    entry.tag.group = 6'(group);
    entry.tag.last  = last;
    valid_percent   = (profile == PROFILE_FULL) ? 100 : (profile == PROFILE_SPARSE) ? 15 : 60;
    max_count       = (iteration[lane] <= LIMIT_ITERS) ? LIMIT_ERRORS : IN_T;
    for (int e = 0; e < INNER_ENGINES; e++) begin
      entry.dec[e] = IN_DEC_W'({$urandom(), $urandom()});
      for (int k = 0; k < IN_T; k++) entry.dec[e].pos[k] = in_deg_t'($urandom_range(IN_N - 1));
      entry.cw_valid[e] = ($urandom_range(99) < valid_percent);
      if (!entry.cw_valid[e]) continue;
      entry.dec[e].ok = (profile == PROFILE_FULL) || ($urandom_range(99) < 80);
      if (!entry.dec[e].ok) continue;
      count = (profile == PROFILE_FULL) ? max_count : $urandom_range(max_count, 1);
      if (profile == PROFILE_CLUSTER && count > cluster_degrees.size())
        count = cluster_degrees.size();
      for (int k = 0; k < count; k++) begin
        do degree = pick_degree(1'b1, profile); while (taken(degrees, k, degree));
        degrees[k]          = degree;
        entry.dec[e].pos[k] = in_deg_t'(degree);
      end
      entry.dec[e].count = 3'(count);
    end
    return entry;
  endfunction

  // Outer decodes in the order of the decoder: three or fewer positions by
  // index, then the rest by index
  function automatic void make_outer(int lane, int profile, ref out_dec_t decodes[$]);
    out_dec_t closed  [$];
    out_dec_t searched[$];
    out_dec_t entry;
    int       degrees [8];
    int       count;
    int       degree;
    int       percent;
    percent = (profile == PROFILE_SPARSE) ? 10 : (profile == PROFILE_FULL) ? 90 : 45;
    for (int cw = 0; cw < OUT_CW; cw++) begin
      if ($urandom_range(99) >= percent) continue;
      entry      = OUT_DEC_W'({$urandom(), $urandom(), $urandom(), $urandom()});
      entry.lane = lane_t'(lane);
      entry.cw   = out_cw_t'(cw);
      count      = $urandom_range(OUT_T, 1);
      for (int k = 0; k < count; k++) begin
        do degree = pick_degree(1'b0, profile); while (taken(degrees, k, degree));
        degrees[k] = degree;
      end
      for (int k = 0; k < OUT_T; k++)
      entry.pos[k] = out_deg_t'((k < count) ? degrees[k] : $urandom_range(OUT_N - 1));
      entry.count = 4'(count);
      if (count <= 3) closed.push_back(entry);
      else if (searched.size() < CHIEN_BUDGET) searched.push_back(entry);
    end
    decodes = {closed, searched};
  endfunction

  // Directed inner half around the correction cap, on inner parity
  // positions, which no group budget limits. Decodes of the most
  // positions allowed fill it to a target, and the rest of that group is not
  // decoded. A split half then crosses the cap inside one group and ends that
  // group exactly at INNER_CAP. An exact half reaches INNER_CAP at a group end
  // and follows with single positions. Every later decode is deferred, and
  // the count of these deferrals is returned.
  function automatic int make_cap_half(int lane, bit split, ref in_group_t groups[$]);
    int        counts   [IN_CW];
    int        degrees  [    8];
    int        limit;
    int        target;
    int        total;
    int        cw;
    int        deferred;
    int        degree;
    in_group_t entry;
    limit  = (iteration[lane] <= LIMIT_ITERS) ? LIMIT_ERRORS : IN_T;
    target = split ? INNER_CAP - 3 : INNER_CAP;

    // Fill to the target
    total  = 0;
    cw     = 0;
    while (total < target) begin
      counts[cw] = (target - total < limit) ? target - total : limit;
      total += counts[cw];
      cw++;
    end
    while (cw % INNER_ENGINES != 0) begin
      counts[cw] = 0;
      cw++;
    end

    // Crossing group, then decodes past the cap
    for (int e = 0; e < INNER_ENGINES; e++) begin
      counts[cw] = split ? SPLIT_COUNTS[e] : 1;
      cw++;
    end
    deferred = split ? SPLIT_DEFERRED : INNER_ENGINES;
    for (; cw < IN_CW; cw++) begin
      counts[cw] = $urandom_range(limit, 1);
      deferred++;
    end

    // Groups
    for (int g = 0; g < SCHED_GROUPS; g++) begin
      entry           = '0;
      entry.tag.lane  = lane_t'(lane);
      entry.tag.iter  = iter_t'(iteration[lane]);
      entry.tag.group = 6'(g);
      entry.tag.last  = (g == SCHED_GROUPS - 1);
      for (int e = 0; e < INNER_ENGINES; e++) begin
        cw           = INNER_ENGINES * g + e;
        entry.dec[e] = IN_DEC_W'({$urandom(), $urandom()});
        for (int k = 0; k < IN_T; k++) entry.dec[e].pos[k] = in_deg_t'($urandom_range(IN_N - 1));
        entry.cw_valid[e] = (counts[cw] != 0);
        if (!entry.cw_valid[e]) continue;
        entry.dec[e].ok    = 1'b1;
        entry.dec[e].count = 3'(counts[cw]);
        for (int k = 0; k < counts[cw]; k++) begin
          do
          degree = $urandom_range(CAP_DEGREE_HIGH, CAP_DEGREE_LOW);
          while (taken(
            degrees, k, degree
          ));
          degrees[k]          = degree;
          entry.dec[e].pos[k] = in_deg_t'(degree);
        end
      end
      groups.push_back(entry);
    end
    return deferred;
  endfunction

  task automatic drive_group(in_group_t entry);
    in_valid     = 1'b1;
    in_cw_valid  = entry.cw_valid;
    in_tag       = entry.tag;
    in_dec       = entry.dec;
    drove_group  = 1'b1;
    driven_group = entry;
  endtask

  task automatic drive_outer(out_dec_t entry);
    out_dec_valid = 1'b1;
    out_dec       = entry;
    drove_outer   = 1'b1;
    driven_outer  = entry;
  endtask

  // One slot: lane inner_lane runs an inner half and the other lane an
  // outer half, both starting with their half_start pulses
  task automatic run_slot(int slot, int inner_lane, bit new_block[2]);
    int        outer_lane;
    int        inner_profile;
    int        outer_profile;
    in_group_t groups          [$];
    out_dec_t  decodes         [$];
    int        inner_at;
    int        outer_at;
    int        done_at;
    int        group;
    int        decode;
    bit        inner_gaps;
    bit        outer_gaps;
    int        waited;
    int        cap_expected;
    int        cap_before;
    int        deferred_before;
    outer_lane = 1 - inner_lane;
    // Full halves end the random slots, so the other checks run before any
    // queue limit. The directed cap halves follow them.
    if (slot >= SLOTS) begin
      inner_profile = CAP_PROFILES[slot-SLOTS];
      outer_profile = PROFILE_RANDOM;
    end else if (slot >= SLOTS - FULL_SLOTS) begin
      inner_profile = (slot < SLOTS - FULL_SLOTS / 2) ? PROFILE_CLUSTER : PROFILE_FULL;
      outer_profile = (slot % 2 == 0) ? PROFILE_CLUSTER : PROFILE_RANDOM;
    end else begin
      inner_profile = LIGHT_PROFILES[slot%3];
      outer_profile = LIGHT_PROFILES[(slot/3+slot)%3];
    end

    // Half starts, with a new store address for a new block
    for (int lane = 0; lane < 2; lane++) begin
      if (new_block[lane]) begin
        base[lane]      = (base[1-lane] + BLOCK_WORDS + $urandom_range(BASE_SPAN)) % RX_DELAY;
        iteration[lane] = 1;
      end else if (lane == inner_lane) begin
        iteration[lane] = iteration[lane] + 1;
      end
      for (int c = 0; c < RX_MACROS; c++) class_count[lane][c] = 0;
      for (int c = 0; c < RX_MACROS; c++) round_count[lane][c] = 0;
      for (int g = 0; g < UPD_GROUPS; g++) group_count[lane][g] = 0;
      round_of_lane[lane] = -1;
      chien_seen[lane]    = 0;
      half_bits[lane]     = 0;
      lane_base[lane]     = rx_addr_t'(base[lane]);
      lane_iter[lane]     = iter_t'(iteration[lane]);
    end
    half_start = 2'b11;
    half_inner = (inner_lane == 0) ? 2'b01 : 2'b10;

    // Inner groups and outer decodes of the slot
    make_cluster(1'b1);
    cap_expected = -1;
    if (inner_profile == PROFILE_SPLIT || inner_profile == PROFILE_EXACT) begin
      cap_expected = make_cap_half(inner_lane, inner_profile == PROFILE_SPLIT, groups);
    end else begin
      for (int g = 0; g < SCHED_GROUPS; g++) begin
        if (inner_profile == PROFILE_SPARSE && g != SCHED_GROUPS - 1 && $urandom_range(2) == 0)
          continue;
        groups.push_back(make_group(inner_lane, g, inner_profile, g == SCHED_GROUPS - 1));
      end
    end
    make_cluster(1'b0);
    make_outer(outer_lane, outer_profile, decodes);

    $display(
      "slot %0d: inner lane %0d iteration %0d profile %0d groups %0d, outer lane %0d profile %0d decodes %0d",
      slot, inner_lane, iteration[inner_lane], inner_profile, groups.size(), outer_lane,
      outer_profile, decodes.size());
    inner_gaps = (slot < SLOTS - FULL_SLOTS) && (slot % 3 == 2 || inner_profile == PROFILE_CLUSTER);
    outer_gaps = (slot % 2 == 1);
    inner_at = $urandom_range(INNER_LATENCY + 4, 1);
    outer_at = OUTER_FIRST_DEC + $urandom_range(8);
    group = 0;
    decode = 0;
    done_at = -1;
    cap_before = cap_defers;
    deferred_before = deferred_inner;
    half_begin = cycle;
    tick();

    for (int k = 1; group < groups.size() || done_at < 0 || k <= done_at; k++) begin
      if (group < groups.size() && k >= inner_at && !(inner_gaps && $urandom_range(1) == 0)) begin
        drive_group(groups[group]);
        group++;
      end
      if (decode < decodes.size() && k >= outer_at && !(outer_gaps && $urandom_range(2) == 0)) begin
        drive_outer(decodes[decode]);
        decode++;
        if (decode == decodes.size()) done_at = k + $urandom_range(2);
      end
      if (decodes.size() == 0 && done_at < 0 && k >= outer_at) done_at = k;
      if (k == done_at) begin
        out_done      = 1'b1;
        out_done_lane = lane_t'(outer_lane);
      end
      tick();
    end

    // Both lanes idle before the next half starts
    waited = 0;
    while (busy !== 2'b00 || pending_of(
      0
    ) != 0 || pending_of(
      1
    ) != 0 || lane_flips[0] != 0 || lane_flips[1] != 0 || !settled()) begin
      if (waited == DRAIN_LIMIT) begin
        $fatal(
          1,
          "slot %0d: lanes not idle %0d cycles after their last result (busy %b, pending %0d %0d)",
          slot, DRAIN_LIMIT, busy, pending_of(0), pending_of(1));
      end
      tick();
      waited++;
    end
    if (cycle - half_begin > max_drain) max_drain = cycle - half_begin;
    $display(
      "slot %0d: half start to both lanes idle %0d cycles, inner half %0d bits, %0d cap deferrals",
      slot, cycle - half_begin, half_bits[inner_lane], cap_defers - cap_before);

    // A directed half must meet the cap exactly and never the flip budget
    if (cap_expected >= 0) begin
      if (half_bits[inner_lane] != INNER_CAP || cap_defers - cap_before != cap_expected ||
          deferred_inner - deferred_before != cap_expected) begin
        $fatal(
          1,
          "slot %0d: testbench cap case gave %0d bits, %0d deferrals (%0d by the cap), planned %0d and %0d",
          slot, half_bits[inner_lane], deferred_inner - deferred_before, cap_defers - cap_before,
          INNER_CAP, cap_expected);
      end
    end
  endtask

  task automatic check_counters(string where);
    repeat (QUIET_CYCLES) tick();
    for (int i = 0; i < MAX_ITER; i++) begin
      if (seen_corr[i] != expect_corr[i]) begin
        $fatal(1, "%s: o_corr_iter[%0d] total %0d, expected %0d", where, i, seen_corr[i],
               expect_corr[i]);
      end
    end
    if (seen_defer != expect_defer) begin
      $fatal(1, "%s: o_flip_defer total %0d, expected %0d", where, seen_defer, expect_defer);
    end
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================

  initial begin
    bit new_block[2];
    cycle           = 0;
    max_drain       = 0;
    busy_violations = 0;
    if (!$value$plusargs("busy_lag=%d", busy_lag)) busy_lag = 1;
    expect_defer = 0;
    cap_defers   = 0;
    group_defers = 0;
    half_bits    = '{0, 0};
    seen_defer   = 0;
    drove_group  = 1'b0;
    drove_outer  = 1'b0;
    foreach (expect_corr[i]) begin
      expect_corr[i] = 0;
      seen_corr[i]   = 0;
    end
    foreach (out_residue[l, cw]) out_residue[l][cw] = '0;
    foreach (in_residue[l, cw]) in_residue[l][cw] = '0;
    lane_flips    = '{0, 0};
    lane_clears   = '{0, 0};
    base          = '{0, BLOCK_WORDS + 100};
    iteration     = '{1, 1};
    rst_n         = 1'b0;
    in_tag        = '0;
    in_dec        = '0;
    out_dec       = '0;
    out_done_lane = '0;
    lane_base     = '0;
    lane_iter     = {3'd1, 3'd1};
    half_inner    = '0;
    idle_inputs();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Lane 0 starts with an inner half; lane 1 enters one slot later
    for (int slot = 0; slot < SLOTS; slot++) begin
      new_block[0] = (slot % 12 == 0);
      new_block[1] = (slot % 12 == 1);
      run_slot(slot, slot % 2, new_block);
      if (slot % QUIET_EVERY == QUIET_EVERY - 1) check_counters($sformatf("slot %0d", slot));
    end

    // Directed halves around the correction cap, counters after each
    for (int slot = SLOTS; slot < SLOTS + CAP_SLOTS; slot++) begin
      new_block[0] = (slot % 12 == 0);
      new_block[1] = (slot % 12 == 1);
      run_slot(slot, slot % 2, new_block);
      check_counters($sformatf("slot %0d", slot));
    end
    check_counters("end");

    if (deferred_inner == 0 || deferred_outer == 0 || cap_defers == 0) begin
      $fatal(
        1,
        "stimulus missed a budget case: inner deferrals %0d (%0d by the cap), outer deferrals %0d",
        deferred_inner, cap_defers, deferred_outer);
    end
    $display(
      "accepted decodes: inner %0d (%0d deferred, %0d by the cap), outer %0d (%0d deferred), %0d by a group",
      inner_decodes, deferred_inner, cap_defers, outer_decodes, deferred_outer, group_defers);
    $display("flips %0d, clears %0d, outer increments %0d, inner increments %0d", flips_seen,
             clears_seen, out_incs_seen, in_incs_seen);
    $display("longest half start to both lanes idle: %0d cycles", max_drain);
    if (busy_violations != 0) begin
      $fatal(1, "busy low with updates pending in %0d cycles (lag %0d), first at %s",
             busy_violations, busy_lag, first_violation);
    end
    $display("PASS tb_zf_xupd_model");
    $finish;
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

endmodule
