// ============================================================================
// fakeram_256x64.sv
// Macro model for netlist simulation
// ============================================================================

// This follows the platform's own model, which reads the old word in every
// enabled cycle and drives x in every other, with one change. The platform's
// model ORs write data into the old word, so a word that starts at x never
// becomes known, and this model writes the data as given.
module fakeram_256x64 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 7:0] addr_in,
  input  logic [63:0] wd_in,
  output logic [63:0] rd_out
);

  localparam int DEPTH = 256;
  localparam int WIDTH = 64;

  logic [WIDTH-1:0] mem[DEPTH];

  // An unknown enable, write enable or address spoils every word and the
  // output, so an x that reaches a macro is never hidden.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && !$isunknown({we_in, addr_in})) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end else if (ce_in === 1'b0) begin
      rd_out <= 'x;
    end else begin
      for (int word = 0; word < DEPTH; word++) begin
        mem[word] <= 'x;
      end
      rd_out <= 'x;
    end
  end

endmodule
