// ============================================================================
// tb_zf_rx_out.sv
// Unit testbench of the receive output and counters
// ============================================================================

module tb_zf_rx_out;
  import zf_pkg::*;

  // ==========================================================================
  // Clock, reset and DUTs
  // ==========================================================================

  localparam int DELAY = 2652;
  localparam int READ_CYCLES = 3;  // bufctl read latency stand-in
  localparam int NARROW_W = 10;
  localparam int WATCHDOG = 200_000;
  localparam int ROW_WORDS_TB = 102;
  localparam int FRAME_TB = 4 * ROW_WORDS_TB;

  logic                                 clk = 1'b0;
  logic                                 rst_n;
  logic                                 align_valid;
  rx_tag_t                              align_tag;
  logic                                 rd_valid;
  word_t                                rd_data;
  logic                                 rx_valid;
  word_t                                rx_data;
  logic                                 rx_sof;
  logic                                 rx_in_frame;
  logic                                 narrow_rx_valid;
  word_t                                narrow_rx_data;
  logic                                 narrow_rx_sof;
  logic                                 narrow_rx_in_frame;
  cnt_evt_t                             evt;
  logic                                 snapshot;
  logic     [CNT_NUM-1:0][   CNT_W-1:0] counters;
  logic                                 saturated;
  logic     [CNT_NUM-1:0][NARROW_W-1:0] narrow_counters;
  logic                                 narrow_saturated;

  always #1 clk = !clk;

  zf_rx_out u_dut (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_in_valid   (align_valid),
    .i_in_tag     (align_tag),
    .i_rd_valid   (rd_valid),
    .i_rd_data    (rd_data),
    .o_rx_valid   (rx_valid),
    .o_rx_data    (rx_data),
    .o_rx_sof     (rx_sof),
    .o_rx_in_frame(rx_in_frame),
    .i_evt        (evt),
    .i_snapshot   (snapshot),
    .o_counters   (counters),
    .o_saturated  (saturated)
  );

  zf_rx_out #(
    .COUNT_W(NARROW_W)
  ) u_narrow (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_in_valid   (align_valid),
    .i_in_tag     (align_tag),
    .i_rd_valid   (rd_valid),
    .i_rd_data    (rd_data),
    .o_rx_valid   (narrow_rx_valid),
    .o_rx_data    (narrow_rx_data),
    .o_rx_sof     (narrow_rx_sof),
    .o_rx_in_frame(narrow_rx_in_frame),
    .i_evt        (evt),
    .i_snapshot   (snapshot),
    .o_counters   (narrow_counters),
    .o_saturated  (narrow_saturated)
  );

  int cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "tb_zf_rx_out: watchdog expired");
  end

  task automatic fail(string what);
    $fatal(1, "tb_zf_rx_out: %s (cycle %0d)", what, cycle);
  endtask

  // ==========================================================================
  // Aligned tag stream
  // ==========================================================================

  // Position and flags as the aligner would give them
  int      pos_row;
  int      pos_word;
  bit      stream_in_frame;
  int      words_since_change;
  int      change_percent;

  rx_tag_t aligned_tags       [$];
  word_t   aligned_data       [$];
  int      aligned_count;
  int      read_count;
  int      changes;

  function automatic rx_tag_t next_tag(bit first);
    rx_tag_t tag;
    bit      relock;
    relock = 0;
    if (!first) begin
      pos_word++;
      if (pos_word == ROW_WORDS_TB) begin
        pos_word = 0;
        pos_row  = (pos_row + 1) % 8;
      end
    end
    // Changes only at frame starts, at least a frame apart
    if (!first && words_since_change >= FRAME_TB && $urandom_range(99) < change_percent) begin
      case ($urandom_range(
        3
      ))
        0: begin
          relock   = 1;
          pos_row  = 4 * $urandom_range(1);
          pos_word = 0;
        end
        1:       if (pos_word == 0 && pos_row % 4 == 0) stream_in_frame = !stream_in_frame;
        2:
        if (pos_word == 0 && pos_row % 4 == 0) begin
          relock  = 1;
          pos_row = (pos_row + 4) % 8;
        end
        default: ;
      endcase
    end
    tag.row      = ROW_W'(pos_row);
    tag.word     = WORDI_W'(pos_word);
    tag.in_frame = stream_in_frame;
    tag.relock   = relock;
    return tag;
  endfunction

  // ==========================================================================
  // Drivers
  // ==========================================================================

  int gap_percent;
  int read_due    [$];
  int change_words[$];

  task automatic send_words(int count);
    int sent;
    sent = 0;
    while (sent < count) begin
      @(negedge clk);
      rd_valid <= 1'b0;
      rd_data  <= word_t'({10{$urandom()}});
      if (read_due.size() > 0 && read_due[0] == cycle) begin
        void'(read_due.pop_front());
        rd_valid <= 1'b1;
        rd_data  <= aligned_data[read_count];
        read_count++;
      end
      if ($urandom_range(99) < gap_percent) begin
        align_valid <= 1'b0;
      end else begin
        rx_tag_t tag;
        rx_tag_t previous;
        word_t   data;
        previous = (aligned_count > 0) ? aligned_tags[aligned_count-1] : '0;
        tag      = next_tag(aligned_count == 0);
        words_since_change++;
        if (aligned_count > 0 && tag != successor(previous)) begin
          changes++;
          words_since_change = 0;
        end
        if (aligned_count == 0 || tag != successor(previous)) change_words.push_back(aligned_count);
        data = word_t'({10{$urandom()}});
        aligned_tags.push_back(tag);
        aligned_data.push_back(data);
        align_valid <= 1'b1;
        align_tag   <= tag;
        if (aligned_count >= DELAY) read_due.push_back(cycle + READ_CYCLES);
        aligned_count++;
        sent++;
      end

      // Changes still waiting for their output word
      while (change_words.size() > 0 && change_words[0] < read_count)
      void'(change_words.pop_front());
      if (change_words.size() > queue_peak) queue_peak = change_words.size();
    end
  endtask

  function automatic rx_tag_t successor(rx_tag_t tag);
    rx_tag_t next;
    next        = tag;
    next.relock = 0;
    next.word   = (tag.word == WORDI_W'(ROW_WORDS_TB - 1)) ? '0 : tag.word + 1'b1;
    if (tag.word == WORDI_W'(ROW_WORDS_TB - 1)) next.row = tag.row + 1'b1;
    return next;
  endfunction

  // ==========================================================================
  // Output checks
  // ==========================================================================

  int                    out_count;
  int                    queue_peak;
  bit [RX_OUT_LATENCY:0] read_history;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_history <= '0;
    end else begin
      read_history <= {read_history[RX_OUT_LATENCY-1:0], rd_valid};
      if (rx_valid !== read_history[RX_OUT_LATENCY-1])
        fail("output valid is not at the fixed latency");
      if (narrow_rx_valid !== rx_valid) fail("narrow instance output differs");
      if (rx_valid) check_output();
    end
  end

  task automatic check_output();
    rx_tag_t tag;
    word_t   want;
    tag  = aligned_tags[out_count];
    want = aligned_data[out_count];
    if (tag.word == WORDI_W'(95)) want[127:0] = '0;
    if (tag.word >= WORDI_W'(96)) want = '0;
    if (rx_data !== want) fail($sformatf("data of output word %0d", out_count));
    if (rx_sof !== (tag.word == 0 && tag.row[1:0] == 0))
      fail($sformatf("start of frame of output word %0d", out_count));
    if (rx_in_frame !== tag.in_frame) fail($sformatf("in_frame of output word %0d", out_count));
    if (narrow_rx_data !== rx_data || narrow_rx_sof !== rx_sof || narrow_rx_in_frame !== rx_in_frame)
      fail("narrow instance output differs");
    out_count++;
  endtask

  // ==========================================================================
  // Counter model
  // ==========================================================================

  longint       live_model          [CNT_NUM];
  longint       snap_model          [CNT_NUM];
  longint       narrow_live         [CNT_NUM];
  longint       narrow_snap         [CNT_NUM];
  bit     [2:0] sat_expected;
  bit     [2:0] narrow_sat_expected;
  int           sat_pulses;
  int           snapshots;

  function automatic void increments(cnt_evt_t e, output longint inc[CNT_NUM]);
    inc[0] = e.corr_ones;
    inc[1] = e.corr_zeros;
    inc[2] = e.uncorr_inner;
    inc[3] = e.uncorr_outer;
    for (int i = 0; i < 6; i++) inc[4+i] = e.corr_iter[i];
    inc[10] = e.chien_defer;
    inc[11] = e.flip_defer;
    inc[12] = e.blk_decoded;
    inc[13] = e.blk_undecoded;
    inc[14] = e.blk_cut;
    inc[15] = e.blk_clean;
  endfunction

  function automatic bit model_step(ref longint live[CNT_NUM], ref longint snap[CNT_NUM],
                                    input longint inc[CNT_NUM], input bit take, input int width);
    longint top;
    bit     reached;
    top     = (longint'(1) << width) - 1;
    reached = 0;
    for (int i = 0; i < CNT_NUM; i++) begin
      longint next;
      if (take) begin
        snap[i] = live[i];
        next    = inc[i];
      end else begin
        next = live[i] + inc[i];
        if (next > top) next = top;
      end
      if (next == top && live[i] != top) reached = 1;
      live[i] = next;
    end
    return reached;
  endfunction

  // Events take one register more than a snapshot request before they count,
  // so the model pairs a snapshot with the previous cycle's events. The
  // saturation pulse leaves two edges after the model step that finds it.
  longint snap_history  [      2] [CNT_NUM];
  longint narrow_history[      2] [CNT_NUM];
  longint inc_prev      [CNT_NUM];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (live_model[i]) begin
        live_model[i]  = 0;
        snap_model[i]  = 0;
        narrow_live[i] = 0;
        narrow_snap[i] = 0;
      end
      foreach (snap_history[d, i]) begin
        snap_history[d][i]   = 0;
        narrow_history[d][i] = 0;
      end
      foreach (inc_prev[i]) inc_prev[i] = 0;
      sat_expected        = '0;
      narrow_sat_expected = '0;
    end else begin
      longint inc[CNT_NUM];
      if (saturated !== sat_expected[1]) fail("saturation pulse of the full-width counters");
      if (narrow_saturated !== narrow_sat_expected[1])
        fail("saturation pulse of the narrow counters");
      if (narrow_saturated) sat_pulses++;
      for (int i = 0; i < CNT_NUM; i++) begin
        if (counters[i] !== CNT_W'(snap_history[0][i])) fail($sformatf("counter %0d", i));
        if (narrow_counters[i] !== NARROW_W'(narrow_history[0][i]))
          fail($sformatf("narrow counter %0d", i));
      end
      sat_expected = {
        sat_expected[1:0], model_step(live_model, snap_model, inc_prev, snapshot, CNT_W)
      };
      narrow_sat_expected = {
        narrow_sat_expected[1:0], model_step(narrow_live, narrow_snap, inc_prev, snapshot, NARROW_W)
      };
      increments(evt, inc);
      inc_prev          = inc;
      snap_history[1]   = snap_history[0];
      narrow_history[1] = narrow_history[0];
      snap_history[0]   = snap_model;
      narrow_history[0] = narrow_snap;
      if (snapshot) snapshots++;
    end
  end

  int evt_percent;
  int snapshot_percent;

  always @(negedge clk) begin
    cnt_evt_t e;
    e = cnt_evt_t'({$urandom(), $urandom(), $urandom()});
    evt      <= ($urandom_range(99) < evt_percent) ? e : '0;
    snapshot <= ($urandom_range(999) < snapshot_percent);
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic reset_all();
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (3) @(negedge clk);
    rst_n       <= 1'b1;
    align_valid <= 1'b0;
    rd_valid    <= 1'b0;
    aligned_tags.delete();
    aligned_data.delete();
    read_due.delete();
    change_words.delete();
    aligned_count      = 0;
    read_count         = 0;
    out_count          = 0;
    pos_row            = $urandom_range(7);
    pos_word           = $urandom_range(101);
    stream_in_frame    = 1'($urandom());
    words_since_change = 0;
  endtask

  task automatic drain_reads();
    while (out_count < read_count || read_due.size() > 0) begin
      @(negedge clk);
      align_valid <= 1'b0;
      rd_valid    <= 1'b0;
      if (read_due.size() > 0 && read_due[0] == cycle) begin
        void'(read_due.pop_front());
        rd_valid <= 1'b1;
        rd_data  <= aligned_data[read_count];
        read_count++;
      end
    end
    repeat (RX_OUT_LATENCY + 2) @(negedge clk);
  endtask

  initial begin
    cycle            = 0;
    rst_n            = 1'b0;
    align_valid      = 1'b0;
    align_tag        = '0;
    rd_valid         = 1'b0;
    rd_data          = '0;
    evt_percent      = 50;
    snapshot_percent = 5;
    gap_percent      = 0;
    changes          = 0;
    queue_peak       = 0;
    sat_pulses       = 0;
    snapshots        = 0;
    repeat (4) @(negedge clk);

    // Full rate, changes as dense as the aligner allows
    reset_all();
    change_percent = 100;
    send_words(DELAY + 6000);
    drain_reads();
    if (out_count != 6000) fail("output word count at full rate");

    // Reset under traffic, then gaps and sparse changes past the index wrap
    reset_all();
    gap_percent      = 20;
    change_percent   = 1;
    snapshot_percent = 50;
    send_words(DELAY + 5000);
    reset_all();
    gap_percent    = 15;
    change_percent = 2;
    send_words(DELAY + 9000);
    drain_reads();
    if (out_count != 9000) fail("output word count with gaps");

    if (changes < 20) fail("too few tag changes");
    if (sat_pulses < 10) fail("too few saturation pulses");
    if (snapshots < 100) fail("too few snapshots");
    if (queue_peak < 6) fail("tag change queue never came near its bound");
    $display("tb_zf_rx_out: %0d tag changes, queue peak %0d, %0d snapshots, %0d saturations",
             changes, queue_peak, snapshots, sat_pulses);
    $display("PASS tb_zf_rx_out");
    $finish;
  end

endmodule
