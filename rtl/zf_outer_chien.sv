// ============================================================================
// zf_outer_chien.sv
// Chien engines, search rounds and the result store
// ============================================================================

module zf_outer_chien
  import zf_pkg::*;
  import zf_outer_pkg::*;
(
  input logic i_clk,
  input logic i_stage_clk,
  input logic i_rst_n,

  // Commit, cut and end of the committed half
  input logic  i_start,
  input lane_t i_lane,
  input logic  i_kill_valid,
  input lane_t i_kill_lane,
  input logic  i_release,
  input logic  i_restart_valid,
  input lane_t i_restart_lane,

  // Solver results per lane
  input chien_job_t [1:0][CHIEN_BUDGET-1:0] i_jobs,
  input logic       [1:0][       JOB_W-1:0] i_job_count,
  input logic       [1:0]                   i_complete,

  // Results of the committed lane in job order
  output logic       o_head_valid,
  output logic       o_head_last,
  output chien_dec_t o_head,
  input  logic       i_head_take,
  output logic       o_taken
);

  localparam logic [CYCLE_W-1:0] LAST_CYCLE = CYCLE_W'(CHIEN_CYCLES - 1);
  localparam logic [ROUND_W-1:0] LAST_ROUND = ROUND_W'(CHIEN_ROUNDS - 1);
  localparam int ENGINE_W = $clog2(CHIEN_ENGINES);

  // ==========================================================================
  // Lane ownership
  // ==========================================================================

  // The engines belong to one lane from its first round until its half
  // ends. The first round of a lane starts before its commit once its first
  // four jobs are stored, or its solver results are complete, and the
  // engines are free. Only the delivery waits for the commit.
  logic        owned_r;
  logic        committed_r;
  lane_t       lane_r;
  logic        owed_r;
  logic  [1:0] fresh_r;
  logic        commit_new;
  logic        commit_abort;
  logic        kill_abort;
  logic        abort;
  logic        early_ready;
  logic        early;
  lane_t       early_lane;
  logic        start_first;
  lane_t       first_lane;

  // A cut reaches the engines one cycle late, from a register, so that the
  // cut inputs stay off the start logic that loads the term registers. An
  // early start of a lane in the cycle of its cut is dropped in the next
  // cycle.
  logic        kill_r;
  lane_t       kill_lane_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kill_r      <= 1'b0;
      kill_lane_r <= 1'b0;
    end else begin
      kill_r      <= i_kill_valid;
      kill_lane_r <= i_kill_lane;
    end
  end

  // An early search is also dropped when its lane starts a new solver read
  // without a commit, which happens after a block stops on an inner half.
  // A commit of a lane that the engines do not hold takes them over. When
  // they hold an early search of the other lane, it is dropped and the new
  // search starts one cycle later, once the record stage is empty.
  assign commit_new = i_start && !(owned_r && lane_r == i_lane);
  assign commit_abort = commit_new && owned_r;
  assign kill_abort = owned_r && !committed_r
      && ((kill_r && lane_r == kill_lane_r) || (i_restart_valid && lane_r == i_restart_lane));
  assign abort = commit_abort || kill_abort;

  always_comb begin
    early_ready = 1'b0;
    early_lane  = 1'b0;
    for (int l = 1; l >= 0; l--) begin
      if (fresh_r[l] && i_job_count[l] != '0
          && (i_complete[l] || i_job_count[l] >= JOB_W'(CHIEN_ENGINES))
          && !(i_restart_valid && i_restart_lane == lane_t'(l))) begin
        early_ready = !owned_r && !owed_r;
        early_lane  = lane_t'(l);
      end
    end
  end

  assign early = early_ready && !i_start;

  assign start_first = (commit_new && !owned_r) || owed_r || early;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r     <= 1'b0;
      committed_r <= 1'b0;
      lane_r      <= 1'b0;
      fresh_r     <= '0;
    end else begin
      if (i_release || kill_abort) begin
        owned_r     <= 1'b0;
        committed_r <= 1'b0;
      end
      if (early) begin
        owned_r <= 1'b1;
        lane_r  <= early_lane;
      end
      if (i_start) begin
        owned_r     <= 1'b1;
        committed_r <= 1'b1;
        lane_r      <= i_lane;
      end
      for (int l = 0; l < 2; l++) begin
        if (i_restart_valid && i_restart_lane == lane_t'(l)) fresh_r[l] <= 1'b1;
        if (i_kill_valid && i_kill_lane == lane_t'(l)) fresh_r[l] <= 1'b0;
        if (start_first && first_lane == lane_t'(l)) fresh_r[l] <= 1'b0;
      end
    end
  end

  // A takeover start is owed in the cycle after a commit, which a held
  // decode can already stall
  always_ff @(posedge i_stage_clk) begin
    if (!i_rst_n) begin
      owed_r <= 1'b0;
    end else begin
      owed_r <= commit_abort;
    end
  end

  // ==========================================================================
  // Round control
  // ==========================================================================

  // Round r searches jobs 4r to 4r+3, one per engine. Results leave the
  // engines for the store within four cycles of a round's end, so rounds
  // follow each other as soon as their jobs are stored.
  typedef enum logic [1:0] {
    ST_IDLE   = 2'd0,
    ST_SEARCH = 2'd1,
    ST_WAIT   = 2'd2
  } round_state_e;

  round_state_e               state_r;
  round_state_e               state_nxt;
  logic         [CYCLE_W-1:0] cycle_r;
  logic         [CYCLE_W-1:0] cycle_nxt;
  logic         [ROUND_W-1:0] round_r;
  logic         [ROUND_W-1:0] round_nxt;
  logic         [  JOB_W-1:0] owner_count;
  logic         [  JOB_W-1:0] next_first;
  logic         [        1:0] lane_has_jobs;
  logic                       quiet_load_first;
  lane_t                      quiet_lane;
  logic                       commit_load_first;
  logic                       load_first;
  logic                       load_next;
  logic                       next_owed;
  logic                       next_none;
  logic                       load;
  logic                       searching;
  logic                       round_end;
  logic         [ROUND_W-1:0] load_round;

  assign owner_count = i_job_count[lane_r];
  assign next_first = JOB_W'(CHIEN_ENGINES) * (JOB_W'(round_r) + 1'b1);
  assign searching = (state_r == ST_SEARCH);
  assign round_end = searching && (cycle_r == LAST_CYCLE);

  // The job count is final only once the lane is complete
  assign next_none = (round_r == LAST_ROUND) || (i_complete[lane_r] && owner_count <= next_first);
  assign next_owed = (round_end || state_r == ST_WAIT) && !next_none;
  assign load_next = next_owed && !abort
      && (i_complete[lane_r] || owner_count >= next_first + JOB_W'(CHIEN_ENGINES));

  // The commit inputs come late, so the first load is formed for a cycle
  // with a commit and for one without, from registers alone, and the commit
  // picks between them last. This keeps the commit off the job selects and
  // off the wide fan-out of the term registers.
  for (genvar l = 0; l < 2; l++) begin : g_lane_jobs
    assign lane_has_jobs[l] = (i_job_count[l] != '0);
  end

  assign quiet_lane = early_ready ? early_lane : lane_r;
  assign quiet_load_first = (owed_r || early_ready) && lane_has_jobs[quiet_lane];
  assign commit_load_first = (!owned_r || owed_r) && lane_has_jobs[i_lane];
  assign load_first = i_start ? commit_load_first : quiet_load_first;
  assign first_lane = i_start ? i_lane : quiet_lane;
  assign load = load_first || load_next;
  assign load_round = load_first ? '0 : round_r + 1'b1;

  always_comb begin
    state_nxt = state_r;
    round_nxt = round_r;
    cycle_nxt = searching ? cycle_r + 1'b1 : '0;
    if (round_end) begin
      cycle_nxt = '0;
      state_nxt = next_none ? ST_IDLE : ST_WAIT;
    end
    if (state_r == ST_WAIT && next_none) state_nxt = ST_IDLE;
    if (load_next) begin
      state_nxt = ST_SEARCH;
      round_nxt = load_round;
    end
    if (abort) begin
      state_nxt = ST_IDLE;
      cycle_nxt = '0;
    end
    if (load_first) begin
      state_nxt = ST_SEARCH;
      round_nxt = '0;
      cycle_nxt = '0;
    end
  end

  always_ff @(posedge i_stage_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      cycle_r <= '0;
      round_r <= '0;
    end else begin
      state_r <= state_nxt;
      cycle_r <= cycle_nxt;
      round_r <= round_nxt;
    end
  end

  // ==========================================================================
  // Record stage timing
  // ==========================================================================

  logic               rec_valid_r;
  logic [CYCLE_W-1:0] rec_cycle_r;
  logic               rec_first_r;
  logic               rec_last_r;
  logic               sel_last_r;
  logic               capture_r;

  always_ff @(posedge i_stage_clk) begin
    if (!i_rst_n) begin
      rec_valid_r <= 1'b0;
      rec_cycle_r <= '0;
      rec_first_r <= 1'b0;
      rec_last_r  <= 1'b0;
      sel_last_r  <= 1'b0;
      capture_r   <= 1'b0;
    end else begin
      rec_valid_r <= searching && !abort;
      rec_cycle_r <= cycle_r;
      rec_first_r <= searching && !abort && (cycle_r == '0);
      rec_last_r  <= round_end && !abort;
      sel_last_r  <= rec_last_r && !abort;
      capture_r   <= sel_last_r && !abort;
    end
  end

  // ==========================================================================
  // Engines
  // ==========================================================================

  chien_result_t [CHIEN_ENGINES-1:0] results;

  // Round 0 takes job e of the first lane, a later round job 4r + e of the
  // owner, so each engine picks between two jobs already selected
  for (genvar e = 0; e < CHIEN_ENGINES; e++) begin : g_engine
    logic       [JOB_W-1:0] next_index;
    chien_job_t             next_job;
    logic                   next_valid;
    chien_job_t             first_job;
    logic                   first_valid;
    chien_job_t             job;
    logic                   job_valid;

    assign next_index  = next_first + JOB_W'(e);
    assign next_job    = i_jobs[lane_r][next_index[3:0]];
    assign next_valid  = owner_count > next_index;
    assign first_job   = i_jobs[first_lane][e];
    assign first_valid = i_job_count[first_lane] > JOB_W'(e);
    assign job         = load_first ? first_job : next_job;
    assign job_valid   = load_first ? first_valid : next_valid;

    zf_outer_chien_engine u_engine (
      .i_clk      (i_stage_clk),
      .i_rst_n    (i_rst_n),
      .i_load     (load),
      .i_job_valid(job_valid),
      .i_job      (job),
      .i_rec_valid(rec_valid_r),
      .i_rec_cycle(rec_cycle_r),
      .i_rec_first(rec_first_r),
      .i_rec_last (rec_last_r),
      .i_capture  (capture_r),
      .o_result   (results[e])
    );
  end

  // Round of the results being captured. The next round loads in the
  // cycle in which the last one ends, so its number is kept apart.
  logic [ROUND_W-1:0] ending_round_r;
  logic [ROUND_W-1:0] capture_round_r;

  always_ff @(posedge i_stage_clk) begin
    if (round_end) ending_round_r <= round_r;
    if (sel_last_r) capture_round_r <= ending_round_r;
  end

  // ==========================================================================
  // Root listing
  // ==========================================================================

  // The results of a round are listed one engine a cycle, in job order,
  // while the next round searches.
  logic                         list_active_r;
  logic          [ENGINE_W-1:0] list_engine_r;
  logic          [ ROUND_W-1:0] list_round_r;
  logic                         list_valid;
  logic          [   JOB_W-2:0] listed_index_r;
  chien_result_t                list_result;

  // Jobs of a round sit on the lowest engines, so the listing ends at the
  // last engine that has one. The half can then end right behind it.
  logic                         list_end;

  always_comb begin
    list_result = results[list_engine_r];
    list_valid = list_active_r && list_result.valid && !abort;
    list_end    = (list_engine_r == ENGINE_W'(CHIEN_ENGINES - 1))
        || !results[list_engine_r+ENGINE_W'(1)].valid;
  end

  always_ff @(posedge i_stage_clk) begin
    if (!i_rst_n) begin
      list_active_r <= 1'b0;
      list_engine_r <= '0;
      list_round_r  <= '0;
    end else begin
      if (capture_r && !abort) begin
        list_active_r <= 1'b1;
        list_engine_r <= '0;
        list_round_r  <= capture_round_r;
      end else if (list_active_r) begin
        list_engine_r <= list_engine_r + 1'b1;
        if (list_end || abort) list_active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_stage_clk) begin
    listed_index_r <= {list_round_r, list_engine_r};
  end

  logic                 expand_valid;
  logic                 expand_accept;
  out_cw_t              expand_cw;
  logic     [      3:0] expand_count;
  out_deg_t [OUT_T-1:0] expand_pos;

  zf_outer_expand u_expand (
    .i_clk   (i_stage_clk),
    .i_rst_n (i_rst_n),
    .i_valid (list_valid),
    .i_result(list_result),
    .o_valid (expand_valid),
    .o_accept(expand_accept),
    .o_cw    (expand_cw),
    .o_count (expand_count),
    .o_pos   (expand_pos)
  );

  // ==========================================================================
  // Result store
  // ==========================================================================

  // One entry per job of the owning lane. It is emptied when a lane's
  // first round loads and when a search is dropped.
  chien_dec_t [CHIEN_BUDGET-1:0] store_r;
  logic       [CHIEN_BUDGET-1:0] stored_r;
  logic                          store_write;
  chien_dec_t                    listed;

  assign listed = '{accept: expand_accept, cw: expand_cw, count: expand_count, pos: expand_pos};

  assign store_write = expand_valid && !abort;

  always_ff @(posedge i_stage_clk) begin
    if (!i_rst_n) begin
      stored_r <= '0;
    end else if (load_first || abort) begin
      stored_r <= '0;
    end else if (store_write) begin
      stored_r[listed_index_r] <= 1'b1;
    end
  end

  for (genvar j = 0; j < CHIEN_BUDGET; j++) begin : g_store
    logic       store_clk;
    chien_dec_t entry_r;

    zf_clock_gate u_gate (
      .i_clk(i_stage_clk),
      .i_en (store_write && listed_index_r == (JOB_W - 1)'(j)),
      .o_clk(store_clk)
    );

    always_ff @(posedge store_clk) begin
      entry_r <= listed;
    end

    assign store_r[j] = entry_r;
  end

  // ==========================================================================
  // Delivery in job order
  // ==========================================================================

  logic [JOB_W-1:0] head_r;

  always_ff @(posedge i_stage_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
    end else if (i_start) begin
      head_r <= '0;
    end else if (i_head_take) begin
      head_r <= head_r + 1'b1;
    end
  end

  // A result that is being listed for the head job bypasses the store
  logic head_bypass;

  assign head_bypass = store_write && (JOB_W'(listed_index_r) == head_r);
  assign o_head_valid = committed_r && !owed_r && head_r < owner_count
      && (stored_r[head_r[3:0]] || head_bypass);
  assign o_head_last = (head_r + 1'b1 == owner_count);
  assign o_head = head_bypass ? listed : store_r[head_r[3:0]];
  assign o_taken = committed_r && !owed_r && (head_r == owner_count);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_first |-> !searching && !rec_valid_r && !sel_last_r && !capture_r && !list_active_r);

  a_free_when_unowned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !owned_r |-> state_r == ST_IDLE && !rec_valid_r && !list_active_r);

  a_release_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> owned_r && committed_r);

  // A round's results leave the engines before the next round ends
  a_listed_before_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) capture_r |-> !list_active_r);

  a_take_is_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_take |-> o_head_valid);

  a_store_written_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      store_write && !load_first |-> !stored_r[listed_index_r]);

  // Jobs are counted in order, so an entry past the count is never written
  a_store_in_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      store_write |-> JOB_W'(listed_index_r) < owner_count);
`endif

endmodule
