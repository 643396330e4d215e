// ============================================================================
// zf_bufctl_fv_top.sv
// Flip path proof harness of the receive store
// ============================================================================

module zf_bufctl_fv_top
  import zf_pkg::*;
#(
  parameter bit FULL_RATE = 1'b1
) (
  input logic                       i_clk,
  input logic                       i_rst_n,
  input logic                       i_wr_valid,
  input word_t                      i_wr_data,
  input logic      [FLIP_PORTS-1:0] i_flip_valid,
  input flip_req_t [FLIP_PORTS-1:0] i_flip
);

  // ==========================================================================
  // Start from reset
  // ==========================================================================

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    assume (i_rst_n == started_r);
  end

  // ==========================================================================
  // Store
  // ==========================================================================

  rx_addr_t                  wr_addr;
  logic                      rd_valid;
  word_t                     rd_data;
  logic     [FLIP_PORTS-1:0] flip_ready;
  logic     [           5:0] corr_ones;
  logic     [           5:0] corr_zeros;
  logic                      err_queue_full;
  logic                      err_flip_late;

  zf_bufctl u_dut (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_wr_valid      (i_wr_valid),
    .i_wr_data       (i_wr_data),
    .o_wr_addr       (wr_addr),
    .o_rd_valid      (rd_valid),
    .o_rd_data       (rd_data),
    .i_flip_valid    (i_flip_valid),
    .i_flip          (i_flip),
    .o_flip_ready    (flip_ready),
    .o_corr_ones     (corr_ones),
    .o_corr_zeros    (corr_zeros),
    .i_flip_accept   ('0),
    .i_tag_arm       (1'b0),
    .i_tag_arm_tag   ('0),
    .i_tag_arm_base  ('0),
    .o_err_queue_full(err_queue_full),
    .o_err_flip_late (err_flip_late)
  );

  // ==========================================================================
  // Stream and flip port rules
  // ==========================================================================

  // With FULL_RATE a word comes in every cycle after reset. A flip stays on
  // its port with the same macro until it is taken, the valid flips of a
  // cycle name distinct macros, and every flip lies within the store, as
  // zf_xupd provides.
  logic   [FLIP_PORTS-1:0] held_r;
  macro_t [FLIP_PORTS-1:0] held_macro_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= i_flip_valid & ~flip_ready;
    end
    for (int port = 0; port < FLIP_PORTS; port++) held_macro_r[port] <= i_flip[port].macro;
  end

  always_comb begin
    if (i_rst_n) begin
      if (FULL_RATE) assume (i_wr_valid);
      for (int port = 0; port < FLIP_PORTS; port++) begin
        if (held_r[port]) assume (i_flip_valid[port] && (i_flip[port].macro == held_macro_r[port]));
        if (i_flip_valid[port]) begin
          assume (int'(i_flip[port].macro) < RX_MACROS);
          assume (int'(i_flip[port].row) < RX_DELAY * PIECES / RX_MACROS);
          for (int other = port + 1; other < FLIP_PORTS; other++) begin
            if (i_flip_valid[other]) assume (i_flip[other].macro != i_flip[port].macro);
          end
        end
      end
    end
  end

endmodule
