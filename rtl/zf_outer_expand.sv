// ============================================================================
// zf_outer_expand.sv
// Chien root records to an ordered position list
// ============================================================================

module zf_outer_expand
  import zf_pkg::*;
  import zf_outer_pkg::*;
(
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  input  logic                      i_valid,
  input  chien_result_t             i_result,
  output logic                      o_valid,
  output logic                      o_accept,
  output out_cw_t                   o_cw,
  output logic          [      3:0] o_count,
  output out_deg_t      [OUT_T-1:0] o_pos
);

  localparam int HITS = RECORDS * GROUP_W;

  // ==========================================================================
  // Rank of every hit among all hits of the job
  // ==========================================================================

  // The engine leaves with its result the hit count below each record, so
  // a rank is that base plus the hits below it in its own record.
  logic [HITS-1:0]      live;
  logic [HITS-1:0][4:0] rank_nxt;

  always_comb begin
    for (int s = 0; s < RECORDS; s++) begin
      for (int i = 0; i < GROUP_W; i++) begin
        logic [GROUP_W-1:0] lower;
        lower                 = i_result.records[s].mask & ((GROUP_W'(1) << i) - 1'b1);
        live[GROUP_W*s+i]     = (4'(s) < i_result.used) && i_result.records[s].mask[i];
        rank_nxt[GROUP_W*s+i] = i_result.base[s] + 5'($countones(lower));
      end
    end
  end

  logic                                        valid_r;
  logic                                        accept_r;
  out_cw_t                                     cw_r;
  logic    [        3:0]                       count_r;
  logic    [   HITS-1:0]                       live_r;
  logic    [   HITS-1:0][                 4:0] rank_r;
  logic    [RECORDS-1:0][CYCLE_W+GROUP_IW-1:0] place_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    accept_r <= i_result.valid && !i_result.overflow && (i_result.total == 5'(i_result.len));
    cw_r     <= i_result.cw;
    count_r  <= i_result.total[3:0];
    live_r   <= live;
    rank_r   <= rank_nxt;
    for (int s = 0; s < RECORDS; s++) begin
      place_r[s] <= {i_result.records[s].cycle, i_result.records[s].group};
    end
  end

  // ==========================================================================
  // Root n is the hit of rank n
  // ==========================================================================

  always_comb begin
    for (int n = 0; n < OUT_T; n++) begin
      o_pos[n] = '0;
      for (int h = 0; h < HITS; h++) begin
        if (live_r[h] && rank_r[h] == 5'(n)) begin
          o_pos[n] = o_pos[n] | {place_r[h/GROUP_W], 3'(h % GROUP_W)};
        end
      end
    end
  end

  assign o_valid  = valid_r;
  assign o_accept = accept_r;
  assign o_cw     = cw_r;
  assign o_count  = count_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Only engines that ran a job are listed
  a_listed_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_result.valid && i_result.used <= 4'(RECORDS));
`endif

endmodule
