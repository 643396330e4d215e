// ============================================================================
// zf_xupd_budget.sv
// In-order acceptance of the decodes of one result
// ============================================================================

module zf_xupd_budget
  import zf_pkg::*;
  import zf_xupd_pkg::*;
#(
  parameter  int DECODES   = INNER_ENGINES,
  parameter  int POSITIONS = IN_POS,
  localparam int ITEMS     = DECODES * POSITIONS,
  localparam int PATTERNS  = 1 << (DECODES - 1),
  localparam int TAKEN_W   = (DECODES > 1) ? DECODES - 1 : 1
) (
  input  logic [DECODES-1:0]               i_dec_valid,
  input  logic [  ITEMS-1:0][PATTERNS-1:0] i_item_fits,
  input  logic [DECODES-1:0][PATTERNS-1:0] i_cap_fits,
  output logic [DECODES-1:0]               o_accept
);

  // Decode e is checked against every pattern of acceptance of the decodes
  // before it, and the actual pattern then picks one result. The fit of an
  // item for each pattern is formed ahead of this chain, so the chain is one
  // multiplexer per decode.

  always_comb begin
    logic [DECODES-1:0] accepted;
    logic [TAKEN_W-1:0] taken;
    accepted = '0;
    for (int e = 0; e < DECODES; e++) begin
      logic [PATTERNS-1:0] fits;
      fits = '0;
      for (int pattern = 0; pattern < (1 << e); pattern++) begin
        fits[pattern] = i_cap_fits[e][pattern];
        for (int k = 0; k < POSITIONS; k++) begin
          if (!i_item_fits[e*POSITIONS+k][pattern]) fits[pattern] = 1'b0;
        end
      end
      taken = '0;
      for (int prior = 0; prior < e; prior++) begin
        taken[prior] = accepted[prior];
      end
      accepted[e] = i_dec_valid[e] && fits[taken];
    end
    o_accept = accepted;
  end

endmodule
