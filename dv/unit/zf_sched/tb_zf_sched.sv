// ============================================================================
// tb_zf_sched.sv
// Unit testbench of the decode scheduler
// ============================================================================

`include "zf_model_dpi.svh"

module tb_zf_sched
  import zf_pkg::*;
#(
  parameter bit BOUND_ONLY = 1'b0
);

  localparam int MAX_CYCLES = 400000;
  // Chien rounds of the stand-in outer decoder, placed so that the last of
  // CHIEN_BUDGET decodes leaves at the zf_outer bound
  localparam int CHIEN_ROUNDS = CHIEN_BUDGET / CHIEN_ENGINES;
  localparam int CHIEN_FIRST = OUTER_DONE_LATENCY - (CHIEN_ROUNDS - 1) * OUTER_ROUND_CYCLES
      - CHIEN_ENGINES;
  localparam int NONE = -1;
  localparam int IN_INDEX_W = $clog2(IN_GROUP_CW);
  localparam int OUT_INDEX_W = $clog2(OUT_GROUP_CW);

  // ==========================================================================
  // Clock, reset and design
  // ==========================================================================

  logic                                                          clk;
  logic                                                          rst_n;
  logic                                                          word_valid;
  logic                                                          word_relock;
  logic                                                          blk_valid;
  logic                                                          blk_admit;
  dec_cfg_t                                                      blk_cfg;
  rx_addr_t                                                      blk_base;
  in_syn_t  [        IN_CW-1:0]                                  syn_in;
  out_syn_t [       OUT_CW-1:0]                                  syn_out;
  logic                                                          in_valid;
  logic     [INNER_ENGINES-1:0]                                  in_cw_valid;
  in_tag_t                                                       in_tag;
  in_syn_t  [INNER_ENGINES-1:0]                                  in_syn;
  logic                                                          kes_valid;
  logic     [     KES_RATE-1:0]                                  kes_cw_valid;
  lane_t                                                         kes_lane;
  logic     [  SCHED_KES_W-1:0]                                  kes_index;
  out_syn_t [     KES_RATE-1:0]                                  kes_syn;
  logic                                                          kes_first;
  logic                                                          kes_last;
  logic                                                          commit_start;
  lane_t                                                         commit_lane;
  logic                                                          discard_valid;
  lane_t                                                         discard_lane;
  logic                                                          outer_done;
  lane_t                                                         outer_done_lane;
  logic     [INNER_ENGINES-1:0]                                  in_clear_valid;
  lane_t                                                         in_clear_lane;
  in_cw_t   [INNER_ENGINES-1:0]                                  in_clear_cw;
  logic                                                          out_clear_valid;
  lane_t                                                         out_clear_lane;
  out_cw_t                                                       out_clear_cw;
  logic     [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  out_inc_valid;
  lane_t    [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  out_inc_lane;
  logic     [   UPD_GROUPS-1:0][GROUP_RATE-1:0][OUT_INDEX_W-1:0] out_inc_index;
  out_syn_t [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  out_inc;
  logic     [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  in_inc_valid;
  lane_t    [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  in_inc_lane;
  logic     [   UPD_GROUPS-1:0][GROUP_RATE-1:0][ IN_INDEX_W-1:0] in_inc_index;
  in_syn_t  [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  in_inc;
  logic     [              1:0]                                  xupd_busy;
  rx_addr_t [              1:0]                                  lane_base;
  iter_t    [              1:0]                                  lane_iter;
  logic     [              1:0]                                  half_start;
  logic     [              1:0]                                  half_inner;
  logic                                                          blk_decoded;
  logic                                                          blk_undecoded;
  logic                                                          blk_cut;
  logic                                                          blk_clean;
  logic     [              8:0]                                  uncorr_inner;
  logic     [              6:0]                                  uncorr_outer;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  zf_sched u_dut (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_word_valid     (word_valid),
    .i_word_relock    (word_relock),
    .i_blk_valid      (blk_valid),
    .i_blk_admit      (blk_admit),
    .i_blk_cfg        (blk_cfg),
    .i_blk_base       (blk_base),
    .i_syn_in         (syn_in),
    .i_syn_out        (syn_out),
    .o_in_valid       (in_valid),
    .o_in_cw_valid    (in_cw_valid),
    .o_in_tag         (in_tag),
    .o_in_syn         (in_syn),
    .o_kes_valid      (kes_valid),
    .o_kes_cw_valid   (kes_cw_valid),
    .o_kes_lane       (kes_lane),
    .o_kes_index      (kes_index),
    .o_kes_syn        (kes_syn),
    .o_kes_first      (kes_first),
    .o_kes_last       (kes_last),
    .o_commit_start   (commit_start),
    .o_commit_lane    (commit_lane),
    .o_discard_valid  (discard_valid),
    .o_discard_lane   (discard_lane),
    .i_outer_done     (outer_done),
    .i_outer_done_lane(outer_done_lane),
    .i_in_clear_valid (in_clear_valid),
    .i_in_clear_lane  (in_clear_lane),
    .i_in_clear_cw    (in_clear_cw),
    .i_out_clear_valid(out_clear_valid),
    .i_out_clear_lane (out_clear_lane),
    .i_out_clear_cw   (out_clear_cw),
    .i_out_inc_valid  (out_inc_valid),
    .i_out_inc_lane   (out_inc_lane),
    .i_out_inc_index  (out_inc_index),
    .i_out_inc        (out_inc),
    .i_in_inc_valid   (in_inc_valid),
    .i_in_inc_lane    (in_inc_lane),
    .i_in_inc_index   (in_inc_index),
    .i_in_inc         (in_inc),
    .i_xupd_busy      (xupd_busy),
    .o_lane_base      (lane_base),
    .o_lane_iter      (lane_iter),
    .o_half_start     (half_start),
    .o_half_inner     (half_inner),
    .o_blk_decoded    (blk_decoded),
    .o_blk_undecoded  (blk_undecoded),
    .o_blk_cut        (blk_cut),
    .o_blk_clean      (blk_clean),
    .o_uncorr_inner   (uncorr_inner),
    .o_uncorr_outer   (uncorr_outer)
  );

  // ==========================================================================
  // Blocks
  // ==========================================================================

  class block_c;
    int        id;
    bit [39:0] inner                                                              [ IN_CW];
    bit [95:0] outer                                                              [OUT_CW];
    int        iterations;
    int        base;
    bit        admit;
    bit        late_outer;  // outer decodes refused before the last outer half
    int        inner_left;  // inner codewords not clean after the last inner half
  endclass

  block_c blocks  [int];
  int     next_id;

  function automatic block_c new_block(int iterations, bit admit);
    block_c b;
    b            = new();
    b.id         = next_id;
    b.iterations = iterations;
    b.base       = $urandom_range(RX_DELAY - 1);
    b.admit      = admit;
    b.late_outer = 1'b0;
    b.inner_left = 0;
    for (int c = 0; c < IN_CW; c++) b.inner[c] = '0;
    for (int c = 0; c < OUT_CW; c++) b.outer[c] = '0;
    blocks[next_id] = b;
    next_id++;
    return b;
  endfunction

  // Payload bit of outer codeword j at degree d (96..3919), with its crossing
  task automatic add_payload_error(block_c b, int j, int d);
    int        row;
    int        p;
    int        c;
    int        inner_degree;
    bit [39:0] syn40;
    bit [95:0] syn96;
    if (zfm_map_outer(j, d, row, p, c, inner_degree) == 0) $fatal(1, "payload bit crosses nothing");
    syn40 = b.inner[c];
    zfm_inner_increment(inner_degree, syn40);
    b.inner[c] = syn40;
    syn96      = b.outer[j];
    zfm_outer_increment(d, syn96);
    b.outer[j] = syn96;
  endtask

  task automatic add_outer_parity_error(block_c b, int j, int d);
    bit [95:0] syn96;
    syn96 = b.outer[j];
    zfm_outer_increment(d, syn96);
    b.outer[j] = syn96;
  endtask

  task automatic add_inner_parity_error(block_c b, int c, int d);
    bit [39:0] syn40;
    syn40 = b.inner[c];
    zfm_inner_increment(d, syn40);
    b.inner[c] = syn40;
  endtask

  task automatic add_random_errors(block_c b, int count);
    for (int k = 0; k < count; k++) begin
      add_payload_error(b, $urandom_range(OUT_CW - 1), $urandom_range(3919, OUT_PAR));
    end
  endtask

  // Payload bit of inner codeword c at degree d (40..995), with its crossing
  task automatic add_inner_payload_error(block_c b, int c, int d);
    int row;
    int p;
    int j;
    int outer_degree;
    if (zfm_map_inner(c, d, row, p, j, outer_degree) == 0)
      $fatal(1, "inner payload bit crosses nothing");
    add_payload_error(b, j, outer_degree);
  endtask

  // Bits shared by outer codeword j and inner codeword c, highest degree first
  task automatic shared_bits(int j, int c, int count, ref int degrees[$]);
    int row;
    int p;
    int inner_cw;
    int inner_degree;
    degrees.delete();
    for (int d = 3919; d >= OUT_PAR && degrees.size() < count; d--) begin
      void'(zfm_map_outer(j, d, row, p, inner_cw, inner_degree));
      if (inner_cw == c) degrees.push_back(d);
    end
    if (degrees.size() != count)
      $fatal(1, "only %0d bits shared by %0d and %0d", degrees.size(), j, c);
  endtask

  // Errors that only the outer code can take: outer codeword first + k gets
  // one error in each of inner codewords c0 + (k + i) mod span, i < per, so
  // each of those inner codewords carries per errors and fails.
  task automatic add_outer_cluster(block_c b, int first, int count, int c0, int per);
    int degrees[$];
    for (int k = 0; k < count; k++) begin
      for (int i = 0; i < per; i++) begin
        shared_bits(first + k, (c0 + (k + i) % count) % IN_CW, 1 + i / count, degrees);
        add_payload_error(b, first + k, degrees[degrees.size()-1]);
      end
    end
  endtask

  // Nine errors on bits shared by inner codeword c and outer codeword j. The
  // pair never decodes, so the block runs all its iterations.
  task automatic add_stuck_core(block_c b, int j, int c);
    int degrees[$];
    shared_bits(j, c, 9, degrees);
    foreach (degrees[k]) add_payload_error(b, j, degrees[k]);
  endtask

  function automatic bit block_clean(block_c b);
    for (int c = 0; c < IN_CW; c++) if (b.inner[c] != '0) return 1'b0;
    for (int c = 0; c < OUT_CW; c++) if (b.outer[c] != '0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int dirty_inner(block_c b);
    int count;
    count = 0;
    for (int c = 0; c < IN_CW; c++) count += int'(b.inner[c] != '0);
    return count;
  endfunction

  function automatic int dirty_outer(block_c b);
    int count;
    count = 0;
    for (int c = 0; c < OUT_CW; c++) count += int'(b.outer[c] != '0);
    return count;
  endfunction

  // ==========================================================================
  // Reference schedule
  // ==========================================================================

  // Slot grid, lanes and holding as the specification gives them, kept from
  // the words that the testbench drives.
  int     cycle;
  int     word_count;
  bit     slot_odd;
  bit     slot_cut;
  int     slot_start;
  int     lane_blk            [2];
  bit     lane_inner          [2];
  int     lane_iter_ref       [2];
  int     hold_blk;
  int     hold_lane;
  int     groups_seen         [2];
  int     reads_seen          [2];
  bit     kes_seen            [2];
  bit     hold_drop_seen;

  // Lane steps owed since the last slot end, taken when the lane steps
  bit     pend                [2];
  bit     pend_cut            [2];
  int     pend_enter          [2];
  int     pend_slot           [2];
  int     due_start           [2];
  int     last_step;
  int     max_late;
  bit     stepped             [2];

  // Pulses expected in the step cycle of each lane
  bit     expect_half_start   [2];
  bit     expect_commit       [2];
  bit     expect_discard      [2];

  // Block counters, expected and seen
  longint expect_decoded;
  longint expect_undecoded;
  longint expect_cut;
  longint expect_clean;
  longint expect_uncorr_inner;
  longint expect_uncorr_outer;
  longint seen_decoded;
  longint seen_undecoded;
  longint seen_cut;
  longint seen_clean;
  longint seen_uncorr_inner;
  longint seen_uncorr_outer;

  // Measured cycles from the slot start
  int     inner_end           [2];
  int     outer_land          [2];
  bit     outer_wait          [2];
  int     max_inner_half;
  int     max_outer_half;
  int     halves_inner;
  int     halves_outer;
  int     late_clears;
  int     outer_decodes;
  int     last_kes_read;
  int     min_commit_gap;
  int     outer_chien;
  int     inner_incs;
  int     outer_incs;
  int     busiest_port;
  bit     report_halves;

  // Admission by slots: the due lane's block that kept a new block waiting,
  // its early stops in that slot before and after the admission cycle, and
  // the smallest gap from the other lane's last solver read to an admission
  // that moves a waiting block into its banks
  int     watch_blk;
  int     admit_stops_before;
  int     admit_stops_after;
  int     last_read_at        [2];
  int     min_read_margin;
  int     commits_late;

  function automatic bit running();
    return lane_blk[0] != NONE || lane_blk[1] != NONE || hold_blk != NONE;
  endfunction

  // ==========================================================================
  // Stand-ins: inner engines, outer decoder and update unit
  // ==========================================================================

  typedef enum int {
    UPD_IN_CLEAR,
    UPD_OUT_CLEAR,
    UPD_IN_INC,
    UPD_OUT_INC
  } upd_kind_t;

  typedef struct {
    upd_kind_t kind;
    int        lane;
    int        cw;
    bit [95:0] data;
    int        ready_at;
  } upd_t;

  typedef struct {
    int        due;
    int        lane;
    int        iter;
    int        group;
    bit [3:0]  valid;
    bit [39:0] syn[4];
  } inner_job_t;

  typedef struct {
    int        ready;
    int        lane;
    int        cw;
    int        count;
    bit [95:0] pos;
  } outer_dec_t;

  upd_t              updates       [$];
  inner_job_t        inner_jobs    [$];
  outer_dec_t        outer_decs    [$];
  int                outer_done_at;
  int                outer_done_to;
  int                last_delivery;
  bit                kes_have      [2] [OUT_CW];
  bit         [95:0] kes_store     [2] [OUT_CW];

  // Stand-ins at their worst latencies: the outer decoder's done at the
  // bound after every commit, and each lane's busy held for the increment
  // latency and the drain of a full group budget after its last result
  bit                worst_timing;
  int                busy_until    [2];

  task automatic push_update(upd_kind_t kind, int lane, int cw, bit [95:0] data);
    upd_t u;
    u.kind = kind;
    u.lane = lane;
    u.cw = cw;
    u.data = data;
    u.ready_at = cycle + ((kind == UPD_IN_CLEAR || kind == UPD_OUT_CLEAR) ? XUPD_CLEAR_LATENCY : XUPD_INC_LATENCY);
    updates.push_back(u);
  endtask

  // Inner decodes, from the model, at the engines' fixed latency
  task automatic inner_standin();
    inner_job_t        job;
    int                accepted;
    int                count;
    bit         [39:0] pos40;
    int                degree;
    int                row;
    int                p;
    int                outer_cw;
    int                outer_degree;
    bit         [95:0] inc;
    int                cw;
    if (in_valid) begin
      job.due   = cycle + INNER_LATENCY;
      job.lane  = int'(in_tag.lane);
      job.iter  = int'(in_tag.iter);
      job.group = int'(in_tag.group);
      job.valid = in_cw_valid;
      for (int e = 0; e < 4; e++) job.syn[e] = in_syn[e];
      inner_jobs.push_back(job);
    end
    while (inner_jobs.size() != 0 && inner_jobs[0].due <= cycle) begin
      job = inner_jobs.pop_front();
      if (worst_timing) busy_until[job.lane] = cycle + XUPD_INC_LATENCY + SCHED_IN_DRAIN;
      for (int e = 0; e < 4; e++) begin
        if (!job.valid[e]) continue;
        cw       = 4 * job.group + e;
        accepted = zfm_inner_decode(job.syn[e], job.iter, pos40, count);
        if (accepted == 0) continue;
        push_update(UPD_IN_CLEAR, job.lane, cw, '0);
        for (int k = 0; k < count; k++) begin
          degree = int'(pos40[10*k+:10]);
          if (zfm_map_inner(cw, degree, row, p, outer_cw, outer_degree) != 0) begin
            inc = '0;
            zfm_outer_increment(outer_degree, inc);
            push_update(UPD_OUT_INC, job.lane, outer_cw, inc);
          end
        end
      end
    end
  endtask

  // Outer decoder: KES input kept per lane, decodes after the commit in
  // specification order, Chien decodes in rounds of CHIEN_ENGINES jobs.
  task automatic outer_commit(int lane);
    int                length;
    int                count;
    int                accepted;
    bit         [95:0] pos96;
    int                chien;
    outer_dec_t        closed_list[$];
    outer_dec_t        chien_list [$];
    outer_dec_t        dec;
    block_c            b;
    bit                refuse;
    b      = blocks[lane_blk[lane]];
    refuse = b.late_outer && !(lane_iter_ref[lane] == b.iterations);
    chien  = 0;
    for (int cw = 0; cw < OUT_CW; cw++) begin
      if (!kes_have[lane][cw]) continue;
      accepted  = zfm_outer_decode(kes_store[lane][cw], pos96, count, length);
      dec.lane  = lane;
      dec.cw    = cw;
      dec.count = count;
      dec.pos   = pos96;
      if (length >= 4 && length <= OUT_T) begin
        if (chien >= CHIEN_BUDGET) continue;
        dec.ready = cycle + CHIEN_FIRST + OUTER_ROUND_CYCLES * (chien / CHIEN_ENGINES);
        chien++;
        if (accepted != 0 && !refuse) chien_list.push_back(dec);
      end else if (accepted != 0 && !refuse) begin
        dec.ready = cycle + OUTER_FIRST_DEC;
        closed_list.push_back(dec);
      end
    end
    for (int cw = 0; cw < OUT_CW; cw++) kes_have[lane][cw] = 1'b0;
    last_delivery = cycle;
    foreach (closed_list[k]) begin
      dec           = closed_list[k];
      dec.ready     = (dec.ready > last_delivery + 1) ? dec.ready : last_delivery + 1;
      last_delivery = dec.ready;
      outer_decs.push_back(dec);
    end
    foreach (chien_list[k]) begin
      dec           = chien_list[k];
      dec.ready     = (dec.ready > last_delivery + 1) ? dec.ready : last_delivery + 1;
      last_delivery = dec.ready;
      outer_decs.push_back(dec);
    end
    if (worst_timing) begin
      foreach (outer_decs[k]) begin
        if (outer_decs[k].lane == lane) outer_decs[k].ready += cycle + OUTER_DONE_LATENCY - last_delivery;
      end
      last_delivery = cycle + OUTER_DONE_LATENCY;
      outer_done_at = last_delivery;
    end else begin
      outer_done_at = (outer_decs.size() == 0) ? cycle + 1 : last_delivery;
    end
    outer_decodes += closed_list.size() + chien_list.size();
    outer_chien += chien_list.size();
    if (report_halves && chien_list.size() != 0) begin
      $display(
        "  lane %0d outer half: %0d closed-form and %0d Chien decodes, last at slot cycle %0d, updates out by %0d",
        lane, closed_list.size(), chien_list.size(), last_delivery - due_start[lane],
        last_delivery - due_start[lane] + XUPD_INC_LATENCY);
    end
    outer_done_to = lane;
  endtask

  task automatic outer_standin();
    outer_dec_t        dec;
    int                degree;
    int                row;
    int                p;
    int                inner_cw;
    int                inner_degree;
    bit         [39:0] inc;
    if (kes_valid) begin
      for (int e = 0; e < KES_RATE; e++) begin
        if (kes_cw_valid[e]) begin
          kes_have[kes_lane][KES_RATE*kes_index+e]  = 1'b1;
          kes_store[kes_lane][KES_RATE*kes_index+e] = kes_syn[e];
        end
      end
    end
    if (discard_valid) begin
      for (int cw = 0; cw < OUT_CW; cw++) kes_have[discard_lane][cw] = 1'b0;
    end
    if (commit_start) begin
      min_commit_gap = (cycle - last_kes_read < min_commit_gap) ? cycle - last_kes_read : min_commit_gap;
      outer_commit(int'(commit_lane));
    end
    outer_done      = 1'b0;
    outer_done_lane = 1'b0;
    if (outer_decs.size() != 0 && outer_decs[0].ready == cycle) begin
      dec = outer_decs.pop_front();
      push_update(UPD_OUT_CLEAR, dec.lane, dec.cw, '0);
      for (int k = 0; k < dec.count; k++) begin
        degree = int'(dec.pos[12*k+:12]);
        if (zfm_map_outer(dec.cw, degree, row, p, inner_cw, inner_degree) != 0) begin
          inc = '0;
          zfm_inner_increment(inner_degree, inc);
          push_update(UPD_IN_INC, dec.lane, inner_cw, {56'd0, inc});
        end
      end
    end
    if (outer_done_at == cycle) begin
      if (worst_timing) busy_until[outer_done_to] = cycle + XUPD_INC_LATENCY + SCHED_OUT_DRAIN;
      outer_done                = 1'b1;
      outer_done_lane           = lane_t'(outer_done_to);
      outer_wait[outer_done_to] = 1'b1;
      outer_done_at             = NONE;
    end
  endtask

  // Update unit: released updates leave in order, at most four inner clears,
  // one outer clear and one increment per group sub-port a cycle, each kind
  // for one lane. Increments to one codeword merge.
  task automatic apply_update(upd_t u);
    block_c b;
    if (lane_blk[u.lane] == NONE) $fatal(1, "cycle %0d: update for empty lane %0d", cycle, u.lane);
    b = blocks[lane_blk[u.lane]];
    unique case (u.kind)
      UPD_IN_CLEAR: b.inner[u.cw] = '0;
      UPD_OUT_CLEAR: begin
        b.outer[u.cw] = '0;
        if (hold_blk != NONE && hold_lane == u.lane) late_clears++;
      end
      // The last half of a block adds nothing to its inner syndromes.
      UPD_IN_INC: begin
        if (lane_inner[u.lane] || lane_iter_ref[u.lane] != b.iterations) begin
          b.inner[u.cw] ^= u.data[39:0];
        end
      end
      default:      b.outer[u.cw] ^= u.data;
    endcase
  endtask

  task automatic xupd_standin();
    upd_t keep            [$];
    upd_t u;
    int   in_clears;
    bit   out_clear_taken;
    int   lane_of         [4];
    int   port_cw         [4] [UPD_GROUPS][GROUP_RATE];
    int   kind;
    int   group;
    int   sub;

    in_clear_valid  = '0;
    in_clear_lane   = 1'b0;
    in_clear_cw     = '0;
    out_clear_valid = 1'b0;
    out_clear_lane  = 1'b0;
    out_clear_cw    = '0;
    in_inc_valid    = '0;
    in_inc_lane     = '0;
    in_inc_index    = '0;
    in_inc          = '0;
    out_inc_valid   = '0;
    out_inc_lane    = '0;
    out_inc_index   = '0;
    out_inc         = '0;
    in_clears       = 0;
    out_clear_taken = 1'b0;
    for (int k = 0; k < 4; k++) begin
      lane_of[k] = NONE;
      for (int g = 0; g < UPD_GROUPS; g++) begin
        for (int r = 0; r < GROUP_RATE; r++) port_cw[k][g][r] = NONE;
      end
    end

    while (updates.size() != 0) begin
      u    = updates.pop_front();
      kind = int'(u.kind);
      if (u.ready_at > cycle || (lane_of[kind] != NONE && lane_of[kind] != u.lane)) begin
        keep.push_back(u);
        continue;
      end
      unique case (u.kind)
        UPD_IN_CLEAR: begin
          if (in_clears == INNER_ENGINES) begin
            keep.push_back(u);
            continue;
          end
          in_clear_valid[in_clears] = 1'b1;
          in_clear_cw[in_clears]    = in_cw_t'(u.cw);
          in_clear_lane             = lane_t'(u.lane);
          in_clears++;
        end
        UPD_OUT_CLEAR: begin
          if (out_clear_taken) begin
            keep.push_back(u);
            continue;
          end
          out_clear_valid = 1'b1;
          out_clear_lane  = lane_t'(u.lane);
          out_clear_cw    = out_cw_t'(u.cw);
          out_clear_taken = 1'b1;
        end
        default: begin
          // Group port, and the sub-port that already carries the codeword
          // this cycle or else the first free one
          group = (u.kind == UPD_IN_INC) ? u.cw / IN_GROUP_CW : u.cw % UPD_GROUPS;
          sub   = NONE;
          for (int r = 0; r < GROUP_RATE; r++) begin
            if (sub == NONE && port_cw[kind][group][r] == u.cw) sub = r;
          end
          for (int r = 0; r < GROUP_RATE; r++) begin
            if (sub == NONE && port_cw[kind][group][r] == NONE) sub = r;
          end
          if (sub == NONE) begin
            keep.push_back(u);
            continue;
          end
          port_cw[kind][group][sub] = u.cw;
          if (u.kind == UPD_IN_INC) begin
            in_inc_valid[group][sub] = 1'b1;
            in_inc_lane[group][sub]  = lane_t'(u.lane);
            in_inc_index[group][sub] = IN_INDEX_W'(u.cw % IN_GROUP_CW);
            in_inc[group][sub]       = in_inc[group][sub] ^ u.data[39:0];
          end else begin
            out_inc_valid[group][sub] = 1'b1;
            out_inc_lane[group][sub]  = lane_t'(u.lane);
            out_inc_index[group][sub] = OUT_INDEX_W'(u.cw / UPD_GROUPS);
            out_inc[group][sub]       = out_inc[group][sub] ^ u.data;
          end
        end
      endcase
      lane_of[kind] = u.lane;
      apply_update(u);
    end
    updates = keep;
    inner_incs += $countones(in_inc_valid);
    outer_incs += $countones(out_inc_valid);
    busiest_port = ($countones(in_inc_valid) > busiest_port) ? $countones(in_inc_valid) :
      busiest_port;
    busiest_port = ($countones(out_inc_valid) > busiest_port) ? $countones(out_inc_valid) :
      busiest_port;

    // Busy while anything of the lane is left or still in an engine
    xupd_busy = '0;
    foreach (updates[k]) xupd_busy[updates[k].lane] = 1'b1;
    for (int lane = 0; lane < 2; lane++) begin
      if (worst_timing && cycle <= busy_until[lane]) xupd_busy[lane] = 1'b1;
    end

    for (int lane = 0; lane < 2; lane++) begin
      if (outer_wait[lane] && !xupd_busy[lane] && outer_decs.size() == 0) begin
        outer_wait[lane] = 1'b0;
        outer_land[lane] = cycle - due_start[lane];
      end
    end
  endtask

  // ==========================================================================
  // Read checks
  // ==========================================================================

  task automatic check_reads();
    block_c b;
    int     lane;
    int     cw;
    if (in_valid) begin
      lane = int'(in_tag.lane);
      if (lane_blk[lane] == NONE) $fatal(1, "cycle %0d: inner read of empty lane %0d", cycle, lane);
      if (!lane_inner[lane])
        $fatal(1, "cycle %0d: lane %0d inner read in its outer slot", cycle, lane);
      if (int'(in_tag.group) != groups_seen[lane]) begin
        $fatal(1, "cycle %0d: lane %0d group %0d, expected %0d", cycle, lane, in_tag.group,
               groups_seen[lane]);
      end
      if (int'(in_tag.iter) != lane_iter_ref[lane]) begin
        $fatal(1, "cycle %0d: lane %0d iteration %0d, expected %0d", cycle, lane, in_tag.iter,
               lane_iter_ref[lane]);
      end
      if (in_tag.last != (groups_seen[lane] == SCHED_GROUPS - 1))
        $fatal(1, "cycle %0d: last flag", cycle);
      b = blocks[lane_blk[lane]];
      for (int e = 0; e < 4; e++) begin
        cw = 4 * groups_seen[lane] + e;
        if (in_syn[e] !== b.inner[cw] || in_cw_valid[e] !== (b.inner[cw] != '0)) begin
          $fatal(1, "cycle %0d: block %0d inner codeword %0d read %h valid %b, expected %h", cycle,
                 b.id, cw, in_syn[e], in_cw_valid[e], b.inner[cw]);
        end
      end
      groups_seen[lane]++;
      inner_end[lane] = cycle - due_start[lane];
    end
    if (kes_valid) begin
      lane = int'(kes_lane);
      if (lane_blk[lane] == NONE) $fatal(1, "cycle %0d: KES read of empty lane %0d", cycle, lane);
      if (!lane_inner[lane])
        $fatal(1, "cycle %0d: lane %0d KES read in its outer slot", cycle, lane);
      if (groups_seen[lane] != SCHED_GROUPS)
        $fatal(1, "cycle %0d: KES before the inner half", cycle);
      if (reads_seen[lane] == 0 && (pend[lane] ? pend_cut[lane] : slot_cut))
        $fatal(1, "cycle %0d: KES read after a relock", cycle);
      if (int'(kes_index) != reads_seen[lane]) $fatal(1, "cycle %0d: KES read %0d", cycle, kes_index);
      if (kes_first != (reads_seen[lane] == 0) || kes_last != (reads_seen[lane] == SCHED_KES_READS - 1)) begin
        $fatal(1, "cycle %0d: KES first or last flag", cycle);
      end
      b = blocks[lane_blk[lane]];
      for (int e = 0; e < KES_RATE; e++) begin
        cw = KES_RATE * reads_seen[lane] + e;
        if (kes_syn[e] !== b.outer[cw] || kes_cw_valid[e] !== (b.outer[cw] != '0)) begin
          $fatal(1, "cycle %0d: block %0d outer codeword %0d read %h valid %b, expected %h", cycle,
                 b.id, cw, kes_syn[e], kes_cw_valid[e], b.outer[cw]);
        end
      end
      reads_seen[lane]++;
      last_kes_read      = cycle;
      last_read_at[lane] = cycle;
      kes_seen[lane]  = 1'b1;
      inner_end[lane] = cycle - due_start[lane];
    end
  endtask

  // Step pulses and counters. A lane takes the step of a slot end in the
  // boundary cycle or, with its half still open, in a later cycle of the
  // slot. The testbench takes the step's timing from the lane and checks that
  // the half was complete then.
  task automatic check_pulses();
    bit step_now[2];
    for (int lane = 0; lane < 2; lane++) begin
      expect_half_start[lane] = 1'b0;
      expect_commit[lane]     = 1'b0;
      expect_discard[lane]    = 1'b0;
    end
    step_now[0] = u_dut.g_lane[0].u_lane.step;
    step_now[1] = u_dut.g_lane[1].u_lane.step;
    for (int lane = 0; lane < 2; lane++) begin
      if (step_now[lane]) begin
        if (!pend[lane]) $fatal(1, "cycle %0d: lane %0d steps with no step owed", cycle, lane);
        lane_step(lane);
      end
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (half_start[lane] !== expect_half_start[lane]) begin
        $fatal(1, "cycle %0d: lane %0d half start %b", cycle, lane, half_start[lane]);
      end
      if (half_start[lane] && half_inner[lane] !== lane_inner[lane]) begin
        $fatal(1, "cycle %0d: lane %0d half kind", cycle, lane);
      end
    end
    if (commit_start !== (expect_commit[0] || expect_commit[1]) ||
        (commit_start && !expect_commit[commit_lane])) begin
      $fatal(1, "cycle %0d: commit %b lane %0d", cycle, commit_start, commit_lane);
    end
    if (discard_valid !== (expect_discard[0] || expect_discard[1]) ||
        (discard_valid && !expect_discard[discard_lane])) begin
      $fatal(1, "cycle %0d: discard %b lane %0d", cycle, discard_valid, discard_lane);
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (stepped[lane] && lane_blk[lane] != NONE &&
          (int'(lane_iter[lane]) != lane_iter_ref[lane] ||
           int'(lane_base[lane]) != blocks[lane_blk[lane]].base)) begin
        $fatal(1, "cycle %0d: lane %0d iteration or base", cycle, lane);
      end
      stepped[lane] = step_now[lane];
    end
    seen_decoded += longint'(blk_decoded);
    seen_undecoded += longint'(blk_undecoded);
    seen_cut += longint'(blk_cut);
    seen_clean += longint'(blk_clean);
    seen_uncorr_inner += longint'(uncorr_inner);
    seen_uncorr_outer += longint'(uncorr_outer);
  endtask

  // The step that a lane owes: evaluate its half, retire or go on, enter
  task automatic lane_step(int lane);
    block_c b;
    bit     stop;
    if (lane_blk[lane] != NONE) begin
      b = blocks[lane_blk[lane]];
      if (lane_inner[lane]) begin
        if (groups_seen[lane] != SCHED_GROUPS)
          $fatal(1, "cycle %0d: lane %0d inner half short", cycle, lane);
        if (reads_seen[lane] != SCHED_KES_READS && !(reads_seen[lane] == 0 && pend_cut[lane])) begin
          $fatal(1, "cycle %0d: lane %0d KES read short", cycle, lane);
        end
        max_inner_half = (inner_end[lane] > max_inner_half) ? inner_end[lane] : max_inner_half;
        if (report_halves) begin
          $display("  lane %0d inner half: last read at slot cycle %0d", lane, inner_end[lane]);
        end
        halves_inner++;
        b.inner_left = dirty_inner(b);
      end else begin
        if (outer_wait[lane] || outer_land[lane] == NONE)
          $fatal(1, "cycle %0d: lane %0d outer half open", cycle, lane);
        max_outer_half = (outer_land[lane] > max_outer_half) ? outer_land[lane] : max_outer_half;
        halves_outer++;
      end
      stop = pend_cut[lane] || block_clean(b) ||
        (!lane_inner[lane] && lane_iter_ref[lane] == b.iterations);
      if (stop && !pend_cut[lane] && !lane_inner[lane] && block_clean(b) && b.id == watch_blk) begin
        if (outer_land[lane] < pend_slot[lane] - 1 - due_start[lane]) admit_stops_before++;
        else admit_stops_after++;
      end
      if (stop) begin
        if (pend_cut[lane]) expect_cut++;
        else expect_decoded++;
        expect_uncorr_inner += block_clean(b) ? 0 : longint'(b.inner_left);
        expect_uncorr_outer += longint'(dirty_outer(b));
        expect_discard[lane] = lane_inner[lane] && kes_seen[lane];
        lane_blk[lane]       = NONE;
      end else if (lane_inner[lane]) begin
        expect_commit[lane] = 1'b1;
        if (cycle != pend_slot[lane]) commits_late++;
        if (cycle - last_kes_read < OUTER_COMMIT_GAP)
          $fatal(
            1,
            "cycle %0d: lane %0d commit %0d cycles after its last solver read",
            cycle,
            lane,
            cycle - last_kes_read
          );
      end else begin
        lane_iter_ref[lane]++;
      end
    end
    if (pend_enter[lane] != NONE) begin
      if (lane_blk[lane] != NONE) $fatal(1, "cycle %0d: lane %0d busy for its entry", cycle, lane);
      lane_blk[lane]      = pend_enter[lane];
      lane_iter_ref[lane] = 1;
    end
    lane_inner[lane] = (int'(slot_odd) == lane);
    expect_half_start[lane] = lane_blk[lane] != NONE;
    groups_seen[lane] = 0;
    reads_seen[lane] = 0;
    kes_seen[lane] = 1'b0;
    inner_end[lane] = 0;
    outer_land[lane] = NONE;
    due_start[lane] = pend_slot[lane];
    max_late = (cycle - pend_slot[lane] > max_late) ? cycle - pend_slot[lane] : max_late;
    pend[lane] = 1'b0;
    last_step = cycle;
  endtask

  task automatic check_counters(string where);
    if (seen_decoded != expect_decoded || seen_undecoded != expect_undecoded ||
        seen_cut != expect_cut || seen_clean != expect_clean ||
        seen_uncorr_inner != expect_uncorr_inner || seen_uncorr_outer != expect_uncorr_outer) begin
      $fatal(1, {"%s cycle %0d: counters decoded %0d/%0d undecoded %0d/%0d cut %0d/%0d ",
                 "clean %0d/%0d inner %0d/%0d outer %0d/%0d (seen/expected)"}, where, cycle,
             seen_decoded, expect_decoded, seen_undecoded, expect_undecoded, seen_cut, expect_cut,
             seen_clean, expect_clean, seen_uncorr_inner, expect_uncorr_inner, seen_uncorr_outer,
             expect_uncorr_outer);
    end
  endtask

  // ==========================================================================
  // Slot end
  // ==========================================================================

  task automatic slot_end(bit restart, bit admit_now, int new_id);
    bit     free       [2];
    bit     new_parity;
    int     due;
    int     other;
    bit     other_ok;
    block_c b;
    int     enter_lane;

    // Reports of a step come up to three cycles after it
    if (cycle - last_step > 4) check_counters("slot end");

    for (int lane = 0; lane < 2; lane++) begin
      if (pend[lane]) $fatal(1, "cycle %0d: lane %0d still owes the last step", cycle, lane);
    end

    // Admission by slots: a lane is free if it is empty, or if the half of
    // this slot (due lane) or of the next slot (other lane) is its block's
    // last. An early stop in this slot counts from the next admission on.
    for (int lane = 0; lane < 2; lane++) begin
      free[lane] = 1'b1;
      if (lane_blk[lane] == NONE) continue;
      b = blocks[lane_blk[lane]];
      free[lane] = slot_cut || (lane_iter_ref[lane] == b.iterations);
    end

    new_parity = restart ? 1'b0 : !slot_odd;
    for (int lane = 0; lane < 2; lane++) pend_enter[lane] = NONE;

    // Admission
    enter_lane = NONE;
    if (admit_now) begin
      b = blocks[new_id];
      if (block_clean(b)) begin
        expect_clean++;
      end else begin
        due   = restart ? 0 : int'(new_parity);
        other = 1 - due;
        if (lane_blk[due] != NONE && lane_inner[due]) $fatal(1, "cycle %0d: due lane inner", cycle);
        if (free[due]) begin
          enter_lane = due;
        end else begin
          watch_blk = lane_blk[due];
          other_ok = free[other];
          if (!other_ok) $fatal(1, "cycle %0d: scenario leaves block %0d no lane", cycle, new_id);

          // The other lane's solver read is over before its banks take the
          // waiting block.
          if (lane_blk[other] != NONE && !slot_cut) begin
            if (reads_seen[other] != SCHED_KES_READS)
              $fatal(1, "cycle %0d: lane %0d solver read open at admission", cycle, other);
            min_read_margin = (cycle - last_read_at[other] < min_read_margin) ?
              cycle - last_read_at[other] : min_read_margin;
          end
        end
      end
    end

    // Holding bank
    if (hold_blk != NONE) begin
      if (slot_cut) begin
        expect_cut++;
      end else begin
        pend_enter[hold_lane] = hold_blk;
      end
      hold_blk = NONE;
    end
    if (enter_lane != NONE) begin
      pend_enter[enter_lane] = new_id;
    end else if (admit_now && !block_clean(blocks[new_id])) begin
      hold_blk  = new_id;
      hold_lane = 1 - (restart ? 0 : int'(new_parity));
    end

    // Every lane owes the step of this slot end
    for (int lane = 0; lane < 2; lane++) begin
      pend[lane]      = 1'b1;
      pend_cut[lane]  = slot_cut;
      pend_slot[lane] = cycle + 1;
    end
    slot_odd   = new_parity;
    slot_cut   = 1'b0;
    slot_start = cycle + 1;
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // Block stream: each entry ends at a word index; the aligned stream runs on
  // with a share of idle cycles.
  int plan_end   [$];
  int plan_id    [$];
  int relock_at  [$];
  int words_sent;
  int gap_pct;
  bit stepping;

  task automatic reset_model();
    updates.delete();
    inner_jobs.delete();
    outer_decs.delete();
    plan_end.delete();
    plan_id.delete();
    relock_at.delete();
    outer_done_at = NONE;
    outer_done_to = 0;
    word_count    = 0;
    slot_odd      = 1'b0;
    slot_cut      = 1'b0;
    slot_start    = 0;
    hold_blk      = NONE;
    hold_lane     = 0;
    words_sent    = 0;
    last_step     = 0;
    for (int lane = 0; lane < 2; lane++) begin
      lane_blk[lane]          = NONE;
      lane_inner[lane]        = 1'b0;
      lane_iter_ref[lane]     = 1;
      groups_seen[lane]       = 0;
      reads_seen[lane]        = 0;
      kes_seen[lane]          = 1'b0;
      outer_wait[lane]        = 1'b0;
      outer_land[lane]        = NONE;
      expect_half_start[lane] = 1'b0;
      expect_commit[lane]     = 1'b0;
      expect_discard[lane]    = 1'b0;
      pend[lane]              = 1'b0;
      stepped[lane]           = 1'b0;
      pend_cut[lane]          = 1'b0;
      pend_enter[lane]        = NONE;
      pend_slot[lane]         = 0;
      due_start[lane]         = 0;
      busy_until[lane]        = NONE;
      for (int cw = 0; cw < OUT_CW; cw++) kes_have[lane][cw] = 1'b0;
    end
    expect_decoded      = seen_decoded;
    expect_undecoded    = seen_undecoded;
    expect_cut          = seen_cut;
    expect_clean        = seen_clean;
    expect_uncorr_inner = seen_uncorr_inner;
    expect_uncorr_outer = seen_uncorr_outer;
  endtask

  task automatic drive_idle_inputs();
    word_valid  = 1'b0;
    word_relock = 1'b0;
    blk_valid   = 1'b0;
    blk_admit   = 1'b0;
    blk_cfg     = '0;
    blk_base    = '0;
    for (int c = 0; c < IN_CW; c++) syn_in[c] = in_syn_t'({$urandom(), $urandom()});
    for (int c = 0; c < OUT_CW; c++) syn_out[c] = out_syn_t'({$urandom(), $urandom(), $urandom()});
  endtask

  // One cycle, at the falling edge: sample, answer, drive
  task automatic step();
    bit     admit_now;
    bit     restart;
    bit     end_now;
    int     id;
    bit     undecoded_now;
    block_c b;

    check_pulses();
    check_reads();
    outer_standin();
    inner_standin();
    xupd_standin();

    drive_idle_inputs();
    id            = NONE;
    admit_now     = 1'b0;
    undecoded_now = 1'b0;
    if ($urandom_range(99) >= gap_pct) begin
      word_valid = 1'b1;
      if (relock_at.size() != 0 && relock_at[0] == words_sent) begin
        word_relock = 1'b1;
        void'(relock_at.pop_front());
        if (running()) slot_cut = 1'b1;
      end
      if (plan_end.size() != 0 && plan_end[0] == words_sent) begin
        void'(plan_end.pop_front());
        id                 = plan_id.pop_front();
        b                  = blocks[id];
        blk_valid          = 1'b1;
        blk_admit          = b.admit;
        blk_cfg.decode_en  = b.admit;
        blk_cfg.iterations = iter_t'(b.iterations);
        blk_base           = rx_addr_t'(b.base);
        for (int c = 0; c < IN_CW; c++) syn_in[c] = b.inner[c];
        for (int c = 0; c < OUT_CW; c++) syn_out[c] = b.outer[c];
        admit_now     = b.admit;
        undecoded_now = !b.admit;
      end
      words_sent++;
    end

    restart = admit_now && !running();
    end_now = restart || (word_valid && word_count == SLOT_WORDS - 1);
    if (admit_now && running() && !end_now) $fatal(1, "scenario: block off the slot grid");
    if (restart) word_count = 0;
    else if (word_valid) word_count = (word_count == SLOT_WORDS - 1) ? 0 : word_count + 1;
    if (end_now) slot_end(restart, admit_now, id);
    if (undecoded_now) expect_undecoded++;
    cycle++;
    if (cycle > MAX_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
  endtask

  task automatic run_until_idle(int extra_slots);
    int limit;
    limit = cycle + 40 * BLOCK_WORDS;
    while (plan_end.size() != 0 || running()) begin
      @(negedge clk);
      if (cycle > limit) $fatal(1, "scenario did not finish");
    end
    repeat (extra_slots * SLOT_WORDS * 2) @(negedge clk);
    check_counters("idle");
  endtask

  task automatic apply_reset();
    @(negedge clk);
    stepping = 1'b0;
    rst_n    = 1'b0;
    drive_idle_inputs();
    in_clear_valid  = '0;
    out_clear_valid = 1'b0;
    in_inc_valid    = '0;
    out_inc_valid   = '0;
    xupd_busy       = '0;
    outer_done      = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    reset_model();
    stepping = 1'b1;
  endtask

  // The only caller of step, so that the simulators build it once
  always @(negedge clk) begin
    if (stepping) step();
  end

  // Blocks every 816 words from the first end word
  task automatic plan_blocks(int first_end, block_c list[$]);
    foreach (list[k]) begin
      plan_end.push_back(first_end + k * BLOCK_WORDS);
      plan_id.push_back(list[k].id);
    end
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  // Mixed traffic: correctable blocks, a clean one, an undecoded one and a
  // short iteration setting, with the grid restarting between groups
  task automatic scenario_mixed(int gaps);
    block_c list[$];
    block_c b;
    gap_pct = gaps;
    for (int k = 0; k < 12; k++) begin
      b = new_block((k == 4) ? 2 : MAX_ITER, k != 6);
      if (k != 3 && k != 9) add_random_errors(b, 20 + 10 * (k % 4));
      if (k % 3 == 1) add_outer_cluster(b, 8 * (k % 4), 6, 16 * k, 6);
      if (k % 3 == 2) begin
        for (int c = 0; c < 6; c++) begin
          for (int e = 0; e < 5; e++) add_inner_payload_error(b, 40 * c + k, 900 - 150 * e - c);
        end
      end
      if (k == 5 || k == 8) add_stuck_core(b, 8 * k % OUT_CW, 37 * k % IN_CW);
      if (k == 9 || k == 10) begin
        // Outer parity only: the inner half finds nothing, the outer half all
        for (int j = 0; j < OUT_CW; j += 5) add_outer_parity_error(b, j, j + k);
      end
      list.push_back(b);
    end
    plan_blocks(100, list);
    run_until_idle(2);
    $display("mixed traffic, %0d%% idle: done at cycle %0d", gaps, cycle);
  endtask

  // Reset while both lanes and the holding bank are busy, then new traffic
  task automatic scenario_reset();
    block_c list[$];
    block_c b;
    gap_pct = 0;
    for (int k = 0; k < 4; k++) begin
      b = new_block(MAX_ITER, 1'b1);
      add_stuck_core(b, 3 * k + 2, 19 * k + 4);
      add_random_errors(b, 30);
      list.push_back(b);
    end
    plan_blocks(60, list);
    repeat (60 + BLOCK_WORDS + 3 * SLOT_WORDS + 70) @(negedge clk);
    if (lane_blk[0] == NONE || lane_blk[1] == NONE) $fatal(1, "reset case: lanes not busy");
    apply_reset();
    list.delete();
    for (int k = 0; k < 3; k++) begin
      b = new_block(MAX_ITER, 1'b1);
      add_random_errors(b, 40);
      add_outer_cluster(b, 8, 6, 32 * k, 6);
      list.push_back(b);
    end
    plan_blocks(25, list);
    run_until_idle(1);
    $display("reset under traffic: done at cycle %0d", cycle);
  endtask

  // Blocks that never converge: every other block waits in the holding bank,
  // and outer decodes land only in a block's last outer half, while the next
  // block's outer syndromes already sit in that bank.
  task automatic scenario_holding();
    block_c list[$];
    block_c b;
    gap_pct = 0;
    for (int k = 0; k < 8; k++) begin
      b = new_block(MAX_ITER, 1'b1);
      add_stuck_core(b, (5 * k + 3) % OUT_CW, (11 * k + 7) % IN_CW);
      for (int j = 0; j < 6; j++) begin
        for (int e = 0; e < 3; e++)
        add_outer_parity_error(b, (7 * j + k) % OUT_CW, 10 + 20 * e + j);
      end
      add_random_errors(b, 20);
      b.late_outer = 1'b1;
      list.push_back(b);
    end
    late_clears = 0;
    plan_blocks(50, list);
    run_until_idle(2);
    if (late_clears == 0) $fatal(1, "holding: no outer clear met a waiting block");
    $display("holding: %0d outer clears met a waiting block, done at cycle %0d", late_clears,
             cycle);
  endtask

  // Design review R11: back-to-back blocks at full rate, heavy ones that run
  // all iterations between clean and light ones, so blocks load into lanes
  // that end their last half and into lanes that still run it
  task automatic scenario_handoff();
    block_c list[$];
    block_c b;
    gap_pct = 0;
    for (int k = 0; k < 10; k++) begin
      b = new_block(MAX_ITER, 1'b1);
      if (k % 3 == 0 || k == 7) begin
        add_stuck_core(b, (7 * k + 5) % OUT_CW, (13 * k + 3) % IN_CW);
        add_random_errors(b, 30);
        add_outer_cluster(b, 8 * (k % 6), 5, 16 * k + 3, 5);
      end else if (k % 3 == 1) begin
        add_random_errors(b, 4);
      end
      list.push_back(b);
    end
    plan_blocks(40, list);
    run_until_idle(2);
    $display("handoff: done at cycle %0d", cycle);
  endtask

  // Relock cuts in an inner half, in a KES read, in an outer half and while
  // a block waits
  task automatic scenario_cut();
    block_c list  [$];
    block_c b;
    int     first;
    gap_pct = 0;
    first   = 200;
    for (int k = 0; k < 4; k++) begin
      b = new_block(MAX_ITER, 1'b1);
      add_stuck_core(b, 9 * k + 1, 13 * k + 2);
      add_random_errors(b, 40);
      list.push_back(b);
    end
    plan_blocks(first, list);

    // Slot s of the grid started after block 0 ends at first + 1 + 136 s.
    relock_at.push_back(first + 1 + 6 * SLOT_WORDS + 20);  // block 1 waits, lanes busy
    run_until_idle(1);
    for (int k = 0; k < 3; k++) begin
      b = new_block(MAX_ITER, 1'b1);
      add_stuck_core(b, 9 * k + 4, 13 * k + 5);
      add_random_errors(b, 40);
      list.delete();
      list.push_back(b);
      first = words_sent + 300 + 17 * k;
      plan_blocks(first, list);
      relock_at.push_back(first + 1 + (2 * k) * SLOT_WORDS + 60 + 40 * k);
      run_until_idle(1);
    end
    $display("relock cuts: done at cycle %0d", cycle);
  endtask

  // Design review R8: all 256 inner codewords dirty and Chien decodes for
  // outer codewords 48 to 63, whose corrections feed the next inner half, in
  // both lanes at full rate
  task automatic scenario_r8(int gaps);
    block_c list[$];
    block_c b;
    gap_pct        = gaps;
    max_inner_half = 0;
    max_outer_half = 0;
    max_late       = 0;
    report_halves  = 1'b1;
    min_commit_gap = MAX_CYCLES;
    for (int k = 0; k < 4; k++) begin
      b = new_block(MAX_ITER, 1'b1);
      for (int c = 0; c < IN_CW; c++) begin
        add_inner_payload_error(b, c, $urandom_range(IN_N - 1, IN_PAR));
      end
      add_outer_cluster(b, 48, 16, 64 * k, 5);
      list.push_back(b);
    end
    $display("R8 worst case, %0d%% idle (slot of %0d words):", gaps, SLOT_WORDS);
    plan_blocks(30, list);
    run_until_idle(1);
    report_halves = 1'b0;
    $display(
      "R8 worst case, %0d%% idle: inner half ends by slot cycle %0d, outer half lands by %0d",
      gaps, max_inner_half, max_outer_half);
    $display(
      "R8 worst case, %0d%% idle: smallest gap from the last KES read to its commit %0d cycles",
      gaps, min_commit_gap);
    $display("R8 worst case, %0d%% idle: latest lane step %0d cycles after its boundary", gaps,
             max_late);
  endtask

  // A relock a few words into the slot after a late R8 outer half, while the
  // lane still owes the step of that boundary, so the relock belongs to the
  // lane's next half. The count reads the lane's owed state only to show
  // that the case was reached.
  int owed_relocks;

  always @(posedge clk) begin
    if (rst_n && word_valid && word_relock) begin
      if (u_dut.g_lane[0].u_lane.owed_r || u_dut.g_lane[1].u_lane.owed_r) owed_relocks++;
    end
  end

  task automatic scenario_owed_cut();
    block_c list[$];
    block_c b;
    gap_pct      = 0;
    owed_relocks = 0;
    for (int k = 0; k < 2; k++) begin
      b = new_block(MAX_ITER, 1'b1);
      for (int c = 0; c < IN_CW; c++) begin
        add_inner_payload_error(b, c, $urandom_range(IN_N - 1, IN_PAR));
      end
      add_outer_cluster(b, 48, 16, 64 * k + 32, 5);
      list.push_back(b);
    end
    plan_blocks(30, list);
    relock_at.push_back(30 + 1 + 2 * SLOT_WORDS + 2);
    run_until_idle(1);
    if (owed_relocks == 0) $fatal(1, "owed cut: the relock met no owed step");
    $display("owed cut: %0d relock words while a lane owed its step, done at cycle %0d",
             owed_relocks, cycle);
  endtask

  // A block that ends on an odd slot end while the grid runs, three slots off
  // the cadence of the block before it. It is due in lane 1 and must not
  // restart the grid. The third block then waits for lane 0.
  int odd_entries;

  // The model's grid has taken the new parity by the rising edge
  always @(posedge clk) begin
    if (rst_n && stepping && blk_valid && blk_admit && slot_odd) odd_entries++;
  end

  task automatic scenario_odd_slot();
    block_c list[$];
    block_c b;
    gap_pct     = 0;
    odd_entries = 0;
    for (int k = 0; k < 3; k++) begin
      b = new_block(MAX_ITER, 1'b1);
      add_stuck_core(b, (9 * k + 4) % OUT_CW, (17 * k + 6) % IN_CW);
      add_random_errors(b, 12);
      list.push_back(b);
    end
    plan_end.push_back(60);
    plan_id.push_back(list[0].id);
    plan_end.push_back(60 + BLOCK_WORDS + 3 * SLOT_WORDS);
    plan_id.push_back(list[1].id);
    plan_end.push_back(60 + 2 * BLOCK_WORDS + 3 * SLOT_WORDS);
    plan_id.push_back(list[2].id);
    run_until_idle(2);
    if (odd_entries != 2)
      $fatal(1, "odd slot: %0d blocks entered an odd slot, expected 2", odd_entries);
    $display("odd slot: done at cycle %0d", cycle);
  endtask


  // Admission by slots (design review R25, T5): block A converges in the
  // outer half of its third iteration with nine Chien decodes, and block B
  // ends in that slot. Lane 0 is due for B and is not free, whatever the
  // half's outcome, so B waits for lane 1, and a relock in the next slot
  // drops it. With worst timing the half is evaluated after the admission
  // cycle, otherwise before it.
  task automatic scenario_admit_slots(bit worst);
    block_c list    [$];
    block_c b;
    int     degrees [$];
    int     outer_cw;
    int     first;
    int     chien_before;
    gap_pct            = 0;
    chien_before       = outer_chien;
    worst_timing       = worst;
    admit_stops_before = 0;
    admit_stops_after  = 0;
    watch_blk          = NONE;

    // Outer codeword 7a + 3 has four errors shared with inner codewords that
    // carry four errors each, refused in iterations 1 and 2, and five on
    // its own parity, so it decodes only after the third inner half.
    b = new_block(MAX_ITER, 1'b1);
    for (int a = 0; a < 9; a++) begin
      outer_cw = (7 * a + 3) % OUT_CW;
      for (int k = 0; k < 4; k++) begin
        shared_bits(outer_cw, 20 * ((a + k) % 9) + 5, 1, degrees);
        add_payload_error(b, outer_cw, degrees[0]);
      end
      for (int k = 0; k < 5; k++) add_outer_parity_error(b, outer_cw, 11 * k + a);
    end
    list.push_back(b);
    b = new_block(MAX_ITER, 1'b1);
    add_stuck_core(b, 17, 41);
    list.push_back(b);
    first = 70;
    plan_blocks(first, list);
    relock_at.push_back(first + 1 + SLOTS_PER_BLOCK * SLOT_WORDS + 10);
    run_until_idle(1);
    worst_timing = 1'b0;
    if (admit_stops_before + admit_stops_after != 1) begin
      $fatal(1, "admission by slots: %0d early stops met an admission, expected 1",
             admit_stops_before + admit_stops_after);
    end
    if (worst ? admit_stops_after != 1 : admit_stops_before != 1) begin
      $fatal(1, "admission by slots: the stop was evaluated on the wrong side of the admission");
    end
    if (outer_chien - chien_before != 9) begin
      $fatal(1, "admission by slots: %0d Chien decodes, expected 9", outer_chien - chien_before);
    end
    $display("admission by slots, %s timing: early stop %s the admission cycle, done at cycle %0d",
             worst ? "worst" : "stand-in", worst ? "after" : "before", cycle);
  endtask

  // Both worst-case halves back to back in every iteration: blocks that
  // never converge, at full rate, with the stand-ins at their worst
  // latencies. Every commit must come in its boundary cycle, and every
  // inner step at most SCHED_OUTER_BOUND + 1 cycles after its outer half's
  // commit.
  task automatic scenario_bound();
    block_c list[$];
    block_c b;
    int     late_limit;
    gap_pct         = 0;
    worst_timing    = 1'b1;
    max_late        = 0;
    commits_late    = 0;
    min_read_margin = MAX_CYCLES;
    min_commit_gap  = MAX_CYCLES;
    for (int k = 0; k < 6; k++) begin
      b = new_block(MAX_ITER, 1'b1);
      add_stuck_core(b, (5 * k + 3) % OUT_CW, (11 * k + 7) % IN_CW);
      add_random_errors(b, 30);
      list.push_back(b);
    end
    plan_blocks(40, list);
    run_until_idle(1);
    worst_timing = 1'b0;
    late_limit   = SCHED_OUTER_BOUND + 1 - SLOT_WORDS;
    $display("worst halves back to back: latest lane step %0d cycles after its boundary (bound %0d)",
             max_late, late_limit);
    $display("worst halves back to back: %0d commits after their boundary cycle", commits_late);
    $display("worst halves back to back: smallest gap from the last KES read to its commit %0d cycles",
             min_commit_gap);
    $display("worst halves back to back: admission %0d cycles after the other lane's last KES read",
             min_read_margin);
    if (commits_late != 0 || max_late > late_limit || min_read_margin == MAX_CYCLES) begin
      $fatal(1, "worst halves back to back do not keep the lane bound");
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    cycle             = 0;
    stepping          = 1'b0;
    next_id           = 0;
    seen_decoded      = 0;
    seen_undecoded    = 0;
    seen_cut          = 0;
    seen_clean        = 0;
    seen_uncorr_inner = 0;
    seen_uncorr_outer = 0;
    max_inner_half    = 0;
    max_outer_half    = 0;
    halves_inner      = 0;
    halves_outer      = 0;
    late_clears       = 0;
    outer_decodes     = 0;
    outer_chien       = 0;
    inner_incs        = 0;
    outer_incs        = 0;
    busiest_port      = 0;
    report_halves     = 1'b0;
    last_kes_read     = 0;
    max_late          = 0;
    min_commit_gap    = MAX_CYCLES;
    worst_timing      = 1'b0;
    busy_until        = '{NONE, NONE};
    last_read_at      = '{0, 0};
    watch_blk         = NONE;
    min_read_margin   = MAX_CYCLES;
    commits_late      = 0;
    rst_n             = 1'b0;
    apply_reset();

    if (BOUND_ONLY) begin
      scenario_bound();
      $display("PASS tb_zf_sched_bound");
      $finish;
    end

    scenario_mixed(0);
    apply_reset();
    scenario_mixed(18);
    apply_reset();
    scenario_holding();
    apply_reset();
    scenario_cut();
    apply_reset();
    scenario_reset();
    apply_reset();
    scenario_handoff();
    $display(
      "halves checked: %0d inner, %0d outer; blocks decoded %0d, cut %0d, clean %0d, undecoded %0d",
      halves_inner, halves_outer, seen_decoded, seen_cut, seen_clean, seen_undecoded);
    $display("latest inner half end at slot cycle %0d, latest outer half landing at slot cycle %0d",
             max_inner_half, max_outer_half);
    $display(
      "outer decodes %0d (Chien %0d), increments %0d inner and %0d outer, up to %0d in one cycle",
      outer_decodes, outer_chien, inner_incs, outer_incs, busiest_port);
    $display("smallest gap from the last KES read to its commit: %0d cycles (zf_outer needs %0d)",
             min_commit_gap, OUTER_COMMIT_GAP);
    $display("latest lane step: %0d cycles after its boundary", max_late);
    apply_reset();
    scenario_owed_cut();
    apply_reset();
    scenario_r8(18);
    apply_reset();
    scenario_r8(0);
    apply_reset();
    scenario_odd_slot();
    apply_reset();
    scenario_admit_slots(1'b0);
    apply_reset();
    scenario_admit_slots(1'b1);
    $display("PASS tb_zf_sched");
    $finish;
  end

endmodule
