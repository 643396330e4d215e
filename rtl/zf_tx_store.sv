// ============================================================================
// zf_tx_store.sv
// Eight-row transmit store in three banks
// ============================================================================

module zf_tx_store
  import zf_pkg::*;
#(
  localparam int BANKS        = 3,
  localparam int BANK_W       = 2,
  localparam int BANK_ROWS_W  = 5,                   // store words of a row in one bank
  localparam int STORE_ADDR_W = ROW_W + BANK_ROWS_W  // 256 macro rows
) (
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  input  logic                     i_rd,
  input  logic  [      BANK_W-1:0] i_rd_bank,
  input  logic  [STORE_ADDR_W-1:0] i_rd_addr,
  input  word_t                    i_wr_data,
  input  logic                     i_lag,
  input  logic  [      BANK_W-1:0] i_lag_bank,
  input  logic  [STORE_ADDR_W-1:0] i_lag_addr,
  output word_t                    o_rd_data,
  output word_t                    o_lag_data
);

  typedef logic [STORE_ADDR_W-1:0] store_addr_t;

  // ==========================================================================
  // Bank ports
  // ==========================================================================

  // A word is read for output (the same row and word of the previous block)
  // in its own cycle and written in the next. Consecutive stored words sit
  // in different banks, so the write never meets the next read in a macro,
  // and the lagged read takes the third bank.
  logic                     wr_pend_r;
  logic        [BANK_W-1:0] wr_bank_r;
  store_addr_t              wr_addr_r;
  word_t                    wr_data_r;
  logic        [ BANKS-1:0] bank_rd;
  logic        [ BANKS-1:0] bank_lag;
  logic        [ BANKS-1:0] bank_wr;
  store_addr_t              bank_addr [BANKS];
  word_t                    bank_rdata[BANKS];

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_rd[b]   = i_rd && (i_rd_bank == BANK_W'(b));
      bank_lag[b]  = i_lag && (i_lag_bank == BANK_W'(b));
      bank_wr[b]   = wr_pend_r && (wr_bank_r == BANK_W'(b));
      bank_addr[b] = bank_wr[b] ? wr_addr_r : (bank_lag[b] ? i_lag_addr : i_rd_addr);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_pend_r <= 1'b0;
    end else begin
      wr_pend_r <= i_rd;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_bank_r <= i_rd_bank;
    wr_addr_r <= i_rd_addr;
    wr_data_r <= i_wr_data;
  end

  // ==========================================================================
  // Macros
  // ==========================================================================

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar j = 0; j < PIECES; j++) begin : g_piece
      zf_ram_sp #(
        .DEPTH(MACRO_DEPTH),
        .WIDTH(PIECE_W)
      ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_rd[b] || bank_lag[b] || bank_wr[b]),
        .i_we   (bank_wr[b]),
        .i_addr (bank_addr[b]),
        .i_wdata(wr_data_r[WORD_W-1-PIECE_W*j-:PIECE_W]),
        .o_rdata(bank_rdata[b][WORD_W-1-PIECE_W*j-:PIECE_W])
      );
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  logic [BANK_W-1:0] rd_bank_r;
  logic [BANK_W-1:0] lag_bank_r;

  always_ff @(posedge i_clk) begin
    rd_bank_r  <= i_rd_bank;
    lag_bank_r <= i_lag_bank;
  end

  always_comb begin
    case (rd_bank_r)
      2'd0:    o_rd_data = bank_rdata[0];
      2'd1:    o_rd_data = bank_rdata[1];
      default: o_rd_data = bank_rdata[2];
    endcase
    case (lag_bank_r)
      2'd0:    o_lag_data = bank_rdata[0];
      2'd1:    o_lag_data = bank_rdata[1];
      default: o_lag_data = bank_rdata[2];
    endcase
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef ZF_NO_ASSERT
  a_store_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (bank_rd & bank_wr) == '0)
  else $error("zf_tx_store: read and write meet in one bank");

  a_lag_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (bank_lag & (bank_rd | bank_wr)) == '0)
  else $error("zf_tx_store: lagged read meets another access in one bank");
`endif

endmodule
