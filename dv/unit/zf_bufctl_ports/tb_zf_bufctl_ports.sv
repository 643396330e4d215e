// ============================================================================
// tb_zf_bufctl_ports.sv
// Flip port wait under a burst on one engine
// ============================================================================

module tb_zf_bufctl_ports;
  import zf_pkg::*;

  localparam int ENGINE = 0;
  localparam int BURST_CYCLES = 40;
  localparam int WORD_AGE = 200;  // words between a flip and its write
  localparam int MAX_CYCLES = 2 * RX_DELAY + 1000;

  // ==========================================================================
  // Clock, reset and design
  // ==========================================================================

  logic                       clk;
  logic                       rst_n;
  logic                       wr_valid;
  word_t                      wr_data;
  rx_addr_t                   wr_addr;
  logic                       rd_valid;
  word_t                      rd_data;
  logic      [FLIP_PORTS-1:0] flip_valid;
  flip_req_t [FLIP_PORTS-1:0] flip;
  logic      [FLIP_PORTS-1:0] flip_ready;
  logic      [           5:0] corr_ones;
  logic      [           5:0] corr_zeros;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  zf_bufctl u_dut (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_wr_valid  (wr_valid),
    .i_wr_data   (wr_data),
    .o_wr_addr   (wr_addr),
    .o_rd_valid  (rd_valid),
    .o_rd_data   (rd_data),
    .i_flip_valid(flip_valid),
    .i_flip      (flip),
    .o_flip_ready(flip_ready),
    .o_corr_ones (corr_ones),
    .o_corr_zeros(corr_zeros)
  );

  // ==========================================================================
  // Flips to one engine
  // ==========================================================================

  // A flip to the k-th piece of the engine's macros found in a word written
  // WORD_AGE words ago, so every flip names a held word far from its read
  int                  next_piece;
  logic [FLIP_PORTS-1:0] taken_q;

  always @(posedge clk) taken_q <= flip_valid & flip_ready;

  function automatic flip_req_t engine_flip(int count);
    int address;
    int found;
    found = 0;
    for (int back = WORD_AGE; back < WORD_AGE + 2 * RX_MACROS; back++) begin
      address = (int'(wr_addr) + RX_DELAY - back) % RX_DELAY;
      for (int piece = 0; piece < PIECES; piece++) begin
        if ((5 * address + piece) % RX_MACROS % FLIP_ENGINES == ENGINE) begin
          if (found == count) begin
            return '{
              macro: macro_t'((5 * address + piece) % RX_MACROS),
              row: macro_row_t'((5 * address + piece) / RX_MACROS),
              bit_index: piece_bit_t'(count % PIECE_W),
              payload: 1'b1
            };
          end
          found++;
        end
      end
    end
    $fatal(1, "no piece of engine %0d found", ENGINE);
  endfunction

  // Ports 0 and 1 offer a new flip of the engine as soon as the last one is
  // taken, and port 2 holds one flip of the engine. The three ports name
  // distinct macros, as the flip selection of the update unit provides.
  task automatic burst();
    flip_valid = '0;
    for (int port = 0; port < 3; port++) begin
      flip[port]       = engine_flip(next_piece);
      flip_valid[port] = 1'b1;
      next_piece++;
    end
    repeat (BURST_CYCLES) begin
      @(negedge clk);
      flip_valid = flip_valid & ~taken_q;
      for (int port = 0; port < 2; port++) begin
        if (!flip_valid[port]) begin
          flip_req_t candidate;
          do begin
            candidate = engine_flip(next_piece);
            next_piece++;
          end while ((flip_valid[0] && candidate.macro == flip[0].macro) ||
                     (flip_valid[1] && candidate.macro == flip[1].macro) ||
                     (flip_valid[2] && candidate.macro == flip[2].macro));
          flip[port]       = candidate;
          flip_valid[port] = 1'b1;
        end
      end
    end
    flip_valid = '0;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  always @(posedge clk) begin
    wr_data <= {WORD_W / 32{$urandom()}};
  end

  initial begin
    rst_n      = 1'b0;
    wr_valid   = 1'b0;
    flip_valid = '0;
    flip       = '0;
    next_piece = 0;
    repeat (4) @(negedge clk);
    rst_n    = 1'b1;
    wr_valid = 1'b1;

    // Fill the store once, so that every flip names a held word
    repeat (RX_DELAY + WORD_AGE) @(negedge clk);
    burst();
    repeat (100) @(posedge clk);
    $display("PASS tb_zf_bufctl_ports");
    $finish;
  end

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
  end

endmodule
