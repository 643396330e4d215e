// ============================================================================
// zf_rx_align.sv
// Receive frame alignment, flywheel, descrambling and tags
// ============================================================================

module zf_rx_align
  import zf_pkg::*;
(
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  input  logic                      i_valid,
  input  word_t                     i_data,
  input  dec_cfg_t                  i_cfg,
  input  logic                      i_descramble_en,
  input  logic     [LOF_TIME_W-1:0] i_lof_time,
  output logic                      o_valid,
  output word_t                     o_data,
  output rx_tag_t                   o_tag,
  output dec_cfg_t                  o_cfg,
  output logic                      o_in_frame,
  output logic                      o_oof,
  output logic                      o_lof,
  output logic                      o_mfas_lock,
  output logic                      o_relock_evt,
  output logic                      o_oof_evt,
  output logic                      o_lof_evt
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  // verilog_format: off
  localparam int FINE_W      = 4;
  localparam int COARSE_W    = OFFSET_W - FINE_W;
  localparam int FINE_SPAN   = 1 << FINE_W;
  localparam int COARSE_BITS = WORD_W + FINE_SPAN - 1;  // 335
  localparam int CAND_W      = $clog2(FRAME_WORDS);
  localparam int BAD_W       = 3;
  localparam int OOF_BAD     = 5;
  localparam int MFAS_MSB    = WORD_W - 1 - FAS_BITS;   // bus bit of the MFAS msb
  // verilog_format: on

  typedef enum logic [1:0] {
    ST_SEARCH  = 2'd0,
    ST_CONFIRM = 2'd1,
    ST_LOCKED  = 2'd2
  } frame_state_t;

  // ==========================================================================
  // Stage 0: input window
  // ==========================================================================

  word_t    window_cur_r;
  word_t    window_prev_r;
  logic     s0_valid_r;
  dec_cfg_t s0_cfg_r;
  logic     s0_descramble_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_cur_r  <= '0;
      window_prev_r <= '0;
    end else if (i_valid) begin
      window_cur_r  <= i_data;
      window_prev_r <= window_cur_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r <= 1'b0;
    end else begin
      s0_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s0_cfg_r        <= i_cfg;
      s0_descramble_r <= i_descramble_en;
    end
  end

  // ==========================================================================
  // Stages 1 and 2: search, data held in step
  // ==========================================================================

  logic [OFFSET_W-1:0] offset_r;
  logic [OFFSET_W-1:0] cand_offset_r;
  logic                search_valid;
  logic                search_found;
  logic [OFFSET_W-1:0] search_offset;
  logic                search_confirm;
  logic                search_fas_good;

  zf_rx_fas_search u_search (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_valid       (s0_valid_r),
    .i_window      ({window_prev_r, window_cur_r}),
    .i_offset      (offset_r),
    .i_cand_offset (cand_offset_r),
    .o_valid       (search_valid),
    .o_found       (search_found),
    .o_found_offset(search_offset),
    .o_confirm     (search_confirm),
    .o_fas_good    (search_fas_good)
  );

  word_t    d1_word_r;
  word_t    d2_word_r;
  dec_cfg_t d1_cfg_r;
  dec_cfg_t d2_cfg_r;
  logic     d1_descramble_r;
  logic     d2_descramble_r;

  always_ff @(posedge i_clk) begin
    d1_word_r       <= window_cur_r;
    d1_cfg_r        <= s0_cfg_r;
    d1_descramble_r <= s0_descramble_r;
    d2_word_r       <= d1_word_r;
    d2_cfg_r        <= d1_cfg_r;
    d2_descramble_r <= d1_descramble_r;
  end

  // ==========================================================================
  // Stage 3: frame control
  // ==========================================================================

  frame_state_t                  state_r;
  frame_state_t                  state_nxt;
  logic         [  OFFSET_W-1:0] offset_nxt;
  logic         [  OFFSET_W-1:0] cand_offset_nxt;
  logic         [    CAND_W-1:0] cand_count_r;
  logic         [    CAND_W-1:0] cand_count_nxt;
  logic         [     BAD_W-1:0] bad_count_r;
  logic         [     BAD_W-1:0] bad_count_nxt;
  logic         [LOF_TIME_W-1:0] frames_r;
  logic         [LOF_TIME_W-1:0] frames_nxt;
  logic         [LOF_TIME_W-1:0] frames_inc;
  logic                          lof_r;
  logic                          lof_nxt;
  logic                          first_r;

  // Frame position of the word in this stage, per word
  logic         [           1:0] row_r;
  logic         [           1:0] row_nxt;
  logic         [   WORDI_W-1:0] word_r;
  logic         [   WORDI_W-1:0] word_nxt;
  logic         [           1:0] flywheel_row;
  logic         [   WORDI_W-1:0] flywheel_word;
  logic                          flywheel_start;

  logic                          declare_if;
  logic                          relock_nxt;
  logic                          oof_evt_nxt;
  logic                          lof_evt_nxt;

  // Flywheel
  always_comb begin
    if (word_r == WORDI_W'(ROW_WORDS - 1)) begin
      flywheel_word = '0;
      flywheel_row  = row_r + 2'd1;
    end else begin
      flywheel_word = word_r + WORDI_W'(1);
      flywheel_row  = row_r;
    end
    flywheel_start = (flywheel_row == '0) && (flywheel_word == '0);
  end

  // Search, confirm and in-frame checks
  always_comb begin
    state_nxt       = state_r;
    offset_nxt      = offset_r;
    cand_offset_nxt = cand_offset_r;
    cand_count_nxt  = cand_count_r;
    bad_count_nxt   = bad_count_r;
    declare_if      = 1'b0;
    relock_nxt      = 1'b0;
    oof_evt_nxt     = 1'b0;

    unique case (state_r)
      ST_SEARCH: begin
        if (search_found) begin
          cand_offset_nxt = search_offset;
          cand_count_nxt  = '0;
          state_nxt       = ST_CONFIRM;
        end
      end
      ST_CONFIRM: begin
        cand_count_nxt = cand_count_r + CAND_W'(1);
        if (cand_count_r == CAND_W'(FRAME_WORDS - 1)) begin
          if (search_confirm) begin
            declare_if    = 1'b1;
            relock_nxt    = !(cand_offset_r == offset_r && flywheel_start);
            offset_nxt    = cand_offset_r;
            bad_count_nxt = '0;
            state_nxt     = ST_LOCKED;
          end else begin
            state_nxt = ST_SEARCH;
          end
        end
      end
      ST_LOCKED: begin
        if (flywheel_start) begin
          if (search_fas_good) begin
            bad_count_nxt = '0;
          end else if (bad_count_r == BAD_W'(OOF_BAD - 1)) begin
            bad_count_nxt = '0;
            oof_evt_nxt   = 1'b1;
            state_nxt     = ST_SEARCH;
          end else begin
            bad_count_nxt = bad_count_r + BAD_W'(1);
          end
        end
      end
      default: begin
        state_nxt = ST_SEARCH;
      end
    endcase

    if (relock_nxt) begin
      row_nxt  = '0;
      word_nxt = '0;
    end else begin
      row_nxt  = flywheel_row;
      word_nxt = flywheel_word;
    end
  end

  // Loss of frame: frame periods since the last change of the in-frame state
  always_comb begin
    frames_inc  = (frames_r == '1) ? frames_r : frames_r + LOF_TIME_W'(1);
    frames_nxt  = frames_r;
    lof_nxt     = lof_r;
    lof_evt_nxt = 1'b0;
    if (first_r || declare_if || oof_evt_nxt) begin
      frames_nxt = '0;
    end else if (flywheel_start && (lof_r == (state_r == ST_LOCKED))) begin
      frames_nxt = frames_inc;
      if (frames_inc >= i_lof_time) begin
        lof_nxt     = !lof_r;
        lof_evt_nxt = !lof_r;
      end
    end
  end

  // Registered per word
  logic     w_valid_r;
  word_t    w_cur_r;
  word_t    w_prev_r;
  logic     w_start_r;
  logic     w_relock_r;
  logic     w_in_frame_r;
  logic     w_oof_evt_r;
  logic     w_lof_evt_r;
  dec_cfg_t w_cfg_r;
  logic     w_descramble_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= ST_SEARCH;
      offset_r      <= '0;
      cand_offset_r <= '0;
      cand_count_r  <= '0;
      bad_count_r   <= '0;
      frames_r      <= '0;
      lof_r         <= 1'b0;
      first_r       <= 1'b1;
      row_r         <= 2'(FRAME_ROWS - 1);
      word_r        <= WORDI_W'(ROW_WORDS - 1);
      w_start_r     <= 1'b0;
      w_relock_r    <= 1'b0;
      w_in_frame_r  <= 1'b0;
      w_oof_evt_r   <= 1'b0;
      w_lof_evt_r   <= 1'b0;
      w_cur_r       <= '0;
      w_prev_r      <= '0;
    end else if (search_valid) begin
      state_r       <= state_nxt;
      offset_r      <= offset_nxt;
      cand_offset_r <= cand_offset_nxt;
      cand_count_r  <= cand_count_nxt;
      bad_count_r   <= bad_count_nxt;
      frames_r      <= frames_nxt;
      lof_r         <= lof_nxt;
      first_r       <= 1'b0;
      row_r         <= row_nxt;
      word_r        <= word_nxt;
      w_start_r     <= (row_nxt == '0) && (word_nxt == '0);
      w_relock_r    <= relock_nxt;
      w_in_frame_r  <= (state_nxt == ST_LOCKED);
      w_oof_evt_r   <= oof_evt_nxt;
      w_lof_evt_r   <= lof_evt_nxt;
      w_cur_r       <= d2_word_r;
      w_prev_r      <= w_cur_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
    end else begin
      w_valid_r <= search_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (search_valid) begin
      w_cfg_r        <= d2_cfg_r;
      w_descramble_r <= d2_descramble_r;
    end
  end

  // ==========================================================================
  // Stage 4: coarse shift by multiples of 16
  // ==========================================================================

  logic     [   2*WORD_W-1:0] window;
  logic     [   COARSE_W-1:0] coarse;
  logic     [COARSE_BITS-1:0] a_bits_r;
  logic     [     FINE_W-1:0] a_fine_r;
  logic                       a_valid_r;
  logic     [            1:0] a_row_r;
  logic     [    WORDI_W-1:0] a_word_r;
  logic                       a_start_r;
  logic                       a_relock_r;
  logic                       a_in_frame_r;
  logic                       a_oof_evt_r;
  logic                       a_lof_evt_r;
  logic                       a_lof_r;
  dec_cfg_t                   a_cfg_r;

  assign window = {w_prev_r, w_cur_r};
  assign coarse = offset_r[OFFSET_W-1:FINE_W];

  // A shift instead of a part-select keeps the unused codes 20 to 31 inside
  // the window. Only the top COARSE_BITS bits of the result are read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2*WORD_W-1:0] coarse_shifted;
  /* verilator lint_on UNUSEDSIGNAL */

  assign coarse_shifted = window << (FINE_SPAN * coarse);

  always_ff @(posedge i_clk) begin
    a_bits_r     <= coarse_shifted[2*WORD_W-1-:COARSE_BITS];
    a_fine_r     <= offset_r[FINE_W-1:0];
    a_row_r      <= row_r;
    a_word_r     <= word_r;
    a_start_r    <= w_start_r;
    a_relock_r   <= w_relock_r;
    a_in_frame_r <= w_in_frame_r;
    a_oof_evt_r  <= w_oof_evt_r;
    a_lof_evt_r  <= w_lof_evt_r;
    a_lof_r      <= lof_r;
    a_cfg_r      <= w_cfg_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
    end else begin
      a_valid_r <= w_valid_r;
    end
  end

  // ==========================================================================
  // Stage 5: fine shift, descrambler pattern alongside
  // ==========================================================================

  word_t                  b_word_r;
  logic                   b_valid_r;
  logic     [        1:0] b_row_r;
  logic     [WORDI_W-1:0] b_word_index_r;
  logic                   b_start_r;
  logic                   b_relock_r;
  logic                   b_in_frame_r;
  logic                   b_oof_evt_r;
  logic                   b_lof_evt_r;
  logic                   b_lof_r;
  dec_cfg_t               b_cfg_r;
  word_t                  pattern;

  zf_rx_descrambler u_descrambler (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_valid      (w_valid_r),
    .i_frame_start(w_start_r),
    .i_enable     (w_descramble_r),
    .o_pattern    (pattern)
  );

  always_ff @(posedge i_clk) begin
    b_word_r       <= a_bits_r[COARSE_BITS-1-int'(a_fine_r)-:WORD_W];
    b_row_r        <= a_row_r;
    b_word_index_r <= a_word_r;
    b_start_r      <= a_start_r;
    b_relock_r     <= a_relock_r;
    b_in_frame_r   <= a_in_frame_r;
    b_oof_evt_r    <= a_oof_evt_r;
    b_lof_evt_r    <= a_lof_evt_r;
    b_lof_r        <= a_lof_r;
    b_cfg_r        <= a_cfg_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= a_valid_r;
    end
  end

  // ==========================================================================
  // Stage 6: descramble, multiframe and outputs
  // ==========================================================================

  word_t plain;
  logic  mfas_half;
  logic  mfas_locked;
  logic  mfas_relock;

  assign plain = b_word_r ^ pattern;

  zf_rx_mfas u_mfas (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_valid       (b_valid_r),
    .i_frame_start (b_start_r),
    .i_frame_relock(b_relock_r),
    .i_in_frame    (b_in_frame_r),
    .i_mfas        (plain[MFAS_MSB-:MFAS_W]),
    .o_half        (mfas_half),
    .o_locked      (mfas_locked),
    .o_relock      (mfas_relock)
  );

  always_ff @(posedge i_clk) begin
    o_data         <= plain;
    o_tag.row      <= {mfas_half, b_row_r};
    o_tag.word     <= b_word_index_r;
    o_tag.in_frame <= b_in_frame_r && mfas_locked;
    o_tag.relock   <= b_relock_r || mfas_relock;
    o_cfg          <= b_cfg_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid      <= 1'b0;
      o_in_frame   <= 1'b0;
      o_oof        <= 1'b1;
      o_lof        <= 1'b0;
      o_mfas_lock  <= 1'b0;
      o_relock_evt <= 1'b0;
      o_oof_evt    <= 1'b0;
      o_lof_evt    <= 1'b0;
    end else begin
      o_valid      <= b_valid_r;
      o_relock_evt <= b_valid_r && (b_relock_r || mfas_relock);
      o_oof_evt    <= b_valid_r && b_oof_evt_r;
      o_lof_evt    <= b_valid_r && b_lof_evt_r;
      if (b_valid_r) begin
        o_in_frame  <= b_in_frame_r;
        o_oof       <= !b_in_frame_r;
        o_lof       <= b_lof_r;
        o_mfas_lock <= mfas_locked;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The reset also stands in the antecedent because disable iff reads its
  // new value at the edge that ends it, where a word offered in the last
  // reset cycle, and never taken, would start an attempt.
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_rst_n |-> ##ALIGN_LATENCY o_valid);
  a_no_extra_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(
    i_valid, ALIGN_LATENCY
  ));
  a_offset_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    offset_r < OFFSET_W'(WORD_W) && cand_offset_r < OFFSET_W'(WORD_W));
  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {ST_SEARCH, ST_CONFIRM, ST_LOCKED});
  a_bad_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_count_r < BAD_W'(OOF_BAD));
  a_word_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_r < WORDI_W'(ROW_WORDS));
  a_relock_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && o_tag.relock |-> o_tag.word == '0 && o_tag.row[1:0] == '0);
  a_tag_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && o_tag.in_frame |-> o_in_frame && o_mfas_lock);
  a_oof_complement :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_oof == !o_in_frame);
  a_events_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && (o_oof_evt || o_relock_evt) |-> o_tag.word == '0 && o_tag.row[1:0] == '0);
`endif

endmodule
