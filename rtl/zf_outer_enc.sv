// ============================================================================
// zf_outer_enc.sv
// Eight 40-bit parallel outer encoders of a row
// ============================================================================

module zf_outer_enc
  import zf_pkg::*;
  import zf_tx_tables_pkg::*;
(
  input  logic                i_clk,
  input  logic                i_valid,
  input  logic                i_row_start,
  input  logic                i_short,
  input  word_t               i_data,
  output logic  [OUT_PAR-1:0] o_rem      [OUT_CW/BLOCK_ROWS]
);

  localparam int ROW_CW = OUT_CW / BLOCK_ROWS;  // 8
  localparam int CHUNK = WORD_W / ROW_CW;  // 40
  localparam int SHORT = (PAYLOAD_BITS - (PAYLOAD_WORDS - 1) * WORD_W) / ROW_CW;  // 24
  localparam int FIRST_PAR = CHUNK - SHORT;  // parity bits in word 95

  typedef logic [OUT_PAR-1:0] rem_t;

  // ==========================================================================
  // Remainder update
  // ==========================================================================

  rem_t rem    [ROW_CW];
  rem_t rem_nxt[ROW_CW];

  always_comb begin
    for (int j = 0; j < ROW_CW; j++) begin
      rem_t             base;
      logic [CHUNK-1:0] chunk;
      logic [CHUNK-1:0] feed;
      base = i_row_start ? '0 : rem[j];
      for (int m = 0; m < CHUNK; m++) begin
        chunk[CHUNK-1-m] = i_data[WORD_W-1-ROW_CW*m-j];
      end
      if (i_short) begin
        // Word 95 carries 24 message bits of each codeword.
        feed       = CHUNK'(base[OUT_PAR-1-:SHORT] ^ chunk[CHUNK-1-:SHORT]);
        rem_nxt[j] = base << SHORT;
      end else begin
        feed       = base[OUT_PAR-1-:CHUNK] ^ chunk;
        rem_nxt[j] = base << CHUNK;
      end
      for (int i = 0; i < CHUNK; i++) begin
        if (feed[i]) rem_nxt[j] ^= OUT_FEEDBACK[i];
      end
    end
  end

  // The register holds the complement. Flip-flops of the library have only an
  // inverted output, so this saves an inverter per bit. Each codeword has its
  // own clock gate, which takes the place of the hold path.
  for (genvar j = 0; j < ROW_CW; j++) begin : g_rem
    logic gated_clk;
    rem_t rem_inv_r;

    zf_clock_gate u_gate (
      .i_clk(i_clk),
      .i_en (i_valid),
      .o_clk(gated_clk)
    );

    always_ff @(posedge gated_clk) begin
      rem_inv_r <= ~rem_nxt[j];
    end

    assign rem[j] = ~rem_inv_r;
  end

  // Word 95 sends the first parity bits in the cycle of its own update. The
  // rest is read in words 96 and 97, after the update, so only the first
  // bits need the bypass.
  always_comb begin
    for (int j = 0; j < ROW_CW; j++) begin
      o_rem[j] = rem[j];
      if (i_valid && i_short) o_rem[j][OUT_PAR-1-:FIRST_PAR] = rem_nxt[j][OUT_PAR-1-:FIRST_PAR];
    end
  end

endmodule
