// ============================================================================
// zf_inner_enc.sv
// Inner encoder states of one half of a block
// ============================================================================

module zf_inner_enc
  import zf_pkg::*;
#(
  parameter bit HALF = 1'b0  // codewords 128 * HALF to 128 * HALF + 127
) (
  input  logic                            i_clk,
  input  logic                            i_clear,
  input  logic                            i_step1,
  input  logic                            i_step2,
  input  logic                            i_short,
  input  logic  [        1:0]             i_phase,
  input  logic  [        7:0]             i_base,
  input  word_t                           i_data,
  output logic  [IN_CW/2-1:0][IN_PAR-1:0] o_parity
);

  localparam int SLOTS = IN_CW / 2;
  localparam int PHASE_BITS = 64;
  localparam int SHORT_BITS = PAYLOAD_BITS - (PAYLOAD_WORDS - 1) * WORD_W;  // 192
  localparam int LAST_SLOT = (IN_COLS - 1) % SLOTS;  // slot of codeword 0 after column 955
  localparam int GATE_GROUPS = 16;
  localparam int GROUP_SLOTS = SLOTS / GATE_GROUPS;

  typedef logic [IN_PAR-1:0] par_t;

  localparam par_t GEN_LOW = IN_GEN[IN_PAR-1:0];  // x^40 mod g_in(x)

  // ==========================================================================
  // Lane select
  // ==========================================================================

  // Slot s holds codeword (s + q) mod 128 of the half, q being the first
  // column of the newest word. A column bit j goes to codeword (j + q) mod 256,
  // so slot s takes column bit s or s + 128, whichever codeword lies in this
  // half, and the second column likewise one position lower. The word starts
  // at bit 64 * i_phase of its first column.
  logic              payload;
  logic [WORD_W-1:0] word_bits;
  logic [ SLOTS-1:0] first;
  logic [ SLOTS-1:0] second;

  assign payload = i_clear || i_step1 || i_step2;

  always_comb begin
    for (int o = 0; o < WORD_W; o++) begin
      word_bits[o] = (o < SHORT_BITS || !i_short) && i_data[WORD_W-1-o];
    end
  end

  // Word bits at offsets -192 to 511 from the word start, zero outside the
  // word, so every phase and slot reads within the vector
  localparam int PAD = 3 * PHASE_BITS;

  logic [PAD+4*SLOTS-1:0] padded;

  assign padded = {{(4 * SLOTS - WORD_W) {1'b0}}, word_bits, {PAD{1'b0}}};

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      logic upper;
      int   base;
      int   wrap;
      upper     = ((i_base >= 8'(SLOTS - s)) && (i_base <= 8'(2 * SLOTS - 1 - s))) ^ HALF;
      base      = PAD - PHASE_BITS * int'(i_phase);
      wrap      = (s == 0) ? 2 * SLOTS : 0;  // slot 0 takes column bit 255
      first[s]  = upper ? padded[base+s+SLOTS] : padded[base+s];
      second[s] = upper ? padded[base+s+3*SLOTS-1] : padded[base+s+2*SLOTS-1+wrap];
    end
  end

  // ==========================================================================
  // States
  // ==========================================================================

  // Every state is kept at the column of the newest word, as
  // sum b_q x^(40 + q_last - q) mod g_in(x). A step of k columns multiplies
  // by x^k and moves every codeword k slots down the ring. The reduction of
  // the step is folded into two feedback terms per codeword, so a state bit
  // sees one two-way select and one XOR at most. No step selected clears.
  par_t [SLOTS-1:0] state;
  par_t [SLOTS-1:0] state_nxt;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      par_t next1;
      par_t next2;
      par_t shifted;
      logic feed;
      logic carry;
      next1 = state[(s+1)%SLOTS];
      next2 = state[(s+2)%SLOTS];
      shifted = ({IN_PAR{i_step1}} & {next1[IN_PAR-2:0], 1'b0})
              | ({IN_PAR{i_step2}} & {next2[IN_PAR-3:0], 2'b00});
      feed = first[s] ^ ((i_step1 && next1[IN_PAR-1])
                         || (i_step2 && (next2[IN_PAR-2] ^ next2[IN_PAR-1])));
      carry = i_step2 && next2[IN_PAR-1];
      state_nxt[s] = shifted ^ (feed ? GEN_LOW : '0) ^ (carry ? {GEN_LOW[IN_PAR-2:0], 1'b0} : '0)
                     ^ {second[s], {(IN_PAR - 1) {1'b0}}};
    end
  end

  // Each group of slots is clocked through its own gate, open on payload
  // words, so the states need no hold path. The flip-flops keep the
  // complement, because the library's flip-flops have only an inverted
  // output.
  for (genvar g = 0; g < GATE_GROUPS; g++) begin : g_state
    logic                   gated_clk;
    par_t [GROUP_SLOTS-1:0] state_inv_r;

    zf_clock_gate u_gate (
      .i_clk(i_clk),
      .i_en (payload),
      .o_clk(gated_clk)
    );

    always_ff @(posedge gated_clk) begin
      state_inv_r <= ~state_nxt[GROUP_SLOTS*g+:GROUP_SLOTS];
    end

    assign state[GROUP_SLOTS*g+:GROUP_SLOTS] = ~state_inv_r;
  end

  // After the last word of a block the first column is 955, so codeword m of
  // the half sits in slot (m - 955) mod 128.
  always_comb begin
    for (int m = 0; m < SLOTS; m++) begin
      o_parity[m] = state[(m+SLOTS-LAST_SLOT)%SLOTS];
    end
  end

endmodule
