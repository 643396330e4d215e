// ============================================================================
// zf_tx_held.sv
// Held inner parity of the unsent half block
// ============================================================================

module zf_tx_held
  import zf_pkg::*;
#(
  localparam int HALF_CW    = IN_CW / 2,
  localparam int PAR_GROUP  = WORD_W / IN_PAR,     // 8 codewords a parity word
  localparam int HELD_WORDS = HALF_CW / PAR_GROUP  // 16
) (
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  logic                            i_load_lower,
  input  logic                            i_load_upper,
  input  logic  [HALF_CW-1:0][IN_PAR-1:0] i_lower_parity,
  input  logic  [HALF_CW-1:0][IN_PAR-1:0] i_upper_parity,
  input  logic                            i_shift,
  input  logic                            i_odd,
  output word_t                           o_word
);

  // ==========================================================================
  // Load data
  // ==========================================================================

  // Word h holds codewords 8h to 8h + 7 of a half, codeword 8h + t at bits
  // 319 - 40t down to 280 - 40t.
  word_t [HELD_WORDS-1:0] lower_words;
  word_t [HELD_WORDS-1:0] upper_words;

  always_comb begin
    for (int h = 0; h < HELD_WORDS; h++) begin
      for (int t = 0; t < PAR_GROUP; t++) begin
        lower_words[h][WORD_W-1-IN_PAR*t-:IN_PAR] = i_lower_parity[PAR_GROUP*h+t];
        upper_words[h][WORD_W-1-IN_PAR*t-:IN_PAR] = i_upper_parity[PAR_GROUP*h+t];
      end
    end
  end

  // ==========================================================================
  // Parity words
  // ==========================================================================

  // The words are read in order from word 0, and every read moves the rest
  // one word towards it, so no read select is needed. A load replaces all
  // sixteen words and wins over a read in the same cycle. Each word has its
  // own clock gate.
  //
  // A read moves the complement of the next word, because the library's
  // flip-flops have only an inverted output and the move then needs no
  // inverter. Word k therefore reaches word 0 inverted when k is odd, and
  // the read undoes it with i_odd.
  word_t [HELD_WORDS-1:0] word_r;

  for (genvar h = 0; h < HELD_WORDS; h++) begin : g_word
    logic  enable;
    logic  gated_clk;
    word_t word_nxt;

    if (h == HELD_WORDS - 1) begin : g_last
      assign enable   = i_load_lower || i_load_upper;
      assign word_nxt = i_load_lower ? lower_words[h] : upper_words[h];
    end else begin : g_inner
      assign enable = i_load_lower || i_load_upper || i_shift;
      always_comb begin
        if (i_load_lower) word_nxt = lower_words[h];
        else if (i_load_upper) word_nxt = upper_words[h];
        else word_nxt = ~word_r[h+1];
      end
    end

    zf_clock_gate u_gate (
      .i_clk(i_clk),
      .i_en (enable),
      .o_clk(gated_clk)
    );

    always_ff @(posedge gated_clk) begin
      word_r[h] <= word_nxt;
    end
  end

  assign o_word = i_odd ? ~word_r[0] : word_r[0];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef ZF_NO_ASSERT
  // Reads since the last load
  localparam int READS_W = $clog2(HELD_WORDS + 1);

  logic               loaded_r;
  logic [READS_W-1:0] reads_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loaded_r <= 1'b0;
      reads_r  <= '0;
    end else if (i_load_lower || i_load_upper) begin
      loaded_r <= 1'b1;
      reads_r  <= '0;
    end else if (i_shift) begin
      reads_r <= reads_r + 1'b1;
    end
  end

  a_read_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_shift && loaded_r && !(i_load_lower || i_load_upper)) |-> (reads_r < READS_W'(HELD_WORDS)))
  else $error("zf_tx_held: more than %0d reads after a load", HELD_WORDS);

  a_one_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_load_lower && i_load_upper))
  else $error("zf_tx_held: both halves load in one cycle");
`endif

endmodule
