// ============================================================================
// tb_zf_xupd_heads.sv
// Bank head service of zf_xupd in simulation
// ============================================================================

module tb_zf_xupd_heads;
  import zf_pkg::*;
  import zf_xupd_pkg::*;

  localparam int XUPD_CYCLES = 12000;
  localparam int MAX_CYCLES = 20000;
  localparam int PORT_WAIT = 11;

  logic clk;
  logic rst_n;
  int   cycle;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Update unit
  // ==========================================================================

  logic                                                           x_in_valid;
  logic      [INNER_ENGINES-1:0]                                  x_in_cw_valid;
  in_tag_t                                                        x_in_tag;
  in_dec_t   [INNER_ENGINES-1:0]                                  x_in_dec;
  logic                                                           x_out_dec_valid;
  out_dec_t                                                       x_out_dec;
  rx_addr_t  [              1:0]                                  x_lane_base;
  iter_t     [              1:0]                                  x_lane_iter;
  logic      [              1:0]                                  x_half_start;
  logic      [              1:0]                                  x_half_inner;
  logic      [INNER_ENGINES-1:0]                                  x_in_clear_valid;
  lane_t                                                          x_in_clear_lane;
  in_cw_t    [INNER_ENGINES-1:0]                                  x_in_clear_cw;
  logic                                                           x_out_clear_valid;
  lane_t                                                          x_out_clear_lane;
  out_cw_t                                                        x_out_clear_cw;
  logic      [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  x_out_inc_valid;
  lane_t     [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  x_out_inc_lane;
  logic      [   UPD_GROUPS-1:0][GROUP_RATE-1:0][OUT_INDEX_W-1:0] x_out_inc_index;
  out_syn_t  [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  x_out_inc;
  logic      [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  x_in_inc_valid;
  lane_t     [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  x_in_inc_lane;
  logic      [   UPD_GROUPS-1:0][GROUP_RATE-1:0][ IN_INDEX_W-1:0] x_in_inc_index;
  in_syn_t   [   UPD_GROUPS-1:0][GROUP_RATE-1:0]                  x_in_inc;
  logic      [              1:0]                                  x_busy;
  logic      [   FLIP_PORTS-1:0]                                  x_flip_valid;
  flip_req_t [   FLIP_PORTS-1:0]                                  x_flip;
  logic      [   FLIP_PORTS-1:0]                                  x_flip_ready;
  logic      [     MAX_ITER-1:0][           5:0]                  x_corr_iter;
  logic      [              5:0]                                  x_flip_defer;

  zf_xupd u_xupd (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_in_valid       (x_in_valid),
    .i_in_cw_valid    (x_in_cw_valid),
    .i_in_tag         (x_in_tag),
    .i_in_dec         (x_in_dec),
    .i_out_dec_valid  (x_out_dec_valid),
    .i_out_dec        (x_out_dec),
    .i_out_done       (1'b0),
    .i_out_done_lane  (1'b0),
    .i_lane_base      (x_lane_base),
    .i_lane_iter      (x_lane_iter),
    .i_half_start     (x_half_start),
    .i_half_inner     (x_half_inner),
    .o_in_clear_valid (x_in_clear_valid),
    .o_in_clear_lane  (x_in_clear_lane),
    .o_in_clear_cw    (x_in_clear_cw),
    .o_out_clear_valid(x_out_clear_valid),
    .o_out_clear_lane (x_out_clear_lane),
    .o_out_clear_cw   (x_out_clear_cw),
    .o_out_inc_valid  (x_out_inc_valid),
    .o_out_inc_lane   (x_out_inc_lane),
    .o_out_inc_index  (x_out_inc_index),
    .o_out_inc        (x_out_inc),
    .o_in_inc_valid   (x_in_inc_valid),
    .o_in_inc_lane    (x_in_inc_lane),
    .o_in_inc_index   (x_in_inc_index),
    .o_in_inc         (x_in_inc),
    .o_busy           (x_busy),
    .o_flip_valid     (x_flip_valid),
    .o_flip           (x_flip),
    .i_flip_ready     (x_flip_ready),
    .o_corr_iter      (x_corr_iter),
    .o_flip_defer     (x_flip_defer)
  );

  // One lane takes inner groups and the other outer decodes, in bursts up
  // to the sizes of a half. Once both lanes are idle, a half starts on each
  // and the lanes trade kinds. Decodes take any count, acceptance and legal
  // degrees, so clean codewords, rejections and budget deferrals all occur.
  lane_t inner_lane;
  logic  half_open;
  int    idle_cycles;
  int    groups;
  int    outer_decodes;

  always_ff @(negedge clk) begin
    x_in_valid      <= 1'b0;
    x_out_dec_valid <= 1'b0;
    x_half_start    <= '0;
    if (rst_n && (cycle < XUPD_CYCLES)) begin
      x_in_valid <= half_open && (groups < SCHED_GROUPS) && ($urandom_range(0, 3) == 0);
      x_in_tag <= '{
        lane: inner_lane,
        iter: iter_t'($urandom_range(1, MAX_ITER)),
        group: 6'(groups),
        last: 1'b0
      };
      for (int e = 0; e < INNER_ENGINES; e++) begin
        x_in_cw_valid[e]  <= ($urandom_range(0, 3) != 0);
        x_in_dec[e].ok    <= ($urandom_range(0, 4) != 0);
        x_in_dec[e].count <= 3'($urandom_range(0, IN_T));
        for (int k = 0; k < IN_T; k++) x_in_dec[e].pos[k] <= in_deg_t'($urandom_range(0, IN_N - 1));
      end
      x_out_dec_valid <= half_open && (outer_decodes < OUT_CW) && ($urandom_range(0, 5) == 0);
      x_out_dec.lane  <= !inner_lane;
      x_out_dec.cw    <= out_cw_t'($urandom());
      x_out_dec.count <= 4'($urandom_range(0, OUT_T));
      for (int k = 0; k < OUT_T; k++) x_out_dec.pos[k] <= out_deg_t'($urandom_range(0, OUT_N - 1));
      if (!half_open && (idle_cycles > 4)) begin
        x_half_start              <= 2'b11;
        x_half_inner[!inner_lane] <= 1'b1;
        x_half_inner[inner_lane]  <= 1'b0;
        x_in_valid                <= 1'b0;
        x_out_dec_valid           <= 1'b0;
      end
    end
  end

  // A half closes after a random number of cycles and its lanes trade kinds
  // at the next start.
  always @(posedge clk) begin
    if (!rst_n || (x_busy != '0) || x_in_valid || x_out_dec_valid) idle_cycles <= 0;
    else idle_cycles <= idle_cycles + 1;
    if (!rst_n) begin
      half_open     <= 1'b0;
      inner_lane    <= 1'b1;
      groups        <= 0;
      outer_decodes <= 0;
    end else if (x_half_start != '0) begin
      half_open     <= 1'b1;
      inner_lane    <= !inner_lane;
      groups        <= 0;
      outer_decodes <= 0;
    end else begin
      groups        <= groups + int'(x_in_valid);
      outer_decodes <= outer_decodes + int'(x_out_dec_valid);
      if (half_open && ($urandom_range(0, 299) == 0)) half_open <= 1'b0;
    end
  end

  always_comb begin
    x_lane_base[0] = rx_addr_t'(1);
    x_lane_base[1] = rx_addr_t'(1300);
    x_lane_iter[0] = iter_t'(3);
    x_lane_iter[1] = iter_t'(4);
  end

  // ==========================================================================
  // Flip ports
  // ==========================================================================

  // Each port is ready at random, and at the latest in the last of
  // PORT_WAIT cycles that its flip waits, as the port proof of zf_bufctl
  // bounds the wait
  int                    port_wait  [FLIP_PORTS];
  logic [FLIP_PORTS-1:0] ready_draw;

  always_ff @(negedge clk) ready_draw <= FLIP_PORTS'($urandom());

  always @(posedge clk) begin
    for (int port = 0; port < FLIP_PORTS; port++) begin
      if (!rst_n || !x_flip_valid[port] || x_flip_ready[port]) port_wait[port] <= 0;
      else port_wait[port] <= port_wait[port] + 1;
    end
  end

  always_comb begin
    for (int port = 0; port < FLIP_PORTS; port++) begin
      x_flip_ready[port] = ready_draw[port] || (port_wait[port] >= PORT_WAIT - 1);
    end
  end

  // ==========================================================================
  // Sequence and watchdog
  // ==========================================================================

  int flips;

  always @(posedge clk) begin
    if (rst_n) flips <= flips + $countones(x_flip_valid & x_flip_ready);
  end

  initial begin
    cycle = 0;
    flips = 0;
    for (int port = 0; port < FLIP_PORTS; port++) port_wait[port] = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (XUPD_CYCLES / 2) @(posedge clk);

    // Reset in mid-traffic, then traffic again from the first cycle after it
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (XUPD_CYCLES / 2 + 400) @(posedge clk);

    if (flips < 1000) $fatal(1, "only %0d flips issued", flips);
    $display("%0d flips", flips);
    $display("PASS tb_zf_xupd_heads");
    $finish;
  end

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
  end

endmodule
