// ============================================================================
// zf_xupd_store_props.sv
// Flip store overwrite check of one front end
// ============================================================================

`include "zf_fv_macros.svh"

module zf_xupd_store_props
  import zf_pkg::*;
  import zf_xupd_pkg::*;
#(
  parameter  bit OUTER  = 1'b0,
  localparam int ROWS   = OUTER ? OUT_QUEUE_ROWS : IN_QUEUE_ROWS,
  localparam int SIZE   = BANKS * ROWS,
  localparam int PTR_W  = $clog2(SIZE) + 1,
  localparam int BANK_W = $clog2(BANKS),
  localparam int RPTR_W = PTR_W - BANK_W
) (
  input logic              i_clk,
  input logic              i_rst_n,
  input logic [ PTR_W-1:0] i_write_next,
  input logic [RPTR_W-1:0] i_flip_row  [BANKS],
  input logic [ BANKS-1:0] i_head_taken
);

  localparam int ROW_WRAP = 2 * ROWS;
  localparam int OWED_W = $clog2(3 * ROW_WRAP + BANKS) + 1;

  // ==========================================================================
  // Rows owed by each bank
  // ==========================================================================

  // The same count as the store's own overwrite assertion: rows written up
  // to the next write pointer, less the bank's read pointer and this
  // cycle's take, both modulo twice the store rows.
  logic [BANKS-1:0][OWED_W-1:0] owed;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      logic [OWED_W-1:0] written;
      logic [OWED_W-1:0] count;
      written = (OWED_W'(i_write_next) + OWED_W'(BANKS - 1 - bank)) >> BANK_W;
      count = written + OWED_W'(2 * ROW_WRAP) - OWED_W'(i_flip_row[bank]) -
          OWED_W'(i_head_taken[bank]);
      if (count >= OWED_W'(2 * ROW_WRAP)) count = count - OWED_W'(2 * ROW_WRAP);
      if (count >= OWED_W'(ROW_WRAP)) count = count - OWED_W'(ROW_WRAP);
      owed[bank] = count;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    `ZF_PROPERTY(p_no_overwrite, 1'b1, owed[bank] <= OWED_W'(ROWS))
  end

endmodule
