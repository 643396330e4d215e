// ============================================================================
// zf_xupd.sv
// Crossing updates, clears and flip requests
// ============================================================================

module zf_xupd
  import zf_pkg::*;
  import zf_xupd_pkg::*;
(
  input  logic                                                              i_clk,
  input  logic                                                              i_rst_n,
  // Inner results
  input  logic                                                              i_in_valid,
  input  logic      [INNER_ENGINES-1:0]                                     i_in_cw_valid,
  input  in_tag_t                                                           i_in_tag,
  input  in_dec_t   [INNER_ENGINES-1:0]                                     i_in_dec,
  // Outer results
  input  logic                                                              i_out_dec_valid,
  input  out_dec_t                                                          i_out_dec,
  input  logic                                                              i_out_done,
  input  lane_t                                                             i_out_done_lane,
  // Lanes
  input  rx_addr_t  [              1:0]                                     i_lane_base,
  input  iter_t     [              1:0]                                     i_lane_iter,
  input  logic      [              1:0]                                     i_half_start,
  input  logic      [              1:0]                                     i_half_inner,
  // Syndrome clears
  output logic      [INNER_ENGINES-1:0]                                     o_in_clear_valid,
  output lane_t                                                             o_in_clear_lane,
  output in_cw_t    [INNER_ENGINES-1:0]                                     o_in_clear_cw,
  output logic                                                              o_out_clear_valid,
  output lane_t                                                             o_out_clear_lane,
  output out_cw_t                                                           o_out_clear_cw,
  // Syndrome increments, one port per group
  output logic      [   UPD_GROUPS-1:0][   GROUP_RATE-1:0]                  o_out_inc_valid,
  output lane_t     [   UPD_GROUPS-1:0][   GROUP_RATE-1:0]                  o_out_inc_lane,
  output logic      [   UPD_GROUPS-1:0][   GROUP_RATE-1:0][OUT_INDEX_W-1:0] o_out_inc_index,
  output out_syn_t  [   UPD_GROUPS-1:0][   GROUP_RATE-1:0]                  o_out_inc,
  output logic      [   UPD_GROUPS-1:0][   GROUP_RATE-1:0]                  o_in_inc_valid,
  output lane_t     [   UPD_GROUPS-1:0][   GROUP_RATE-1:0]                  o_in_inc_lane,
  output logic      [   UPD_GROUPS-1:0][   GROUP_RATE-1:0][ IN_INDEX_W-1:0] o_in_inc_index,
  output in_syn_t   [   UPD_GROUPS-1:0][   GROUP_RATE-1:0]                  o_in_inc,
  output logic      [              1:0]                                     o_busy,
  // Flips
  output logic      [   FLIP_PORTS-1:0]                                     o_flip_valid,
  output flip_req_t [   FLIP_PORTS-1:0]                                     o_flip,
  input  logic      [   FLIP_PORTS-1:0]                                     i_flip_ready,
  // Counter events
  output logic      [     MAX_ITER-1:0][              5:0]                  o_corr_iter,
  output logic      [              5:0]                                     o_flip_defer,
  // Block tags
  output logic      [     BLK_TAGS-1:0][FLIP_ACCEPT_W-1:0]                  o_flip_accept,
  output logic                                                              o_tag_arm,
  output blk_tag_t                                                          o_tag_arm_tag,
  output rx_addr_t                                                          o_tag_arm_base,
  // Internal errors
  output logic                                                              o_err_store_full,
  output logic                                                              o_err_group_full
);

  localparam int PORTS = FLIP_PORTS;
  localparam int CANDIDATES = 2 * BANKS;
  localparam int IN_CNT_W = $clog2(IN_ITEMS + 1);
  localparam int OUT_CNT_W = $clog2(OUT_ITEMS + 1);
  localparam int BASE5_W = RX_ADDR_W + 3;

  // ==========================================================================
  // Lane placement
  // ==========================================================================

  // Piece 0 of the lane's first word sits at 5 base = 52 row + macro. The
  // base is registered and then divided by a ladder over two stages. It is
  // stable for the whole life of the block, and the first result of a new
  // block comes more than INNER_LATENCY cycles after it changes.

  macro_t     [1:0]              base_macro_r;
  macro_row_t [1:0]              base_row_r;
  logic       [1:0][BASE5_W-1:0] base_rem_r;
  logic       [1:0][        3:0] base_quot_r;
  macro_t     [1:0]              base_macro_nxt;
  macro_row_t [1:0]              base_row_nxt;
  logic       [1:0][BASE5_W-1:0] base_rem_nxt;
  logic       [1:0][        3:0] base_quot_nxt;

  rx_addr_t   [1:0]              lane_base_r;

  always_ff @(posedge i_clk) begin
    lane_base_r <= i_lane_base;
  end

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      base_rem_nxt[lane] = BASE5_W'(lane_base_r[lane]) * BASE5_W'(PIECES);
      for (int k = 3; k >= 0; k--) begin
        base_quot_nxt[lane][k] = (base_rem_nxt[lane] >= BASE5_W'(RX_MACROS << (k + 4)));
        if (base_quot_nxt[lane][k]) begin
          base_rem_nxt[lane] = base_rem_nxt[lane] - BASE5_W'(RX_MACROS << (k + 4));
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      logic [BASE5_W-1:0] remainder;
      remainder          = base_rem_r[lane];
      base_row_nxt[lane] = {base_quot_r[lane], 4'b0};
      for (int k = 3; k >= 0; k--) begin
        base_row_nxt[lane][k] = (remainder >= BASE5_W'(RX_MACROS << k));
        if (base_row_nxt[lane][k]) remainder = remainder - BASE5_W'(RX_MACROS << k);
      end
      base_macro_nxt[lane] = macro_t'(remainder);
    end
  end

  always_ff @(posedge i_clk) begin
    base_rem_r   <= base_rem_nxt;
    base_quot_r  <= base_quot_nxt;
    base_macro_r <= base_macro_nxt;
    base_row_r   <= base_row_nxt;
  end

  // ==========================================================================
  // Block tags
  // ==========================================================================

  // A block takes the next tag in admission order at its first half, the
  // inner half of iteration 1, and keeps it in its lane register. A lane can
  // take several blocks in a row while the other lane is busy, so the tags
  // are counted over both lanes. The scheduler steps the iteration and the
  // base with the half start, so both are read a cycle later. Two lanes
  // never start a block in one cycle, because admissions are a block apart.

  logic     [1:0] first_half_r;
  logic     [1:0] arm;
  blk_tag_t       next_tag_r;
  blk_tag_t [1:0] lane_tag_r;
  logic           tag_arm_r;
  blk_tag_t       tag_arm_tag_r;
  rx_addr_t       tag_arm_base_r;
  lane_t          tag_arm_lane_r;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      arm[lane] = first_half_r[lane] && (i_lane_iter[lane] == iter_t'(1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_half_r <= '0;
      next_tag_r   <= '0;
      lane_tag_r   <= '0;
      tag_arm_r    <= 1'b0;
    end else begin
      first_half_r <= i_half_start & i_half_inner;
      tag_arm_r    <= arm != '0;
      if (arm != '0) next_tag_r <= next_tag_r + blk_tag_t'(1);
      for (int lane = 0; lane < 2; lane++) begin
        if (arm[lane]) lane_tag_r[lane] <= next_tag_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    tag_arm_tag_r  <= next_tag_r;
    tag_arm_lane_r <= lane_t'(arm[1]);
    tag_arm_base_r <= arm[1] ? i_lane_base[1] : i_lane_base[0];
  end

  assign o_tag_arm      = tag_arm_r;
  assign o_tag_arm_tag  = tag_arm_tag_r;
  assign o_tag_arm_base = tag_arm_base_r;

  // ==========================================================================
  // Front-end outputs
  // ==========================================================================

  localparam int IN_FILL_W = $clog2(BANKS * IN_QUEUE_ROWS) + 1;
  localparam int OUT_FILL_W = $clog2(BANKS * OUT_QUEUE_ROWS) + 1;
  localparam int STORE_CNT_W = $clog2(INNER_CAP + 1);

  logic        [     IN_ITEMS-1:0]                                      in_cross_valid;
  cross_item_t [     IN_ITEMS-1:0]                                      in_cross_item;
  logic        [     IN_ITEMS-1:0][GROUP_RATE-1:0]                      in_cross_head;
  logic        [        BANKS-1:0]                                      in_head_valid;
  flip_req_t   [        BANKS-1:0]                                      in_head_item;
  macro_t      [        BANKS-1:0]                                      in_head_macro;
  logic        [        BANKS-1:0]                                      in_head_taken;
  logic        [    IN_FILL_W-1:0]                                      in_fill;
  logic        [    OUT_ITEMS-1:0]                                      out_cross_valid;
  cross_item_t [    OUT_ITEMS-1:0]                                      out_cross_item;
  logic        [    OUT_ITEMS-1:0][GROUP_RATE-1:0]                      out_cross_head;
  logic        [        BANKS-1:0]                                      out_head_valid;
  flip_req_t   [        BANKS-1:0]                                      out_head_item;
  macro_t      [        BANKS-1:0]                                      out_head_macro;
  logic        [        BANKS-1:0]                                      out_head_taken;
  logic        [   OUT_FILL_W-1:0]                                      out_fill;
  logic        [  STORE_CNT_W-1:0]                                      in_store_count;
  blk_tag_t                                                             in_store_tag;
  logic                                                                 in_store_full;
  logic        [  STORE_CNT_W-1:0]                                      out_store_count;
  blk_tag_t                                                             out_store_tag;
  logic                                                                 out_store_full;

  // ==========================================================================
  // Inner and outer front ends
  // ==========================================================================

  // Results enter the map straight from the ports, since both decoders
  // drive them from registers. A half start applies to results from the
  // next cycle on.

  logic                                                                 in_push;
  logic        [INNER_ENGINES-1:0]                                      in_dec_ok;
  logic        [INNER_ENGINES-1:0][           3:0]                      in_dec_count;
  logic        [INNER_ENGINES-1:0][    IN_POS-1:0][$bits(in_deg_t)-1:0] in_dec_pos;
  logic        [INNER_ENGINES-1:0][  TARGET_W-1:0]                      in_clear_cw;
  iter_t                                                                in_corr_iter;
  logic        [     IN_CNT_W-1:0]                                      in_corr_count;
  logic        [              2:0]                                      in_defer_count;
  logic        [              1:0]                                      in_front_busy;

  always_comb begin
    for (int e = 0; e < INNER_ENGINES; e++) begin
      in_dec_ok[e]    = i_in_cw_valid[e] && i_in_dec[e].ok;
      in_dec_count[e] = {1'b0, i_in_dec[e].count};
      for (int k = 0; k < IN_POS; k++) begin
        in_dec_pos[e][k] = i_in_dec[e].pos[k];
      end
    end
    in_push = i_in_valid && (in_dec_ok != '0);
  end

  zf_xupd_front #(
    .OUTER(1'b0)
  ) u_front_inner (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_valid      (in_push),
    .i_lane       (i_in_tag.lane),
    .i_iter       (i_in_tag.iter),
    .i_cw_base    ({i_in_tag.group, 2'b00}),
    .i_dec_valid  (in_dec_ok),
    .i_dec_count  (in_dec_count),
    .i_dec_pos    (in_dec_pos),
    .i_base_macro (base_macro_r),
    .i_base_row   (base_row_r),
    .i_half_start (i_half_start & i_half_inner),
    .i_lane_tag   (lane_tag_r),
    .o_cross_valid(in_cross_valid),
    .o_cross_item (in_cross_item),
    .o_cross_head (in_cross_head),
    .o_head_valid (in_head_valid),
    .o_head_item  (in_head_item),
    .o_head_macro (in_head_macro),
    .i_head_taken (in_head_taken),
    .o_fill       (in_fill),
    .o_store_count(in_store_count),
    .o_store_tag  (in_store_tag),
    .o_store_full (in_store_full),
    .o_clear_valid(o_in_clear_valid),
    .o_clear_lane (o_in_clear_lane),
    .o_clear_cw   (in_clear_cw),
    .o_corr_iter  (in_corr_iter),
    .o_corr_count (in_corr_count),
    .o_defer_count(in_defer_count),
    .o_busy       (in_front_busy)
  );

  always_comb begin
    for (int e = 0; e < INNER_ENGINES; e++) begin
      o_in_clear_cw[e] = in_cw_t'(in_clear_cw[e]);
    end
  end

  logic  [          0:0][         3:0]                       out_dec_count;
  logic  [          0:0][ OUT_POS-1:0][$bits(out_deg_t)-1:0] out_dec_pos;
  logic  [          0:0]                                     out_clear_valid;
  logic  [          0:0][TARGET_W-1:0]                       out_clear_cw;
  iter_t                                                     out_corr_iter;
  logic  [OUT_CNT_W-1:0]                                     out_corr_count;
  logic  [          2:0]                                     out_defer_count;
  logic  [          1:0]                                     out_front_busy;

  always_comb begin
    out_dec_count[0] = i_out_dec.count;
    for (int k = 0; k < OUT_POS; k++) begin
      out_dec_pos[0][k] = i_out_dec.pos[k];
    end
  end

  zf_xupd_front #(
    .OUTER(1'b1)
  ) u_front_outer (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_valid      (i_out_dec_valid),
    .i_lane       (i_out_dec.lane),
    .i_iter       (i_lane_iter[i_out_dec.lane]),
    .i_cw_base    (TARGET_W'(i_out_dec.cw)),
    .i_dec_valid  (1'b1),
    .i_dec_count  (out_dec_count),
    .i_dec_pos    (out_dec_pos),
    .i_base_macro (base_macro_r),
    .i_base_row   (base_row_r),
    .i_half_start (i_half_start & ~i_half_inner),
    .i_lane_tag   (lane_tag_r),
    .o_cross_valid(out_cross_valid),
    .o_cross_item (out_cross_item),
    .o_cross_head (out_cross_head),
    .o_head_valid (out_head_valid),
    .o_head_item  (out_head_item),
    .o_head_macro (out_head_macro),
    .i_head_taken (out_head_taken),
    .o_fill       (out_fill),
    .o_store_count(out_store_count),
    .o_store_tag  (out_store_tag),
    .o_store_full (out_store_full),
    .o_clear_valid(out_clear_valid),
    .o_clear_lane (o_out_clear_lane),
    .o_clear_cw   (out_clear_cw),
    .o_corr_iter  (out_corr_iter),
    .o_corr_count (out_corr_count),
    .o_defer_count(out_defer_count),
    .o_busy       (out_front_busy)
  );

  assign o_out_clear_valid = out_clear_valid[0];
  assign o_out_clear_cw    = out_cw_t'(out_clear_cw[0]);

  // ==========================================================================
  // Group ports
  // ==========================================================================

  // Inner results feed the outer-bank ports and outer results the inner-bank
  // ports. Every port sees all crossings of a result and keeps those of its
  // own group.

  logic [UPD_GROUPS-1:0][1:0] out_group_busy;
  logic [UPD_GROUPS-1:0][1:0] in_group_busy;
  logic [UPD_GROUPS-1:0]      out_group_full;
  logic [UPD_GROUPS-1:0]      in_group_full;

  for (genvar g = 0; g < UPD_GROUPS; g++) begin : g_group
    zf_xupd_group #(
      .OUTER_BANK(1'b1),
      .GROUP     (g)
    ) u_out_group (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cross_valid(in_cross_valid),
      .i_cross_item (in_cross_item),
      .i_cross_head (in_cross_head),
      .o_inc_valid  (o_out_inc_valid[g]),
      .o_inc_lane   (o_out_inc_lane[g]),
      .o_inc_index  (o_out_inc_index[g]),
      .o_inc        (o_out_inc[g]),
      .o_busy       (out_group_busy[g]),
      .o_full       (out_group_full[g])
    );

    zf_xupd_group #(
      .OUTER_BANK(1'b0),
      .GROUP     (g)
    ) u_in_group (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cross_valid(out_cross_valid),
      .i_cross_item (out_cross_item),
      .i_cross_head (out_cross_head),
      .o_inc_valid  (o_in_inc_valid[g]),
      .o_inc_lane   (o_in_inc_lane[g]),
      .o_inc_index  (o_in_inc_index[g]),
      .o_inc        (o_in_inc[g]),
      .o_busy       (in_group_busy[g]),
      .o_full       (in_group_full[g])
    );
  end

  // ==========================================================================
  // Flip selection
  // ==========================================================================

  // Candidates are the outer bank heads, then the inner ones, and bank b
  // drives flip port b while the port holds at most one flip. A candidate
  // waits while any port register or spare register names its macro.
  // An outer head goes unless an earlier outer head names its macro. An
  // inner head goes if the outer head of its bank may not go, and no outer
  // head or earlier inner head that may go names its macro.
  // The choice reads registers only. A flip chosen for a port whose flip is
  // not taken in this cycle waits in the spare register of the port, so the
  // ready inputs stay off the choice and the head pointers behind it.

  logic      [CANDIDATES-1:0] cand_valid;
  flip_req_t [CANDIDATES-1:0] cand_item;
  logic      [CANDIDATES-1:0] port_free;
  logic      [CANDIDATES-1:0] selected;
  logic      [     PORTS-1:0] reg_free;
  logic      [     PORTS-1:0] reg_held;
  logic      [     PORTS-1:0] flip_valid_r;
  flip_req_t [     PORTS-1:0] flip_r;
  logic      [     PORTS-1:0] spare_valid_r;
  flip_req_t [     PORTS-1:0] spare_r;
  logic      [     PORTS-1:0] port_taken;
  flip_req_t [     PORTS-1:0] port_item;

  assign cand_valid = {in_head_valid, out_head_valid};

  // The compares below read the macro registers of the heads, which hold
  // the same macro as the store entries
  always_comb begin
    cand_item = {in_head_item, out_head_item};
    for (int bank = 0; bank < BANKS; bank++) begin
      cand_item[bank].macro       = out_head_macro[bank];
      cand_item[BANKS+bank].macro = in_head_macro[bank];
    end
  end

  assign reg_free = ~spare_valid_r;
  assign reg_held = flip_valid_r & ~i_flip_ready;

  always_comb begin
    logic [CANDIDATES-1:0] blocked;
    for (int x = 0; x < CANDIDATES; x++) begin
      blocked[x] = 1'b0;
      for (int port = 0; port < PORTS; port++) begin
        if (flip_valid_r[port] && (flip_r[port].macro == cand_item[x].macro)) blocked[x] = 1'b1;
        if (spare_valid_r[port] && (spare_r[port].macro == cand_item[x].macro)) blocked[x] = 1'b1;
      end
    end

    // Outer heads. An earlier free head of the same macro either goes or is
    // held back by a still earlier one of that macro, so comparing with the
    // free heads gives the same choice without a chain.
    for (int x = 0; x < BANKS; x++) begin
      port_free[x] = cand_valid[x] && reg_free[x] && !blocked[x];
    end
    for (int x = 0; x < BANKS; x++) begin
      selected[x] = port_free[x];
      for (int y = 0; y < x; y++) begin
        if (port_free[y] && (cand_item[y].macro == cand_item[x].macro)) selected[x] = 1'b0;
      end
    end

    // Inner heads. They yield to every free outer head, chosen or not, so
    // that no inner choice waits for an outer one. An outer head held back
    // by an earlier outer head of its macro therefore still keeps its port
    // and its macro from the inner heads for one cycle.
    for (int x = BANKS; x < CANDIDATES; x++) begin
      port_free[x] = cand_valid[x] && reg_free[x-BANKS] && !blocked[x] && !port_free[x-BANKS];
      selected[x]  = port_free[x];
      for (int y = 0; y < x; y++) begin
        if (port_free[y] && (cand_item[y].macro == cand_item[x].macro)) selected[x] = 1'b0;
      end
    end
  end

  assign out_head_taken = selected[BANKS-1:0];
  assign in_head_taken  = selected[CANDIDATES-1:BANKS];

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      port_taken[port] = out_head_taken[port] || in_head_taken[port];
      port_item[port]  = out_head_taken[port] ? out_head_item[port] : in_head_item[port];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flip_valid_r  <= '0;
      spare_valid_r <= '0;
    end else begin
      flip_valid_r  <= reg_held | spare_valid_r | port_taken;
      spare_valid_r <= reg_held & (spare_valid_r | port_taken);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (spare_valid_r[port]) begin
        if (i_flip_ready[port]) flip_r[port] <= spare_r[port];
      end else if (!reg_held[port]) begin
        if (port_taken[port]) flip_r[port] <= port_item[port];
      end else begin
        spare_r[port] <= port_item[port];
      end
    end
  end

  assign o_flip_valid = flip_valid_r;
  assign o_flip       = flip_r;

  // ==========================================================================
  // Counter events
  // ==========================================================================

  logic [MAX_ITER-1:0][5:0] corr_iter_r;
  logic [         5:0]      flip_defer_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_iter_r  <= '0;
      flip_defer_r <= '0;
    end else begin
      for (int iter = 0; iter < MAX_ITER; iter++) begin
        corr_iter_r[iter] <= ((in_corr_iter == iter_t'(iter + 1)) ? 6'(in_corr_count) : '0) +
            ((out_corr_iter == iter_t'(iter + 1)) ? 6'(out_corr_count) : '0);
      end
      flip_defer_r <= 6'(in_defer_count) + 6'(out_defer_count);
    end
  end

  assign o_corr_iter  = corr_iter_r;
  assign o_flip_defer = flip_defer_r;

  // ==========================================================================
  // Flip acceptance and internal errors
  // ==========================================================================

  // The count of a flip leaves in the cycle after its store write, ahead of
  // the flip, which reaches its port a cycle later at the earliest.

  logic [BLK_TAGS-1:0][FLIP_ACCEPT_W-1:0] flip_accept_r;
  logic                                   err_store_full_r;
  logic                                   err_group_full_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flip_accept_r    <= '0;
      err_store_full_r <= 1'b0;
      err_group_full_r <= 1'b0;
    end else begin
      for (int tag = 0; tag < BLK_TAGS; tag++) begin
        flip_accept_r[tag] <=
            ((in_store_tag == blk_tag_t'(tag)) ? FLIP_ACCEPT_W'(in_store_count) : '0) +
            ((out_store_tag == blk_tag_t'(tag)) ? FLIP_ACCEPT_W'(out_store_count) : '0);
      end
      err_store_full_r <= in_store_full || out_store_full;
      err_group_full_r <= (out_group_full != '0) || (in_group_full != '0);
    end
  end

  assign o_flip_accept    = flip_accept_r;
  assign o_err_store_full = err_store_full_r;
  assign o_err_group_full = err_group_full_r;

  // ==========================================================================
  // Lane activity
  // ==========================================================================

  // Busy covers clears and increments only. Flips trail on their own path.
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      o_busy[lane] = in_front_busy[lane] || out_front_busy[lane];
      for (int g = 0; g < UPD_GROUPS; g++) begin
        if (out_group_busy[g][lane] || in_group_busy[g][lane]) o_busy[lane] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The last group of an inner half closes that lane's inner results until
  // its next half begins.
  logic [1:0] inner_closed_q;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      inner_closed_q <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (i_half_start[lane]) begin
          inner_closed_q[lane] <= 1'b0;
        end else if (i_in_valid && i_in_tag.last && (i_in_tag.lane == lane_t'(lane))) begin
          inner_closed_q[lane] <= 1'b1;
        end
      end
    end
  end

  a_inner_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_in_valid |-> !inner_closed_q[i_in_tag.lane])
  else $error("zf_xupd: inner result after the last group of the half");

  a_flip_store_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (in_fill <= IN_FILL_W'(BANKS * IN_QUEUE_ROWS)) && (out_fill <= OUT_FILL_W'(BANKS * OUT_QUEUE_ROWS)))
  else $error("zf_xupd: a flip store holds more than its size");

  a_spare_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (spare_valid_r & ~flip_valid_r) == '0)
  else $error("zf_xupd: a spare flip waits on an idle port");

  a_flip_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flips_distinct(o_flip_valid, o_flip))
  else $error("zf_xupd: two flips to one macro in one cycle");

  for (genvar port = 0; port < PORTS; port++) begin : g_flip_hold
    a_flip_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rst_n && o_flip_valid[port] && !i_flip_ready[port]) |=> (o_flip_valid[port] && $stable(
      o_flip[port]
    )))
    else $error("zf_xupd: flip port %0d changed before it was taken", port);
  end

  a_inner_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_in_valid |-> inner_counts_legal(
    i_in_cw_valid, i_in_dec
  ))
  else $error("zf_xupd: inner decode with more than four positions");

  a_outer_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_out_dec_valid |-> (i_out_dec.count <= 4'(OUT_T)))
  else $error("zf_xupd: outer decode with more than eight positions");

  a_done_after_decodes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_out_done |-> !(i_out_dec_valid && (i_out_dec.lane != i_out_done_lane)))
  else $error("zf_xupd: outer decode of another lane in the cycle of done");

  // Tags. A tag is taken again only once no flip of its last block is held
  // in a flip store or at a port.
  logic [BLK_TAGS-1:0] port_tags;

  always_comb begin
    port_tags = '0;
    for (int port = 0; port < PORTS; port++) begin
      if (flip_valid_r[port]) port_tags[flip_r[port].tag] = 1'b1;
      if (spare_valid_r[port]) port_tags[spare_r[port].tag] = 1'b1;
    end
  end

  a_one_arm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arm != 2'b11)
  else $error("zf_xupd: both lanes took a tag in one cycle");

  a_tag_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tag_arm |-> !(
    port_tags[o_tag_arm_tag] || u_front_inner.u_store.held_tags[o_tag_arm_tag] ||
    u_front_outer.u_store.held_tags[o_tag_arm_tag]))
  else $error("zf_xupd: tag %0d taken again while flips of its last block are held", o_tag_arm_tag);

  a_tag_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tag_arm |-> (o_tag_arm_tag == lane_tag_r[tag_arm_lane_r]))
  else $error("zf_xupd: armed tag is not the tag of its lane");

  // Acceptance counts follow the store writes of both fronts
  a_accept_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept_total(
    o_flip_accept
  ) == $past(
    i_rst_n ? int'(in_store_count) + int'(out_store_count) : 0
  ))
  else $error("zf_xupd: acceptance counts differ from the flips written");

  a_error_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_err_store_full == $past(
    i_rst_n && (in_store_full || out_store_full)
  )) && (o_err_group_full == $past(
    i_rst_n && ((out_group_full != '0) || (in_group_full != '0))
  )))
  else $error("zf_xupd: error event out of step with its source");

  function automatic int accept_total(logic [BLK_TAGS-1:0][FLIP_ACCEPT_W-1:0] count);
    int sum;
    sum = 0;
    for (int tag = 0; tag < BLK_TAGS; tag++) sum += int'(count[tag]);
    return sum;
  endfunction

  function automatic logic flips_distinct(logic [PORTS-1:0] valid, flip_req_t [PORTS-1:0] req);
    for (int p = 0; p < PORTS; p++) begin
      for (int q = p + 1; q < PORTS; q++) begin
        if (valid[p] && valid[q] && (req[p].macro == req[q].macro)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic inner_counts_legal(logic [INNER_ENGINES-1:0] valid,
                                              in_dec_t [INNER_ENGINES-1:0] dec);
    for (int e = 0; e < INNER_ENGINES; e++) begin
      if (valid[e] && dec[e].ok && (dec[e].count > 3'(IN_T))) return 1'b0;
    end
    return 1'b1;
  endfunction
`endif

endmodule
