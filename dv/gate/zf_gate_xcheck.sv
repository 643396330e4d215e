// ============================================================================
// zf_gate_xcheck.sv
// Known outputs of the netlist after reset
// ============================================================================

module zf_gate_xcheck
  import zf_pkg::*;
(
  input logic         i_clk,
  input logic         i_rst_n,
  input logic         i_rx_valid,
  input word_t        i_rx_data,
  input logic         i_rx_sof,
  input logic         i_rx_in_frame,
  input logic         i_line_tx_valid,
  input word_t        i_line_tx_data,
  input logic         i_psel,
  input logic         i_penable,
  input logic         i_pwrite,
  input logic  [31:0] i_prdata,
  input logic         i_pready,
  input logic         i_pslverr,
  input logic         i_irq
);

  localparam int CONTROL_W = 7;

  // ==========================================================================
  // State
  // ==========================================================================

  logic                   reset_seen;
  logic                   armed;
  logic                   checking;
  longint                 checked_cycles;
  longint                 rx_words;
  longint                 tx_words;
  longint                 reads;
  logic                   read_done;
  logic   [CONTROL_W-1:0] control;

  assign read_done = i_psel && i_penable && !i_pwrite && (i_pready === 1'b1) && (i_pslverr === 1'b0);

  initial begin
    reset_seen     = 1'b0;
    armed          = 1'b0;
    checked_cycles = 0;
    rx_words       = 0;
    tx_words       = 0;
    reads          = 0;
  end

  // The first check is at the first edge with reset released, on the outputs
  // that the last reset edge left. Later resets keep the checks on.
  always @(posedge i_clk) begin
    if (i_rst_n === 1'b0) reset_seen <= 1'b1;
    if (reset_seen && i_rst_n === 1'b1) armed <= 1'b1;
  end

  assign checking = armed || (reset_seen && i_rst_n === 1'b1);

  // ==========================================================================
  // Counts
  // ==========================================================================

  always @(posedge i_clk) begin
    if (checking) begin
      checked_cycles <= checked_cycles + 1;
      if (i_rx_valid === 1'b1) rx_words <= rx_words + 1;
      if (i_line_tx_valid === 1'b1) tx_words <= tx_words + 1;
      if (read_done) reads <= reads + 1;
    end
  end

  final begin
    $display("x-check: %0d cycles, %0d output words, %0d line words, %0d register reads",
             checked_cycles, rx_words, tx_words, reads);
    if (checked_cycles == 0 || rx_words == 0 || tx_words == 0 || reads == 0)
      $error("x-check: the checks never ran on traffic and register reads");
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Order: rx_valid, rx_sof, rx_in_frame, line_tx_valid, irq, pready, pslverr
  assign control = {
    i_rx_valid, i_rx_sof, i_rx_in_frame, i_line_tx_valid, i_irq, i_pready, i_pslverr
  };

  a_control_known :
  assert property (@(posedge i_clk) checking |-> !$isunknown(control))
  else $error("x-check: unknown control output %b", control);

  a_rx_data_known :
  assert property (@(posedge i_clk) checking && i_rx_valid |-> !$isunknown(i_rx_data))
  else $error("x-check: unknown bits in an output word");

  a_line_tx_data_known :
  assert property (@(posedge i_clk) checking && i_line_tx_valid |-> !$isunknown(i_line_tx_data))
  else $error("x-check: unknown bits in a line word");

  a_prdata_known :
  assert property (@(posedge i_clk) checking && read_done |-> !$isunknown(i_prdata))
  else $error("x-check: unknown bits in read data");

endmodule

bind tb_zf_top zf_gate_xcheck u_gate_xcheck (
  .i_clk          (clk),
  .i_rst_n        (rst_n),
  .i_rx_valid     (rx_valid),
  .i_rx_data      (rx_data),
  .i_rx_sof       (rx_sof),
  .i_rx_in_frame  (rx_in_frame),
  .i_line_tx_valid(line_tx_valid),
  .i_line_tx_data (line_tx_data),
  .i_psel         (psel),
  .i_penable      (penable),
  .i_pwrite       (pwrite),
  .i_prdata       (prdata),
  .i_pready       (pready),
  .i_pslverr      (pslverr),
  .i_irq          (irq)
);
