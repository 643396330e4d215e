// ============================================================================
// zf_inner_slots.sv
// Word bits onto the inner syndrome ring slots
// ============================================================================

module zf_inner_slots
  import zf_pkg::*;
#(
  localparam int PHASES      = 4,
  localparam int PHASE_BITS  = WORD_W - IN_CW,                               // 64
  localparam int SHORT_BITS  = PAYLOAD_BITS - (PAYLOAD_WORDS - 1) * WORD_W,  // 192
  localparam int SLOT_W      = 8,
  localparam int PAR_CW      = WORD_W / IN_PAR,                              // 8 a word
  localparam int PAR_CW_W    = 3,
  localparam int PAR_GROUPS  = IN_CW / PAR_CW,                               // 32
  localparam int PAR_GROUP_W = 5
) (
  input  word_t                   i_data,
  input  logic                    i_payload,
  input  logic                    i_short,
  input  logic  [     PHASES-1:0] i_phase,
  input  logic                    i_parity,
  input  logic  [PAR_GROUP_W-1:0] i_par_group,
  input  logic  [     SLOT_W-1:0] i_align,
  output logic  [      IN_CW-1:0] o_first,
  output logic  [      IN_CW-1:0] o_second
);

  // ==========================================================================
  // Live word bits
  // ==========================================================================

  // Bit o is the o-th bit on the line. Word 95 of a row carries only 192
  // payload bits.
  logic [WORD_W-1:0] live;

  always_comb begin
    for (int o = 0; o < WORD_W; o++) begin
      live[o] = i_payload && (!i_short || o < SHORT_BITS) && i_data[WORD_W-1-o];
    end
  end

  // ==========================================================================
  // Payload lanes
  // ==========================================================================

  // Slot s holds codeword (s + q0) mod 256 for the first column q0 of the
  // word, so a bit at column position p of q0 lands on slot p, and a bit at
  // position p of q0 + 1 on slot p + 1. The word starts 64 * phase bits into
  // q0.
  logic [IN_CW-1:0] first_lane;
  logic [IN_CW-1:0] second_lane;

  always_comb begin
    for (int s = 0; s < IN_CW; s++) begin
      first_lane[s]  = 1'b0;
      second_lane[s] = 1'b0;
      for (int ph = 0; ph < PHASES; ph++) begin
        if (s >= PHASE_BITS * ph) begin
          first_lane[s] = first_lane[s] | (i_phase[ph] && live[s-PHASE_BITS*ph]);
        end
        if ((s + IN_CW - 1) % IN_CW + IN_CW - PHASE_BITS * ph < WORD_W) begin
          second_lane[s] = second_lane[s]
              | (i_phase[ph] && live[(s+IN_CW-1)%IN_CW+IN_CW-PHASE_BITS*ph]);
        end
      end
    end
  end

  // ==========================================================================
  // Parity slots
  // ==========================================================================

  // The eight codewords 8g to 8g + 7 of a parity word sit in the slots from
  // start = 8g - align on, modulo 256.
  logic [    SLOT_W-1:0] start;
  logic [PAR_GROUPS-1:0] group_at;
  logic [    PAR_CW-1:0] from_low;
  logic [     IN_CW-1:0] par_hit;

  assign start = {i_par_group, PAR_CW_W'(0)} - i_align;

  always_comb begin
    for (int g = 0; g < PAR_GROUPS; g++) begin
      group_at[g] = start[SLOT_W-1:PAR_CW_W] == PAR_GROUP_W'(g);
    end
    for (int k = 0; k < PAR_CW; k++) begin
      from_low[k] = PAR_CW_W'(k) >= start[PAR_CW_W-1:0];
    end
    for (int s = 0; s < IN_CW; s++) begin
      par_hit[s] = i_parity && ((group_at[s/PAR_CW] && from_low[s%PAR_CW])
                   || (group_at[(s/PAR_CW+PAR_GROUPS-1)%PAR_GROUPS] && !from_low[s%PAR_CW]));
    end
  end

  // A parity word carries no payload, so its slots use the first lane.
  assign o_first  = first_lane | par_hit;
  assign o_second = second_lane;

endmodule
