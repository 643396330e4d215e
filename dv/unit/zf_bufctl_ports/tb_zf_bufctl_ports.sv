// ============================================================================
// tb_zf_bufctl_ports.sv
// Flip port wait under bursts on a few macros
// ============================================================================

module tb_zf_bufctl_ports;
  import zf_pkg::*;

  localparam int HOT_MACROS = 10;
  localparam int BURST_CYCLES = 2000;
  localparam int WORD_AGE = 200;  // words between a flip and its write
  localparam int MAX_CYCLES = 2 * RX_DELAY + 1000;
  localparam int BURST_TAG = 1;
  localparam int BASE_LEAD = 600;  // words from the arm to the read of its base

  // ==========================================================================
  // Clock, reset and design
  // ==========================================================================

  logic                                          clk;
  logic                                          rst_n;
  logic                                          wr_valid;
  word_t                                         wr_data;
  rx_addr_t                                      wr_addr;
  logic                                          rd_valid;
  word_t                                         rd_data;
  logic      [FLIP_PORTS-1:0]                    flip_valid;
  flip_req_t [FLIP_PORTS-1:0]                    flip;
  logic      [FLIP_PORTS-1:0]                    flip_ready;
  logic      [           5:0]                    corr_ones;
  logic      [           5:0]                    corr_zeros;
  logic      [  BLK_TAGS-1:0][FLIP_ACCEPT_W-1:0] flip_accept;
  logic                                          tag_arm;
  blk_tag_t                                      tag_arm_tag;
  rx_addr_t                                      tag_arm_base;
  logic                                          err_queue_full;
  logic                                          err_flip_late;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  zf_bufctl u_dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_wr_valid      (wr_valid),
    .i_wr_data       (wr_data),
    .o_wr_addr       (wr_addr),
    .o_rd_valid      (rd_valid),
    .o_rd_data       (rd_data),
    .i_flip_valid    (flip_valid),
    .i_flip          (flip),
    .o_flip_ready    (flip_ready),
    .o_corr_ones     (corr_ones),
    .o_corr_zeros    (corr_zeros),
    .i_flip_accept   (flip_accept),
    .i_tag_arm       (tag_arm),
    .i_tag_arm_tag   (tag_arm_tag),
    .i_tag_arm_base  (tag_arm_base),
    .o_err_queue_full(err_queue_full),
    .o_err_flip_late (err_flip_late)
  );

  // ==========================================================================
  // Flips to a few macros
  // ==========================================================================

  // A flip to macro m in a word written WORD_AGE words ago or earlier, so
  // every flip names a held word far from its read
  int                    next_piece;
  int                    late_events;
  int                    full_events;
  int                    burst_cycle;
  logic [FLIP_PORTS-1:0] taken_q;

  always @(posedge clk) taken_q <= flip_valid & flip_ready;

  function automatic flip_req_t macro_flip(int macro, int count);
    flip_req_t req;
    int        address;
    for (int back = WORD_AGE + count % 8; back < WORD_AGE + 2 * RX_MACROS; back++) begin
      address = (int'(wr_addr) + RX_DELAY - back) % RX_DELAY;
      for (int piece = 0; piece < PIECES; piece++) begin
        if ((5 * address + piece) % RX_MACROS == macro) begin
          req = '{
            tag: blk_tag_t'(BURST_TAG),
            macro: macro_t'(macro),
            row: macro_row_t'((5 * address + piece) / RX_MACROS),
            bit_index: piece_bit_t'(count % PIECE_W),
            payload: 1'b1
          };
          return req;
        end
      end
    end
    $fatal(1, "no piece of macro %0d found", macro);
  endfunction

  function automatic logic macro_offered(int macro);
    for (int port = 0; port < FLIP_PORTS; port++) begin
      if (flip_valid[port] && (int'(flip[port].macro) == macro)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Every port offers a new flip as soon as its last one is taken, to one of
  // HOT_MACROS macros that no other port names, so the queues of those
  // macros stay full and each port waits for its own queue only. A flip is
  // accepted in the cycle it is first offered. A block armed during the
  // burst has its base read while the queues hold flips of its tag, which
  // marks it late once.
  task automatic burst();
    flip_valid = '0;
    repeat (BURST_CYCLES) begin
      @(negedge clk);
      flip_valid  = flip_valid & ~taken_q;
      flip_accept = '0;
      tag_arm     = (burst_cycle == 0);
      for (int port = 0; port < FLIP_PORTS; port++) begin
        if (!flip_valid[port] && ($urandom_range(3) != 0)) begin
          int macro;
          macro = $urandom_range(HOT_MACROS - 1);
          if (!macro_offered(macro)) begin
            flip[port]       = macro_flip(macro, next_piece);
            flip_valid[port] = 1'b1;
            flip_accept[BURST_TAG]++;
            next_piece++;
          end
        end
      end
      burst_cycle++;
    end
    @(negedge clk);
    flip_accept = '0;
    tag_arm     = 1'b0;
    flip_valid  = flip_valid & ~taken_q;
    while (flip_valid != '0) begin
      @(negedge clk);
      flip_valid = flip_valid & ~taken_q;
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  always @(posedge clk) begin
    wr_data <= {WORD_W / 32{$urandom()}};
  end

  // Events
  always @(posedge clk) begin
    if (rst_n) begin
      if (err_flip_late) late_events++;
      if (err_queue_full) full_events++;
    end
  end

  initial begin
    rst_n        = 1'b0;
    wr_valid     = 1'b0;
    flip_valid   = '0;
    flip         = '0;
    flip_accept  = '0;
    tag_arm      = 1'b0;
    tag_arm_tag  = blk_tag_t'(BURST_TAG);
    tag_arm_base = '0;
    next_piece   = 0;
    late_events  = 0;
    full_events  = 0;
    burst_cycle  = 0;
    repeat (4) @(negedge clk);
    rst_n    = 1'b1;
    wr_valid = 1'b1;

    // Fill the store once, so that every flip names a held word
    repeat (RX_DELAY + WORD_AGE) @(negedge clk);
    tag_arm_base = rx_addr_t'((int'(wr_addr) + BASE_LEAD) % RX_DELAY);
    burst();
    repeat (100) @(posedge clk);
    if (late_events != 1 || full_events != 0) begin
      $fatal(1, "%0d late and %0d queue full events, expected 1 and 0", late_events, full_events);
    end
    $display("PASS tb_zf_bufctl_ports (%0d flips)", next_piece);
    $finish;
  end

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
  end

endmodule
