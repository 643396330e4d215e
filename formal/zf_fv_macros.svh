// ============================================================================
// zf_fv_macros.svh
// Property statement in proof and simulation form
// ============================================================================

`ifndef ZF_FV_MACROS_SVH
`define ZF_FV_MACROS_SVH

// The proof front end takes immediate assertions only, so ZF_FORMAL turns
// every property into an immediate check under the clock. Simulation keeps
// the concurrent implication. Both forms share the antecedent and consequent,
// and both check only cycles out of reset. An assumption of the proof is
// checked as an assertion in simulation.
`ifdef ZF_FORMAL
`define ZF_PROPERTY(name, antecedent, consequent) \
  always_ff @(posedge i_clk) begin \
    if (i_rst_n && (antecedent)) name: assert (consequent); \
  end
`define ZF_ASSUME(name, condition) \
  always_comb begin \
    if (i_rst_n) name: assume (condition); \
  end
`else
`define ZF_PROPERTY(name, antecedent, consequent) \
  name: assert property (@(posedge i_clk) disable iff (!i_rst_n) \
    i_rst_n && (antecedent) |-> (consequent)) \
  else $fatal(1, "property %s failed", `"name`");
`define ZF_ASSUME(name, condition) \
  name: assert property (@(posedge i_clk) disable iff (!i_rst_n) \
    i_rst_n |-> (condition)) \
  else $fatal(1, "environment rule %s broken", `"name`");
`endif

`endif
