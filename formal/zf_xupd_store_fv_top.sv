// ============================================================================
// zf_xupd_store_fv_top.sv
// Flip store proof harness of one front end
// ============================================================================

module zf_xupd_store_fv_top
  import zf_pkg::*;
  import zf_xupd_pkg::*;
#(
  parameter  bit OUTER        = 1'b0,
  parameter  int SLOT         = SLOT_WORDS,
  parameter  int FIRST        = 14,   // first result, cycles after the boundary
  parameter  int LAST         = 86,   // last result, cycles after the boundary
  parameter  int GAP          = 1,    // cycles from one result to the next, at least
  parameter  int TAKE         = 6,    // cycles within which a bank head is taken
  parameter  int HALF_DECODES = 64,   // outer decodes of a half, at most
  parameter  int CHIEN        = 16,   // outer decodes of four or more positions
  parameter  int CHIEN_FIRST  = 34,   // first of those, cycles after the boundary
  parameter  int ROUND        = 31,   // cycles from one of those to the next
  parameter  int FILL         = 1,    // rows that a bank is shown to reach
  parameter  int CARRY        = 0,    // with a slot step, rows owed at a boundary
  localparam int DECODES      = OUTER ? 1 : INNER_ENGINES,
  localparam int POSITIONS    = OUTER ? OUT_POS : IN_POS,
  localparam int POS_W        = OUTER ? $bits(out_deg_t) : $bits(in_deg_t),
  localparam int ITEMS        = DECODES * POSITIONS,
  localparam int ROWS         = OUTER ? OUT_QUEUE_ROWS : IN_QUEUE_ROWS,
  localparam int PTR_W        = $clog2(BANKS * ROWS) + 1
) (
  input logic                                          i_clk,
  input logic                                          i_rst_n,
  input logic                                          i_valid,
  input lane_t                                         i_lane,
  input iter_t                                         i_iter,
  input logic       [TARGET_W-1:0]                     i_cw_base,
  input logic       [ DECODES-1:0]                     i_dec_valid,
  input logic       [ DECODES-1:0][      3:0]          i_dec_count,
  input logic       [ DECODES-1:0][POSITIONS-1:0][POS_W-1:0] i_dec_pos,
  input macro_t     [         1:0]                     i_base_macro,
  input macro_row_t [         1:0]                     i_base_row,
  input logic                                          i_half_start,
  input logic       [   BANKS-1:0]                     i_head_taken
);

  localparam int SLOT_W = $clog2(SLOT);
  localparam int CAP_W = $clog2(INNER_CAP + ITEMS + 1);
  localparam int GAP_W = $clog2(GAP + 1);
  localparam int TAKE_W = $clog2(TAKE + 1);
  localparam int COUNT_W = $clog2(HALF_DECODES + 1);

  // ==========================================================================
  // Start from reset
  // ==========================================================================

  // Reset is asserted in the first cycle only. A later reset empties the
  // store, so it can only help. With CARRY set, the check is a slot step
  // instead: there is no reset, and the first cycle is a boundary at which
  // each bank owes at most CARRY rows, with no half open, the front end
  // empty and the pointers in range. Every other register starts free.
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (CARRY == 0) assume (i_rst_n == started_r);
    else assume (i_rst_n);
  end

  // ==========================================================================
  // Front end
  // ==========================================================================

  logic        [    ITEMS-1:0]               cross_valid;
  cross_item_t [    ITEMS-1:0]               cross_item;
  logic        [    BANKS-1:0]               head_valid;
  flip_req_t   [    BANKS-1:0]               head_item;
  logic        [    PTR_W-1:0]               fill;
  logic        [  DECODES-1:0]               clear_valid;
  lane_t                                     clear_lane;
  logic        [  DECODES-1:0][TARGET_W-1:0] clear_cw;
  iter_t                                     corr_iter;
  logic        [$clog2(ITEMS+1)-1:0]         corr_count;
  logic        [          2:0]               defer_count;
  logic        [          1:0]               busy;
  logic        [          1:0]               half_start;

  zf_xupd_front #(
    .OUTER(OUTER)
  ) u_front (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_valid      (i_valid),
    .i_lane       (i_lane),
    .i_iter       (i_iter),
    .i_cw_base    (i_cw_base),
    .i_dec_valid  (i_dec_valid),
    .i_dec_count  (i_dec_count),
    .i_dec_pos    (i_dec_pos),
    .i_base_macro (i_base_macro),
    .i_base_row   (i_base_row),
    .i_half_start (half_start),
    .i_lane_tag   ('0),
    .o_cross_valid(cross_valid),
    .o_cross_item (cross_item),
    .o_head_valid (head_valid),
    .o_head_item  (head_item),
    .i_head_taken (i_head_taken),
    .o_fill       (fill),
    .o_clear_valid(clear_valid),
    .o_clear_lane (clear_lane),
    .o_clear_cw   (clear_cw),
    .o_corr_iter  (corr_iter),
    .o_corr_count (corr_count),
    .o_defer_count(defer_count),
    .o_busy       (busy)
  );

  // ==========================================================================
  // Slot grid
  // ==========================================================================

  // Halves of one kind alternate between the lanes from slot to slot. A half
  // of this kind may start at a boundary, for the lane whose turn it is, and
  // its results come within its window of the slot.
  logic [SLOT_W-1:0] slot_r;
  lane_t             turn_r;
  logic              open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
      turn_r <= 1'b0;
      open_r <= 1'b0;
    end else begin
      if (slot_r == SLOT_W'(SLOT - 1)) begin
        slot_r <= '0;
        turn_r <= !turn_r;
        open_r <= 1'b0;
      end else begin
        slot_r <= slot_r + 1'b1;
        if (i_half_start) open_r <= 1'b1;
      end
    end
  end

  always_comb begin
    half_start         = '0;
    half_start[turn_r] = i_half_start;
  end

  // ==========================================================================
  // Decoder rules
  // ==========================================================================

  // Results are spaced by GAP cycles. An outer half gives at most
  // HALF_DECODES decodes, of which at most CHIEN have four or more
  // positions. Those are the Chien decodes, which follow every closed-form
  // decode of the half, and the k-th of them comes no earlier than
  // CHIEN_FIRST + k ROUND cycles after the boundary. Rounds search one after
  // the other, so a Chien decode comes ROUND cycles after the one before it
  // unless the closed-form decodes held both, in which case it follows them
  // within a slot of GAP cycles for each Chien decode. Closed-form decodes
  // take one slot of GAP cycles each from FIRST on, and a slot without a
  // decode is a rejected locator, so the slots up to the last closed-form
  // decode and the Chien decodes together take at most one codeword each.
  logic   [  GAP_W-1:0] since_result_r;
  logic   [COUNT_W-1:0] decodes_r;
  logic   [COUNT_W-1:0] closed_slots_r;
  logic   [COUNT_W-1:0] slots_now;
  logic   [ SLOT_W-1:0] closed_end_r;
  logic   [ SLOT_W-1:0] chien_time_r;
  logic   [COUNT_W-1:0] chien_r;
  logic                 chien_now;

  assign chien_now = i_valid && i_dec_valid[0] && (i_dec_count[0] >= 4'd4);
  assign slots_now = COUNT_W'((int'(slot_r) - FIRST) / GAP + 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_result_r <= GAP_W'(GAP);
      decodes_r      <= '0;
      chien_r        <= '0;
      closed_slots_r <= '0;
      closed_end_r   <= SLOT_W'(FIRST);
      chien_time_r   <= '0;
    end else begin
      if (i_valid) since_result_r <= GAP_W'(1);
      else if (since_result_r != GAP_W'(GAP)) since_result_r <= since_result_r + 1'b1;
      if (i_half_start) begin
        decodes_r      <= '0;
        chien_r        <= '0;
        closed_slots_r <= '0;
        closed_end_r   <= SLOT_W'(FIRST);
      end else if (i_valid) begin
        decodes_r <= decodes_r + 1'b1;
        chien_r   <= chien_r + COUNT_W'(chien_now);
        if (!chien_now) closed_slots_r <= slots_now;
        if (!chien_now) closed_end_r <= slot_r;
        if (chien_now) chien_time_r <= slot_r;
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      if (i_half_start) assume (slot_r == '0);
      if (i_valid) begin
        assume (open_r && (i_lane == turn_r));
        assume ((slot_r >= SLOT_W'(FIRST)) && (slot_r <= SLOT_W'(LAST)));
        assume (since_result_r == GAP_W'(GAP));
        for (int e = 0; e < DECODES; e++) assume (i_dec_count[e] <= 4'(POSITIONS));
        if (OUTER) begin
          assume (i_dec_valid == '1);
          assume (decodes_r < COUNT_W'(HALF_DECODES));
          if (chien_now) begin
            assume (chien_r < COUNT_W'(CHIEN));
            assume (int'(slot_r) >= CHIEN_FIRST + ROUND * int'(chien_r));
            assume (int'(closed_slots_r) + int'(chien_r) < HALF_DECODES);
            if (chien_r != '0) begin
              assume ((int'(slot_r) >= int'(chien_time_r) + ROUND) ||
                      (int'(slot_r) <= int'(closed_end_r) + GAP * (int'(chien_r) + 1)));
            end
          end else begin
            assume (chien_r == '0);
            assume (int'(slots_now) <= HALF_DECODES);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Drain
  // ==========================================================================

  // The drain stated as an assumption: a bank head is only taken when
  // offered, and a head offered for TAKE cycles is taken in the last of them.
  logic [BANKS-1:0][TAKE_W-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (head_valid[bank] && !i_head_taken[bank]) wait_r[bank] <= wait_r[bank] + 1'b1;
        else wait_r[bank] <= '0;
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (i_head_taken[bank]) assume (head_valid[bank]);
        if (head_valid[bank] && (wait_r[bank] == TAKE_W'(TAKE - 1))) assume (i_head_taken[bank]);
      end
    end
  end

  // ==========================================================================
  // Proof lemmas
  // ==========================================================================

  // Rows owed by each bank, counted as the overwrite check counts them but
  // from the present write pointer. Positions are written from cycle
  // FIRST + 4 to LAST + 4 of the slot.
  localparam int LAST_WRITE = LAST + 4;
  localparam int OWED_W = $clog2(3 * 2 * ROWS + BANKS) + 1;

  logic [BANKS-1:0][OWED_W-1:0] owed;
  logic [  CAP_W-1:0]           in_flight;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      logic [OWED_W-1:0] count;
      count = ((OWED_W'(u_front.u_store.write_r) + OWED_W'(BANKS - 1 - bank)) >> $clog2(BANKS)) +
          OWED_W'(2 * 2 * ROWS) - OWED_W'(u_front.u_store.flip_row_r[bank]);
      if (count >= OWED_W'(2 * 2 * ROWS)) count = count - OWED_W'(2 * 2 * ROWS);
      if (count >= OWED_W'(2 * ROWS)) count = count - OWED_W'(2 * ROWS);
      owed[bank] = count;
    end
    in_flight = CAP_W'(u_front.pend_total);
    if (u_front.ctx1_r.valid) in_flight = in_flight + CAP_W'($countones(u_front.ctx1_r.item_valid));
    if (u_front.ctx2_r.valid) in_flight = in_flight + CAP_W'($countones(u_front.ctx2_r.item_valid));
    if (u_front.ctx3_r.valid) in_flight = in_flight + CAP_W'($countones(u_front.ctx3_r.item_valid));
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      l_slot : assert (int'(slot_r) < SLOT);
      l_write : assert (int'(u_front.u_store.write_r) < 2 * BANKS * ROWS);
      l_drained : assert ((slot_r <= SLOT_W'(LAST_WRITE)) || (in_flight == '0));
    end
  end

  if (CARRY != 0) begin : g_step
    always_comb begin
      if (!started_r) begin
        assume ((slot_r == '0) && !open_r && !u_front.ctx1_r.valid && !u_front.ctx2_r.valid);
        assume (!u_front.ctx3_r.valid && !u_front.pend_valid_r && (u_front.pend_accept_r == '0));
        assume (int'(u_front.u_store.write_r) < 2 * BANKS * ROWS);
        for (int bank = 0; bank < BANKS; bank++) begin
          assume (int'(u_front.u_store.flip_row_r[bank]) < 2 * ROWS);
          assume (owed[bank] <= OWED_W'(CARRY));
          assume (head_valid[bank] == (owed[bank] != '0));
          assume ((wait_r[bank] < TAKE_W'(TAKE)) && (head_valid[bank] || (wait_r[bank] == '0)));
        end
      end
    end

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      always_ff @(posedge i_clk) begin
        if (started_r && (slot_r == '0)) l_carry : assert (owed[bank] <= OWED_W'(CARRY));
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    always_ff @(posedge i_clk) begin
      if (i_rst_n) begin
        l_row : assert (int'(u_front.u_store.flip_row_r[bank]) < 2 * ROWS);
        l_owed : assert ((owed[bank] <= OWED_W'(ROWS)) && (head_valid[bank] == (owed[bank] != '0)));
        l_wait : assert ((wait_r[bank] < TAKE_W'(TAKE)) && (head_valid[bank] || (wait_r[bank] == '0)));
        c_fill : cover (owed[bank] >= OWED_W'(FILL));
      end
    end
  end

  // Results of an inner half bring at most INNER_CAP positions. The cap of
  // the front end defers the rest, and a stream in which those decodes are
  // left out is accepted alike, so the harness offers no more than the cap.
  // The lemmas bound a potential per bank, TAKE cycles for every owed row
  // less the cycles its head has waited, which falls by one in every cycle
  // in which the bank owes a row.
  localparam int BANK_SHARE = (INNER_CAP + BANKS - 1) / BANKS;
  localparam int LIMIT = TAKE * BANK_SHARE;
  localparam int PHI_W = $clog2(TAKE * (ROWS + 1) + LIMIT + SLOT) + 2;

  if (!OUTER) begin : g_inner_lemmas
    logic [CAP_W-1:0] presented_r;
    logic [CAP_W-1:0] presented_now;
    logic [CAP_W-1:0] written_r;

    always_comb begin
      presented_now = '0;
      for (int e = 0; e < DECODES; e++) begin
        if (i_valid && i_dec_valid[e]) begin
          presented_now = presented_now + ((i_dec_count[e] > 4'(POSITIONS)) ?
              CAP_W'(POSITIONS) : CAP_W'(i_dec_count[e]));
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || (slot_r == SLOT_W'(SLOT - 1))) begin
        presented_r <= '0;
        written_r   <= '0;
      end else begin
        presented_r <= presented_r + presented_now;
        written_r   <= written_r + CAP_W'(u_front.pend_total);
      end
    end

    always_comb begin
      if (i_rst_n) assume (presented_r + presented_now <= CAP_W'(INNER_CAP));
    end

    // Positions of the half still to come to each bank, and the potential
    logic [BANKS-1:0][CAP_W-1:0] to_come;
    logic [BANKS-1:0][PHI_W-1:0] phi;
    logic [CAP_W-1:0]            remaining;

    always_comb begin
      remaining = (slot_r <= SLOT_W'(LAST_WRITE)) ? CAP_W'(INNER_CAP) - written_r : '0;
      for (int bank = 0; bank < BANKS; bank++) begin
        logic [CAP_W-1:0] first;
        first = CAP_W'((bank - int'(u_front.u_store.write_r)) & (BANKS - 1));
        to_come[bank] = (remaining > first) ?
            CAP_W'((remaining - first - CAP_W'(1)) >> $clog2(BANKS)) + CAP_W'(1) : '0;
        phi[bank] = PHI_W'(TAKE) * PHI_W'(owed[bank]) - PHI_W'(wait_r[bank]);
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rst_n) l_written : assert (written_r + in_flight <= presented_r);
    end

    // Until the last write a bank may still receive its share, at the latest
    // in the last write cycle. After it the potential falls to what the next
    // half can add to.
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic [PHI_W-1:0] early;

      assign early = (phi[bank] > PHI_W'(LAST_WRITE - int'(slot_r))) ?
          phi[bank] - PHI_W'(LAST_WRITE - int'(slot_r)) : '0;

      always_ff @(posedge i_clk) begin
        if (i_rst_n) begin
          l_potential : assert ((slot_r <= SLOT_W'(LAST_WRITE)) ?
              (early + PHI_W'(TAKE) * PHI_W'(to_come[bank]) <= PHI_W'(LIMIT)) :
              (phi[bank] + PHI_W'(slot_r) <= PHI_W'(LIMIT + LAST_WRITE + 1)));
        end
      end
    end
  end

endmodule
