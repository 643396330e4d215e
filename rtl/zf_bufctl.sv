// ============================================================================
// zf_bufctl.sv
// Receive delay store with in-place flips
// ============================================================================

module zf_bufctl
  import zf_pkg::*;
(
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  // Write stream
  input  logic                       i_wr_valid,
  input  word_t                      i_wr_data,
  output rx_addr_t                   o_wr_addr,
  // Read stream
  output logic                       o_rd_valid,
  output word_t                      o_rd_data,
  // Flips
  input  logic      [FLIP_PORTS-1:0] i_flip_valid,
  input  flip_req_t [FLIP_PORTS-1:0] i_flip,
  output logic      [FLIP_PORTS-1:0] o_flip_ready,
  output logic      [           5:0] o_corr_ones,
  output logic      [           5:0] o_corr_zeros
);

  typedef logic [RX_MACROS-1:0] macro_mask_t;
  typedef logic [PIECE_W-1:0] piece_t;

  localparam int CORR_W = 6;

  // Macros are taken four at a time. A word's five pieces then always lie in
  // two neighbouring quads, at slots 0 to 7 of the pair.
  localparam int QUAD_MACROS = 4;
  localparam int QUADS = RX_MACROS / QUAD_MACROS;
  localparam int PAIR_SLOTS = 2 * QUAD_MACROS;
  localparam int QUAD_W = $clog2(QUADS);
  localparam int POS_W = $clog2(QUAD_MACROS);
  localparam int QUAD_STEP = PIECES / QUAD_MACROS;
  localparam int POS_STEP = PIECES % QUAD_MACROS;

  typedef logic [QUAD_W-1:0] quad_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [QUADS-1:0] quad_mask_t;
  typedef logic [QUAD_MACROS-1:0] pos_mask_t;

  // ==========================================================================
  // Flip storage depth
  // ==========================================================================

  // Bound of specification section 9.2. A class that holds flips lands at
  // least SERVICE_ROUND of them in every RX_MACROS cycles at full rate, less
  // one. A class takes one flip every FLIP_SPACING cycles, and every flip of a
  // slot is offered by FLIP_LATE cycles after the slot.
  localparam int SERVICE_ROUND = 20;
  localparam int FLIP_SPACING = 2;
  localparam int FLIP_LATE = 32;
  localparam int DEPTH_WINDOWS = 4 * SLOT_WORDS;

  function automatic int service(int cycles);
    int landed;
    landed = (SERVICE_ROUND * cycles) / RX_MACROS - 1;
    return (landed > 0) ? landed : 0;
  endfunction

  function automatic int min2(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // Most flips of one class offered in any window of `cycles` cycles
  function automatic int window_flips(int cycles, int budget);
    int most;
    int flips;
    int first;
    int last;
    most = 0;
    for (int offset = 0; offset < SLOT_WORDS; offset++) begin
      flips = 0;
      for (int slot = -1; slot * SLOT_WORDS <= offset + cycles; slot++) begin
        first = max2(offset, slot * SLOT_WORDS);
        last  = min2(offset + cycles - 1, slot * SLOT_WORDS + SLOT_WORDS - 1 + FLIP_LATE);
        if (last >= first) flips += min2(budget, (last - first + FLIP_SPACING) / FLIP_SPACING);
      end
      most = max2(most, flips);
    end
    return min2(most, (cycles + FLIP_SPACING - 1) / FLIP_SPACING);
  endfunction

  function automatic int flip_depth(int budget);
    int worst;
    worst = 0;
    for (int cycles = 1; cycles <= DEPTH_WINDOWS; cycles++) begin
      worst = max2(worst, window_flips(cycles, budget) - service(cycles));
    end
    return worst + 1;
  endfunction

  localparam int FLIP_DEPTH = flip_depth(FLIP_BUDGET_IN + FLIP_BUDGET_OUT);

  // Deadline: a block's first word is read READ_AFTER_SLOT cycles after its
  // last slot, which ends 2 * MAX_ITER + 1 slots after its last word.
  localparam int READ_AFTER_SLOT = RX_DELAY - (BLOCK_WORDS - 1) - (2 * MAX_ITER + 1) * SLOT_WORDS + 2;

  // Requester rules at the flip ports: an uncontended offer is taken within
  // FLIP_TAKE_WAIT cycles, and a flip taken by FLIP_LATE cycles after its slot
  // still has FLIP_TAKE_MARGIN words to go before its target is overwritten.
  localparam int FLIP_TAKE_WAIT = 1;
  localparam int FLIP_TAKE_MARGIN = READ_AFTER_SLOT - 2 - FLIP_LATE;

  // Flips of a slot and the slots before it still held when its last flip is
  // offered, FLIP_LATE cycles after the slot
  function automatic int last_backlog(int budget);
    int worst;
    int flips;
    int first;
    int last;
    int finish;
    worst  = 0;
    finish = SLOT_WORDS - 1 + FLIP_LATE;
    for (int cycles = 1; cycles <= DEPTH_WINDOWS; cycles++) begin
      flips = 0;
      for (int slot = -DEPTH_WINDOWS / SLOT_WORDS; slot <= 0; slot++) begin
        first = max2(finish - cycles + 1, slot * SLOT_WORDS);
        last  = min2(finish, slot * SLOT_WORDS + SLOT_WORDS - 1 + FLIP_LATE);
        if (last >= first) flips += min2(budget, (last - first + FLIP_SPACING) / FLIP_SPACING);
      end
      worst =
        max2(worst, min2(flips, (cycles + FLIP_SPACING - 1) / FLIP_SPACING) - service(cycles));
    end
    return worst;
  endfunction

  function automatic int last_landing(int budget);
    int backlog;
    int cycles;
    backlog = last_backlog(budget);
    cycles  = 1;
    while (service(cycles) < backlog) cycles++;
    return FLIP_LATE + 2 + cycles;
  endfunction

  // ==========================================================================
  // Write pointer
  // ==========================================================================

  // Piece 0 of word a lies in macro 5a mod 52, kept as quad, position in the
  // quad and macro row, so no modulo is needed.

  rx_addr_t              ptr_r;
  rx_addr_t              ptr_nxt;
  quad_t                 quad_r;
  quad_t                 quad_nxt;
  pos_t                  pos_r;
  pos_t                  pos_nxt;
  macro_row_t            base_row_r;
  macro_row_t            base_row_nxt;
  logic                  filled_r;
  logic                  filled_nxt;
  logic                  ptr_last;
  logic       [ POS_W:0] pos_sum;
  logic       [QUAD_W:0] quad_sum;
  logic                  pos_carry;

  assign ptr_last  = (ptr_r == RX_ADDR_W'(RX_DELAY - 1));
  assign pos_sum   = (POS_W + 1)'(pos_r) + (POS_W + 1)'(POS_STEP);
  assign pos_carry = (pos_sum >= (POS_W + 1)'(QUAD_MACROS));
  assign quad_sum  = (QUAD_W + 1)'(quad_r) + (QUAD_W + 1)'(QUAD_STEP) + (QUAD_W + 1)'(pos_carry);

  always_comb begin
    ptr_nxt      = ptr_r;
    quad_nxt     = quad_r;
    pos_nxt      = pos_r;
    base_row_nxt = base_row_r;
    filled_nxt   = filled_r;
    if (i_wr_valid) begin
      if (ptr_last) begin
        ptr_nxt      = '0;
        quad_nxt     = '0;
        pos_nxt      = '0;
        base_row_nxt = '0;
        filled_nxt   = 1'b1;
      end else begin
        ptr_nxt = ptr_r + 1'b1;
        pos_nxt = pos_carry ? pos_t'(pos_sum - (POS_W + 1)'(QUAD_MACROS)) : pos_t'(pos_sum);
        if (quad_sum >= (QUAD_W + 1)'(QUADS)) begin
          quad_nxt     = quad_t'(quad_sum - (QUAD_W + 1)'(QUADS));
          base_row_nxt = base_row_r + 1'b1;
        end else begin
          quad_nxt = quad_t'(quad_sum);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r      <= '0;
      quad_r     <= '0;
      pos_r      <= '0;
      base_row_r <= '0;
      filled_r   <= 1'b0;
    end else begin
      ptr_r      <= ptr_nxt;
      quad_r     <= quad_nxt;
      pos_r      <= pos_nxt;
      base_row_r <= base_row_nxt;
      filled_r   <= filled_nxt;
    end
  end

  assign o_wr_addr = ptr_r;

  // ==========================================================================
  // Stream pipeline
  // ==========================================================================

  // Stage 1 registers the word, stage 2 reads the old word at its address and
  // stage 3 writes the new one. Registering first lets every flip engine see
  // the stream accesses of this cycle and the next one from flops. Data
  // registers carry no enable, since their content only counts with a valid.

  logic       s1_valid_r;
  logic       s1_read_r;
  word_t      s1_data_r;
  quad_t      s1_quad_r;
  pos_t       s1_pos_r;
  macro_row_t s1_row_r;

  logic       s2_read_r;
  word_t      s2_data_r;
  quad_mask_t s2_quad_r;
  pos_mask_t  s2_pos_r;
  macro_row_t s2_row_r;
  macro_row_t s2_row_inc_r;

  logic       s3_read_r;
  word_t      s3_data_r;
  quad_mask_t s3_quad_r;
  pos_mask_t  s3_pos_r;
  macro_row_t s3_row_r;
  macro_row_t s3_row_inc_r;

  quad_mask_t s1_quad_onehot;
  pos_mask_t  s1_pos_onehot;

  always_comb begin
    s1_quad_onehot            = '0;
    s1_quad_onehot[s1_quad_r] = s1_valid_r;
    s1_pos_onehot             = '0;
    s1_pos_onehot[s1_pos_r]   = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_read_r  <= 1'b0;
      s2_read_r  <= 1'b0;
      s2_quad_r  <= '0;
      s3_read_r  <= 1'b0;
      s3_quad_r  <= '0;
    end else begin
      s1_valid_r <= i_wr_valid;
      s1_read_r  <= i_wr_valid && filled_r;
      s2_read_r  <= s1_read_r;
      s2_quad_r  <= s1_quad_onehot;
      s3_read_r  <= s2_read_r;
      s3_quad_r  <= s2_quad_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_data_r    <= i_wr_data;
    s1_quad_r    <= quad_r;
    s1_pos_r     <= pos_r;
    s1_row_r     <= base_row_r;
    s2_data_r    <= s1_data_r;
    s2_pos_r     <= s1_pos_onehot;
    s2_row_r     <= s1_row_r;
    s2_row_inc_r <= s1_row_r + 1'b1;
    s3_data_r    <= s2_data_r;
    s3_pos_r     <= s2_pos_r;
    s3_row_r     <= s2_row_r;
    s3_row_inc_r <= s2_row_inc_r;
  end

  // Window of a word: macro k of the lower quad for k at or above the
  // position, macro k of the upper quad for k at or below it. The upper quad
  // of quad 12 is quad 0, one macro row further on.
  function automatic macro_mask_t window_lower(quad_mask_t quad, pos_mask_t pos);
    macro_mask_t window;
    for (int q = 0; q < QUADS; q++) begin
      for (int k = 0; k < QUAD_MACROS; k++) begin
        window[QUAD_MACROS*q+k] = quad[q] && ((pos & pos_mask_t'((2 << k) - 1)) != '0);
      end
    end
    return window;
  endfunction

  function automatic macro_mask_t window_upper(quad_mask_t quad, pos_mask_t pos);
    macro_mask_t window;
    for (int q = 0; q < QUADS; q++) begin
      for (int k = 0; k < QUAD_MACROS; k++) begin
        window[QUAD_MACROS*q+k] = quad[(q+QUADS-1)%QUADS] && ((pos >> k) != '0);
      end
    end
    return window;
  endfunction

  // The window of each stage is also kept per macro, so that the busy
  // inputs of the flip engines come straight from flops.
  quad_mask_t  quad_onehot;
  pos_mask_t   pos_onehot;
  macro_mask_t s1_win_r;
  macro_mask_t s2_win_r;
  macro_mask_t s2_upper;
  macro_mask_t s3_lower;
  macro_mask_t s3_upper;
  macro_mask_t s3_win;

  always_comb begin
    quad_onehot         = '0;
    quad_onehot[quad_r] = 1'b1;
    pos_onehot          = '0;
    pos_onehot[pos_r]   = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_win_r <= '0;
      s2_win_r <= '0;
    end else begin
      s1_win_r <= i_wr_valid ? (window_lower(
        quad_onehot, pos_onehot
      ) | window_upper(
        quad_onehot, pos_onehot
      )) : '0;
      s2_win_r <= s1_win_r;
    end
  end

  assign s2_upper = window_upper(s2_quad_r, s2_pos_r);
  assign s3_lower = window_lower(s3_quad_r, s3_pos_r);
  assign s3_upper = window_upper(s3_quad_r, s3_pos_r);
  assign s3_win   = s3_lower | s3_upper;

  // Write slots: piece j of the word goes to slot position + j of the pair
  piece_t [PAIR_SLOTS-1:0] write_slot;

  always_comb begin
    for (int s = 0; s < PAIR_SLOTS; s++) begin
      write_slot[s] = '0;
      for (int p = 0; p < QUAD_MACROS; p++) begin
        if ((s >= p) && (s - p < PIECES) && s3_pos_r[p]) begin
          write_slot[s] |= s3_data_r[WORD_W-1-PIECE_W*(s-p)-:PIECE_W];
        end
      end
    end
  end

  // ==========================================================================
  // Flip requests
  // ==========================================================================

  // A class takes one flip every two cycles, the rate of its engine, so a
  // request waits while a lower port names the same macro or the class took
  // a flip in the cycle before.

  logic        [FLIP_PORTS-1:0] flip_ready;
  logic        [FLIP_PORTS-1:0] flip_valid_r;
  flip_req_t   [FLIP_PORTS-1:0] flip_r;
  macro_mask_t                  push;

  always_comb begin
    for (int p = 0; p < FLIP_PORTS; p++) begin
      flip_ready[p] = i_rst_n;
      for (int m = 0; m < RX_MACROS; m++) begin
        if (push[m] && (i_flip[p].macro == macro_t'(m))) flip_ready[p] = 1'b0;
      end
      for (int q = 0; q < p; q++) begin
        if (i_flip_valid[q] && (i_flip[q].macro == i_flip[p].macro)) begin
          flip_ready[p] = 1'b0;
        end
      end
    end
  end

  assign o_flip_ready = flip_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flip_valid_r <= '0;
    end else begin
      flip_valid_r <= i_flip_valid & flip_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    flip_r <= i_flip;
  end

  // ==========================================================================
  // Macros and flip queues
  // ==========================================================================

  macro_mask_t                 stream_rd;
  macro_mask_t                 stream_wr;
  macro_mask_t                 busy_r;
  macro_mask_t                 busy_next;
  macro_mask_t                 land;
  macro_mask_t                 land_one;
  macro_mask_t                 land_payload;
  macro_mask_t                 flip_merge;
  macro_mask_t                 flip_write;
  piece_t      [RX_MACROS-1:0] ram_rdata;
  macro_row_t  [RX_MACROS-1:0] push_row;
  piece_bit_t  [RX_MACROS-1:0] push_bit;
  macro_mask_t                 push_payload;
  macro_row_t  [RX_MACROS-1:0] flip_row;
  macro_row_t  [RX_MACROS-1:0] ram_row;

  assign stream_rd = s2_read_r ? s2_win_r : '0;
  assign stream_wr = s3_win;
  assign busy_next = (s1_read_r ? s1_win_r : '0) | s2_win_r;

  // The stream accesses of the next cycle become those of this one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      busy_r <= busy_next;
    end
  end

  for (genvar m = 0; m < RX_MACROS; m++) begin : g_macro

    localparam int QUAD = m / QUAD_MACROS;
    localparam int SLOT = m % QUAD_MACROS;

    logic   flip_en;
    logic   flip_we;
    piece_t flip_wdata;
    logic   ram_en;
    logic   ram_we;
    piece_t ram_wdata;
    logic   rd_wrap;
    logic   wr_wrap;

    // Port select
    always_comb begin
      push[m]         = 1'b0;
      push_row[m]     = '0;
      push_bit[m]     = '0;
      push_payload[m] = 1'b0;
      for (int p = 0; p < FLIP_PORTS; p++) begin
        if (flip_valid_r[p] && (flip_r[p].macro == macro_t'(m))) begin
          push[m] = 1'b1;
          push_row[m] |= flip_r[p].row;
          push_bit[m] |= flip_r[p].bit_index;
          push_payload[m] |= flip_r[p].payload;
        end
      end
    end

    zf_flip_queue #(
      .DEPTH(FLIP_DEPTH)
    ) u_queue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_push        (push[m]),
      .i_push_row    (push_row[m]),
      .i_push_bit    (push_bit[m]),
      .i_push_payload(push_payload[m]),
      .i_busy        (busy_r[m]),
      .i_busy_next   (busy_next[m]),
      .i_rdata       (ram_rdata[m]),
      .o_ram_en      (flip_en),
      .o_ram_we      (flip_we),
      .o_ram_row     (flip_row[m]),
      .o_ram_wdata   (flip_wdata),
      .o_merge       (flip_merge[m]),
      .o_land        (land[m]),
      .o_land_one    (land_one[m]),
      .o_land_payload(land_payload[m])
    );

    assign flip_write[m] = flip_we;

    // Only the upper quad of quad 12 lies one macro row further on
    if (QUAD == 0) begin : g_wrap
      assign rd_wrap = s2_upper[m];
      assign wr_wrap = s3_upper[m];
    end else begin : g_no_wrap
      assign rd_wrap = 1'b0;
      assign wr_wrap = 1'b0;
    end

    always_comb begin
      ram_en     = stream_rd[m] || stream_wr[m] || flip_en;
      ram_we     = stream_wr[m] || flip_we;
      ram_row[m] = flip_row[m];
      if (stream_rd[m]) begin
        ram_row[m] = rd_wrap ? s2_row_inc_r : s2_row_r;
      end else if (stream_wr[m]) begin
        ram_row[m] = wr_wrap ? s3_row_inc_r : s3_row_r;
      end
    end

    always_comb begin
      if (s3_lower[m]) begin
        ram_wdata = write_slot[SLOT];
      end else if (s3_upper[m]) begin
        ram_wdata = write_slot[QUAD_MACROS+SLOT];
      end else begin
        ram_wdata = flip_wdata;
      end
    end

    zf_ram_sp #(
      .DEPTH(MACRO_DEPTH),
      .WIDTH(PIECE_W)
    ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_row[m]),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata[m])
    );

  end

  // ==========================================================================
  // Output word
  // ==========================================================================

  // The word read in stage 2 is on the macro outputs in stage 3. Its quad
  // pair is selected first, then the five pieces by position.

  piece_t [PAIR_SLOTS-1:0] read_slot;
  logic                    rd_valid_r;
  word_t                   rd_data_r;
  word_t                   rd_data_nxt;

  always_comb begin
    for (int s = 0; s < PAIR_SLOTS; s++) begin
      read_slot[s] = '0;
      for (int q = 0; q < QUADS; q++) begin
        if (s3_quad_r[q]) begin
          read_slot[s] |= ram_rdata[QUAD_MACROS*((q+s/QUAD_MACROS)%QUADS)+s%QUAD_MACROS];
        end
      end
    end
  end

  always_comb begin
    rd_data_nxt = '0;
    for (int j = 0; j < PIECES; j++) begin
      for (int p = 0; p < QUAD_MACROS; p++) begin
        if (s3_pos_r[p]) begin
          rd_data_nxt[WORD_W-1-PIECE_W*j-:PIECE_W] |= read_slot[p+j];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= s3_read_r;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_data_r <= rd_data_nxt;
  end

  assign o_rd_valid = rd_valid_r;
  assign o_rd_data  = rd_data_r;

  // ==========================================================================
  // Correction counters
  // ==========================================================================

  macro_mask_t              count_r;
  macro_mask_t              land_one_r;
  logic        [CORR_W-1:0] corr_ones_r;
  logic        [CORR_W-1:0] corr_zeros_r;
  logic        [CORR_W-1:0] corr_ones_nxt;
  logic        [CORR_W-1:0] corr_zeros_nxt;

  // Parity flips land like any other but are left out of the counts
  always_comb begin
    corr_ones_nxt  = '0;
    corr_zeros_nxt = '0;
    for (int m = 0; m < RX_MACROS; m++) begin
      corr_ones_nxt += CORR_W'(count_r[m] && land_one_r[m]);
      corr_zeros_nxt += CORR_W'(count_r[m] && !land_one_r[m]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r      <= '0;
      land_one_r   <= '0;
      corr_ones_r  <= '0;
      corr_zeros_r <= '0;
    end else begin
      count_r      <= land & land_payload;
      land_one_r   <= land_one;
      corr_ones_r  <= corr_ones_nxt;
      corr_zeros_r <= corr_zeros_nxt;
    end
  end

  assign o_corr_ones  = corr_ones_r;
  assign o_corr_zeros = corr_zeros_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    a_quads :
    assert ((RX_MACROS % QUAD_MACROS == 0) && (PIECES <= QUAD_MACROS + 1))
    else $fatal(1, "zf_bufctl: a word must fit in two neighbouring quads");
    a_budgets_drain :
    assert (FLIP_BUDGET_IN + FLIP_BUDGET_OUT <= service(SLOT_WORDS))
    else $fatal(1, "zf_bufctl: flip budgets above what a class lands in a slot");
    a_flip_deadline :
    assert (last_landing(FLIP_BUDGET_IN + FLIP_BUDGET_OUT) < READ_AFTER_SLOT)
    else $fatal(1, "zf_bufctl: flips of a block's last slot may land after its first read");
    a_spacing :
    assert (FLIP_SPACING == 2)
    else $fatal(1, "zf_bufctl: the ready rule spaces the flips of a class by two cycles");
  end

  a_stream_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (stream_rd & stream_wr) == '0)
  else $error("zf_bufctl: stream read and write on one macro");

  a_window_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (s2_win_r != '0) |-> ($countones(
    s2_win_r
  ) == PIECES) && (s2_win_r == (s2_upper | window_lower(
    s2_quad_r, s2_pos_r
  ))))
  else $error("zf_bufctl: piece window is not five macros");

  a_busy_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r == (stream_rd | stream_wr))
  else $error("zf_bufctl: registered busy differs from the stream accesses");

  a_flip_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flip_in_range(i_flip_valid, i_flip))
  else $error("zf_bufctl: flip beyond the store");

  a_push_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) takes_distinct(flip_valid_r, flip_r))
  else $error("zf_bufctl: two flips taken into one class in one cycle");

  for (genvar p = 0; p < FLIP_PORTS; p++) begin : g_hold_check
    a_flip_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flip_valid[p] && !o_flip_ready[p]
      |=> i_flip_valid[p] && $stable(
      i_flip[p]
    ))
    else $error("zf_bufctl: flip withdrawn on port %0d before it was taken", p);
  end

  // Offer wait at every port, and whether a lower port named the same macro
  // during the wait
  int                    offer_wait_q     [FLIP_PORTS];
  bit                    offer_contended_q[FLIP_PORTS];

  logic [FLIP_PORTS-1:0] lower_contends;

  always_comb begin
    for (int p = 0; p < FLIP_PORTS; p++) begin
      lower_contends[p] = 1'b0;
      for (int q = 0; q < p; q++) begin
        if (i_flip_valid[q] && (i_flip[q].macro == i_flip[p].macro)) lower_contends[p] = 1'b1;
      end
    end
  end

  // Words still to be presented before the one that overwrites the target
  function automatic int words_ahead(macro_t macro, macro_row_t row, rx_addr_t pointer);
    int address;
    address = (RX_MACROS * int'(row) + int'(macro)) / PIECES;
    return (address - int'(pointer) + RX_DELAY) % RX_DELAY;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < FLIP_PORTS; p++) begin
        offer_wait_q[p]      <= 0;
        offer_contended_q[p] <= 1'b0;
      end
    end else begin
      for (int p = 0; p < FLIP_PORTS; p++) begin
        if (i_flip_valid[p] && o_flip_ready[p]) begin
          a_flip_take_wait :
          assert (offer_contended_q[p] || lower_contends[p] || (offer_wait_q[p] <= FLIP_TAKE_WAIT))
          else
            $error(
              "zf_bufctl: flip on port %0d taken %0d cycles after its offer with no port ahead",
              p,
              offer_wait_q[p]
            );
          a_flip_take_margin :
          assert (words_ahead(i_flip[p].macro, i_flip[p].row, ptr_r) >= FLIP_TAKE_MARGIN)
          else
            $error(
              "zf_bufctl: flip on port %0d taken %0d words before its target is overwritten, %0d needed",
              p,
              words_ahead(
                i_flip[p].macro, i_flip[p].row, ptr_r
              ),
              FLIP_TAKE_MARGIN
            );
          offer_wait_q[p]      <= 0;
          offer_contended_q[p] <= 1'b0;
        end else if (i_flip_valid[p]) begin
          offer_wait_q[p]      <= offer_wait_q[p] + 1;
          offer_contended_q[p] <= offer_contended_q[p] || lower_contends[p];
        end
      end
    end
  end

  function automatic logic takes_distinct(logic [FLIP_PORTS-1:0] valid,
                                          flip_req_t [FLIP_PORTS-1:0] req);
    for (int p = 0; p < FLIP_PORTS; p++) begin
      for (int q = p + 1; q < FLIP_PORTS; q++) begin
        if (valid[p] && valid[q] && (req[p].macro == req[q].macro)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic flip_in_range(logic [FLIP_PORTS-1:0] valid,
                                         flip_req_t [FLIP_PORTS-1:0] req);
    for (int p = 0; p < FLIP_PORTS; p++) begin
      if (valid[p] && ((int'(req[p].macro) >= RX_MACROS) ||
                       (int'(req[p].row) >= RX_DELAY * PIECES / RX_MACROS))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Shadow state of every macro word: live from its stream write until its
  // stream read, and the number of flips queued for it.
  bit live_q   [RX_MACROS][MACRO_DEPTH];
  int pending_q[RX_MACROS][MACRO_DEPTH];

  initial begin
    for (int m = 0; m < RX_MACROS; m++) begin
      for (int r = 0; r < MACRO_DEPTH; r++) begin
        live_q[m][r] = 1'b0;
        pending_q[m][r] <= 0;
      end
    end
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int m = 0; m < RX_MACROS; m++) begin
        for (int r = 0; r < MACRO_DEPTH; r++) begin
          live_q[m][r]    <= 1'b0;
          pending_q[m][r] <= 0;
        end
      end
    end else begin
      for (int m = 0; m < RX_MACROS; m++) begin
        if (push[m]) begin
          a_flip_live :
          assert (live_q[m][push_row[m]])
          else $error("zf_bufctl: flip to macro %0d row %0d, which is not held", m, push_row[m]);
        end
        if (stream_rd[m]) begin
          a_no_pending_at_read :
          assert (pending_q[m][ram_row[m]] == 0)
          else
            $error(
              "zf_bufctl: macro %0d row %0d read with %0d flips pending",
              m,
              ram_row[m],
              pending_q[m][ram_row[m]]
            );
        end
      end
      for (int m = 0; m < RX_MACROS; m++) begin
        if (stream_rd[m]) live_q[m][ram_row[m]] <= 1'b0;
        if (stream_wr[m]) live_q[m][ram_row[m]] <= 1'b1;
      end
      // A merged pair lands with its write
      for (int m = 0; m < RX_MACROS; m++) begin
        if (push[m] && flip_write[m] && (push_row[m] == flip_row[m])) begin
          pending_q[m][push_row[m]] <= pending_q[m][push_row[m]] - int'(flip_merge[m]);
        end else begin
          if (push[m]) begin
            pending_q[m][push_row[m]] <= pending_q[m][push_row[m]] + 1;
          end
          if (flip_write[m]) begin
            pending_q[m][flip_row[m]] <= pending_q[m][flip_row[m]] - 1 - int'(flip_merge[m]);
          end
        end
      end
    end
  end
`endif

endmodule
