// ============================================================================
// zf_outer_syn.sv
// Outer syndrome accumulators and row holding registers
// ============================================================================

module zf_outer_syn
  import zf_pkg::*;
  import zf_gf_pow_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_valid,
  input  logic                  i_row_start,
  input  logic                  i_row_end,
  input  logic     [ ROW_W-1:0] i_row,
  input  word_t                 i_data,
  output out_syn_t [OUT_CW-1:0] o_syn
);

  localparam int ROW_CW = OUT_CW / BLOCK_ROWS;  // 8
  localparam int CHUNK = WORD_W / ROW_CW;  // 40

  // ==========================================================================
  // Word terms
  // ==========================================================================

  out_syn_t [ROW_CW-1:0] word_term;

  always_comb begin
    for (int j = 0; j < ROW_CW; j++) begin
      logic [CHUNK-1:0] chunk;
      for (int m = 0; m < CHUNK; m++) begin
        chunk[CHUNK-1-m] = i_data[WORD_W-1-ROW_CW*m-j];
      end
      for (int s = 0; s < OUT_T; s++) begin
        word_term[j][s] = '0;
        for (int i = 0; i < CHUNK; i++) begin
          if (chunk[i]) word_term[j][s] ^= gf12_alpha((2 * s + 1) * i);
        end
      end
    end
  end

  // ==========================================================================
  // Horner step per word
  // ==========================================================================

  out_syn_t [ROW_CW-1:0] acc;
  out_syn_t [ROW_CW-1:0] acc_inv_r;
  out_syn_t [ROW_CW-1:0] acc_nxt;

  always_comb begin
    for (int j = 0; j < ROW_CW; j++) begin
      for (int s = 0; s < OUT_T; s++) begin
        gf12_t scaled;
        scaled = '0;
        for (int b = 0; b < OUT_M; b++) begin
          if (acc[j][s][b]) scaled ^= gf12_alpha(b + CHUNK * (2 * s + 1));
        end
        acc_nxt[j][s] = (i_row_start ? '0 : scaled) ^ word_term[j][s];
      end
    end
  end

  // The register holds the complement. Flip-flops of the library have only an
  // inverted output, so this saves an inverter per bit.
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      acc_inv_r <= ~acc_nxt;
    end
  end

  assign acc = ~acc_inv_r;

  // ==========================================================================
  // Row holding registers
  // ==========================================================================

  // Row 7 is read from the accumulators, which keep it until the next block
  // starts, so only rows 0 to 6 are held.
  localparam int HELD_ROWS = BLOCK_ROWS - 1;

  out_syn_t [HELD_ROWS-1:0][ROW_CW-1:0] hold_inv_r;

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < HELD_ROWS; r++) begin
      if (i_valid && i_row_end && (i_row == ROW_W'(r))) begin
        hold_inv_r[r] <= ~acc_nxt;
      end
    end
  end

  assign o_syn = ~{acc_inv_r, hold_inv_r};

endmodule
