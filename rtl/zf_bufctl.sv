// ============================================================================
// zf_bufctl.sv
// Receive delay store with in-place flips
// ============================================================================

module zf_bufctl
  import zf_pkg::*;
(
  input  logic                                            i_clk,
  input  logic                                            i_rst_n,
  // Write stream
  input  logic                                            i_wr_valid,
  input  word_t                                           i_wr_data,
  output rx_addr_t                                        o_wr_addr,
  // Read stream
  output logic                                            o_rd_valid,
  output word_t                                           o_rd_data,
  // Flips
  input  logic      [  FLIP_PORTS-1:0]                    i_flip_valid,
  input  flip_req_t [  FLIP_PORTS-1:0]                    i_flip,
  output logic      [  FLIP_PORTS-1:0]                    o_flip_ready,
  output logic      [CORR_EVENT_W-1:0]                    o_corr_ones,
  output logic      [CORR_EVENT_W-1:0]                    o_corr_zeros,
  // Block tags
  input  logic      [    BLK_TAGS-1:0][FLIP_ACCEPT_W-1:0] i_flip_accept,
  input  logic                                            i_tag_arm,
  input  blk_tag_t                                        i_tag_arm_tag,
  input  rx_addr_t                                        i_tag_arm_base,
  // Error events
  output logic                                            o_err_queue_full,
  output logic                                            o_err_flip_late
);

  typedef logic [RX_MACROS-1:0] macro_mask_t;
  typedef logic [PIECE_W-1:0] piece_t;

  localparam int CORR_W = CORR_EVENT_W;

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
  // Flip ports
  // ==========================================================================

  localparam int FREE_W = $clog2(FLIP_QUEUE_DEPTH + 1);

  logic        [FLIP_PORTS-1:0]             flip_ready;
  logic        [ RX_MACROS-1:0][FREE_W-1:0] engine_free;
  macro_mask_t                              push_valid;
  macro_row_t  [ RX_MACROS-1:0]             push_row;
  piece_bit_t  [ RX_MACROS-1:0]             push_bit;
  logic        [ RX_MACROS-1:0]             push_payload;
  blk_tag_t    [ RX_MACROS-1:0]             push_tag;

  zf_flip_ports u_ports (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_flip_valid    (i_flip_valid),
    .i_flip          (i_flip),
    .o_flip_ready    (flip_ready),
    .i_engine_free   (engine_free),
    .o_push_valid    (push_valid),
    .o_push_row      (push_row),
    .o_push_bit      (push_bit),
    .o_push_payload  (push_payload),
    .o_push_tag      (push_tag),
    .o_err_queue_full(o_err_queue_full)
  );

  assign o_flip_ready = flip_ready;

  // ==========================================================================
  // Engines and macros
  // ==========================================================================

  macro_mask_t                      stream_rd;
  macro_mask_t                      stream_wr;
  macro_mask_t                      busy_r;
  macro_mask_t                      busy_next;
  macro_mask_t                      busy_later;
  macro_mask_t                      busy_later_nxt;
  macro_mask_t                      busy_soon;
  macro_mask_t                      flip_en;
  macro_mask_t                      flip_we;
  macro_mask_t                      flip_two;
  blk_tag_t    [RX_MACROS-1:0]      flip_tag;
  piece_t      [RX_MACROS-1:0]      flip_wdata;
  macro_row_t  [RX_MACROS-1:0]      flip_row;
  piece_t      [RX_MACROS-1:0]      ram_rdata;
  macro_row_t  [RX_MACROS-1:0]      ram_row;

  logic        [RX_MACROS-1:0][1:0] land_ones;
  logic        [RX_MACROS-1:0][1:0] land_zeros;

  assign stream_rd = s2_read_r ? s2_win_r : '0;
  assign stream_wr = s3_win;
  assign busy_next = (s1_read_r ? s1_win_r : '0) | s2_win_r;
  always_comb begin
    quad_mask_t quad_next_onehot;
    pos_mask_t  pos_next_onehot;
    quad_next_onehot = '0;
    quad_next_onehot[quad_nxt] = 1'b1;
    pos_next_onehot = '0;
    pos_next_onehot[pos_nxt] = 1'b1;
    busy_later_nxt = window_lower(quad_next_onehot, pos_next_onehot) |
      window_upper(quad_next_onehot, pos_next_onehot) |
      (i_wr_valid ?
       (window_lower(quad_onehot, pos_onehot) | window_upper(quad_onehot, pos_onehot)) : '0);
  end

  // Stream accesses of the next cycle and of the one after, for the flip
  // picks, and of this cycle, for the checks. The picks take them from
  // registers loaded two and three cycles ahead with the window of the word
  // at the pointer whether or not it comes, which keeps the input valid and
  // the window decode off the picks. A gap then frees no macro for a pick,
  // which the full-rate service bound allows.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r     <= '0;
      busy_soon  <= '0;
      busy_later <= '0;
    end else begin
      busy_r     <= busy_next;
      busy_soon  <= busy_later;
      busy_later <= busy_later_nxt;
    end
  end

  for (genvar m = 0; m < RX_MACROS; m++) begin : g_engine
    zf_flip_engine u_engine (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_push_valid  (push_valid[m]),
      .i_push_row    (push_row[m]),
      .i_push_bit    (push_bit[m]),
      .i_push_payload(push_payload[m]),
      .i_push_tag    (push_tag[m]),
      .o_free        (engine_free[m]),
      .i_busy_next   (busy_soon[m]),
      .i_busy_later  (busy_later[m]),
      .i_rdata       (ram_rdata[m]),
      .o_ram_en      (flip_en[m]),
      .o_ram_we      (flip_we[m]),
      .o_ram_row     (flip_row[m]),
      .o_ram_wdata   (flip_wdata[m]),
      .o_land_two    (flip_two[m]),
      .o_land_tag    (flip_tag[m]),
      .o_land_ones   (land_ones[m]),
      .o_land_zeros  (land_zeros[m])
    );
  end

  for (genvar m = 0; m < RX_MACROS; m++) begin : g_macro

    localparam int QUAD = m / QUAD_MACROS;
    localparam int SLOT = m % QUAD_MACROS;

    logic   ram_en;
    logic   ram_we;
    piece_t ram_wdata;
    logic   rd_wrap;
    logic   wr_wrap;

    // Only the upper quad of quad 12 lies one macro row further on
    if (QUAD == 0) begin : g_wrap
      assign rd_wrap = s2_upper[m];
      assign wr_wrap = s3_upper[m];
    end else begin : g_no_wrap
      assign rd_wrap = 1'b0;
      assign wr_wrap = 1'b0;
    end

    always_comb begin
      ram_en     = stream_rd[m] || stream_wr[m] || flip_en[m];
      ram_we     = stream_wr[m] || flip_we[m];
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
        ram_wdata = flip_wdata[m];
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

  // Parity flips land like any other but are left out of the counts. The
  // counts of each macro are registered before the sum, which keeps the
  // landed-bit selects and the adder in separate cycles.
  logic [RX_MACROS-1:0][1:0] land_ones_r;
  logic [RX_MACROS-1:0][1:0] land_zeros_r;
  logic [   CORR_W-1:0]      corr_ones_r;
  logic [   CORR_W-1:0]      corr_zeros_r;
  logic [   CORR_W-1:0]      corr_ones_nxt;
  logic [   CORR_W-1:0]      corr_zeros_nxt;

  always_comb begin
    corr_ones_nxt  = '0;
    corr_zeros_nxt = '0;
    for (int m = 0; m < RX_MACROS; m++) begin
      corr_ones_nxt += CORR_W'(land_ones_r[m]);
      corr_zeros_nxt += CORR_W'(land_zeros_r[m]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      land_ones_r  <= '0;
      land_zeros_r <= '0;
      corr_ones_r  <= '0;
      corr_zeros_r <= '0;
    end else begin
      land_ones_r  <= land_ones;
      land_zeros_r <= land_zeros;
      corr_ones_r  <= corr_ones_nxt;
      corr_zeros_r <= corr_zeros_nxt;
    end
  end

  assign o_corr_ones  = corr_ones_r;
  assign o_corr_zeros = corr_zeros_r;

  // ==========================================================================
  // Pending flips per block
  // ==========================================================================

  logic read_ahead;

  assign read_ahead = i_wr_valid && filled_r;

  zf_flip_pending u_pending (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_flip_accept  (i_flip_accept),
    .i_tag_arm      (i_tag_arm),
    .i_tag_arm_tag  (i_tag_arm_tag),
    .i_tag_arm_base (i_tag_arm_base),
    .i_land         (flip_we),
    .i_land_two     (flip_two),
    .i_land_tag     (flip_tag),
    .i_read_ahead   (read_ahead),
    .i_read_addr    (ptr_r),
    .o_err_flip_late(o_err_flip_late)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    a_quads :
    assert ((RX_MACROS % QUAD_MACROS == 0) && (PIECES <= QUAD_MACROS + 1))
    else $fatal(1, "zf_bufctl: a word must fit in two neighbouring quads");
    a_corr_width :
    assert (2 * RX_MACROS < (1 << CORR_W))
    else $fatal(1, "zf_bufctl: the correction counts cannot hold two landings per macro");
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

  a_flip_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (flip_en & (stream_rd | stream_wr)) == '0)
  else $error("zf_bufctl: flip access meets a stream access");

  // Shadow state of every macro word: live from its stream write until its
  // stream read, and the number of flips queued for it. Several ports can
  // queue flips for one word in a cycle, and one of its flips can land in
  // the same cycle, so each word gets one update with the sum.
  bit                    live_q   [RX_MACROS][MACRO_DEPTH];
  int                    pending_q[RX_MACROS][MACRO_DEPTH];
  logic [FLIP_PORTS-1:0] taken;

  assign taken = i_flip_valid & flip_ready;

  // A flip may name a word two cycles before its stream write, so it is
  // checked a cycle after its take against the held words and the word being
  // written.
  logic      [FLIP_PORTS-1:0] taken_q;
  flip_req_t [FLIP_PORTS-1:0] flip_q;

  always @(posedge i_clk) begin
    taken_q <= i_rst_n ? taken : '0;
    flip_q  <= i_flip;
  end

  function automatic int taken_for(macro_t macro, macro_row_t row);
    int count;
    count = 0;
    for (int p = 0; p < FLIP_PORTS; p++) begin
      if (taken[p] && (i_flip[p].macro == macro) && (i_flip[p].row == row)) count++;
    end
    return count;
  endfunction

  function automatic logic first_taken(int port);
    for (int q = 0; q < port; q++) begin
      if (taken[q] && (i_flip[q].macro == i_flip[port].macro) &&
          (i_flip[q].row == i_flip[port].row)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  initial begin
    for (int m = 0; m < RX_MACROS; m++) begin
      for (int r = 0; r < MACRO_DEPTH; r++) begin
        live_q[m][r]    = 1'b0;
        pending_q[m][r] = 0;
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
        if (flip_we[m]) begin
          pending_q[m][ram_row[m]] <= pending_q[m][ram_row[m]] - 1 - int'(flip_two[m]) +
            taken_for(macro_t'(m), ram_row[m]);
        end
        if (stream_rd[m]) live_q[m][ram_row[m]] <= 1'b0;
        if (stream_wr[m]) live_q[m][ram_row[m]] <= 1'b1;
      end
      for (int p = 0; p < FLIP_PORTS; p++) begin
        if (taken_q[p]) begin
          a_flip_live :
          assert (live_q[flip_q[p].macro][flip_q[p].row] || (stream_wr[flip_q[p].macro] &&
                                                              (ram_row[flip_q[p].macro] == flip_q[p].row)))
          else
            $error(
              "zf_bufctl: flip to macro %0d row %0d, which is not held",
              flip_q[p].macro,
              flip_q[p].row
            );
        end
        if (taken[p]) begin
          if (first_taken(
              p
            ) && !(flip_we[i_flip[p].macro] && (ram_row[i_flip[p].macro] == i_flip[p].row))) begin
            pending_q[i_flip[p].macro][i_flip[p].row] <= pending_q[i_flip[p].macro][i_flip[p].row] +
                taken_for(i_flip[p].macro, i_flip[p].row);
          end
        end
      end
    end
  end
`endif

endmodule
