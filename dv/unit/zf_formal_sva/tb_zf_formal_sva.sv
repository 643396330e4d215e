// ============================================================================
// tb_zf_formal_sva.sv
// Proof properties of zf_sched and zf_xupd in simulation
// ============================================================================

module tb_zf_formal_sva;
  import zf_pkg::*;
  import zf_xupd_pkg::*;

  localparam int SCHED_CYCLES = 24000;
  localparam int XUPD_CYCLES = 12000;
  localparam int MAX_CYCLES = 60000;
  localparam int OUTER_SPAN = OUTER_DONE_LATENCY;
  localparam int XUPD_TAIL = XUPD_INC_LATENCY + SCHED_OUT_DRAIN;
  localparam int XUPD_IN_TAIL = 1 + XUPD_INC_LATENCY + SCHED_IN_DRAIN;

  logic clk;
  logic rst_n;
  int   cycle;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Scheduler with the proof environment
  // ==========================================================================

  logic                         pick_word;
  logic                         pick_relock;
  logic     [              9:0] pick_index;
  logic                         pick_admit;
  iter_t                        pick_iterations;
  logic                         pick_dirty;
  logic                         pick_done;
  logic     [              1:0] pick_busy;
  rx_addr_t                     pick_base;

  logic                         word_valid;
  logic                         word_relock;
  logic                         blk_valid;
  logic                         blk_admit;
  dec_cfg_t                     blk_cfg;
  logic                         blk_dirty;
  in_syn_t  [        IN_CW-1:0] syn_in;
  out_syn_t [       OUT_CW-1:0] syn_out;
  logic                         outer_done;
  lane_t                        outer_done_lane;
  logic     [              1:0] xupd_busy;
  logic                         in_valid;
  logic     [INNER_ENGINES-1:0] in_cw_valid;
  in_tag_t                      in_tag;
  in_syn_t  [INNER_ENGINES-1:0] in_syn;
  logic                         kes_valid;
  logic     [     KES_RATE-1:0] kes_cw_valid;
  lane_t                        kes_lane;
  logic     [  SCHED_KES_W-1:0] kes_index;
  out_syn_t [     KES_RATE-1:0] kes_syn;
  logic                         kes_first;
  logic                         kes_last;
  logic                         commit_start;
  lane_t                        commit_lane;
  logic                         discard_valid;
  lane_t                        discard_lane;
  rx_addr_t [              1:0] sched_lane_base;
  iter_t    [              1:0] sched_lane_iter;
  logic     [              1:0] sched_half_start;
  logic     [              1:0] sched_half_inner;
  logic                         blk_decoded;
  logic                         blk_undecoded;
  logic                         blk_cut;
  logic                         blk_clean;
  logic     [              8:0] uncorr_inner;
  logic     [              6:0] uncorr_outer;

  zf_sched_fv_env #(
    .OUTER_SPAN  (OUTER_SPAN),
    .XUPD_TAIL   (XUPD_TAIL),
    .XUPD_IN_TAIL(XUPD_IN_TAIL)
  ) u_env (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_pick_word      (pick_word),
    .i_pick_relock    (pick_relock),
    .i_pick_index     (pick_index),
    .i_pick_admit     (pick_admit),
    .i_pick_iterations(pick_iterations),
    .i_pick_dirty     (pick_dirty),
    .i_pick_done      (pick_done),
    .i_pick_busy      (pick_busy),
    .i_in_valid       (in_valid),
    .i_in_lane        (in_tag.lane),
    .i_kes_last       (kes_last),
    .i_kes_lane       (kes_lane),
    .i_commit_start   (commit_start),
    .i_commit_lane    (commit_lane),
    .o_word_valid     (word_valid),
    .o_word_relock    (word_relock),
    .o_blk_valid      (blk_valid),
    .o_blk_admit      (blk_admit),
    .o_blk_cfg        (blk_cfg),
    .o_blk_dirty      (blk_dirty),
    .o_outer_done     (outer_done),
    .o_outer_done_lane(outer_done_lane),
    .o_xupd_busy      (xupd_busy)
  );

  always_comb begin
    for (int c = 0; c < IN_CW; c++) syn_in[c] = '0;
    for (int c = 0; c < OUT_CW; c++) syn_out[c] = '0;
    syn_in[0][0] = gf10_t'(blk_dirty);
  end

  zf_sched u_sched (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_word_valid     (word_valid),
    .i_word_relock    (word_relock),
    .i_blk_valid      (blk_valid),
    .i_blk_admit      (blk_admit),
    .i_blk_cfg        (blk_cfg),
    .i_blk_base       (pick_base),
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
    .i_in_clear_valid ('0),
    .i_in_clear_lane  (1'b0),
    .i_in_clear_cw    ('0),
    .i_out_clear_valid(1'b0),
    .i_out_clear_lane (1'b0),
    .i_out_clear_cw   ('0),
    .i_out_inc_valid  ('0),
    .i_out_inc_lane   ('0),
    .i_out_inc_index  ('0),
    .i_out_inc        ('0),
    .i_in_inc_valid   ('0),
    .i_in_inc_lane    ('0),
    .i_in_inc_index   ('0),
    .i_in_inc         ('0),
    .i_xupd_busy      (xupd_busy),
    .o_lane_base      (sched_lane_base),
    .o_lane_iter      (sched_lane_iter),
    .o_half_start     (sched_half_start),
    .o_half_inner     (sched_half_inner),
    .o_blk_decoded    (blk_decoded),
    .o_blk_undecoded  (blk_undecoded),
    .o_blk_cut        (blk_cut),
    .o_blk_clean      (blk_clean),
    .o_uncorr_inner   (uncorr_inner),
    .o_uncorr_outer   (uncorr_outer)
  );

  // Mostly full rate, few relocks and some clean blocks
  always_ff @(negedge clk) begin
    pick_word       <= ($urandom_range(0, 99) < 90);
    pick_relock     <= ($urandom_range(0, 9999) == 0);
    pick_index      <= 10'($urandom_range(0, BLOCK_WORDS - 1));
    pick_admit      <= ($urandom_range(0, 9) != 0);
    pick_iterations <= iter_t'($urandom_range(1, MAX_ITER));
    pick_dirty      <= ($urandom_range(0, 7) != 0);
    pick_done       <= ($urandom_range(0, 99) == 0);
    pick_busy       <= 2'($urandom());
    pick_base       <= rx_addr_t'($urandom_range(0, RX_DELAY - 1));
  end

  // ==========================================================================
  // Update unit with random legal decode results
  // ==========================================================================

  logic                                                           x_in_valid;
  logic      [INNER_ENGINES-1:0]                                  x_in_cw_valid;
  in_tag_t                                                        x_in_tag;
  in_dec_t   [INNER_ENGINES-1:0]                                  x_in_dec;
  logic                                                           x_out_dec_valid;
  out_dec_t                                                       x_out_dec;
  rx_addr_t  [              1:0]                                  x_lane_base;
  iter_t     [              1:0]                                  x_lane_iter;
  logic      [              1:0]                                  x_half_start;
  logic      [              1:0]                                  x_half_inner;
  logic      [INNER_ENGINES-1:0]                                  x_in_clear_valid;
  lane_t                                                          x_in_clear_lane;
  in_cw_t    [INNER_ENGINES-1:0]                                  x_in_clear_cw;
  logic                                                           x_out_clear_valid;
  lane_t                                                          x_out_clear_lane;
  out_cw_t                                                        x_out_clear_cw;
  logic      [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  x_out_inc_valid;
  lane_t     [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  x_out_inc_lane;
  logic      [   UPD_GROUPS-1:0][GROUP_RATE-1:0][OUT_INDEX_W-1:0] x_out_inc_index;
  out_syn_t  [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  x_out_inc;
  logic      [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  x_in_inc_valid;
  lane_t     [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  x_in_inc_lane;
  logic      [   UPD_GROUPS-1:0][GROUP_RATE-1:0][ IN_INDEX_W-1:0] x_in_inc_index;
  in_syn_t   [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  x_in_inc;
  logic      [              1:0]                                  x_busy;
  logic      [   FLIP_PORTS-1:0]                                  x_flip_valid;
  flip_req_t [   FLIP_PORTS-1:0]                                  x_flip;
  logic      [   FLIP_PORTS-1:0]                                  x_flip_ready;
  logic      [     MAX_ITER-1:0][           5:0]                  x_corr_iter;
  logic      [              5:0]                                  x_flip_defer;

  zf_xupd u_xupd (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_in_valid       (x_in_valid),
    .i_in_cw_valid    (x_in_cw_valid),
    .i_in_tag         (x_in_tag),
    .i_in_dec         (x_in_dec),
    .i_out_dec_valid  (x_out_dec_valid),
    .i_out_dec        (x_out_dec),
    .i_out_done       (1'b0),
    .i_out_done_lane  (1'b0),
    .i_lane_base      (x_lane_base),
    .i_lane_iter      (x_lane_iter),
    .i_half_start     (x_half_start),
    .i_half_inner     (x_half_inner),
    .o_in_clear_valid (x_in_clear_valid),
    .o_in_clear_lane  (x_in_clear_lane),
    .o_in_clear_cw    (x_in_clear_cw),
    .o_out_clear_valid(x_out_clear_valid),
    .o_out_clear_lane (x_out_clear_lane),
    .o_out_clear_cw   (x_out_clear_cw),
    .o_out_inc_valid  (x_out_inc_valid),
    .o_out_inc_lane   (x_out_inc_lane),
    .o_out_inc_index  (x_out_inc_index),
    .o_out_inc        (x_out_inc),
    .o_in_inc_valid   (x_in_inc_valid),
    .o_in_inc_lane    (x_in_inc_lane),
    .o_in_inc_index   (x_in_inc_index),
    .o_in_inc         (x_in_inc),
    .o_busy           (x_busy),
    .o_flip_valid     (x_flip_valid),
    .o_flip           (x_flip),
    .i_flip_ready     (x_flip_ready),
    .o_corr_iter      (x_corr_iter),
    .o_flip_defer     (x_flip_defer)
  );

  // One lane takes inner groups and the other outer decodes, in bursts up
  // to the sizes of a half. Once both lanes are idle, a half starts on each
  // and the lanes trade kinds. Decodes take any count, acceptance and legal
  // degrees, so clean codewords, rejections and budget deferrals all occur.
  lane_t inner_lane;
  logic  half_open;
  int    idle_cycles;
  int    groups;
  int    outer_decodes;

  always_ff @(negedge clk) begin
    x_in_valid      <= 1'b0;
    x_out_dec_valid <= 1'b0;
    x_half_start    <= '0;
    x_flip_ready    <= FLIP_PORTS'($urandom());
    if (rst_n && (cycle < SCHED_CYCLES + XUPD_CYCLES)) begin
      x_in_valid <= half_open && (groups < SCHED_GROUPS) && ($urandom_range(0, 3) == 0);
      x_in_tag <= '{
        lane: inner_lane,
        iter: iter_t'($urandom_range(1, MAX_ITER)),
        group: 6'(groups),
        last: 1'b0
      };
      for (int e = 0; e < INNER_ENGINES; e++) begin
        x_in_cw_valid[e]  <= ($urandom_range(0, 3) != 0);
        x_in_dec[e].ok    <= ($urandom_range(0, 4) != 0);
        x_in_dec[e].count <= 3'($urandom_range(0, IN_T));
        for (int k = 0; k < IN_T; k++) x_in_dec[e].pos[k] <= in_deg_t'($urandom_range(0, IN_N - 1));
      end
      x_out_dec_valid <= half_open && (outer_decodes < OUT_CW) && ($urandom_range(0, 5) == 0);
      x_out_dec.lane  <= !inner_lane;
      x_out_dec.cw    <= out_cw_t'($urandom());
      x_out_dec.count <= 4'($urandom_range(0, OUT_T));
      for (int k = 0; k < OUT_T; k++) x_out_dec.pos[k] <= out_deg_t'($urandom_range(0, OUT_N - 1));
      if (!half_open && (idle_cycles > 4)) begin
        x_half_start              <= 2'b11;
        x_half_inner[!inner_lane] <= 1'b1;
        x_half_inner[inner_lane]  <= 1'b0;
        x_in_valid                <= 1'b0;
        x_out_dec_valid           <= 1'b0;
      end
    end
  end

  // A half closes after a random number of cycles and its lanes trade kinds
  // at the next start.
  always @(posedge clk) begin
    if (!rst_n || (x_busy != '0) || x_in_valid || x_out_dec_valid) idle_cycles <= 0;
    else idle_cycles <= idle_cycles + 1;
    if (!rst_n) begin
      half_open     <= 1'b0;
      inner_lane    <= 1'b1;
      groups        <= 0;
      outer_decodes <= 0;
    end else if (x_half_start != '0) begin
      half_open     <= 1'b1;
      inner_lane    <= !inner_lane;
      groups        <= 0;
      outer_decodes <= 0;
    end else begin
      groups        <= groups + int'(x_in_valid);
      outer_decodes <= outer_decodes + int'(x_out_dec_valid);
      if (half_open && ($urandom_range(0, 299) == 0)) half_open <= 1'b0;
    end
  end

  always_comb begin
    x_lane_base[0] = rx_addr_t'(1);
    x_lane_base[1] = rx_addr_t'(1300);
    x_lane_iter[0] = iter_t'(3);
    x_lane_iter[1] = iter_t'(4);
  end

  // ==========================================================================
  // Sequence and watchdog
  // ==========================================================================

  int blocks_decoded;
  int flips;

  always @(posedge clk) begin
    if (rst_n) begin
      blocks_decoded <= blocks_decoded + int'(blk_decoded);
      flips          <= flips + $countones(x_flip_valid & x_flip_ready);
    end
  end

  initial begin
    cycle          = 0;
    blocks_decoded = 0;
    flips          = 0;
    rst_n          = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (SCHED_CYCLES / 2) @(posedge clk);

    // Reset in mid-traffic, then traffic again from the first cycle after it
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (SCHED_CYCLES / 2 + XUPD_CYCLES + 400) @(posedge clk);

    if (blocks_decoded < 5) $fatal(1, "only %0d blocks decoded", blocks_decoded);
    if (flips < 1000) $fatal(1, "only %0d flips issued", flips);
    $display("%0d blocks decoded, %0d flips", blocks_decoded, flips);
    $display("PASS tb_zf_formal_sva");
    $finish;
  end

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
  end

endmodule
