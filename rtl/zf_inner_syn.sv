// ============================================================================
// zf_inner_syn.sv
// Inner syndrome accumulators of one block
// ============================================================================

module zf_inner_syn
  import zf_pkg::*;
  import zf_gf_pow_pkg::*;
(
  input  logic                i_clk,
  input  logic                i_clear,
  input  logic    [IN_CW-1:0] i_first,
  input  logic    [IN_CW-1:0] i_second,
  input  in_syn_t             i_weight_first,
  input  in_syn_t             i_weight_second,
  input  logic                i_par_valid,
  input  logic    [ROW_W-1:0] i_par_row,
  input  logic    [      1:0] i_par_index,
  input  word_t               i_par_data,
  output in_syn_t [IN_CW-1:0] o_syn
);

  localparam int GROUP = 8;  // parity codewords per word

  // ==========================================================================
  // Parity word terms
  // ==========================================================================

  in_syn_t [GROUP-1:0] par_term;

  always_comb begin
    for (int t = 0; t < GROUP; t++) begin
      logic [IN_PAR-1:0] slice;
      slice = i_par_data[WORD_W-1-IN_PAR*t-:IN_PAR];
      for (int s = 0; s < IN_T; s++) begin
        par_term[t][s] = '0;
        for (int i = 0; i < IN_PAR; i++) begin
          if (slice[i]) par_term[t][s] ^= gf10_alpha((2 * s + 1) * i);
        end
      end
    end
  end

  // ==========================================================================
  // Shared weights
  // ==========================================================================

  // A parity word has no payload bits, so it borrows the first-column slot:
  // the 32 codewords with c mod 8 = t see the parity term of piece t there.
  in_syn_t [GROUP-1:0] weight_first;
  in_syn_t             weight_both;

  always_comb begin
    for (int t = 0; t < GROUP; t++) begin
      weight_first[t] = i_par_valid ? par_term[t] : i_weight_first;
    end
    for (int s = 0; s < IN_T; s++) begin
      weight_both[s] = i_weight_first[s] ^ i_weight_second[s];
    end
  end

  // ==========================================================================
  // Accumulators
  // ==========================================================================

  // Nothing holds the registers: the lanes are zero in gaps, so the update
  // adds nothing, and the clear is qualified with valid by the parent.
  in_syn_t [IN_CW-1:0] syn;
  in_syn_t [IN_CW-1:0] syn_inv_r;
  in_syn_t [IN_CW-1:0] syn_nxt;

  always_comb begin
    for (int c = 0; c < IN_CW; c++) begin
      logic par_hit;
      logic take_first;
      logic take_second;
      logic take_both;
      par_hit = i_par_valid && (i_par_row == ROW_W'(c / (IN_CW / BLOCK_ROWS)))
                && (i_par_index == 2'((c / GROUP) % 4));
      take_first = (i_first[c] && !i_second[c]) || par_hit;
      take_second = !i_first[c] && i_second[c];
      take_both = i_first[c] && i_second[c];
      for (int s = 0; s < IN_T; s++) begin
        syn_nxt[c][s] = (i_clear ? '0 : syn[c][s])
                        ^ (({IN_M{take_first}} & weight_first[c%GROUP][s])
                        | ({IN_M{take_second}} & i_weight_second[s])
                        | ({IN_M{take_both}} & weight_both[s]));
      end
    end
  end

  // The register holds the complement. Flip-flops of the library have only an
  // inverted output, so this saves an inverter per bit.
  always_ff @(posedge i_clk) begin
    syn_inv_r <= ~syn_nxt;
  end

  assign syn   = ~syn_inv_r;
  assign o_syn = syn;

endmodule
