// ============================================================================
// zf_outer_buffer.sv
// Per-lane store of closed-form locators and Chien jobs
// ============================================================================

module zf_outer_buffer
  import zf_pkg::*;
  import zf_outer_pkg::*;
(
  input logic i_clk,
  input logic i_stage_clk,
  input logic i_rst_n,

  // Solver results
  input logic                               i_valid,
  input logic     [KES_RATE-1:0]            i_cw_valid,
  input lane_t                              i_lane,
  input logic     [  READ_W-1:0]            i_index,
  input logic                               i_first,
  input logic                               i_last,
  input locator_t [KES_RATE-1:0]            i_lambda,
  input logic     [KES_RATE-1:0][LEN_W-1:0] i_len,

  // Relock cut
  input logic  i_discard_valid,
  input lane_t i_discard_lane,

  // Closed-form scan of the committed lane
  input  logic          i_scan_start,
  input  lane_t         i_scan_lane,
  output logic          o_scan_valid,
  output out_cw_t       o_scan_cw,
  output closed_entry_t o_scan_entry,
  output logic          o_scan_busy,

  // Chien jobs and deferrals per lane
  output chien_job_t [1:0][CHIEN_BUDGET-1:0] o_jobs,
  output logic       [1:0][       JOB_W-1:0] o_job_count,
  output logic       [1:0][     DEFER_W-1:0] o_defer,
  output logic       [1:0]                   o_complete
);

  // ==========================================================================
  // Classification
  // ==========================================================================

  logic [KES_RATE-1:0] is_closed;
  logic [KES_RATE-1:0] is_chien;

  always_comb begin
    for (int c = 0; c < KES_RATE; c++) begin
      logic [LEN_W-1:0] degree;
      degree = '0;
      for (int i = 1; i <= OUT_T; i++) begin
        if (i_lambda[c][i] != '0) degree = LEN_W'(i);
      end
      is_closed[c] = i_cw_valid[c] && (degree == i_len[c]) && (i_len[c] >= 1)
          && (i_len[c] <= LEN_W'(CLOSED_MAX));
      is_chien[c] = i_cw_valid[c] && (degree == i_len[c])
          && (i_len[c] > LEN_W'(CLOSED_MAX)) && (i_len[c] <= LEN_W'(OUT_T));
    end
  end

  // ==========================================================================
  // Per-lane bookkeeping
  // ==========================================================================

  logic  [       1:0][ OUT_CW-1:0] pending_r;
  logic  [       1:0][ OUT_CW-1:0] pending_nxt;
  logic  [       1:0][  JOB_W-1:0] job_count_r;
  logic  [       1:0][  JOB_W-1:0] job_count_nxt;
  logic  [       1:0][DEFER_W-1:0] defer_r;
  logic  [       1:0][DEFER_W-1:0] defer_nxt;
  logic  [       1:0]              complete_r;
  logic  [       1:0]              complete_nxt;

  logic                            scan_active_r;
  logic                            scan_active_nxt;
  lane_t                           scan_lane_r;
  lane_t                           scan_lane_nxt;
  logic  [OUT_CW-1:0]              scan_pick;
  logic                            scan_take;

  // Job slots of the codewords of this cycle. Candidates take consecutive
  // slots in codeword order, so the budget keeps the lowest indices.
  localparam int RATE_COUNT_W = $clog2(KES_RATE + 1);
  localparam logic [JOB_W-1:0] RATE_MASK = JOB_W'(KES_RATE - 1);

  logic [KES_RATE-1:0][JOB_W-1:0] job_slot;
  logic [KES_RATE-1:0]            job_write;
  logic [KES_RATE-1:0]            job_defer;
  logic [   JOB_W-1:0]            job_next;
  logic [ DEFER_W-1:0]            defer_add;

  always_comb begin
    logic [       JOB_W-1:0] count;
    logic [RATE_COUNT_W-1:0] ahead;
    count     = i_first ? '0 : job_count_r[i_lane];
    ahead     = '0;
    job_next  = count;
    defer_add = '0;
    for (int c = 0; c < KES_RATE; c++) begin
      job_slot[c]  = count + JOB_W'(ahead);
      job_write[c] = is_chien[c] && (job_slot[c] < JOB_W'(CHIEN_BUDGET));
      job_defer[c] = is_chien[c] && !job_write[c];
      ahead        = ahead + RATE_COUNT_W'(is_chien[c]);
      if (job_write[c]) job_next = job_slot[c] + 1'b1;
      defer_add = defer_add + DEFER_W'(job_defer[c]);
    end
  end

  // The committed lane's mask is copied at commit and consumed from the
  // copy, which keeps the scan off the bookkeeping of the other lane.
  logic [OUT_CW-1:0] scan_mask_r;
  logic [OUT_CW-1:0] scan_mask_nxt;

  // Lowest codeword left in the copy, by a prefix OR
  always_comb begin
    logic [OUT_CW-1:0] below;
    below[0] = 1'b0;
    for (int i = 1; i < OUT_CW; i++) below[i] = |(scan_mask_r & ((OUT_CW'(1) << i) - 1'b1));
    scan_pick     = scan_mask_r & ~below;
    scan_take     = scan_active_r && (scan_mask_r != '0);
    scan_mask_nxt = i_scan_start ? pending_r[i_scan_lane] : scan_mask_r & ~scan_pick;
  end

  always_comb begin
    pending_nxt     = pending_r;
    job_count_nxt   = job_count_r;
    defer_nxt       = defer_r;
    complete_nxt    = complete_r;
    scan_active_nxt = scan_active_r;
    scan_lane_nxt   = scan_lane_r;

    // Scan
    if (scan_active_r && !scan_take) scan_active_nxt = 1'b0;
    if (i_scan_start) begin
      scan_active_nxt = 1'b1;
      scan_lane_nxt   = i_scan_lane;
    end

    // New results
    if (i_valid) begin
      if (i_first) begin
        pending_nxt[i_lane]  = '0;
        defer_nxt[i_lane]    = '0;
        complete_nxt[i_lane] = 1'b0;
      end
      for (int c = 0; c < KES_RATE; c++) begin
        if (is_closed[c]) pending_nxt[i_lane][KES_RATE*i_index+c] = 1'b1;
      end
      job_count_nxt[i_lane] = job_next;
      defer_nxt[i_lane]     = defer_nxt[i_lane] + defer_add;
      if (i_last) complete_nxt[i_lane] = 1'b1;
    end

    // A cut lane keeps nothing and reads as complete
    if (i_discard_valid) begin
      pending_nxt[i_discard_lane]   = '0;
      job_count_nxt[i_discard_lane] = '0;
      defer_nxt[i_discard_lane]     = '0;
      complete_nxt[i_discard_lane]  = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r   <= '0;
      job_count_r <= '0;
      defer_r     <= '0;
      complete_r  <= '1;
    end else begin
      pending_r   <= pending_nxt;
      job_count_r <= job_count_nxt;
      defer_r     <= defer_nxt;
      complete_r  <= complete_nxt;
    end
  end

  // The scan stops with a held decode
  always_ff @(posedge i_stage_clk) begin
    if (!i_rst_n) begin
      scan_active_r <= 1'b0;
      scan_mask_r   <= '0;
      scan_lane_r   <= 1'b0;
    end else begin
      scan_active_r <= scan_active_nxt;
      scan_mask_r   <= scan_mask_nxt;
      scan_lane_r   <= scan_lane_nxt;
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================

  closed_entry_t [         1:0][      OUT_CW-1:0] closed_r;
  chien_job_t    [         1:0][CHIEN_BUDGET-1:0] jobs_r;
  closed_entry_t [KES_RATE-1:0]                   closed_in;
  chien_job_t    [KES_RATE-1:0]                   job_in;
  chien_job_t    [KES_RATE-1:0]                   job_port;

  always_comb begin
    for (int c = 0; c < KES_RATE; c++) begin
      closed_in[c].len = i_len[c][1:0];
      for (int i = 0; i <= CLOSED_MAX; i++) closed_in[c].lambda[i] = i_lambda[c][i];
      job_in[c].cw     = out_cw_t'(KES_RATE * i_index + c);
      job_in[c].len    = i_len[c];
      job_in[c].lambda = i_lambda[c];
    end

    // The jobs of a cycle go to consecutive slots, so one write port per
    // slot residue modulo KES_RATE serves every entry without a select of
    // its own, and at most one codeword drives each port.
    for (int q = 0; q < KES_RATE; q++) begin
      job_port[q] = '0;
      for (int c = 0; c < KES_RATE; c++) begin
        if (job_write[c] && (job_slot[c] & RATE_MASK) == JOB_W'(q)) job_port[q] |= job_in[c];
      end
    end
  end

  // Every entry is clocked through a gate of its own, opened by its write
  // select, so a held bit needs no hold multiplexer.
  for (genvar l = 0; l < 2; l++) begin : g_lane
    for (genvar p = 0; p < READS; p++) begin : g_read
      for (genvar c = 0; c < KES_RATE; c++) begin : g_cw
        logic          closed_write;
        logic          closed_clk;
        closed_entry_t entry_r;

        assign closed_write = is_closed[c] && i_lane == lane_t'(l) && i_index == READ_W'(p);

        zf_clock_gate u_gate (
          .i_clk(i_clk),
          .i_en (closed_write),
          .o_clk(closed_clk)
        );

        always_ff @(posedge closed_clk) begin
          entry_r <= closed_in[c];
        end

        assign closed_r[l][KES_RATE*p+c] = entry_r;
      end
    end
    for (genvar j = 0; j < CHIEN_BUDGET; j++) begin : g_job
      logic       job_take;
      logic       job_clk;
      chien_job_t job_r;

      always_comb begin
        job_take = 1'b0;
        for (int c = 0; c < KES_RATE; c++) begin
          if (job_write[c] && job_slot[c] == JOB_W'(j)) job_take = 1'b1;
        end
        job_take = job_take && i_lane == lane_t'(l);
      end

      zf_clock_gate u_gate (
        .i_clk(i_clk),
        .i_en (job_take),
        .o_clk(job_clk)
      );

      always_ff @(posedge job_clk) begin
        job_r <= job_port[j%KES_RATE];
      end

      assign jobs_r[l][j] = job_r;
    end
  end

  // ==========================================================================
  // Scan output
  // ==========================================================================

  // The pick is registered first and the entry is read one cycle later
  // with a one-hot select, to keep the search and the wide read apart.
  logic                       pick_valid_r;
  logic          [OUT_CW-1:0] pick_r;
  lane_t                      pick_lane_r;
  logic                       scan_valid_r;
  out_cw_t                    scan_cw_r;
  closed_entry_t              scan_entry_r;

  always_ff @(posedge i_stage_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
      scan_valid_r <= 1'b0;
    end else begin
      pick_valid_r <= scan_take;
      scan_valid_r <= pick_valid_r;
    end
  end

  always_ff @(posedge i_stage_clk) begin
    pick_r      <= scan_pick;
    pick_lane_r <= scan_lane_r;
  end

  always_ff @(posedge i_stage_clk) begin
    closed_entry_t entry;
    out_cw_t       index;
    entry = '0;
    index = '0;
    for (int i = 0; i < OUT_CW; i++) begin
      if (pick_r[i]) begin
        entry = entry | closed_r[pick_lane_r][i];
        index = index | 6'(i);
      end
    end
    scan_cw_r    <= index;
    scan_entry_r <= entry;
  end

  assign o_scan_valid = scan_valid_r;
  assign o_scan_cw    = scan_cw_r;
  assign o_scan_entry = scan_entry_r;
  assign o_scan_busy  = scan_active_r || pick_valid_r;
  assign o_jobs       = jobs_r;
  assign o_job_count  = job_count_r;
  assign o_defer      = defer_r;
  assign o_complete   = complete_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The scanned lane never receives solver results at the same time
  a_no_write_while_scanned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scan_active_r && i_valid |-> i_lane != scan_lane_r);

  a_scan_after_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_scan_start |-> complete_r[i_scan_lane]);

  a_job_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_count_r[0] <= JOB_W'(CHIEN_BUDGET) && job_count_r[1] <= JOB_W'(CHIEN_BUDGET));

  // Each job port takes at most one codeword of a cycle
  for (genvar q = 0; q < KES_RATE; q++) begin : g_port_check
    logic [KES_RATE-1:0] port_users;

    always_comb begin
      for (int c = 0; c < KES_RATE; c++) begin
        port_users[c] = job_write[c] && (job_slot[c] & RATE_MASK) == JOB_W'(q);
      end
    end

    a_job_port_one_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(port_users));
  end

  if ((KES_RATE & (KES_RATE - 1)) != 0 || CHIEN_BUDGET % KES_RATE != 0) begin : g_rate_check
    $error("zf_outer_buffer: KES_RATE %0d must be a power of two dividing CHIEN_BUDGET", KES_RATE);
  end
`endif

endmodule
