// ============================================================================
// zf_inner_syn.sv
// Inner syndrome ring of one block
// ============================================================================

module zf_inner_syn
  import zf_pkg::*;
  import zf_gf_pow_pkg::*;
#(
  localparam int STEPS    = 3,                // the ring moves 0, 1 or 2 columns
  localparam int PAR_CW   = WORD_W / IN_PAR,  // parity codewords a word
  localparam int PAR_CW_W = 3
) (
  input  logic                   i_clk,
  input  logic    [   STEPS-1:0] i_step,
  input  logic    [   IN_CW-1:0] i_first,
  input  logic    [   IN_CW-1:0] i_second,
  input  in_syn_t                i_weight_first,
  input  in_syn_t                i_weight_second,
  input  logic                   i_par_valid,
  input  logic    [PAR_CW_W-1:0] i_par_shift,
  input  word_t                  i_par_data,
  output in_syn_t [   IN_CW-1:0] o_syn
);

  // Slot s holds codeword (s + END_SLOT) mod 256 after the last payload word,
  // whose first column is 955.
  localparam int END_SLOT = (IN_COLS - 1) % IN_CW;

  // ==========================================================================
  // Parity word terms
  // ==========================================================================

  in_syn_t [PAR_CW-1:0] par_term;

  // Bit b of the value of a piece at a^e is the parity of the piece bits
  // selected by row b of its evaluation matrix.
  function automatic logic [IN_T-1:0][IN_M-1:0][IN_PAR-1:0] eval_rows();
    for (int s = 0; s < IN_T; s++) begin
      for (int b = 0; b < IN_M; b++) begin
        for (int i = 0; i < IN_PAR; i++) begin
          gf10_t power;
          power              = gf10_alpha((2 * s + 1) * i);
          eval_rows[s][b][i] = power[b];
        end
      end
    end
  endfunction

  localparam logic [IN_T-1:0][IN_M-1:0][IN_PAR-1:0] EVAL_ROWS = eval_rows();

  always_comb begin
    for (int t = 0; t < PAR_CW; t++) begin
      logic [IN_PAR-1:0] slice;
      slice = i_par_data[WORD_W-1-IN_PAR*t-:IN_PAR];
      for (int s = 0; s < IN_T; s++) begin
        for (int b = 0; b < IN_M; b++) begin
          par_term[t][s][b] = ^(slice & EVAL_ROWS[s][b]);
        end
      end
    end
  end

  // Piece rotation by the ring alignment, so that slot s always reads piece
  // s mod 8
  in_syn_t [PAR_CW-1:0] par_rot;

  always_comb begin
    par_rot = par_term;
    for (int k = 0; k < PAR_CW_W; k++) begin
      in_syn_t [PAR_CW-1:0] rotated;
      for (int t = 0; t < PAR_CW; t++) begin
        rotated[t] = i_par_shift[k] ? par_rot[(t+(1<<k))%PAR_CW] : par_rot[t];
      end
      par_rot = rotated;
    end
  end

  // ==========================================================================
  // Shared weights
  // ==========================================================================

  // A parity word has no payload, so its terms take the first-column slot.
  in_syn_t [PAR_CW-1:0] weight_first;
  in_syn_t              weight_both;

  always_comb begin
    for (int t = 0; t < PAR_CW; t++) begin
      weight_first[t] = i_par_valid ? par_rot[t] : i_weight_first;
    end
    for (int s = 0; s < IN_T; s++) begin
      weight_both[s] = i_weight_first[s] ^ i_weight_second[s];
    end
  end

  // ==========================================================================
  // Ring
  // ==========================================================================

  // A slot takes its own value, or that of the slot one or two ahead when the
  // word moves the first column on. No step selected clears the ring. In gaps
  // the step holds and the lanes are zero.
  in_syn_t [IN_CW-1:0] syn;
  in_syn_t [IN_CW-1:0] syn_nxt;

  always_comb begin
    for (int slot = 0; slot < IN_CW; slot++) begin
      logic take_first;
      logic take_second;
      logic take_both;
      take_first  = i_first[slot] && !i_second[slot];
      take_second = !i_first[slot] && i_second[slot];
      take_both   = i_first[slot] && i_second[slot];
      for (int s = 0; s < IN_T; s++) begin
        gf10_t moved;
        gf10_t added;
        moved = ({IN_M{i_step[0]}} & syn[slot][s])
                | ({IN_M{i_step[1]}} & syn[(slot+1)%IN_CW][s])
                | ({IN_M{i_step[2]}} & syn[(slot+2)%IN_CW][s]);
        added = ({IN_M{take_first}} & weight_first[slot%PAR_CW][s])
                | ({IN_M{take_second}} & i_weight_second[s])
                | ({IN_M{take_both}} & weight_both[s]);
        syn_nxt[slot][s] = moved ^ added;
      end
    end
  end

  // The register holds the complement. Flip-flops of the library have only
  // an inverted output, so this saves an inverter on most bits.
  in_syn_t [IN_CW-1:0] syn_inv_r;

  always_ff @(posedge i_clk) begin
    syn_inv_r <= ~syn_nxt;
  end

  assign syn = ~syn_inv_r;

  always_comb begin
    for (int c = 0; c < IN_CW; c++) begin
      o_syn[c] = syn[(c+IN_CW-END_SLOT)%IN_CW];
    end
  end

endmodule
