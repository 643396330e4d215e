// ============================================================================
// zf_ram_sp.sv
// Single-port RAM wrapper
// ============================================================================

module zf_ram_sp #(
  parameter  int DEPTH  = 256,
  parameter  int WIDTH  = 64,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic              i_clk,
  input  logic              i_en,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [ WIDTH-1:0] i_wdata,
  output logic [ WIDTH-1:0] o_rdata
);

`ifdef SYNTHESIS

  // ==========================================================================
  // Macro geometry
  // ==========================================================================

  localparam int MACRO_DEPTH = 256;
  localparam int MACRO_WIDTH = 64;
  localparam int MACRO_ADDR_W = 8;
  localparam bit USE_MACRO = (DEPTH % MACRO_DEPTH == 0) && (WIDTH % MACRO_WIDTH == 0);
  localparam int COLUMNS = USE_MACRO ? WIDTH / MACRO_WIDTH : 1;
  localparam int BANKS = USE_MACRO ? DEPTH / MACRO_DEPTH : 1;
  localparam int BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

  if (USE_MACRO) begin : g_macro

    // ========================================================================
    // Macro array
    // ========================================================================

    logic [BANKS-1:0][WIDTH-1:0] bank_rdata;
    logic [BANKS-1:0]            bank_en;

    if (BANKS > 1) begin : g_banks
      logic [BANK_W-1:0] bank_sel;
      logic [BANK_W-1:0] read_bank_r;

      assign bank_sel = i_addr[ADDR_W-1:MACRO_ADDR_W];

      for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_en
        assign bank_en[bank] = i_en && (bank_sel == BANK_W'(bank));
      end

      // The macro keeps its output between reads, so only the bank select
      // is held here.
      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          read_bank_r <= bank_sel;
        end
      end

      assign o_rdata = bank_rdata[read_bank_r];
    end else begin : g_one_bank
      assign bank_en = i_en;
      assign o_rdata = bank_rdata[0];
    end

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeram_256x64 u_macro (
          .clk    (i_clk),
          .ce_in  (bank_en[bank]),
          .we_in  (i_we),
          .addr_in(i_addr[MACRO_ADDR_W-1:0]),
          .wd_in  (i_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .rd_out (bank_rdata[bank][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

  end else begin : g_flops

    // ========================================================================
    // Flip-flop array
    // ========================================================================

    logic [WIDTH-1:0] mem     [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem[i_addr] <= i_wdata;
      end
      if (i_en && !i_we) begin
        rdata_r <= mem[i_addr];
      end
    end

    assign o_rdata = rdata_r;

  end

`else

  // ==========================================================================
  // Behavioral model
  // ==========================================================================

  logic [WIDTH-1:0] mem     [DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_en && i_we) begin
      mem[i_addr] <= i_wdata;
    end
    if (i_en && !i_we) begin
      rdata_r <= mem[i_addr];
    end
  end

  assign o_rdata = rdata_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_addr_range :
  assert property (@(posedge i_clk) (i_en === 1'b1) |-> (int'(i_addr) < DEPTH))
  else $error("zf_ram_sp: address %0d beyond depth %0d", i_addr, DEPTH);

  // The enable itself is unknown until the owner's reset has been applied.
  a_ctrl_known :
  assert property (@(posedge i_clk) (i_en === 1'b1) |-> !$isunknown({i_we, i_addr}))
  else $error("zf_ram_sp: unknown write enable or address");

`endif

endmodule
