// ============================================================================
// zf_tx.sv
// Transmit framer, inner and outer encoders, scrambler
// ============================================================================

module zf_tx
  import zf_pkg::*;
(
  input  logic  i_clk,
  input  logic  i_rst_n,
  input  logic  i_valid,
  input  word_t i_data,
  input  logic  i_sof,
  input  logic  i_scramble_en,
  input  logic  i_fec_en,
  output logic  o_valid,
  output word_t o_data,
  output logic  o_locked,
  output logic  o_sof_err_evt
);

  localparam int LAST_WORD = ROW_WORDS - 1;
  localparam int BANKS = 3;  // consecutive words use different banks
  localparam int BANK_ROWS_W = 5;  // store words of a row in one bank, 0..31
  localparam int FILL_W = 10;
  localparam int N0_W = 18;
  localparam int COL_W = 10;
  localparam int IN_PAR_WORD = 98;
  localparam int OUT_PAR_WORD = 96;  // first word of outer parity only
  localparam int ROW_CW = OUT_CW / BLOCK_ROWS;
  localparam int PAR_SHORT    = (WORD_W - (PAYLOAD_BITS - (PAYLOAD_WORDS - 1) * WORD_W)) / ROW_CW;  // 16

  // The upper half of the inner states encodes every word a second time,
  // read back from the store TX_LAG words after it was written. A lag of
  // 2 mod 3 puts that read in the bank that neither the output read nor the
  // write uses. The half then loads its parity into the held register after
  // row 3's parity has been read and before row 4's is due, which holds for
  // lags of 407 to 503 words.
  localparam int TX_LAG = 458;

  typedef logic [IN_CW/2-1:0][IN_PAR-1:0] half_parity_t;

  // First column of a stored word and the phase of its first bit in that
  // column, in steps of 64 bits
  typedef struct packed {
    logic [COL_W-1:0] column;
    logic [1:0]       phase;
  } place_t;

  function automatic place_t word_place(logic [ROW_W-1:0] row, logic [WORDI_W-1:0] word);
    logic [N0_W-1:0] start;
    start = '0;
    for (int r = 0; r < BLOCK_ROWS; r++) begin
      if (row == ROW_W'(r)) start = N0_W'(r * PAYLOAD_BITS);
    end
    start = start + (N0_W'(word) << 8) + (N0_W'(word) << 6);
    return start[N0_W-1:6];
  endfunction

  // ==========================================================================
  // Frame counter
  // ==========================================================================

  logic                   locked_r;
  logic [            1:0] frow_r;
  logic [    WORDI_W-1:0] word_r;
  logic [     MFAS_W-1:0] mfas_r;
  logic [BANK_ROWS_W-1:0] word_div3_r;
  logic [            1:0] word_mod3_r;
  logic [     FILL_W-1:0] fill_r;
  logic                   sof_err_r;

  logic                   accept;
  logic                   at_frame_start;
  logic                   scramble_frame_r;
  logic                   fec_frame_r;
  logic                   word_scramble_en;
  logic                   word_fec_en;

  assign accept           = i_valid && (locked_r || i_sof);
  assign at_frame_start   = !locked_r || ((frow_r == '0) && (word_r == '0));

  // The enables are taken with the first word of each frame and travel with
  // the words, so a frame is never split between two settings.
  assign word_scramble_en = at_frame_start ? i_scramble_en : scramble_frame_r;
  assign word_fec_en      = at_frame_start ? i_fec_en : fec_frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scramble_frame_r <= 1'b1;
      fec_frame_r      <= 1'b1;
    end else if (accept) begin
      scramble_frame_r <= word_scramble_en;
      fec_frame_r      <= word_fec_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locked_r    <= 1'b0;
      frow_r      <= '0;
      word_r      <= '0;
      mfas_r      <= '0;
      word_div3_r <= '0;
      word_mod3_r <= '0;
      fill_r      <= '0;
      sof_err_r   <= 1'b0;
    end else begin
      sof_err_r <= i_valid && i_sof && locked_r && !at_frame_start;
      if (accept) begin
        locked_r <= 1'b1;
        if (fill_r != FILL_W'(BLOCK_WORDS)) fill_r <= fill_r + 1'b1;
        if (!locked_r) begin
          frow_r      <= '0;
          word_r      <= WORDI_W'(1);
          mfas_r      <= '0;
          word_div3_r <= '0;
          word_mod3_r <= 2'd1;
        end else if (word_r == WORDI_W'(LAST_WORD)) begin
          word_r      <= '0;
          word_div3_r <= '0;
          word_mod3_r <= '0;
          frow_r      <= frow_r + 1'b1;
          if (frow_r == 2'(FRAME_ROWS - 1)) mfas_r <= mfas_r + 1'b1;
        end else begin
          word_r <= word_r + 1'b1;
          if (word_mod3_r == 2'(BANKS - 1)) begin
            word_mod3_r <= '0;
            word_div3_r <= word_div3_r + 1'b1;
          end else begin
            word_mod3_r <= word_mod3_r + 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Lagged position
  // ==========================================================================

  // Row and word of the word read back for the upper encoder half. The
  // counter starts at block row 0 word 0 once TX_LAG words have entered.
  logic                   lag_live;
  logic [      ROW_W-1:0] lag_row_r;
  logic [    WORDI_W-1:0] lag_word_r;
  logic [BANK_ROWS_W-1:0] lag_div3_r;
  logic [            1:0] lag_mod3_r;

  assign lag_live = fill_r >= FILL_W'(TX_LAG);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lag_row_r  <= '0;
      lag_word_r <= '0;
      lag_div3_r <= '0;
      lag_mod3_r <= '0;
    end else if (accept && lag_live) begin
      if (lag_word_r == WORDI_W'(LAST_WORD)) begin
        lag_row_r  <= lag_row_r + 1'b1;
        lag_word_r <= '0;
        lag_div3_r <= '0;
        lag_mod3_r <= '0;
      end else begin
        lag_word_r <= lag_word_r + 1'b1;
        if (lag_mod3_r == 2'(BANKS - 1)) begin
          lag_mod3_r <= '0;
          lag_div3_r <= lag_div3_r + 1'b1;
        end else begin
          lag_mod3_r <= lag_mod3_r + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // FAS and MFAS insertion
  // ==========================================================================

  word_t framed;

  always_comb begin
    framed = i_data;
    if (at_frame_start) framed[WORD_W-1-:FAS_BITS+MFAS_W] = {FAS_PATTERN, mfas_r};
  end

  logic                    a_valid_r;
  logic                    a_out_r;
  word_t                   a_data_r;
  logic  [            1:0] a_frow_r;
  logic  [    WORDI_W-1:0] a_word_r;
  logic                    a_block_half_r;
  logic                    a_scramble_en_r;
  logic                    a_fec_en_r;
  logic  [BANK_ROWS_W-1:0] a_word_div3_r;
  logic  [            1:0] a_word_mod3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
      a_out_r   <= 1'b0;
    end else begin
      a_valid_r <= accept;
      a_out_r   <= accept && (fill_r == FILL_W'(BLOCK_WORDS));
    end
  end

  always_ff @(posedge i_clk) begin
    a_data_r        <= framed;
    a_frow_r        <= locked_r ? frow_r : '0;
    a_word_r        <= locked_r ? word_r : '0;
    a_block_half_r  <= locked_r && mfas_r[0];
    a_scramble_en_r <= word_scramble_en;
    a_fec_en_r      <= word_fec_en;
    a_word_div3_r   <= locked_r ? word_div3_r : '0;
    a_word_mod3_r   <= locked_r ? word_mod3_r : '0;
  end

  logic [ROW_W-1:0] a_row;
  logic             a_stored;

  assign a_row    = {a_block_half_r, a_frow_r};
  assign a_stored = a_word_r < WORDI_W'(PAYLOAD_WORDS);

  // ==========================================================================
  // Inner encoder control
  // ==========================================================================

  // The lower half (codewords 0 to 127) encodes the words as they enter. Its
  // step is decided in the input cycle, so the states update at the end of
  // the word's store cycle.
  logic   [  ROW_W-1:0] in_row;
  logic   [WORDI_W-1:0] in_word;
  place_t               in_place;
  logic                 in_payload;
  logic                 in_blk_start;
  logic                 lower_clear_r;
  logic                 lower_step1_r;
  logic                 lower_step2_r;
  logic   [        1:0] lower_phase_r;
  logic   [        7:0] lower_base_r;

  assign in_row       = locked_r ? {mfas_r[0], frow_r} : '0;
  assign in_word      = locked_r ? word_r : '0;
  assign in_place     = word_place(in_row, in_word);
  assign in_payload   = accept && (in_word < WORDI_W'(PAYLOAD_WORDS));
  assign in_blk_start = (in_row == '0) && (in_word == '0);

  zf_inner_step #(
    .COL_W(COL_W)
  ) u_lower_step (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_valid    (in_payload),
    .i_blk_start(in_blk_start),
    .i_column   (in_place.column),
    .i_phase    (in_place.phase),
    .o_clear    (lower_clear_r),
    .o_step1    (lower_step1_r),
    .o_step2    (lower_step2_r),
    .o_phase    (lower_phase_r),
    .o_base     (lower_base_r)
  );

  // The upper half takes the lagged word, read in the store cycle, and its
  // states update at the end of the next cycle.
  logic                     a_lag_valid_r;
  logic   [      ROW_W-1:0] a_lag_row_r;
  logic   [    WORDI_W-1:0] a_lag_word_r;
  logic   [BANK_ROWS_W-1:0] a_lag_div3_r;
  logic   [            1:0] a_lag_mod3_r;
  logic                     lag_stored;
  place_t                   lag_place;
  logic                     lag_blk_start;
  logic                     upper_clear_r;
  logic                     upper_step1_r;
  logic                     upper_step2_r;
  logic   [            1:0] upper_phase_r;
  logic   [            7:0] upper_base_r;
  logic                     upper_short_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_lag_valid_r <= 1'b0;
    end else begin
      a_lag_valid_r <= accept && lag_live;
    end
  end

  always_ff @(posedge i_clk) begin
    a_lag_row_r  <= lag_row_r;
    a_lag_word_r <= lag_word_r;
    a_lag_div3_r <= lag_div3_r;
    a_lag_mod3_r <= lag_mod3_r;
  end

  assign lag_stored    = a_lag_valid_r && (a_lag_word_r < WORDI_W'(PAYLOAD_WORDS));
  assign lag_place     = word_place(a_lag_row_r, a_lag_word_r);
  assign lag_blk_start = (a_lag_row_r == '0) && (a_lag_word_r == '0);

  zf_inner_step #(
    .COL_W(COL_W)
  ) u_upper_step (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_valid    (lag_stored),
    .i_blk_start(lag_blk_start),
    .i_column   (lag_place.column),
    .i_phase    (lag_place.phase),
    .o_clear    (upper_clear_r),
    .o_step1    (upper_step1_r),
    .o_step2    (upper_step2_r),
    .o_phase    (upper_phase_r),
    .o_base     (upper_base_r)
  );

  always_ff @(posedge i_clk) begin
    upper_short_r <= a_lag_word_r == WORDI_W'(PAYLOAD_WORDS - 1);
  end

  // ==========================================================================
  // Transmit store
  // ==========================================================================

  word_t row_word;
  word_t lag_data;

  zf_tx_store u_store (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_rd      (a_valid_r && a_stored),
    .i_rd_bank (a_word_mod3_r),
    .i_rd_addr ({a_row, a_word_div3_r}),
    .i_wr_data (a_data_r),
    .i_lag     (lag_stored),
    .i_lag_bank(a_lag_mod3_r),
    .i_lag_addr({a_lag_row_r, a_lag_div3_r}),
    .o_rd_data (row_word),
    .o_lag_data(lag_data)
  );

  // ==========================================================================
  // Inner encoder
  // ==========================================================================

  half_parity_t lower_parity;
  half_parity_t upper_parity;

  zf_inner_enc #(
    .HALF(1'b0)
  ) u_inner_lower (
    .i_clk   (i_clk),
    .i_clear (lower_clear_r),
    .i_step1 (lower_step1_r),
    .i_step2 (lower_step2_r),
    .i_short (a_word_r == WORDI_W'(PAYLOAD_WORDS - 1)),
    .i_phase (lower_phase_r),
    .i_base  (lower_base_r),
    .i_data  (a_data_r),
    .o_parity(lower_parity)
  );

  zf_inner_enc #(
    .HALF(1'b1)
  ) u_inner_upper (
    .i_clk   (i_clk),
    .i_clear (upper_clear_r),
    .i_step1 (upper_step1_r),
    .i_step2 (upper_step2_r),
    .i_short (upper_short_r),
    .i_phase (upper_phase_r),
    .i_base  (upper_base_r),
    .i_data  (lag_data),
    .o_parity(upper_parity)
  );

  // ==========================================================================
  // Output word assembly
  // ==========================================================================

  logic               b_valid_r;
  logic               b_out_r;
  logic [        1:0] b_frow_r;
  logic [WORDI_W-1:0] b_word_r;
  logic               b_fec_en_r;
  logic               b_scramble_en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
      b_out_r   <= 1'b0;
    end else begin
      b_valid_r <= a_valid_r;
      b_out_r   <= a_out_r;
    end
  end

  always_ff @(posedge i_clk) begin
    b_frow_r        <= a_frow_r;
    b_word_r        <= a_word_r;
    b_fec_en_r      <= a_fec_en_r;
    b_scramble_en_r <= a_scramble_en_r;
  end

  // Held parity words are read in order, four in each row. Word 98 of a row
  // reads an even held word.
  logic  held_shift;
  word_t held_word;

  assign held_shift = b_valid_r && (b_word_r >= WORDI_W'(IN_PAR_WORD));

  zf_tx_held u_held (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_load_lower  (lower_clear_r),
    .i_load_upper  (upper_clear_r),
    .i_lower_parity(lower_parity),
    .i_upper_parity(upper_parity),
    .i_shift       (held_shift),
    .i_odd         (b_word_r[0]),
    .o_word        (held_word)
  );

  logic                b_stored;
  logic  [OUT_PAR-1:0] outer_rem [ROW_CW];
  word_t               line_word;

  assign b_stored = b_word_r < WORDI_W'(PAYLOAD_WORDS);

  zf_outer_enc u_outer (
    .i_clk      (i_clk),
    .i_valid    (b_valid_r && b_stored),
    .i_row_start(b_word_r == '0),
    .i_short    (b_word_r == WORDI_W'(PAYLOAD_WORDS - 1)),
    .i_data     (row_word),
    .o_rem      (outer_rem)
  );

  // Outer parity bit k of codeword j is row bit 8(3824+k)+j, degree 95-k.
  always_comb begin
    line_word = '0;
    if (b_stored) begin
      line_word = row_word;
      if (b_word_r == WORDI_W'(PAYLOAD_WORDS - 1)) begin
        for (int k = 0; k < PAR_SHORT; k++) begin
          for (int j = 0; j < ROW_CW; j++) begin
            line_word[WORD_W-1-(WORD_W-ROW_CW*PAR_SHORT)-ROW_CW*k-j] =
                b_fec_en_r && outer_rem[j][OUT_PAR-1-k];
          end
        end
      end
    end else if (b_word_r < WORDI_W'(IN_PAR_WORD)) begin
      for (int m = 0; m < WORD_W / ROW_CW; m++) begin
        for (int j = 0; j < ROW_CW; j++) begin
          if (b_word_r == WORDI_W'(OUT_PAR_WORD)) begin
            line_word[WORD_W-1-ROW_CW*m-j] = b_fec_en_r && outer_rem[j][OUT_PAR-1-PAR_SHORT-m];
          end else begin
            line_word[WORD_W-1-ROW_CW*m-j] =
                b_fec_en_r && outer_rem[j][OUT_PAR-1-PAR_SHORT-WORD_W/ROW_CW-m];
          end
        end
      end
    end else if (b_fec_en_r) begin
      line_word = held_word;
    end
  end

  // ==========================================================================
  // Scrambler and line register
  // ==========================================================================

  logic  c_valid_r;
  logic  c_out_r;
  logic  c_frame_start_r;
  logic  c_scramble_en_r;
  word_t c_data_r;
  word_t scrambled;
  logic  line_valid_r;
  word_t line_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
      c_out_r   <= 1'b0;
    end else begin
      c_valid_r <= b_valid_r;
      c_out_r   <= b_out_r;
    end
  end

  always_ff @(posedge i_clk) begin
    c_frame_start_r <= (b_frow_r == '0) && (b_word_r == '0);
    c_data_r        <= line_word;
    c_scramble_en_r <= b_scramble_en_r;
  end

  zf_scrambler u_scrambler (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_valid      (c_valid_r),
    .i_frame_start(c_frame_start_r),
    .i_enable     (c_scramble_en_r),
    .i_data       (c_data_r),
    .o_data       (scrambled)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_valid_r <= 1'b0;
    end else begin
      line_valid_r <= c_valid_r && c_out_r;
    end
  end

  always_ff @(posedge i_clk) begin
    line_data_r <= scrambled;
  end

  assign o_valid       = line_valid_r;
  assign o_data        = line_data_r;
  assign o_locked      = locked_r;
  assign o_sof_err_evt = sof_err_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef ZF_NO_ASSERT
  a_input_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_valid, i_valid && i_sof}))
  else $error("zf_tx: unknown valid or start of frame");

  a_output_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
    {o_valid, o_sof_err_evt, o_locked}
  ))
  else $error("zf_tx: unknown output control");
`endif

endmodule
