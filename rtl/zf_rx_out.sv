// ============================================================================
// zf_rx_out.sv
// Client receive output, tag regeneration and counters
// ============================================================================

module zf_rx_out
  import zf_pkg::*;
#(
  parameter int COUNT_W = CNT_W
) (
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  input  logic                                i_in_valid,
  input  rx_tag_t                             i_in_tag,
  input  logic                                i_rd_valid,
  input  word_t                               i_rd_data,
  output logic                                o_rx_valid,
  output word_t                               o_rx_data,
  output logic                                o_rx_sof,
  output logic                                o_rx_in_frame,
  input  cnt_evt_t                            i_evt,
  input  logic                                i_snapshot,
  output logic     [CNT_NUM-1:0][COUNT_W-1:0] o_counters,
  output logic                                o_saturated
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  // verilog_format: off
  localparam int INDEX_W     = RX_ADDR_W;
  localparam int QUEUE_DEPTH = 8;
  localparam int QUEUE_AW    = $clog2(QUEUE_DEPTH);
  localparam int INC_W       = 9;
  localparam int KEEP_BITS   = PAYLOAD_BITS - (PAYLOAD_WORDS - 1) * WORD_W;  // 192
  // verilog_format: on

  typedef struct packed {
    logic [INDEX_W-1:0] index;
    rx_tag_t            tag;
  } tag_entry_t;

  function automatic rx_tag_t tag_successor(rx_tag_t tag);
    rx_tag_t next;
    next        = tag;
    next.relock = 1'b0;
    if (tag.word == WORDI_W'(ROW_WORDS - 1)) begin
      next.word = '0;
      next.row  = tag.row + ROW_W'(1);
    end else begin
      next.word = tag.word + WORDI_W'(1);
    end
    return next;
  endfunction

  // ==========================================================================
  // Tag changes on the aligned stream
  // ==========================================================================

  // The aligned word is registered at the border before the compare, so the
  // queue write enables start from a register. The push comes a cycle later,
  // thousands of cycles before the output side reads it.
  logic                  in_valid_r;
  rx_tag_t               in_tag_r;
  logic    [INDEX_W-1:0] in_index_r;
  rx_tag_t               in_last_tag_r;
  logic                  in_first_r;
  logic                  push;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_in_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    in_tag_r <= i_in_tag;
  end

  assign push = in_valid_r && (in_first_r || in_tag_r != tag_successor(in_last_tag_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_index_r    <= '0;
      in_last_tag_r <= '0;
      in_first_r    <= 1'b1;
    end else if (in_valid_r) begin
      in_index_r    <= in_index_r + INDEX_W'(1);
      in_last_tag_r <= in_tag_r;
      in_first_r    <= 1'b0;
    end
  end

  // ==========================================================================
  // Tag change queue
  // ==========================================================================

  // Every change sits at a frame start and changes are at least a frame
  // apart, so at most seven are pending across the 2,652-word delay.
  tag_entry_t [QUEUE_DEPTH-1:0] queue_r;
  logic       [   QUEUE_AW-1:0] queue_wr_r;
  logic       [   QUEUE_AW-1:0] queue_rd_r;
  logic       [     QUEUE_AW:0] queue_count_r;
  tag_entry_t                   head;
  logic                         pop;

  assign head = queue_r[queue_rd_r];

  always_ff @(posedge i_clk) begin
    if (push) queue_r[queue_wr_r] <= '{index: in_index_r, tag: in_tag_r};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_wr_r    <= '0;
      queue_rd_r    <= '0;
      queue_count_r <= '0;
    end else begin
      if (push) queue_wr_r <= queue_wr_r + QUEUE_AW'(1);
      if (pop) queue_rd_r <= queue_rd_r + QUEUE_AW'(1);
      queue_count_r <= queue_count_r + (QUEUE_AW + 1)'(push) - (QUEUE_AW + 1)'(pop);
    end
  end

  // ==========================================================================
  // Output tag counter
  // ==========================================================================

  logic    [INDEX_W-1:0] out_index_r;
  rx_tag_t               out_tag_r;
  rx_tag_t               out_tag;
  logic                  head_hit;

  assign head_hit = (queue_count_r != '0) && (head.index == out_index_r);
  assign pop      = i_rd_valid && head_hit;
  assign out_tag  = head_hit ? head.tag : tag_successor(out_tag_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_index_r <= '0;
      out_tag_r   <= '0;
    end else if (i_rd_valid) begin
      out_index_r <= out_index_r + INDEX_W'(1);
      out_tag_r   <= out_tag;
    end
  end

  // ==========================================================================
  // Client words
  // ==========================================================================

  logic  word_valid_r;
  word_t word_data_r;
  logic  word_sof_r;
  logic  word_in_frame_r;
  logic  word_fec_part_r;
  logic  word_fec_all_r;

  always_ff @(posedge i_clk) begin
    word_data_r     <= i_rd_data;
    word_sof_r      <= (out_tag.word == '0) && (out_tag.row[1:0] == '0);
    word_in_frame_r <= out_tag.in_frame;
    word_fec_part_r <= (out_tag.word == WORDI_W'(PAYLOAD_WORDS - 1));
    word_fec_all_r  <= (out_tag.word >= WORDI_W'(PAYLOAD_WORDS));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r <= 1'b0;
    end else begin
      word_valid_r <= i_rd_valid;
    end
  end

  // FEC columns cleared
  always_ff @(posedge i_clk) begin
    if (word_fec_all_r) begin
      o_rx_data <= '0;
    end else if (word_fec_part_r) begin
      o_rx_data <= {word_data_r[WORD_W-1-:KEEP_BITS], (WORD_W - KEEP_BITS)'(0)};
    end else begin
      o_rx_data <= word_data_r;
    end
    o_rx_sof      <= word_sof_r;
    o_rx_in_frame <= word_in_frame_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rx_valid <= 1'b0;
    end else begin
      o_rx_valid <= word_valid_r;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  cnt_evt_t                            evt_r;
  cnt_evt_t                            evt_late_r;
  logic                                take_r;
  logic     [CNT_NUM-1:0][  INC_W-1:0] increment;
  logic     [CNT_NUM-1:0][COUNT_W-1:0] live_r;
  logic     [CNT_NUM-1:0][COUNT_W-1:0] live_nxt;
  logic     [CNT_NUM-1:0][COUNT_W-1:0] snap_r;
  logic     [CNT_NUM-1:0]              reached;

  // The snapshot request is registered at the border, because it loads every
  // live and snapshot register. The events take one more register, so each
  // still falls in the same interval, and the live values are passed to the
  // outputs in the cycle of the registered request, so a read in the next
  // APB transfer sees the snapshot as before.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_r      <= '0;
      evt_late_r <= '0;
      take_r     <= 1'b0;
    end else begin
      evt_r      <= i_evt;
      evt_late_r <= evt_r;
      take_r     <= i_snapshot;
    end
  end

  always_comb begin
    increment                   = '0;
    increment[CNT_CORR_ONES]    = INC_W'(evt_late_r.corr_ones);
    increment[CNT_CORR_ZEROS]   = INC_W'(evt_late_r.corr_zeros);
    increment[CNT_UNCORR_INNER] = INC_W'(evt_late_r.uncorr_inner);
    increment[CNT_UNCORR_OUTER] = INC_W'(evt_late_r.uncorr_outer);
    for (int i = 0; i < MAX_ITER; i++) begin
      increment[CNT_CORR_ITER1+i] = INC_W'(evt_late_r.corr_iter[i]);
    end
    increment[CNT_CHIEN_DEFER]   = INC_W'(evt_late_r.chien_defer);
    increment[CNT_FLIP_DEFER]    = INC_W'(evt_late_r.flip_defer);
    increment[CNT_BLK_DECODED]   = INC_W'(evt_late_r.blk_decoded);
    increment[CNT_BLK_UNDECODED] = INC_W'(evt_late_r.blk_undecoded);
    increment[CNT_BLK_CUT]       = INC_W'(evt_late_r.blk_cut);
    increment[CNT_BLK_CLEAN]     = INC_W'(evt_late_r.blk_clean);
  end

  // The cycle's increment starts the new interval on a snapshot
  always_comb begin
    for (int i = 0; i < CNT_NUM; i++) begin
      logic [COUNT_W:0] sum;
      sum = {1'b0, live_r[i]} + (COUNT_W + 1)'(increment[i]);
      if (take_r) begin
        live_nxt[i] = COUNT_W'(increment[i]);
      end else if (sum[COUNT_W]) begin
        live_nxt[i] = '1;
      end else begin
        live_nxt[i] = sum[COUNT_W-1:0];
      end
    end
  end

  // Saturation compare
  //
  // A counter below its maximum reaches it when the gap to the maximum is at
  // most the increment. The gap fits the increment width only when the upper
  // bits are all one, so the compare needs no sum. A snapshot load is below
  // the maximum, because the counter is wider than the increment.
  always_comb begin
    for (int i = 0; i < CNT_NUM; i++) begin
      logic [INC_W-1:0] gap;
      gap        = ~live_r[i][INC_W-1:0];
      reached[i] = !take_r && (&live_r[i][COUNT_W-1:INC_W]) && (gap != '0) && (gap <= increment[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r      <= '0;
      snap_r      <= '0;
      o_saturated <= 1'b0;
    end else begin
      live_r      <= live_nxt;
      o_saturated <= |reached;
      if (take_r) snap_r <= live_r;
    end
  end

  assign o_counters = take_r ? live_r : snap_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_queue_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push && !pop |-> queue_count_r < (QUEUE_AW + 1)'(QUEUE_DEPTH));
  a_queue_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> queue_count_r != '0);
  logic out_started_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_started_r <= 1'b0;
    end else if (i_rd_valid) begin
      out_started_r <= 1'b1;
    end
  end

  a_first_word_tagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid && !out_started_r |-> head_hit);
  // The reset also stands in the antecedent because disable iff reads its
  // new value at the edge that ends it, where a word read in the last reset
  // cycle, and never taken, would start an attempt.
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid && i_rst_n |-> ##RX_OUT_LATENCY o_rx_valid);
  a_no_extra_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rx_valid |-> $past(
    i_rd_valid, RX_OUT_LATENCY
  ));

  // Saturation compare against the sum that the counter takes
  for (genvar i = 0; i < CNT_NUM; i++) begin : g_reached
    a_reached_sum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reached[i] == (live_nxt[i] == '1 && live_r[i] != '1));
  end

  if (COUNT_W <= INC_W) begin : g_width_check
    $error("COUNT_W must exceed the increment width");
  end
`endif

endmodule
