// ============================================================================
// tb_zf_xupd.sv
// Unit testbench of the crossing updates
// ============================================================================

module tb_zf_xupd;
  import zf_pkg::*;
  import zf_xupd_pkg::*;

  `include "zf_model_dpi.svh"

  localparam int MAX_CYCLES = 200000;
  localparam int IDLE_LIMIT = 2000;

  // ==========================================================================
  // Clock and design
  // ==========================================================================

  logic                                                              clk;
  logic                                                              rst_n;
  logic                                                              in_valid;
  logic      [INNER_ENGINES-1:0]                                     in_cw_valid;
  in_tag_t                                                           in_tag;
  in_dec_t   [INNER_ENGINES-1:0]                                     in_dec;
  logic                                                              out_dec_valid;
  out_dec_t                                                          out_dec;
  logic                                                              out_done;
  lane_t                                                             out_done_lane;
  rx_addr_t  [              1:0]                                     lane_base;
  iter_t     [              1:0]                                     lane_iter;
  logic      [              1:0]                                     half_start;
  logic      [              1:0]                                     half_inner;
  logic      [INNER_ENGINES-1:0]                                     in_clear_valid;
  lane_t                                                             in_clear_lane;
  in_cw_t    [INNER_ENGINES-1:0]                                     in_clear_cw;
  logic                                                              out_clear_valid;
  lane_t                                                             out_clear_lane;
  out_cw_t                                                           out_clear_cw;
  logic      [   UPD_GROUPS-1:0][   GROUP_RATE-1:0]                  out_inc_valid;
  lane_t     [   UPD_GROUPS-1:0][   GROUP_RATE-1:0]                  out_inc_lane;
  logic      [   UPD_GROUPS-1:0][   GROUP_RATE-1:0][OUT_INDEX_W-1:0] out_inc_index;
  out_syn_t  [   UPD_GROUPS-1:0][   GROUP_RATE-1:0]                  out_inc;
  logic      [   UPD_GROUPS-1:0][   GROUP_RATE-1:0]                  in_inc_valid;
  lane_t     [   UPD_GROUPS-1:0][   GROUP_RATE-1:0]                  in_inc_lane;
  logic      [   UPD_GROUPS-1:0][   GROUP_RATE-1:0][ IN_INDEX_W-1:0] in_inc_index;
  in_syn_t   [   UPD_GROUPS-1:0][   GROUP_RATE-1:0]                  in_inc;
  logic      [              1:0]                                     busy;
  logic      [   FLIP_PORTS-1:0]                                     flip_valid;
  flip_req_t [   FLIP_PORTS-1:0]                                     flip;
  logic      [   FLIP_PORTS-1:0]                                     flip_ready;
  int                                                                ready_pct;
  logic      [     MAX_ITER-1:0][              5:0]                  corr_iter;
  logic      [              5:0]                                     flip_defer;
  logic      [     BLK_TAGS-1:0][FLIP_ACCEPT_W-1:0]                  flip_accept;
  logic                                                              tag_arm;
  blk_tag_t                                                          tag_arm_tag;
  rx_addr_t                                                          tag_arm_base;
  logic                                                              err_store_full;
  logic                                                              err_group_full;

  initial clk = 1'b0;
  always #1 clk = ~clk;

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
    .o_flip_defer     (flip_defer),
    .o_flip_accept    (flip_accept),
    .o_tag_arm        (tag_arm),
    .o_tag_arm_tag    (tag_arm_tag),
    .o_tag_arm_base   (tag_arm_base),
    .o_err_store_full (err_store_full),
    .o_err_group_full (err_group_full)
  );

  // ==========================================================================
  // Reference state
  // ==========================================================================

  // Expected and observed results are kept as multisets and XOR sums, since
  // merging and queueing make the cycle of each result free.
  int            exp_flips       [bit        [22:0]];
  int            dut_flips       [bit        [22:0]];
  bit     [95:0] exp_out_inc     [bit        [ 6:0]];
  bit     [95:0] dut_out_inc     [bit        [ 6:0]];
  bit     [39:0] exp_in_inc      [bit        [ 8:0]];
  bit     [39:0] dut_in_inc      [bit        [ 8:0]];
  int            exp_clears      [bit        [ 9:0]];
  int            dut_clears      [bit        [ 9:0]];
  longint        exp_corr        [MAX_ITER];
  longint        dut_corr        [MAX_ITER];
  longint        exp_defer;
  longint        dut_defer;

  int            budget_count    [       2]          [ RX_MACROS];
  int            budget_limit    [       2];
  int            round_count     [       2]          [ RX_MACROS];
  int            round_id        [       2];
  int            chien_seen      [       2];
  int            group_count     [       2]          [UPD_GROUPS];
  int            group_limit     [       2];
  int            group_defers;
  int            half_bits       [       2];
  int            cycle_count;
  int            last_inc_cycle;
  int            last_flip_cycle;
  int            peak_in_fill;
  int            peak_out_fill;
  int            cap_defers;
  int            decodes_taken;
  int            positions_taken;
  int            both_sub_ports  [       2];
  int            bank_writes     [       2];
  int            last_bank_inc   [       2];

  // Block tags, acceptance counts and internal errors. Blocks take the tags
  // 0, 1, 2, 3, 0 and so on in the order of their first halves, whatever
  // their lanes.
  int            next_tag;
  int            block_tag       [       2];
  bit     [13:0] exp_arms        [       $];
  int            arms_seen;
  longint        exp_accept      [BLK_TAGS];
  longint        dut_accept      [BLK_TAGS];
  int            store_events;
  int            group_events;
  bit            flips_lossy;
  int            flips_lost;
  int            inc_keep;
  int            group_expected;

  function automatic bit [22:0] flip_key(flip_req_t req);
    return {req.tag, req.payload, req.macro, req.row, req.bit_index};
  endfunction

  function automatic blk_tag_t lane_tag(int lane);
    return blk_tag_t'(block_tag[lane]);
  endfunction

  // Store position of a block bit: word a = base + word_in_block (mod
  // 2652), piece j in macro (5a + j) mod 52 at row (5a + j) div 52.
  function automatic flip_req_t place(int base, int word_in_block, int piece, int piece_bit,
                                      bit payload);
    flip_req_t req;
    int        address;
    address       = (base + word_in_block) % RX_DELAY;
    req.macro     = macro_t'((5 * address + piece) % RX_MACROS);
    req.row       = macro_row_t'((5 * address + piece) / RX_MACROS);
    req.bit_index = piece_bit_t'(piece_bit);
    req.payload   = payload;
    req.tag       = '0;
    return req;
  endfunction

  function automatic int class_of_inner(int cw, int degree);
    int row, p, ocw, odeg, word, piece, piece_bit;
    void'(zfm_map_inner(cw, degree, row, p, ocw, odeg));
    return zfm_macro_class(row, p, word, piece, piece_bit);
  endfunction

  function automatic int class_of_outer(int cw, int degree);
    int row, p, icw, ideg, word, piece, piece_bit;
    void'(zfm_map_outer(cw, degree, row, p, icw, ideg));
    return zfm_macro_class(row, p, word, piece, piece_bit);
  endfunction

  // One decode in decode order: flip budget, then every effect it has
  task automatic reference_decode(bit outer, int lane, int iter, int cw, int count,
                                  int degrees[OUT_T]);
    int class_need[ RX_MACROS];
    int group_need[UPD_GROUPS];
    int row[OUT_T], p[OUT_T], cross_cw[OUT_T], cross_deg[OUT_T], crosses[OUT_T];
    int word[OUT_T], piece[OUT_T], piece_bit[OUT_T], class_index[OUT_T];
    bit accept;
    int round;
    foreach (class_need[c]) class_need[c] = 0;
    foreach (group_need[g]) group_need[g] = 0;
    for (int k = 0; k < count; k++) begin
      if (outer) begin
        crosses[k] = zfm_map_outer(cw, degrees[k], row[k], p[k], cross_cw[k], cross_deg[k]);
      end else begin
        crosses[k] = zfm_map_inner(cw, degrees[k], row[k], p[k], cross_cw[k], cross_deg[k]);
      end
      class_index[k] = zfm_macro_class(row[k], p[k], word[k], piece[k], piece_bit[k]);
      class_need[class_index[k]]++;
      if (crosses[k] != 0) group_need[outer?cross_cw[k]/IN_GROUP_CW : cross_cw[k]%UPD_GROUPS]++;
    end
    // Round of the flip round budget: 32 inner codewords, or four decodes of
    // four or more positions in an outer half. A new round restarts its
    // counts whether or not the decode is taken. Other outer decodes are
    // outside the rounds.
    round = -1;
    if (!outer) round = cw / 32;
    else if (count >= 4) round = chien_seen[lane]++ / 4;
    if (round >= 0 && round != round_id[lane]) begin
      foreach (round_count[lane][c]) round_count[lane][c] = 0;
      round_id[lane] = round;
    end
    if (!outer && half_bits[lane] + count > INNER_CAP) begin
      exp_defer++;
      cap_defers++;
      return;
    end
    accept = 1'b1;
    foreach (class_need[c]) begin
      if (budget_count[lane][c] + class_need[c] > budget_limit[lane]) accept = 1'b0;
      if (round >= 0 && round_count[lane][c] + class_need[c] > (outer ? FLIP_ROUND_OUT :
                                                                FLIP_ROUND_IN)) begin
        accept = 1'b0;
      end
    end
    if (!accept) begin
      exp_defer++;
      return;
    end
    foreach (group_need[g]) begin
      if (group_need[g] != 0 && group_count[lane][g] + group_need[g] > group_limit[lane]) begin
        accept = 1'b0;
      end
    end
    if (!accept) begin
      exp_defer++;
      group_defers++;
      return;
    end
    decodes_taken++;
    positions_taken += count;
    foreach (class_need[c]) budget_count[lane][c] += class_need[c];
    if (round >= 0) foreach (class_need[c]) round_count[lane][c] += class_need[c];
    foreach (group_need[g]) group_count[lane][g] += group_need[g];
    if (!outer) half_bits[lane] += count;
    exp_clears[{outer, lane[0], cw[7:0]}]++;
    exp_corr[iter-1] += longint'(count);
    exp_accept[lane_tag(lane)] += longint'(count);
    for (int k = 0; k < count; k++) begin
      flip_req_t req;
      req     = place(int'(lane_base[lane]), word[k], piece[k], piece_bit[k], crosses[k] != 0);
      req.tag = lane_tag(lane);
      exp_flips[flip_key(req)]++;
      // A full group FIFO keeps only the first crossings of the result
      if (crosses[k] != 0 && inc_keep == 0) continue;
      if (crosses[k] != 0 && inc_keep > 0) inc_keep--;
      if (crosses[k] != 0) begin
        if (outer) begin
          bit [39:0] inc;
          inc = '0;
          zfm_inner_increment(cross_deg[k], inc);
          exp_in_inc[{lane[0], cross_cw[k][7:0]}] ^= inc;
        end else begin
          bit [95:0] inc;
          inc = '0;
          zfm_outer_increment(cross_deg[k], inc);
          exp_out_inc[{lane[0], cross_cw[k][5:0]}] ^= inc;
        end
      end
    end
  endtask

  // ==========================================================================
  // Monitors
  // ==========================================================================

  always @(posedge clk) begin
    cycle_count++;
    if ((flip_valid & flip_ready) != '0) last_flip_cycle = cycle_count;
    if (out_inc_valid != '0 || in_inc_valid != '0) last_inc_cycle = cycle_count;
    if (rst_n) begin
      for (int port = 0; port < FLIP_PORTS; port++) begin
        if (flip_valid[port]) begin
          if (flip_ready[port]) dut_flips[flip_key(flip[port])]++;
          for (int other = port + 1; other < FLIP_PORTS; other++) begin
            if (flip_valid[other] && flip[other].macro == flip[port].macro) begin
              $fatal(1, "flip ports %0d and %0d name macro %0d", port, other, flip[port].macro);
            end
          end
        end
      end
      for (int g = 0; g < UPD_GROUPS; g++) begin
        begin
          bit out_sub_valid[GROUP_RATE], in_sub_valid[GROUP_RATE];
          int out_sub_key[GROUP_RATE], in_sub_key[GROUP_RATE];
          for (int k = 0; k < GROUP_RATE; k++) begin
            out_sub_valid[k] = out_inc_valid[g][k];
            out_sub_key[k]   = int'({out_inc_lane[g][k], out_inc_index[g][k]});
            in_sub_valid[k]  = in_inc_valid[g][k];
            in_sub_key[k]    = int'({in_inc_lane[g][k], in_inc_index[g][k]});
          end
          check_sub_ports(1'b1, g, out_sub_valid, out_sub_key);
          check_sub_ports(1'b0, g, in_sub_valid, in_sub_key);
        end
        for (int k = 0; k < GROUP_RATE; k++) begin
          if (out_inc_valid[g][k]) begin
            dut_out_inc[{out_inc_lane[g][k], out_inc_index[g][k], 3'(g)}] ^= out_inc[g][k];
          end
          if (in_inc_valid[g][k]) begin
            dut_in_inc[{in_inc_lane[g][k], 3'(g), in_inc_index[g][k]}] ^= in_inc[g][k];
          end
        end
      end
      for (int e = 0; e < INNER_ENGINES; e++) begin
        if (in_clear_valid[e]) dut_clears[{1'b0, in_clear_lane, in_clear_cw[e]}]++;
      end
      if (out_clear_valid) dut_clears[{1'b1, out_clear_lane, 2'b00, out_clear_cw}]++;
      for (int iter = 0; iter < MAX_ITER; iter++) dut_corr[iter] += longint'(corr_iter[iter]);
      dut_defer += longint'(flip_defer);
      for (int tag = 0; tag < BLK_TAGS; tag++) dut_accept[tag] += longint'(flip_accept[tag]);
      if (err_store_full) store_events++;
      if (err_group_full) group_events++;
      if (tag_arm) begin
        bit [13:0] expected;
        arms_seen++;
        if (exp_arms.size() == 0) $fatal(1, "tag %0d armed without a first half", tag_arm_tag);
        expected = exp_arms.pop_front();
        if ({tag_arm_tag, tag_arm_base} != expected) begin
          $fatal(1, "tag arm %0d at base %0d, expected tag %0d at base %0d", tag_arm_tag,
                 tag_arm_base, expected[13:12], expected[11:0]);
        end
      end
      if (int'(u_dut.in_fill) > peak_in_fill) peak_in_fill = int'(u_dut.in_fill);
      if (int'(u_dut.out_fill) > peak_out_fill) peak_out_fill = int'(u_dut.out_fill);
    end
  end

  // Sub-ports of one group fill from the first and name distinct codewords
  // of a lane in every cycle.
  // Sub-ports of one group fill from the first and name distinct codewords
  // of a lane in every cycle. A key is the lane and the index in the group.
  function automatic void check_sub_ports(bit outer_bank, int group, bit valid[GROUP_RATE],
                                          int key[GROUP_RATE]);
    int writes;
    writes = 0;
    for (int k = 0; k < GROUP_RATE; k++) begin
      if (!valid[k]) continue;
      writes++;
      if (!valid[0]) begin
        $fatal(1, "%s group %0d: sub-port %0d valid while sub-port 0 is idle",
               outer_bank ? "outer" : "inner", group, k);
      end
      for (int j = 0; j < k; j++) begin
        if (valid[j] && key[j] == key[k]) begin
          $fatal(1, "%s group %0d: sub-ports %0d and %0d name one codeword (key %0h)",
                 outer_bank ? "outer" : "inner", group, j, k, key[k]);
        end
      end
    end
    if (writes > 1) both_sub_ports[outer_bank]++;
    bank_writes[outer_bank] += writes;
    if (writes > 0) last_bank_inc[outer_bank] = cycle_count;
  endfunction

  // Flip ports are ready at random, at ready_pct percent
  always @(negedge clk) begin
    for (int port = 0; port < FLIP_PORTS; port++) begin
      flip_ready[port] <= ($urandom_range(99) < ready_pct);
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // Degrees are drawn at random, from a few macro classes to load the flip
  // budget, or from the inner parity (classes < 0), which no group budget
  // limits, to reach the correction cap.
  function automatic int draw_inner_degree(int cw, int classes);
    int degree;
    if (classes < 0) return $urandom_range(IN_PAR - 1);
    for (int tries = 0; tries < 400; tries++) begin
      degree = $urandom_range(IN_N - 1);
      if (classes == 0 || class_of_inner(cw, degree) < classes) break;
    end
    return degree;
  endfunction

  function automatic int draw_outer_degree(int cw, int classes);
    int degree;
    for (int tries = 0; tries < 400; tries++) begin
      degree = $urandom_range(OUT_N - 1);
      if (classes == 0 || class_of_outer(cw, degree) < classes) break;
    end
    return degree;
  endfunction

  function automatic bit in_list(int degrees[OUT_T], int count, int value);
    for (int k = 0; k < count; k++) if (degrees[k] == value) return 1'b1;
    return 1'b0;
  endfunction

  // Inner half of one lane: groups in order, decodes taken in engine order
  task automatic inner_half(int lane, int iter, int groups, int gap_pct, int full, int classes);
    int group;
    group = 0;
    while (group < groups) begin
      @(negedge clk);
      in_valid    <= 1'b0;
      in_cw_valid <= '0;
      if (full == 0 && $urandom_range(99) < gap_pct) continue;
      begin
        logic    [INNER_ENGINES-1:0] valid_vec;
        in_dec_t [INNER_ENGINES-1:0] dec_vec;
        in_tag_t                     tag;
        tag.lane  = lane_t'(lane);
        tag.iter  = iter_t'(iter);
        tag.group = 6'(group);
        tag.last  = (group == groups - 1);
        dec_vec   = '0;
        valid_vec = '0;
        for (int e = 0; e < INNER_ENGINES; e++) begin
          int degrees[OUT_T];
          int count;
          int cw;
          cw            = 4 * group + e;
          valid_vec[e]  = full != 0 || $urandom_range(99) < 85;
          dec_vec[e].ok = full != 0 || $urandom_range(99) < 80;
          count         = full == 1 ? IN_T : $urandom_range(IN_T, full == 2 ? 1 : 0);
          foreach (degrees[k]) degrees[k] = 0;
          for (int k = 0; k < count; k++) begin
            do degrees[k] = draw_inner_degree(cw, classes); while (in_list(degrees, k, degrees[k]));
            dec_vec[e].pos[k] = in_deg_t'(degrees[k]);
          end
          dec_vec[e].count = 3'(count);
          if (valid_vec[e] && dec_vec[e].ok) begin
            reference_decode(1'b0, lane, iter, cw, count, degrees);
          end
        end
        in_valid    <= 1'b1;
        in_cw_valid <= valid_vec;
        in_tag      <= tag;
        in_dec      <= dec_vec;
      end
      group = group + ((full != 0) ? 1 : $urandom_range(2, 1));
    end
    @(negedge clk);
    in_valid    <= 1'b0;
    in_cw_valid <= '0;
  endtask

  // Outer half of one lane: one accepted decode per cycle at most
  task automatic outer_half(int lane, int decodes, int gap_pct, int classes);
    for (int n = 0; n < decodes; n++) begin
      int       degrees[OUT_T];
      int       count;
      int       cw;
      out_dec_t dec;
      @(negedge clk);
      out_dec_valid <= 1'b0;
      while ($urandom_range(99) < gap_pct) @(negedge clk);
      cw    = $urandom_range(OUT_CW - 1);
      count = $urandom_range(OUT_T, 1);
      dec   = '0;
      foreach (degrees[k]) degrees[k] = 0;
      for (int k = 0; k < count; k++) begin
        do degrees[k] = draw_outer_degree(cw, classes); while (in_list(degrees, k, degrees[k]));
        dec.pos[k] = out_deg_t'(degrees[k]);
      end
      dec.lane  = lane_t'(lane);
      dec.cw    = out_cw_t'(cw);
      dec.count = 4'(count);
      reference_decode(1'b1, lane, int'(lane_iter[lane]), cw, count, degrees);
      out_dec_valid <= 1'b1;
      out_dec       <= dec;
    end
    @(negedge clk);
    out_dec_valid <= 1'b0;
    out_done      <= 1'b1;
    out_done_lane <= lane_t'(lane);
    @(negedge clk);
    out_done <= 1'b0;
  endtask

  // New halves on both lanes, once both are idle
  task automatic start_halves(bit lane0_inner, int iter0, int iter1);
    @(negedge clk);
    lane_iter[0]  <= iter_t'(iter0);
    lane_iter[1]  <= iter_t'(iter1);
    half_start    <= 2'b11;
    half_inner[0] <= lane0_inner;
    half_inner[1] <= !lane0_inner;
    if ((lane0_inner ? iter0 : iter1) == 1) begin
      int lane;
      lane            = lane0_inner ? 0 : 1;
      block_tag[lane] = next_tag;
      next_tag        = (next_tag + 1) % BLK_TAGS;
      exp_arms.push_back({lane_tag(lane), lane_base[lane]});
    end
    for (int lane = 0; lane < 2; lane++) begin
      foreach (budget_count[lane][c]) budget_count[lane][c] = 0;
      foreach (group_count[lane][g]) group_count[lane][g] = 0;
      foreach (round_count[lane][c]) round_count[lane][c] = 0;
      round_id[lane]     = -1;
      chien_seen[lane]   = 0;
      half_bits[lane]    = 0;
      budget_limit[lane] = ((lane == 0) == lane0_inner) ? FLIP_BUDGET_IN : FLIP_BUDGET_OUT;
      group_limit[lane]  = ((lane == 0) == lane0_inner) ? GROUP_BUDGET_IN : GROUP_BUDGET_OUT;
    end
    @(negedge clk);
    half_start <= 2'b00;
  endtask

  // Busy covers the syndrome side only, so the flips are awaited on their
  // own: cycles counts to the end of busy, flip_cycles to the last flip.
  task automatic wait_idle(output int cycles);
    int quiet;
    int flip_cycles;
    cycles      = 0;
    flip_cycles = 0;
    quiet       = 0;
    while (quiet < 4) begin
      @(posedge clk);
      cycles++;
      quiet = (busy == 2'b00) ? quiet + 1 : 0;
      if (cycles > IDLE_LIMIT) $fatal(1, "lanes still busy after %0d cycles", IDLE_LIMIT);
    end
    cycles = cycles - 4;
    quiet  = 0;
    while (quiet < 4) begin
      @(posedge clk);
      flip_cycles++;
      quiet = (flip_valid == '0 && u_dut.in_fill == '0 && u_dut.out_fill == '0) ? quiet + 1 : 0;
      if (flip_cycles > IDLE_LIMIT) $fatal(1, "flips still pending after %0d cycles", IDLE_LIMIT);
    end
  endtask

  task automatic compare(string name);
    flips_lost = 0;
    foreach (exp_flips[key]) begin
      int seen;
      seen = dut_flips.exists(key) ? dut_flips[key] : 0;
      if (flips_lossy && seen <= exp_flips[key]) begin
        flips_lost += exp_flips[key] - seen;
      end else if (seen != exp_flips[key]) begin
        $fatal(1, "%s: flip %h expected %0d times, seen %0d", name, key, exp_flips[key], seen);
      end
    end
    for (int tag = 0; tag < BLK_TAGS; tag++) begin
      if (dut_accept[tag] != exp_accept[tag]) begin
        $fatal(1, "%s: %0d flips accepted for tag %0d, expected %0d", name, dut_accept[tag], tag,
               exp_accept[tag]);
      end
    end
    if (exp_arms.size() != 0) $fatal(1, "%s: %0d tag arms missing", name, exp_arms.size());
    if (!flips_lossy && store_events != 0) begin
      $fatal(1, "%s: %0d flip store full events", name, store_events);
    end
    if (group_events != group_expected) begin
      $fatal(1, "%s: %0d group full events, expected %0d", name, group_events, group_expected);
    end
    foreach (dut_flips[key]) begin
      if (!exp_flips.exists(key)) $fatal(1, "%s: unexpected flip %h", name, key);
    end
    foreach (exp_out_inc[key]) begin
      bit [95:0] seen;
      seen = dut_out_inc.exists(key) ? dut_out_inc[key] : '0;
      if (seen != exp_out_inc[key]) begin
        $fatal(1, "%s: outer codeword %h increments %h, expected %h", name, key, seen,
               exp_out_inc[key]);
      end
    end
    foreach (dut_out_inc[key]) begin
      if (!exp_out_inc.exists(key) && dut_out_inc[key] != '0) begin
        $fatal(1, "%s: unexpected outer increment to %h", name, key);
      end
    end
    foreach (exp_in_inc[key]) begin
      bit [39:0] seen;
      seen = dut_in_inc.exists(key) ? dut_in_inc[key] : '0;
      if (seen != exp_in_inc[key]) begin
        $fatal(1, "%s: inner codeword %h increments %h, expected %h", name, key, seen,
               exp_in_inc[key]);
      end
    end
    foreach (dut_in_inc[key]) begin
      if (!exp_in_inc.exists(key) && dut_in_inc[key] != '0) begin
        $fatal(1, "%s: unexpected inner increment to %h", name, key);
      end
    end
    foreach (exp_clears[key]) begin
      if (!dut_clears.exists(key) || dut_clears[key] != exp_clears[key]) begin
        $fatal(1, "%s: clear %h expected %0d times", name, key, exp_clears[key]);
      end
    end
    foreach (dut_clears[key]) begin
      if (!exp_clears.exists(key)) $fatal(1, "%s: unexpected clear %h", name, key);
    end
    for (int iter = 0; iter < MAX_ITER; iter++) begin
      if (dut_corr[iter] != exp_corr[iter]) begin
        $fatal(1, "%s: iteration %0d corrections %0d, expected %0d", name, iter + 1,
               dut_corr[iter], exp_corr[iter]);
      end
    end
    if (dut_defer != exp_defer) begin
      $fatal(1, "%s: flip deferrals %0d, expected %0d", name, dut_defer, exp_defer);
    end
    $display("%s: %0d decodes, %0d positions, %0d deferred (%0d by the cap, %0d by a group)", name,
             decodes_taken, positions_taken, exp_defer, cap_defers, group_defers);
    if (flips_lossy) $display("%s: %0d flips lost to a full flip store", name, flips_lost);
    clear_reference();
  endtask

  task automatic clear_reference();
    exp_flips.delete();
    dut_flips.delete();
    exp_out_inc.delete();
    dut_out_inc.delete();
    exp_in_inc.delete();
    dut_in_inc.delete();
    exp_clears.delete();
    dut_clears.delete();
    for (int iter = 0; iter < MAX_ITER; iter++) begin
      exp_corr[iter] = 0;
      dut_corr[iter] = 0;
    end
    exp_defer       = 0;
    dut_defer       = 0;
    decodes_taken   = 0;
    positions_taken = 0;
    cap_defers      = 0;
    group_defers    = 0;
    for (int tag = 0; tag < BLK_TAGS; tag++) begin
      exp_accept[tag] = 0;
      dut_accept[tag] = 0;
    end
    store_events   = 0;
    group_events   = 0;
    group_expected = 0;
  endtask

  // One decode with a single crossing position into idle lanes. The cycles
  // to its clear, flip and increment must equal the package latencies.
  task automatic measure_latency(bit outer);
    int       degrees  [OUT_T];
    int       start;
    int       clear_at;
    int       flip_at;
    int       inc_at;
    out_dec_t dec;
    foreach (degrees[k]) degrees[k] = 0;
    @(negedge clk);
    if (outer) begin
      degrees[0] = 2000;
      dec        = '0;
      dec.lane   = lane_t'(1);
      dec.cw     = out_cw_t'(9);
      dec.count  = 4'(1);
      dec.pos[0] = out_deg_t'(degrees[0]);
      reference_decode(1'b1, 1, int'(lane_iter[1]), 9, 1, degrees);
      out_dec_valid <= 1'b1;
      out_dec       <= dec;
    end else begin
      degrees[0]       = 500;
      in_dec           = '0;
      in_dec[1].ok     = 1'b1;
      in_dec[1].count  = 3'(1);
      in_dec[1].pos[0] = in_deg_t'(degrees[0]);
      in_tag           = '{lane: lane_t'(0), iter: iter_t'(2), group: 6'(5), last: 1'b0};
      reference_decode(1'b0, 0, 2, 21, 1, degrees);
      in_valid    <= 1'b1;
      in_cw_valid <= 4'b0010;
    end
    @(posedge clk);
    start    = $time;
    clear_at = -1;
    flip_at  = -1;
    inc_at   = -1;
    @(negedge clk);
    in_valid      <= 1'b0;
    in_cw_valid   <= '0;
    out_dec_valid <= 1'b0;
    for (int cycle = 1; cycle < 40; cycle++) begin
      @(posedge clk);
      #0;
      if (clear_at < 0 && (outer ? out_clear_valid : (in_clear_valid != '0))) clear_at = cycle;
      if (flip_at < 0 && flip_valid != '0) flip_at = cycle;
      if (inc_at < 0 && (outer ? (in_inc_valid != '0) : (out_inc_valid != '0))) inc_at = cycle;
    end
    $display("%s latency: clear %0d, flip %0d, increment %0d cycles", outer ? "outer" : "inner",
             clear_at, flip_at, inc_at);
    if (clear_at != XUPD_CLEAR_LATENCY || flip_at != XUPD_FLIP_LATENCY ||
        inc_at != XUPD_INC_LATENCY) begin
      $fatal(1, "latency differs from the package: clear %0d, flip %0d, increment %0d", clear_at,
             flip_at, inc_at);
    end
  endtask

  // Whole results into one group port in consecutive cycles: an inner group
  // of four decodes with 16 crossings on one outer group, or two outer
  // decodes with 12 crossings on one inner group. With one_codeword all of
  // them name one codeword, so the copies join and the port writes half as
  // often. The last increment leaves XUPD_INC_LATENCY + ceil(n / GROUP_RATE)
  // - 1 cycles after the first result, for n crossings.
  task automatic group_burst(bit outer, bit one_codeword);
    string name;
    int    bank;
    int    crossings;
    int    target;
    int    first_cycle;
    int    writes_before;
    int    pairs_before;
    int    defers_before;
    int    expected;
    int    cycles;
    int row, p, cross_cw, cross_deg;
    name = $sformatf(
      "%s burst, %s",
      outer ? "inner group" : "outer group",
      one_codeword ? "one codeword" : "spread codewords"
    );
    bank = outer ? 0 : 1;
    crossings = 0;
    defers_before = int'(exp_defer);
    start_halves(1'b1, 3, 3);
    @(negedge clk);
    writes_before = bank_writes[bank];
    pairs_before  = both_sub_ports[bank];
    first_cycle   = cycle_count + 1;
    if (!outer) begin
      in_dec_t [INNER_ENGINES-1:0] dec_vec;
      void'(zfm_map_inner(240, IN_N - 1, row, p, target, cross_deg));
      dec_vec = '0;
      for (int e = 0; e < INNER_ENGINES; e++) begin
        int degrees[OUT_T];
        int count;
        foreach (degrees[k]) degrees[k] = 0;
        count = 0;
        for (int tries = 0; tries < 4000 && count < IN_T; tries++) begin
          int degree;
          degree = one_codeword ? IN_N - 1 - tries : $urandom_range(IN_N - 1, IN_PAR);
          if (degree < IN_PAR) break;
          if (in_list(degrees, count, degree)) continue;
          if (zfm_map_inner(240 + e, degree, row, p, cross_cw, cross_deg) == 0) continue;
          if (one_codeword ? (cross_cw != target) : (cross_cw % UPD_GROUPS != target % UPD_GROUPS))
            continue;
          degrees[count]        = degree;
          dec_vec[e].pos[count] = in_deg_t'(degree);
          count++;
        end
        dec_vec[e].ok    = 1'b1;
        dec_vec[e].count = 3'(count);
        crossings += count;
        reference_decode(1'b0, 0, 3, 240 + e, count, degrees);
      end
      in_valid    <= 1'b1;
      in_cw_valid <= '1;
      in_tag      <= '{lane: lane_t'(0), iter: iter_t'(3), group: 6'(60), last: 1'b0};
      in_dec      <= dec_vec;
      @(negedge clk);
      in_valid    <= 1'b0;
      in_cw_valid <= '0;
    end else begin
      void'(zfm_map_outer(9, OUT_N - 1, row, p, target, cross_deg));
      for (int n = 0; n < 2; n++) begin
        int       degrees[OUT_T];
        int       count;
        int       limit;
        out_dec_t dec;
        foreach (degrees[k]) degrees[k] = 0;
        dec   = '0;
        count = 0;
        limit = (n == 0) ? OUT_T : GROUP_BUDGET_OUT - crossings;
        for (int tries = 0; tries < 8000 && count < limit; tries++) begin
          int degree;
          degree = one_codeword ? OUT_N - 1 - tries : $urandom_range(OUT_N - 1, OUT_PAR);
          if (degree < OUT_PAR) break;
          if (in_list(degrees, count, degree)) continue;
          if (zfm_map_outer(9 + n, degree, row, p, cross_cw, cross_deg) == 0) continue;
          if (one_codeword ? (cross_cw != target) : (cross_cw / IN_GROUP_CW != target / IN_GROUP_CW))
            continue;
          degrees[count] = degree;
          dec.pos[count] = out_deg_t'(degree);
          count++;
        end
        dec.lane  = lane_t'(1);
        dec.cw    = out_cw_t'(9 + n);
        dec.count = 4'(count);
        crossings += count;
        reference_decode(1'b1, 1, int'(lane_iter[1]), 9 + n, count, degrees);
        out_dec_valid <= 1'b1;
        out_dec       <= dec;
        @(negedge clk);
      end
      out_dec_valid <= 1'b0;
      out_done      <= 1'b1;
      out_done_lane <= lane_t'(1);
      @(negedge clk);
      out_done <= 1'b0;
    end
    wait_idle(cycles);
    if (int'(exp_defer) != defers_before)
      $fatal(1, "%s: a decode of the pattern was deferred", name);
    expected = XUPD_INC_LATENCY + (crossings + GROUP_RATE - 1) / GROUP_RATE - 1;
    $display("%s: %0d crossings, %0d port writes, last increment %0d cycles after the first result",
             name, crossings, bank_writes[bank] - writes_before, last_bank_inc[bank] - first_cycle);
    if (last_bank_inc[bank] - first_cycle != expected) begin
      $fatal(1, "%s: last increment %0d cycles after the first result, expected %0d", name,
             last_bank_inc[bank] - first_cycle, expected);
    end
    if (one_codeword && (bank_writes[bank] - writes_before != (crossings + 1) / 2)) begin
      $fatal(1, "%s: %0d port writes for %0d crossings of one codeword", name,
             bank_writes[bank] - writes_before, crossings);
    end
    if (!one_codeword && both_sub_ports[bank] == pairs_before) begin
      $fatal(1, "%s: the second sub-port was never used", name);
    end
    compare(name);
  endtask

  // ==========================================================================
  // Block tags and internal errors
  // ==========================================================================

  // Four blocks, the last two on lane 0 in a row, as when lane 1 is busy.
  // Every first half takes the next tag and announces it with the lane base,
  // and every flip carries the tag of its block.
  task automatic block_tags();
    int                cycles;
    int                arms_before;
    bit [BLK_TAGS-1:0] tags_seen;
    int                lanes       [4] = '{0, 1, 0, 0};
    arms_before = arms_seen;
    tags_seen   = '0;
    foreach (lanes[block]) begin
      int lane;
      lane = lanes[block];
      @(negedge clk);
      lane_base[lane] <= rx_addr_t'($urandom_range(RX_DELAY - 1));
      repeat (4) @(negedge clk);
      start_halves(lane == 0, (lane == 0) ? 1 : 2, (lane == 1) ? 1 : 2);
      fork
        inner_half(lane, 1, 24, 20, 0, 0);
        outer_half(1 - lane, 12, 20, 0);
      join
      wait_idle(cycles);
      foreach (exp_flips[key]) tags_seen[key[22:21]] = 1'b1;
      compare($sformatf("block %0d of lane %0d", block, lane));
    end
    $display("block tags: %0d arms, tags %b carried by flips", arms_seen - arms_before, tags_seen);
    if (arms_seen - arms_before != 4) begin
      $fatal(1, "block tags: %0d arms for four first halves", arms_seen - arms_before);
    end
    if (tags_seen != '1) $fatal(1, "block tags: flips carried only tags %b", tags_seen);
  endtask

  // Lanes to the end of busy, flips left waiting
  task automatic wait_busy();
    int quiet;
    int cycles;
    quiet  = 0;
    cycles = 0;
    while (quiet < 4) begin
      @(posedge clk);
      cycles++;
      quiet = (busy == 2'b00) ? quiet + 1 : 0;
      if (cycles > IDLE_LIMIT) $fatal(1, "lanes still busy after %0d cycles", IDLE_LIMIT);
    end
  endtask

  task automatic normal_round(string name);
    int cycles;
    ready_pct = 70;
    start_halves(1'b1, 4, 4);
    fork
      inner_half(0, 4, 64, 30, 0, 0);
      outer_half(1, 40, 30, 0);
    join
    wait_idle(cycles);
    compare(name);
  endtask

  // Halves into one flip store with every flip port held. Two inner halves
  // fill the inner store to at most its 320 positions, since each is capped
  // at 160, so the third writes into full banks. The group budgets let an
  // outer half write about 100 flips, so the outer store of 272 positions
  // fills within five outer halves. A full bank keeps its newest flips, so
  // the flips of the other outputs, counts and acceptances stay exact, and
  // the flips that reach the ports are a part of those expected. The store's
  // own overwrite check flags exactly these writes and is switched off
  // meanwhile (in Verilator this switches off every assertion).
  task automatic store_full(bit outer);
    string name;
    int    cycles;
    name      = outer ? "full outer flip store" : "full inner flip store";
    ready_pct = 0;
    repeat (2) @(negedge clk);
    $assertoff(0, tb_zf_xupd.u_dut.u_front_inner.u_store.a_no_overwrite);
    $assertoff(0, tb_zf_xupd.u_dut.u_front_outer.u_store.a_no_overwrite);
    for (int half = 0; half < (outer ? 5 : 3); half++) begin
      if (!outer && half == 2 && store_events != 0) begin
        $fatal(1, "%s: full event before the third half", name);
      end
      if (outer) begin
        start_halves(1'b1, 3, 4);
        outer_half(1, 64, 0, 0);
      end else begin
        start_halves(1'b1, 3, 3);
        inner_half(0, 3, 64, 0, 1, 0);
      end
      wait_busy();
    end
    if (store_events == 0) $fatal(1, "%s: no full event", name);
    if (group_events != 0) $fatal(1, "%s: group full event", name);
    $display("%s: %0d full events", name, store_events);
    ready_pct = 100;
    wait_idle(cycles);
    $asserton(0, tb_zf_xupd.u_dut.u_front_inner.u_store.a_no_overwrite);
    $asserton(0, tb_zf_xupd.u_dut.u_front_outer.u_store.a_no_overwrite);
    flips_lossy = 1'b1;
    compare(name);
    flips_lossy = 1'b0;
    if (flips_lost == 0) $fatal(1, "%s: no flip was lost", name);
  endtask

  // The ring bound check of the group that is overfilled
  task automatic group_bound_check(bit enable, int group);
    if (enable) begin
      case (group)
        0:       $asserton(0, tb_zf_xupd.u_dut.g_group[0].u_out_group.a_fifo_bound);
        1:       $asserton(0, tb_zf_xupd.u_dut.g_group[1].u_out_group.a_fifo_bound);
        2:       $asserton(0, tb_zf_xupd.u_dut.g_group[2].u_out_group.a_fifo_bound);
        3:       $asserton(0, tb_zf_xupd.u_dut.g_group[3].u_out_group.a_fifo_bound);
        4:       $asserton(0, tb_zf_xupd.u_dut.g_group[4].u_out_group.a_fifo_bound);
        5:       $asserton(0, tb_zf_xupd.u_dut.g_group[5].u_out_group.a_fifo_bound);
        6:       $asserton(0, tb_zf_xupd.u_dut.g_group[6].u_out_group.a_fifo_bound);
        default: $asserton(0, tb_zf_xupd.u_dut.g_group[7].u_out_group.a_fifo_bound);
      endcase
    end else begin
      case (group)
        0:       $assertoff(0, tb_zf_xupd.u_dut.g_group[0].u_out_group.a_fifo_bound);
        1:       $assertoff(0, tb_zf_xupd.u_dut.g_group[1].u_out_group.a_fifo_bound);
        2:       $assertoff(0, tb_zf_xupd.u_dut.g_group[2].u_out_group.a_fifo_bound);
        3:       $assertoff(0, tb_zf_xupd.u_dut.g_group[3].u_out_group.a_fifo_bound);
        4:       $assertoff(0, tb_zf_xupd.u_dut.g_group[4].u_out_group.a_fifo_bound);
        5:       $assertoff(0, tb_zf_xupd.u_dut.g_group[5].u_out_group.a_fifo_bound);
        6:       $assertoff(0, tb_zf_xupd.u_dut.g_group[6].u_out_group.a_fifo_bound);
        default: $assertoff(0, tb_zf_xupd.u_dut.g_group[7].u_out_group.a_fifo_bound);
      endcase
    end
  endtask

  // Both lanes in inner halves at once, which the ports of the unit allow
  // though the scheduler never does. One inner result of 16 crossings on one
  // outer group fills that group's ring, and the same result on the other
  // lane a cycle later finds room for the two crossings that leave in that
  // cycle. The rest are dropped and the event is raised once. The count
  // rules keep each lane within the ring, so one lane alone cannot do this.
  task automatic group_full();
    in_dec_t [INNER_ENGINES-1:0] dec_vec;
    int                          crossings;
    int                          target;
    int                          cycles;
    int row, p, cross_cw, cross_deg;
    int degrees[INNER_ENGINES] [OUT_T];
    int count  [INNER_ENGINES];
    @(negedge clk);
    lane_iter  <= {iter_t'(3), iter_t'(3)};
    half_start <= 2'b11;
    half_inner <= 2'b11;
    for (int lane = 0; lane < 2; lane++) begin
      foreach (budget_count[lane][c]) budget_count[lane][c] = 0;
      foreach (group_count[lane][g]) group_count[lane][g] = 0;
      foreach (round_count[lane][c]) round_count[lane][c] = 0;
      round_id[lane]     = -1;
      chien_seen[lane]   = 0;
      half_bits[lane]    = 0;
      budget_limit[lane] = FLIP_BUDGET_IN;
      group_limit[lane]  = GROUP_BUDGET_IN;
    end
    @(negedge clk);
    half_start <= 2'b00;
    repeat (4) @(negedge clk);

    void'(zfm_map_inner(240, IN_N - 1, row, p, target, cross_deg));
    dec_vec   = '0;
    crossings = 0;
    for (int e = 0; e < INNER_ENGINES; e++) begin
      foreach (degrees[e][k]) degrees[e][k] = 0;
      count[e] = 0;
      for (int tries = 0; tries < 4000 && count[e] < IN_T; tries++) begin
        int degree;
        degree = $urandom_range(IN_N - 1, IN_PAR);
        if (in_list(degrees[e], count[e], degree)) continue;
        if (zfm_map_inner(240 + e, degree, row, p, cross_cw, cross_deg) == 0) continue;
        if (cross_cw % UPD_GROUPS != target % UPD_GROUPS) continue;
        degrees[e][count[e]]     = degree;
        dec_vec[e].pos[count[e]] = in_deg_t'(degree);
        count[e]++;
      end
      dec_vec[e].ok    = 1'b1;
      dec_vec[e].count = 3'(count[e]);
      crossings += count[e];
    end
    if (crossings != GROUP_BUDGET_IN) begin
      $fatal(1, "full group FIFO: %0d crossings drawn, %0d needed", crossings, GROUP_BUDGET_IN);
    end

    group_bound_check(1'b0, target % UPD_GROUPS);
    for (int lane = 0; lane < 2; lane++) begin
      inc_keep = (lane == 0) ? -1 : GROUP_RATE;
      for (int e = 0; e < INNER_ENGINES; e++) begin
        reference_decode(1'b0, lane, 3, 240 + e, count[e], degrees[e]);
      end
      in_valid    <= 1'b1;
      in_cw_valid <= '1;
      in_tag      <= '{lane: lane_t'(lane), iter: iter_t'(3), group: 6'(60), last: 1'b0};
      in_dec      <= dec_vec;
      @(negedge clk);
    end
    inc_keep = -1;
    in_valid    <= 1'b0;
    in_cw_valid <= '0;
    wait_idle(cycles);
    group_bound_check(1'b1, target % UPD_GROUPS);
    group_expected = 1;
    compare("full group FIFO");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    int         cycles;
    int         first_group;
    logic [1:0] overlap;
    rst_n           = 1'b0;
    in_valid        = 1'b0;
    in_cw_valid     = '0;
    in_tag          = '0;
    in_dec          = '0;
    out_dec_valid   = 1'b0;
    out_dec         = '0;
    out_done        = 1'b0;
    out_done_lane   = 1'b0;
    lane_base       = '0;
    lane_iter       = {2{iter_t'(1)}};
    half_start      = '0;
    half_inner      = 2'b01;
    exp_defer       = 0;
    dut_defer       = 0;
    decodes_taken   = 0;
    positions_taken = 0;
    cap_defers      = 0;
    group_defers    = 0;
    ready_pct       = 100;
    flip_ready      = '1;
    half_bits       = '{0, 0};
    cycle_count     = 0;
    last_inc_cycle  = 0;
    last_flip_cycle = 0;
    peak_in_fill    = 0;
    peak_out_fill   = 0;
    both_sub_ports  = '{0, 0};
    bank_writes     = '{0, 0};
    last_bank_inc   = '{0, 0};
    next_tag        = 0;
    block_tag       = '{0, 0};
    arms_seen       = 0;
    flips_lossy     = 1'b0;
    inc_keep        = -1;
    clear_reference();
    for (int iter = 0; iter < MAX_ITER; iter++) begin
      exp_corr[iter] = 0;
      dut_corr[iter] = 0;
    end
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Latencies with empty queues: one inner group, then one outer decode
    start_halves(1'b1, 2, 2);
    repeat (4) @(negedge clk);
    measure_latency(1'b0);
    measure_latency(1'b1);
    compare("latency");

    // Map, increments and flips: random halves on both lanes at once, flip
    // ports ready at random
    ready_pct = 70;
    for (int round = 0; round < 6; round++) begin
      @(negedge clk);
      lane_base[0] <= rx_addr_t'($urandom_range(RX_DELAY - 1));
      lane_base[1] <= rx_addr_t'($urandom_range(RX_DELAY - 1));
      repeat (4) @(negedge clk);
      start_halves(round[0], $urandom_range(MAX_ITER, 1), $urandom_range(MAX_ITER, 1));
      fork
        inner_half(round[0] ? 0 : 1, $urandom_range(MAX_ITER, 1), 64, 30, 0, 0);
        outer_half(round[0] ? 1 : 0, 40, 30, 0);
      join
      wait_idle(cycles);
      compare($sformatf("random round %0d", round));
    end

    // Budgets: positions drawn from four classes only
    ready_pct = 50;
    for (int round = 0; round < 4; round++) begin
      start_halves(round[0], 3, 4);
      fork
        inner_half(round[0] ? 0 : 1, 3, 64, 0, 0, 4);
        outer_half(round[0] ? 1 : 0, 30, 0, 4);
      join
      wait_idle(cycles);
      compare($sformatf("budget round %0d", round));
    end

    // Halves that begin right after the last group of a full inner half,
    // while its positions still drain. The next inner half gives its first
    // result once the old one has drained, as the lane bound provides.
    ready_pct = 100;
    start_halves(1'b1, 3, 3);
    fork
      inner_half(0, 3, 64, 0, 1, 0);
      outer_half(1, 30, 0, 4);
    join
    overlap = busy;
    start_halves(1'b0, 4, 4);
    fork
      begin
        repeat (GROUP_BUDGET_IN + XUPD_INC_LATENCY) @(negedge clk);
        inner_half(1, 4, 64, 0, 0, 4);
      end
      outer_half(0, 30, 0, 4);
    join
    wait_idle(cycles);
    if (overlap == 2'b00) $fatal(1, "overlapping halves: lanes were idle at the half start");
    compare("overlapping halves");

    // Worst inner half: 64 groups of four 4-error decodes back to back
    start_halves(1'b1, 3, 3);
    first_group = cycle_count + 1;
    inner_half(0, 3, 64, 0, 1, 0);
    wait_idle(cycles);
    $display("full inner half drained %0d cycles after its last group", cycles);
    $display("full inner half: last increment %0d and last flip %0d cycles after the first group",
             last_inc_cycle - first_group, last_flip_cycle - first_group);
    compare("full inner half");

    // Group ports at full load, with and without joins
    ready_pct = 100;
    group_burst(1'b0, 1'b1);
    group_burst(1'b0, 1'b0);
    group_burst(1'b1, 1'b1);
    group_burst(1'b1, 1'b0);

    // Cap crossed inside a group: every decode accepted, one to four
    // positions each
    ready_pct = 80;
    for (int round = 0; round < 3; round++) begin
      start_halves(round[0], 3, 5);
      inner_half(round[0] ? 0 : 1, 5, 64, 0, 2, -1);
      wait_idle(cycles);
      if (cap_defers == 0) $fatal(1, "capped inner half: the cap was not reached");
      compare($sformatf("capped inner half %0d", round));
    end

    // Block tags over two blocks of each lane
    ready_pct = 80;
    block_tags();

    // Internal errors, each followed by a normal round. The store peaks of
    // normal operation are reported ahead of them.
    $display("flip store peaks: %0d inner and %0d outer positions", peak_in_fill, peak_out_fill);
    store_full(1'b0);
    normal_round("after a full inner flip store");
    store_full(1'b1);
    normal_round("after a full outer flip store");
    group_full();
    normal_round("after a full group FIFO");

    // Reset in mid-traffic, then a group in the first cycle after it
    start_halves(1'b0, 4, 4);
    fork
      inner_half(1, 4, 64, 0, 0, 0);
      outer_half(0, 40, 0, 0);
      repeat (40) @(negedge clk);
    join_any
    disable fork;
    rst_n = 1'b0;
    in_valid      <= 1'b0;
    in_cw_valid   <= '0;
    out_dec_valid <= 1'b0;
    out_done      <= 1'b0;
    half_start    <= '0;
    repeat (2) @(negedge clk);
    @(posedge clk);
    rst_n <= 1'b1;
    clear_reference();
    next_tag  = 0;
    block_tag = '{0, 0};
    exp_arms.delete();
    for (int lane = 0; lane < 2; lane++) begin
      foreach (budget_count[lane][c]) budget_count[lane][c] = 0;
      foreach (group_count[lane][g]) group_count[lane][g] = 0;
      foreach (round_count[lane][c]) round_count[lane][c] = 0;
      round_id[lane]     = -1;
      chien_seen[lane]   = 0;
      half_bits[lane]    = 0;
      budget_limit[lane] = FLIP_BUDGET_IN;
      group_limit[lane]  = GROUP_BUDGET_IN;
    end
    inner_half(0, 5, 64, 0, 0, 0);
    wait_idle(cycles);
    compare("after reset");

    $display("cycles with both sub-ports written: %0d outer bank, %0d inner bank",
             both_sub_ports[1], both_sub_ports[0]);
    if (both_sub_ports[0] == 0 || both_sub_ports[1] == 0) begin
      $fatal(1, "a bank never had both sub-ports of a group written in one cycle");
    end
    $display("PASS tb_zf_xupd");
    $finish;
  end

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
  end

endmodule
