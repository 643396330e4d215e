// ============================================================================
// zf_clock_gate.sv
// Integrated clock gate wrapper
// ============================================================================

module zf_clock_gate (
  input  logic i_clk,
  input  logic i_en,
  output logic o_clk
);

`ifdef SYNTHESIS

  ICGx1_ASAP7_75t_R u_cell (
    .CLK (i_clk),
    .ENA (i_en),
    .SE  (1'b0),
    .GCLK(o_clk)
  );

`else

  // Enable latch, open while the clock is low
  logic en_latched;

  always_latch begin
    if (!i_clk) en_latched = i_en;
  end

  assign o_clk = i_clk && en_latched;

`endif

endmodule
