// ============================================================================
// zf_xupd_store.sv
// Banked flip store of one front end
// ============================================================================

module zf_xupd_store
  import zf_pkg::*;
  import zf_xupd_pkg::*;
#(
  parameter  bit OUTER     = 1'b0,
  localparam int DECODES   = OUTER ? 1 : INNER_ENGINES,
  localparam int POSITIONS = OUTER ? OUT_POS : IN_POS,
  localparam int ITEMS     = DECODES * POSITIONS,
  localparam int NEED_W    = $clog2(OUT_POS + 1),
  localparam int CAP_W     = $clog2(INNER_CAP + 1),
  localparam int ROWS      = OUTER ? OUT_QUEUE_ROWS : IN_QUEUE_ROWS,
  localparam int SIZE      = BANKS * ROWS,
  localparam int PTR_W     = $clog2(SIZE) + 1
) (
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  // Positions of each decode in the check stage
  input  logic      [DECODES-1:0][NEED_W-1:0] i_check_items,
  // Accepted result
  input  logic      [DECODES-1:0]             i_accept,
  input  logic      [  ITEMS-1:0]             i_item_valid,
  input  flip_req_t [  ITEMS-1:0]             i_item,
  input  logic      [  CAP_W-1:0]             i_total,
  // Flip heads, one per bank
  output logic      [  BANKS-1:0]             o_head_valid,
  output flip_req_t [  BANKS-1:0]             o_head_item,
  output macro_t    [  BANKS-1:0]             o_head_macro,
  input  logic      [  BANKS-1:0]             i_head_taken,
  output logic      [  PTR_W-1:0]             o_fill,
  // Write into a full bank
  output logic                                o_full
);

  localparam int PATTERN_W = (DECODES > 1) ? DECODES - 1 : 1;
  localparam int PATTERNS = 1 << (DECODES - 1);

  // ==========================================================================
  // Store
  // ==========================================================================

  // Position i of the store lives in bank i mod BANKS at row i / BANKS, so
  // the accepted positions of a result, packed behind the write pointer,
  // sit in distinct banks. Each bank is read on its own, because a flip may
  // wait for its port or its macro. The pointers count positions modulo
  // twice the store, which need not be a power of two, so that a full store
  // and an empty one differ. Each bank also keeps its head row within the
  // store, so the head is read without a wrap on the read path.

  localparam int BANK_W = $clog2(BANKS);
  localparam int STORE_ROW_W = $clog2(ROWS);
  localparam int RPTR_W = PTR_W - BANK_W;
  localparam int SLOT_W = $clog2(BANKS + ITEMS);
  localparam int SPAN = (BANKS + ITEMS - 2) / BANKS + 1;  // rows that one result can touch
  localparam int WRAP = 2 * SIZE;
  localparam int ROW_WRAP = 2 * ROWS;
  localparam int IN_W = $clog2(ITEMS + 1);
  localparam int BANK_WRITES = (ITEMS + BANKS - 1) / BANKS;  // writes per bank and cycle
  localparam int MAX_STEP = (BANK_WRITES > 1) ? BANK_WRITES : 1;  // head rows per cycle
  localparam int STEP_W = $clog2(MAX_STEP + 1);
  localparam int FREE_W = $clog2(ROWS + 2);
  localparam int WRITES_W = $clog2(BANK_WRITES + 1);

  logic      [      PTR_W-1:0]                  write_r;
  logic      [     RPTR_W-1:0]                  flip_row_r     [BANKS];
  logic      [STORE_ROW_W-1:0]                  head_row_r     [BANKS];
  logic      [      PTR_W-1:0]                  write_nxt;
  logic      [      ITEMS-1:0][     SLOT_W-1:0] slot;
  logic      [       SPAN-1:0][      BANKS-1:0] fill_valid;
  flip_req_t [       SPAN-1:0][      BANKS-1:0] fill_item;
  flip_req_t [      BANKS-1:0][       ROWS-1:0] flip_store_r;
  logic      [      BANKS-1:0][      PTR_W-1:0] ahead;
  logic      [       SPAN-1:0][STORE_ROW_W-1:0] fill_row;
  macro_t    [      BANKS-1:0]                  head_macro_nxt;
  macro_t    [      BANKS-1:0]                  head_macro_r;
  logic      [      BANKS-1:0][     FREE_W-1:0] free;
  logic      [      BANKS-1:0][   WRITES_W-1:0] writes;
  logic      [      BANKS-1:0][     STEP_W-1:0] step_kept;
  logic      [      BANKS-1:0][     STEP_W-1:0] step_taken;
  logic      [      BANKS-1:0][     STEP_W-1:0] head_step;
  logic      [      BANKS-1:0]                  bank_over;
  logic      [      BANKS-1:0]                  bank_valid;
  logic      [      BANKS-1:0]                  reload_nxt;
  logic      [      BANKS-1:0]                  reload_r;
  logic                                         full_r;

  function automatic logic [STORE_ROW_W-1:0] store_row(logic [RPTR_W-1:0] row);
    return STORE_ROW_W'((row >= RPTR_W'(ROWS)) ? row - RPTR_W'(ROWS) : row);
  endfunction

  function automatic logic [RPTR_W-1:0] pointer_step(logic [RPTR_W-1:0] row,
                                                     logic [STEP_W-1:0] step);
    logic [RPTR_W:0] sum;
    sum = (RPTR_W + 1)'(row) + (RPTR_W + 1)'(step);
    if (sum >= (RPTR_W + 1)'(ROW_WRAP)) sum = sum - (RPTR_W + 1)'(ROW_WRAP);
    return RPTR_W'(sum);
  endfunction

  function automatic logic [STORE_ROW_W-1:0] row_step(logic [STORE_ROW_W-1:0] row,
                                                      logic [STEP_W-1:0] step);
    logic [STORE_ROW_W:0] sum;
    sum = (STORE_ROW_W + 1)'(row) + (STORE_ROW_W + 1)'(step);
    if (sum >= (STORE_ROW_W + 1)'(ROWS)) sum = sum - (STORE_ROW_W + 1)'(ROWS);
    return STORE_ROW_W'(sum);
  endfunction

  // Offset of each decode behind the write pointer, for every pattern of
  // earlier acceptances. It is summed in the check stage, so that the slots
  // of the writes follow the registered acceptances through one select.
  logic [DECODES-1:0][PATTERNS-1:0][IN_W-1:0] start_offset;
  logic [DECODES-1:0][PATTERNS-1:0][IN_W-1:0] pend_start_r;

  always_comb begin
    for (int e = 0; e < DECODES; e++) begin
      for (int p = 0; p < PATTERNS; p++) begin
        start_offset[e][p] = '0;
        for (int j = 0; j < e; j++) begin
          if (p[j]) start_offset[e][p] = start_offset[e][p] + IN_W'(i_check_items[j]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    pend_start_r <= start_offset;
  end

  // Write. The positions of a decode are contiguous from its first, so the
  // slot of a position is its decode's offset plus its index. Slot numbers
  // are unique, so every bank row has one writer.
  always_comb begin
    for (int e = 0; e < DECODES; e++) begin
      logic [PATTERN_W-1:0] earlier;
      for (int j = 0; j < PATTERN_W; j++) begin
        earlier[j] = (j < e) && i_accept[j];
      end
      for (int k = 0; k < POSITIONS; k++) begin
        slot[e*POSITIONS+k] = SLOT_W'(write_r[BANK_W-1:0]) + SLOT_W'(pend_start_r[e][earlier]) +
            SLOT_W'(k);
      end
    end

    fill_valid = '0;
    fill_item  = '0;
    for (int offset = 0; offset < SPAN; offset++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int x = 0; x < ITEMS; x++) begin
          if (i_item_valid[x] && (slot[x] == SLOT_W'(offset * BANKS + bank))) begin
            fill_valid[offset][bank] = 1'b1;
            fill_item[offset][bank]  = fill_item[offset][bank] | i_item[x];
          end
        end
      end
    end
  end

  always_comb begin
    for (int offset = 0; offset < SPAN; offset++) begin
      logic [STORE_ROW_W:0] row;
      row = (STORE_ROW_W + 1)'(store_row(write_r[PTR_W-1:BANK_W])) + (STORE_ROW_W + 1)'(offset);
      if (row >= (STORE_ROW_W + 1)'(ROWS)) row = row - (STORE_ROW_W + 1)'(ROWS);
      fill_row[offset] = STORE_ROW_W'(row);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int offset = 0; offset < SPAN; offset++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (fill_valid[offset][bank]) begin
          flip_store_r[bank][fill_row[offset]] <= fill_item[offset][bank];
        end
      end
    end
  end

  always_comb begin
    logic [PTR_W:0] write_sum;
    write_sum = (PTR_W + 1)'(write_r) + (PTR_W + 1)'(i_total);
    if (write_sum >= (PTR_W + 1)'(WRAP)) write_sum = write_sum - (PTR_W + 1)'(WRAP);
    write_nxt = PTR_W'(write_sum);
  end

  // Flip heads
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      logic [PTR_W-1:0] head;
      head        = {flip_row_r[bank], BANK_W'(bank)};
      ahead[bank] = write_r - head;
      if (write_r < head) ahead[bank] = ahead[bank] + PTR_W'(WRAP);
      bank_valid[bank]   = (ahead[bank] != '0) && (ahead[bank] <= PTR_W'(SIZE));
      o_head_valid[bank] = bank_valid[bank] && !reload_r[bank];
      o_head_item[bank]  = '0;
      for (int row = 0; row < ROWS; row++) begin
        if (head_row_r[bank] == STORE_ROW_W'(row)) o_head_item[bank] = flip_store_r[bank][row];
      end
    end
  end

  // Full banks. The count rules keep every bank within its rows. A write
  // that still reaches a full bank overwrites its oldest flip, and the head
  // steps past the flips lost, so that the bank keeps its newest ROWS flips
  // and its pointers stay consistent. The steps with and without a take are
  // formed apart, so that the take only selects. The macro register below
  // follows the take alone, so after a step past lost flips the head is
  // held back for a cycle while the register reloads. This keeps the write
  // count off the macro path, which is the longest of the store.
  // Writes per bank. The slots of a cycle run on from the write pointer, so
  // bank b takes every BANKS-th of the i_total slots from its distance to
  // the pointer. Counting them this way keeps the slot compares off the
  // head pointers.
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      logic [BANK_W-1:0] distance;
      logic [ CAP_W-1:0] beyond;
      distance = BANK_W'(bank) - write_r[BANK_W-1:0];
      beyond = i_total - CAP_W'(distance) - CAP_W'(1);
      writes[bank] = (i_total > CAP_W'(distance)) ? WRITES_W'(beyond >> BANK_W) + WRITES_W'(1) : '0;
    end
  end

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      logic [PTR_W:0] rounded;
      rounded = (PTR_W + 1)'(ahead[bank]) + (PTR_W + 1)'(BANKS - 1);
      free[bank] = bank_valid[bank] ? FREE_W'(ROWS) - FREE_W'(rounded >> BANK_W) : FREE_W'(ROWS);
      step_kept[bank] = (FREE_W'(writes[bank]) > free[bank]) ?
          STEP_W'(FREE_W'(writes[bank]) - free[bank]) : '0;
      step_taken[bank] = (FREE_W'(writes[bank]) > free[bank] + FREE_W'(1)) ?
          STEP_W'(FREE_W'(writes[bank]) - free[bank]) : STEP_W'(1);
      head_step[bank] = i_head_taken[bank] ? step_taken[bank] : step_kept[bank];
      bank_over[bank] = i_head_taken[bank] ?
          (FREE_W'(writes[bank]) > free[bank] + FREE_W'(1)) : (FREE_W'(writes[bank]) > free[bank]);
    end
  end

  // The macro of each head is also kept in a register of its own, so that
  // the flip choice starts its macro compares from registers. It follows
  // the row that the head has after this cycle's take, with this cycle's
  // writes into that row, and the take only picks one of two.
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      logic   [STORE_ROW_W-1:0] next_row;
      macro_t                   stay_macro;
      macro_t                   step_macro;
      next_row   = (head_row_r[bank] == STORE_ROW_W'(ROWS - 1)) ? '0 : head_row_r[bank] + 1'b1;
      stay_macro = '0;
      step_macro = '0;
      for (int row = 0; row < ROWS; row++) begin
        if (head_row_r[bank] == STORE_ROW_W'(row)) stay_macro = flip_store_r[bank][row].macro;
        if (next_row == STORE_ROW_W'(row)) step_macro = flip_store_r[bank][row].macro;
      end
      for (int offset = 0; offset < SPAN; offset++) begin
        if (fill_valid[offset][bank] && (fill_row[offset] == head_row_r[bank])) begin
          stay_macro = fill_item[offset][bank].macro;
        end
        if (fill_valid[offset][bank] && (fill_row[offset] == next_row)) begin
          step_macro = fill_item[offset][bank].macro;
        end
      end
      head_macro_nxt[bank] = i_head_taken[bank] ? step_macro : stay_macro;
      reload_nxt[bank]     = bank_over[bank];
    end
  end

  assign o_head_macro = head_macro_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r      <= '0;
      head_macro_r <= '0;
      full_r       <= 1'b0;
      reload_r     <= '0;
      for (int bank = 0; bank < BANKS; bank++) begin
        flip_row_r[bank] <= '0;
        head_row_r[bank] <= '0;
      end
    end else begin
      write_r      <= write_nxt;
      head_macro_r <= head_macro_nxt;
      full_r       <= bank_over != '0;
      reload_r     <= reload_nxt;
      for (int bank = 0; bank < BANKS; bank++) begin
        flip_row_r[bank] <= pointer_step(flip_row_r[bank], head_step[bank]);
        head_row_r[bank] <= row_step(head_row_r[bank], head_step[bank]);
      end
    end
  end

  assign o_full = full_r;

  // Positions still held, for the fill measurement
  always_comb begin
    o_fill = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (bank_valid[bank] && (ahead[bank] > o_fill)) o_fill = ahead[bank];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (ROWS >= SPAN)
    else $fatal(1, "zf_xupd_store: the store needs at least %0d rows", SPAN);
  end

  a_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) no_overwrite(
    write_nxt, flip_row_r, i_head_taken
  ))
  else $error("zf_xupd_store: a flip store write reached a flip still owed");

  function automatic logic no_overwrite(
    logic [PTR_W-1:0] write_next, logic [RPTR_W-1:0] flip_row[BANKS], logic [BANKS-1:0] taken);
    for (int bank = 0; bank < BANKS; bank++) begin
      int owed;
      owed = ((int'(write_next) + BANKS - 1 - bank) >> BANK_W) - int'(flip_row[bank]) -
          int'(taken[bank]);
      owed = (owed + 2 * ROW_WRAP) % ROW_WRAP;
      if (owed > ROWS) return 1'b0;
    end
    return 1'b1;
  endfunction

  // The event stands for exactly the writes that the simulation check
  // above finds, and no bank holds more than its rows afterwards.
  a_full_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (bank_over != '0) == !no_overwrite(
    write_nxt, flip_row_r, i_head_taken
  ))
  else $error("zf_xupd_store: full event disagrees with the overwrite check");

  // The counted writes are the slots that the write stage fills
  a_writes_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) writes_filled(fill_valid) == writes)
  else $error("zf_xupd_store: writes per bank differ from the slots filled");

  a_full_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_full == $past(
    i_rst_n && (bank_over != '0)
  ))
  else $error("zf_xupd_store: full event not one cycle after its write");

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_held
    a_bank_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ahead[bank] <= PTR_W'(SIZE)) || (ahead[bank] > PTR_W'(WRAP - BANKS)))
    else $error("zf_xupd_store: bank %0d holds more than its rows", bank);
  end

  // Tags of the flips held, for the tag check of zf_xupd
  logic [BLK_TAGS-1:0] held_tags;

  always_comb begin
    held_tags = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int index = 0; index < ROWS; index++) begin
        if (bank_valid[bank] && (index * BANKS < int'(ahead[bank]))) begin
          held_tags[flip_store_r[bank][(int'(head_row_r[bank])+index)%ROWS].tag] = 1'b1;
        end
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_head_row
    a_head_row :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) head_row_r[bank] == store_row(
      flip_row_r[bank]
    ))
    else $error("zf_xupd_store: head row of bank %0d differs from its pointer", bank);
  end


  a_taken_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_head_taken & ~o_head_valid) == '0)
  else $error("zf_xupd_store: a flip was taken from an empty bank");

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_head_macro_check
    a_head_macro :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_head_valid[bank] |->
      (o_head_macro[bank] == o_head_item[bank].macro))
    else $error("zf_xupd_store: macro register of flip head %0d is stale", bank);
  end

  function automatic logic [BANKS-1:0][WRITES_W-1:0] writes_filled(
    logic [SPAN-1:0][BANKS-1:0] valid);
    logic [BANKS-1:0][WRITES_W-1:0] count;
    count = '0;
    for (int offset = 0; offset < SPAN; offset++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        count[bank] = count[bank] + WRITES_W'(valid[offset][bank]);
      end
    end
    return count;
  endfunction
`endif

endmodule
