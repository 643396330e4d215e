// ============================================================================
// zf_rx_map.sv
// Line-rate inner and outer syndromes of each block
// ============================================================================

module zf_rx_map
  import zf_pkg::*;
  import zf_gf_pow_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic                  i_valid,
  input  word_t                 i_data,
  input  rx_tag_t               i_tag,
  input  dec_cfg_t              i_cfg,
  input  rx_addr_t              i_wr_addr,
  output logic                  o_word_valid,
  output logic                  o_word_relock,
  output logic                  o_blk_valid,
  output logic                  o_blk_admit,
  output dec_cfg_t              o_blk_cfg,
  output rx_addr_t              o_blk_base,
  output in_syn_t  [ IN_CW-1:0] o_syn_in,
  output out_syn_t [OUT_CW-1:0] o_syn_out
);

  localparam int UNIT_BITS = 64;  // every word starts on a multiple of 64 stream bits
  localparam int UNIT_W = 12;  // block stream index of a word start, in units
  localparam int WORD_UNITS = WORD_W / UNIT_BITS;  // 5
  localparam int COL_W = 10;  // inner column 0..955
  localparam int LAST_WORD = ROW_WORDS - 1;
  localparam int OUTER_WORDS = 98;  // words 0..97 carry outer bits
  localparam int IN_PAR_WORD = 98;  // first inner parity word
  localparam int PHASES = 4;
  localparam int STEPS = 3;  // the inner ring moves 0, 1 or 2 columns
  localparam int SLOT_W = 8;
  localparam int PAR_CW = WORD_W / IN_PAR;  // parity codewords a word
  localparam int PAR_CW_W = 3;
  localparam int END_SLOT = (IN_COLS - 1) % IN_CW;  // ring alignment after a block
  localparam int PAR_GROUP_W = 5;  // parity word of the block, 4 r + word - 98

  // ==========================================================================
  // Input register
  // ==========================================================================

  logic     in_valid_r;
  word_t    in_data_r;
  rx_tag_t  in_tag_r;
  dec_cfg_t in_cfg_r;
  rx_addr_t in_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    in_data_r <= i_data;
    in_tag_r  <= i_tag;
    in_cfg_r  <= i_cfg;
    in_addr_r <= i_wr_addr;
  end

  // ==========================================================================
  // Block sequence and admission
  // ==========================================================================

  logic                   expect_valid_r;
  logic     [  ROW_W-1:0] expect_row_r;
  logic     [WORDI_W-1:0] expect_word_r;
  logic                   admit_ok_r;
  rx_addr_t               blk_base_r;

  logic                   blk_first;
  logic                   blk_last;
  logic                   in_sequence;
  logic                   restart;
  logic                   admit_ok_nxt;

  assign blk_first = (in_tag_r.row == '0) && (in_tag_r.word == '0);
  assign blk_last    = (in_tag_r.row == ROW_W'(BLOCK_ROWS - 1))
                       && (in_tag_r.word == WORDI_W'(LAST_WORD));
  assign in_sequence = expect_valid_r && (in_tag_r.row == expect_row_r)
                       && (in_tag_r.word == expect_word_r);
  assign restart = blk_first || !in_sequence;

  assign admit_ok_nxt = (restart ? blk_first : admit_ok_r) && in_tag_r.in_frame && !in_tag_r.relock;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_valid_r <= 1'b0;
      expect_row_r   <= '0;
      expect_word_r  <= '0;
      admit_ok_r     <= 1'b0;
    end else if (in_valid_r) begin
      expect_valid_r <= 1'b1;
      if (in_tag_r.word == WORDI_W'(LAST_WORD)) begin
        expect_row_r  <= in_tag_r.row + 1'b1;
        expect_word_r <= '0;
      end else begin
        expect_row_r  <= in_tag_r.row;
        expect_word_r <= in_tag_r.word + 1'b1;
      end
      admit_ok_r <= admit_ok_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r && blk_first) begin
      blk_base_r <= in_addr_r;
    end
  end

  // ==========================================================================
  // Word position in the inner column stream
  // ==========================================================================

  // The position is computed from the incoming tag and registered with the
  // word, to keep the adders off the path into the lane select.
  logic [UNIT_W-1:0] row_start_unit;
  logic [UNIT_W-1:0] word_start_unit;
  logic [ COL_W-1:0] column;
  logic [       1:0] phase;
  logic              payload;
  logic              payload_short;

  always_comb begin
    row_start_unit = '0;
    for (int r = 0; r < BLOCK_ROWS; r++) begin
      if (i_tag.row == ROW_W'(r)) row_start_unit = UNIT_W'(r * PAYLOAD_BITS / UNIT_BITS);
    end
  end

  assign word_start_unit = row_start_unit + UNIT_W'(i_tag.word) * UNIT_W'(WORD_UNITS);

  always_ff @(posedge i_clk) begin
    column <= word_start_unit[UNIT_W-1:2];
    phase  <= word_start_unit[1:0];
  end

  assign payload       = in_tag_r.word < WORDI_W'(PAYLOAD_WORDS);
  assign payload_short = in_tag_r.word == WORDI_W'(PAYLOAD_WORDS - 1);

  // ==========================================================================
  // Shared column weights
  // ==========================================================================

  // weight_run_r holds a^(e(995-q)) of the last payload column q_last_r, and
  // the weights of this word follow from it by at most two back steps.
  in_syn_t             weight_run_r;
  logic    [COL_W-1:0] q_last_r;
  logic    [COL_W-1:0] q_step;
  in_syn_t             weight_back1;
  in_syn_t             weight_back2;
  in_syn_t             weight_first;
  in_syn_t             weight_second;

  // Product with a^(-e steps) for syndrome s, as a sum of columns
  function automatic gf10_t back_step(gf10_t value, int s, int steps);
    gf10_t result;
    result = '0;
    for (int b = 0; b < IN_M; b++) begin
      if (value[b]) result ^= gf10_alpha(b - (2 * s + 1) * steps);
    end
    return result;
  endfunction

  assign q_step = column - q_last_r;

  always_comb begin
    for (int s = 0; s < IN_T; s++) begin
      weight_back1[s] = back_step(weight_run_r[s], s, 1);
      weight_back2[s] = back_step(weight_run_r[s], s, 2);
      if (blk_first) begin
        weight_first[s] = gf10_alpha((2 * s + 1) * (IN_N - 1));
      end else if (q_step == '0) begin
        weight_first[s] = weight_run_r[s];
      end else if (q_step == COL_W'(1)) begin
        weight_first[s] = weight_back1[s];
      end else begin
        weight_first[s] = weight_back2[s];
      end
      weight_second[s] = back_step(weight_first[s], s, 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < IN_T; s++) weight_run_r[s] <= gf10_alpha((2 * s + 1) * (IN_N - 1));
      q_last_r <= '0;
    end else if (in_valid_r && payload) begin
      weight_run_r <= weight_first;
      q_last_r     <= column;
    end
  end

  // ==========================================================================
  // Ring steps
  // ==========================================================================

  // The inner ring follows the first column of the last payload word
  // (q_last_r). A payload word moves it on by q_step, other words and gaps
  // hold it, and a restart clears it.
  logic              par_word;
  logic [ STEPS-1:0] step;
  logic [PHASES-1:0] phase_at;

  assign par_word = in_tag_r.word >= WORDI_W'(IN_PAR_WORD);

  always_comb begin
    step = '0;
    if (!in_valid_r || !payload) begin
      step[0] = 1'b1;
    end else begin
      for (int k = 0; k < STEPS; k++) begin
        step[k] = q_step == COL_W'(k);
      end
    end
    if (in_valid_r && restart) begin
      step = '0;
    end
    for (int ph = 0; ph < PHASES; ph++) begin
      phase_at[ph] = phase == 2'(ph);
    end
  end

  // ==========================================================================
  // Accumulation stage register
  // ==========================================================================

  logic                       acc_valid_r;
  logic     [      STEPS-1:0] acc_step_r;
  logic                       acc_payload_r;
  logic                       acc_short_r;
  logic     [     PHASES-1:0] acc_phase_r;
  in_syn_t                    acc_weight_first_r;
  in_syn_t                    acc_weight_second_r;
  logic                       acc_par_valid_r;
  logic     [      ROW_W-1:0] acc_row_r;
  logic     [PAR_GROUP_W-1:0] acc_par_group_r;
  logic     [     SLOT_W-1:0] acc_align_r;
  word_t                      acc_data_r;
  logic                       acc_outer_valid_r;
  logic                       acc_row_start_r;
  logic                       acc_row_end_r;
  logic                       acc_last_r;
  logic                       acc_relock_r;
  logic                       acc_admit_r;
  dec_cfg_t                   acc_cfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_valid_r       <= 1'b0;
      acc_step_r        <= '0;
      acc_payload_r     <= 1'b0;
      acc_par_valid_r   <= 1'b0;
      acc_outer_valid_r <= 1'b0;
      acc_last_r        <= 1'b0;
      acc_relock_r      <= 1'b0;
      acc_admit_r       <= 1'b0;
    end else begin
      acc_valid_r       <= in_valid_r;
      acc_step_r        <= step;
      acc_payload_r     <= in_valid_r && payload;
      acc_par_valid_r   <= in_valid_r && par_word;
      acc_outer_valid_r <= in_valid_r && (in_tag_r.word < WORDI_W'(OUTER_WORDS));
      acc_last_r        <= in_valid_r && blk_last;
      acc_relock_r      <= in_valid_r && in_tag_r.relock;
      acc_admit_r       <= admit_ok_nxt && in_cfg_r.decode_en;
    end
  end

  always_ff @(posedge i_clk) begin
    acc_weight_first_r  <= weight_first;
    acc_weight_second_r <= weight_second;
    acc_row_r           <= in_tag_r.row;
    acc_short_r         <= payload_short;
    acc_phase_r         <= phase_at;
    acc_par_group_r     <= {in_tag_r.row, 2'(in_tag_r.word - WORDI_W'(IN_PAR_WORD))};
    acc_align_r         <= q_last_r[SLOT_W-1:0];
    acc_data_r          <= in_data_r;
    acc_row_start_r     <= restart || (in_tag_r.word == '0);
    acc_row_end_r       <= in_tag_r.word == WORDI_W'(OUTER_WORDS - 1);
    acc_cfg_r           <= in_cfg_r;
  end

  // ==========================================================================
  // Syndrome accumulators
  // ==========================================================================

  // The lanes are placed in the accumulation stage from the word register
  // that the outer syndromes and parity read as well, to save a 512-bit lane
  // register.
  logic [IN_CW-1:0] slot_first;
  logic [IN_CW-1:0] slot_second;

  zf_inner_slots u_slots (
    .i_data     (acc_data_r),
    .i_payload  (acc_payload_r),
    .i_short    (acc_short_r),
    .i_phase    (acc_phase_r),
    .i_parity   (acc_par_valid_r),
    .i_par_group(acc_par_group_r),
    .i_align    (acc_align_r),
    .o_first    (slot_first),
    .o_second   (slot_second)
  );

  zf_inner_syn u_inner (
    .i_clk          (i_clk),
    .i_step         (acc_step_r),
    .i_first        (slot_first),
    .i_second       (slot_second),
    .i_weight_first (acc_weight_first_r),
    .i_weight_second(acc_weight_second_r),
    .i_par_valid    (acc_par_valid_r),
    .i_par_shift    (acc_align_r[PAR_CW_W-1:0]),
    .i_par_data     (acc_data_r),
    .o_syn          (o_syn_in)
  );

  zf_outer_syn u_outer (
    .i_clk      (i_clk),
    .i_valid    (acc_outer_valid_r),
    .i_row_start(acc_row_start_r),
    .i_row_end  (acc_row_end_r),
    .i_row      (acc_row_r),
    .i_data     (acc_data_r),
    .o_syn      (o_syn_out)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================

  logic     out_valid_r;
  logic     out_relock_r;
  logic     out_blk_valid_r;
  logic     out_blk_admit_r;
  dec_cfg_t out_blk_cfg_r;
  rx_addr_t out_blk_base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r     <= 1'b0;
      out_relock_r    <= 1'b0;
      out_blk_valid_r <= 1'b0;
      out_blk_admit_r <= 1'b0;
    end else begin
      out_valid_r     <= acc_valid_r;
      out_relock_r    <= acc_relock_r;
      out_blk_valid_r <= acc_last_r;
      out_blk_admit_r <= acc_last_r && acc_admit_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc_last_r) begin
      out_blk_cfg_r  <= acc_cfg_r;
      out_blk_base_r <= blk_base_r;
    end
  end

  assign o_word_valid  = out_valid_r;
  assign o_word_relock = out_relock_r;
  assign o_blk_valid   = out_blk_valid_r;
  assign o_blk_admit   = out_blk_admit_r;
  assign o_blk_cfg     = out_blk_cfg_r;
  assign o_blk_base    = out_blk_base_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef ZF_NO_ASSERT
  a_tag_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (i_tag.word <= WORDI_W'(LAST_WORD)))
  else $error("zf_rx_map: word index %0d beyond the row", i_tag.word);

  a_tag_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown({i_tag, i_cfg}))
  else $error("zf_rx_map: unknown tag or settings on a valid word");

  a_column_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (in_valid_r && payload && in_sequence && !blk_first) |-> (q_step <= COL_W'(2)))
  else $error("zf_rx_map: column step %0d in sequence", q_step);

  a_step_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(acc_step_r))
  else $error("zf_rx_map: more than one ring step at once");

  a_parity_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_par_valid_r |-> ($countones(
    slot_first
  ) == PAR_CW) && (slot_second == '0))
  else $error("zf_rx_map: parity word on %0d slots", $countones(slot_first));

  // The output permutation of the inner ring assumes this alignment.
  a_end_alignment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (acc_last_r && acc_admit_r) |-> (acc_align_r == SLOT_W'(END_SLOT)))
  else $error("zf_rx_map: inner ring at slot %0d after an admitted block", acc_align_r);

  a_blk_with_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_blk_valid |-> o_word_valid)
  else $error("zf_rx_map: block output without its last word");

  a_admit_with_blk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_blk_admit |-> o_blk_valid)
  else $error("zf_rx_map: admission outside a block output");
`endif

endmodule
