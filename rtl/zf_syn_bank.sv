// ============================================================================
// zf_syn_bank.sv
// Syndrome bank of one lane, rotating and clock gated
// ============================================================================

module zf_syn_bank #(
  parameter int NUM_CW = 256,
  parameter int SYN_W  = 40,
  parameter int STEP   = 4
) (
  input  logic                         i_clk,
  input  logic                         i_rst_n,
  input  logic                         i_load,
  input  logic [NUM_CW-1:0][SYN_W-1:0] i_load_syn,
  input  logic                         i_rotate,
  input  logic [NUM_CW-1:0]            i_clear,
  input  logic [NUM_CW-1:0]            i_inc,
  input  logic [NUM_CW-1:0][SYN_W-1:0] i_inc_syn,
  output logic [  STEP-1:0][SYN_W-1:0] o_head,
  output logic                         o_zero
);

  // ==========================================================================
  // Next value
  // ==========================================================================

  // Position p holds codeword p plus STEP times the rotation count. A codeword
  // takes at most one of rotate, increment and load in a cycle. A clear opens
  // its clock with none of them selected, and a closed clock holds it.
  //
  // The increment is added after the select, so each bit is a select and an
  // XOR. i_inc_syn is zero unless its sub-port carries an increment for this
  // bank. It can then be nonzero for codewords that the sub-port does not
  // hit, but their clocks are closed, because increments never meet a
  // rotation, a load or a clear in one bank.
  logic [NUM_CW-1:0][SYN_W-1:0] bank;
  logic [NUM_CW-1:0][SYN_W-1:0] bank_nxt;
  logic [NUM_CW-1:0]            take_next;
  logic [NUM_CW-1:0]            open;

  always_comb begin
    for (int p = 0; p < NUM_CW; p++) begin
      take_next[p] = i_rotate && !i_clear[(p+STEP)%NUM_CW];
      open[p] = i_rotate || i_load || i_clear[p] || i_inc[p];
      bank_nxt[p]  = (({SYN_W{take_next[p]}} & bank[(p+STEP)%NUM_CW])
                   | ({SYN_W{i_inc[p]}} & bank[p])
                   | ({SYN_W{i_load}} & i_load_syn[p])) ^ i_inc_syn[p];
    end
  end

  // ==========================================================================
  // Codeword registers
  // ==========================================================================

  // The registers hold the complement. Flip-flops of the library have only an
  // inverted output, so this saves an inverter per bit.
  for (genvar p = 0; p < NUM_CW; p++) begin : g_cw
    logic             gated_clk;
    logic [SYN_W-1:0] syn_inv_r;

    zf_clock_gate u_gate (
      .i_clk(i_clk),
      .i_en (open[p]),
      .o_clk(gated_clk)
    );

    always_ff @(posedge gated_clk) begin
      syn_inv_r <= ~bank_nxt[p];
    end

    assign bank[p] = ~syn_inv_r;
  end

  assign o_head = bank[STEP-1:0];

  // ==========================================================================
  // All clean
  // ==========================================================================

  logic zero_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zero_r <= 1'b1;
    end else begin
      zero_r <= !(|bank);
    end
  end

  assign o_zero = zero_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Increments land at rest, loads at rest and into a quiet bank.
  a_inc_at_rest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (|i_inc_syn) |-> !i_rotate && !i_load && !(|i_clear));

  a_load_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> !i_rotate && !(|i_clear));

  a_clear_not_inc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_clear & i_inc) == '0);

endmodule
