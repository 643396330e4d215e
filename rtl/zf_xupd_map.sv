// ============================================================================
// zf_xupd_map.sv
// Position to class, piece row and crossing
// ============================================================================

module zf_xupd_map
  import zf_pkg::*;
  import zf_xupd_pkg::*;
#(
  parameter  bit OUTER = 1'b0,
  localparam int CW_W  = OUTER ? $bits(out_cw_t) : $bits(in_cw_t),
  localparam int POS_W = OUTER ? $bits(out_deg_t) : $bits(in_deg_t)
) (
  input  logic                  i_clk,
  input  logic      [ CW_W-1:0] i_cw,
  input  logic      [POS_W-1:0] i_pos,
  output map_item_t             o_item
);

  localparam int STRIDE = PAYLOAD_BITS;  // stream bits per row

  // ==========================================================================
  // Row and row bit
  // ==========================================================================

  logic [  ROW_W-1:0] row;
  logic [ROW_P_W-1:0] p;
  logic               crosses;
  logic [  ROW_W-1:0] row_r;
  logic [ROW_P_W-1:0] p_r;
  logic               crosses_r;

  if (!OUTER) begin : g_inner

    in_deg_t               degree;
    logic    [        9:0] column;
    logic    [        7:0] low;
    logic    [  ROW_W-1:0] row_below;
    logic                  at_odd;
    logic    [        9:0] column_start;
    logic    [        6:0] high;
    logic    [        6:0] high_less;
    logic    [  ROW_W-1:0] row_pay;
    logic    [        6:0] high_pay;
    logic    [ROW_P_W-1:0] parity_p;

    assign degree = i_pos;

    // Payload: n = 256 q + ((c - q) mod 256), row = n div 30592. Row
    // boundary k * 30592 has a low byte of 0 for even k and 128 for odd k,
    // so the row and the high bits of p follow from the column q alone,
    // except at an odd boundary, where bit 7 of the low byte decides. The
    // low byte waits for the codeword and only selects at the end, because
    // a subtract behind the row compares was the slowest input path.
    always_comb begin
      column    = 10'(IN_TOP_DEG) - degree;
      low       = i_cw - column[7:0];
      row_below = '0;
      at_odd    = 1'b0;
      for (int k = 1; k < BLOCK_ROWS; k++) begin
        if (k % 2 == 0) begin
          if (column >= 10'((k * STRIDE) >> 8)) row_below = ROW_W'(k);
        end else begin
          if (column > 10'((k * STRIDE) >> 8)) row_below = ROW_W'(k);
          if (column == 10'((k * STRIDE) >> 8)) at_odd = 1'b1;
        end
      end
      column_start = '0;
      for (int k = 0; k < BLOCK_ROWS; k++) begin
        if (row_below == ROW_W'(k)) column_start = 10'((k * STRIDE) >> 8);
      end
      high      = 7'(column - column_start);
      high_less = 7'(column - column_start - 10'd1);

      row_pay   = row_below;
      high_pay  = high;
      if (at_odd && low[7]) begin
        row_pay  = row_below + 1'b1;
        high_pay = '0;
      end else if (row_below[0] && !at_odd && !low[7]) begin
        high_pay = high_less;
      end

      // Parity: row c div 32, p = 31360 + 40 (c mod 32) + 39 - D
      parity_p = ROW_P_W'(INNER_PAR_P) + ROW_P_W'({i_cw[4:0], 5'b0}) +
          ROW_P_W'({i_cw[4:0], 3'b0}) + ROW_P_W'(IN_PAR - 1) - ROW_P_W'(degree);

      crosses = (degree >= in_deg_t'(IN_PAYLOAD_DEG));
      if (crosses) begin
        row = row_pay;
        p   = {high_pay, low[7] ^ row_pay[0], low[6:0]};
      end else begin
        row = i_cw[CW_W-1:5];
        p   = parity_p;
      end
    end

  end else begin : g_outer

    out_deg_t        degree;
    logic     [11:0] code_index;

    assign degree = i_pos;

    always_comb begin
      row        = i_cw[CW_W-1:3];
      code_index = 12'(OUT_TOP_DEG) - degree;
      p          = {code_index, i_cw[2:0]};
      crosses    = (p < ROW_P_W'(PAYLOAD_BITS));
    end

  end

  always_ff @(posedge i_clk) begin
    row_r     <= row;
    p_r       <= p;
    crosses_r <= crosses;
  end

  // ==========================================================================
  // Class, piece row and crossing
  // ==========================================================================

  // Piece index within the block is 510 r + (p >> 6), and 510 = 9 * 52 + 42,
  // so only 42 r + (p >> 6) goes through the division ladder.

  logic      [CLASS_SUM_W-1:0] class_start;
  logic      [CLASS_SUM_W-1:0] class_sum;
  logic      [            3:0] class_quot;
  map_item_t                   item;
  map_item_t                   item_r;

  if (!OUTER) begin : g_inner_class

    assign class_start = CLASS_SUM_W'(ROW_CLASS_OFF) * CLASS_SUM_W'(row_r) +
        CLASS_SUM_W'(p_r[ROW_P_W-1:6]);

  end else begin : g_outer_class

    // The outer row is a slice of the codeword, so the sum is formed in the
    // first stage and the ladder starts from a register. The row register
    // is shared by all maps of a decode, and its fan-out in front of the
    // sum made this the slowest path of the unit.
    logic [CLASS_SUM_W-1:0] class_start_r;

    always_ff @(posedge i_clk) begin
      class_start_r <= CLASS_SUM_W'(ROW_CLASS_OFF) * CLASS_SUM_W'(row) +
          CLASS_SUM_W'(p[ROW_P_W-1:6]);
    end

    assign class_start = class_start_r;

  end

  always_comb begin
    class_sum = class_start;
    for (int k = 3; k >= 0; k--) begin
      class_quot[k] = (class_sum >= CLASS_SUM_W'(RX_MACROS << k));
      if (class_quot[k]) class_sum = class_sum - CLASS_SUM_W'(RX_MACROS << k);
    end
    item.class_index = CLASS_W'(class_sum);
    item.qrow        = QROW_W'(ROW_PIECE_ROWS) * QROW_W'(row_r) + QROW_W'(class_quot);
    item.bit_index   = ~p_r[5:0];
    item.crosses     = crosses_r;
  end

  if (!OUTER) begin : g_inner_cross

    // Outer codeword 8 r + (p mod 8) at degree 3919 - (p div 8)
    always_comb begin
      item.target = TARGET_W'({row_r, p_r[2:0]});
      item.degree = DEGREE_W'(OUT_TOP_DEG) - DEGREE_W'(p_r[ROW_P_W-1:3]);
    end

  end else begin : g_outer_cross

    logic [STREAM_W-1:0] stream;
    logic [         9:0] column;

    // Inner codeword (n + q) mod 256 at degree 995 - q, q = n div 256
    always_comb begin
      stream      = STREAM_W'(row_r) * STREAM_W'(STRIDE) + STREAM_W'(p_r);
      column      = stream[STREAM_W-1:8];
      item.target = stream[7:0] + column[7:0];
      item.degree = DEGREE_W'(IN_TOP_DEG) - DEGREE_W'(column);
    end

  end

  always_ff @(posedge i_clk) begin
    item_r <= item;
  end

  assign o_item = item_r;

endmodule
