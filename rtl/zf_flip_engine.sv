// ============================================================================
// zf_flip_engine.sv
// Flip queue and read-modify-write of one macro subset
// ============================================================================

module zf_flip_engine
  import zf_pkg::*;
#(
  parameter  int MACROS  = 7,
  parameter  int DEPTH   = FLIP_QUEUE_DEPTH,
  parameter  int PUSH    = FLIP_PUSH,
  localparam int SUB_W   = 3,
  localparam int COUNT_W = $clog2(DEPTH + 1)
) (
  input  logic                                  i_clk,
  input  logic                                  i_rst_n,
  // Taken flips, slot 0 first
  input  logic       [   PUSH-1:0]              i_push_valid,
  input  logic       [   PUSH-1:0][  SUB_W-1:0] i_push_sub,
  input  macro_row_t [   PUSH-1:0]              i_push_row,
  input  piece_bit_t [   PUSH-1:0]              i_push_bit,
  input  logic       [   PUSH-1:0]              i_push_payload,
  output logic       [COUNT_W-1:0]              o_free,
  // Stream accesses of the macros in the next two cycles
  input  logic       [ MACROS-1:0]              i_busy_next,
  input  logic       [ MACROS-1:0]              i_busy_later,
  // Macro access
  input  logic       [ MACROS-1:0][PIECE_W-1:0] i_rdata,
  output logic       [ MACROS-1:0]              o_ram_en,
  output logic       [ MACROS-1:0]              o_ram_we,
  output macro_row_t [ MACROS-1:0]              o_ram_row,
  output logic       [ MACROS-1:0][PIECE_W-1:0] o_ram_wdata,
  // Landing
  output logic       [ MACROS-1:0]              o_land_two,
  output logic       [        2:0]              o_land_ones,
  output logic       [        2:0]              o_land_zeros
);

  localparam int PTR_W = $clog2(DEPTH);

  typedef struct packed {
    logic [SUB_W-1:0] sub;
    macro_row_t       row;
    piece_bit_t       bit_index;
    logic             payload;
  } entry_t;

  typedef logic [DEPTH-1:0] slot_mask_t;

  // ==========================================================================
  // Queue
  // ==========================================================================

  // A ring with a valid bit per entry. Entries leave in any order, and the
  // head moves past those that have left, so holes count as used until the
  // head reaches them.

  entry_t     [DEPTH-1:0] entry_r;
  slot_mask_t             valid_r;
  slot_mask_t             valid_nxt;
  logic       [  PTR_W:0] head_r;
  logic       [  PTR_W:0] head_nxt;
  logic       [  PTR_W:0] tail_r;
  logic       [  PTR_W:0] tail_nxt;
  logic       [  PTR_W:0] used;
  slot_mask_t             leave;

  assign used   = tail_r - head_r;
  assign o_free = COUNT_W'(DEPTH) - used;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < PUSH; k++) begin
      if (i_push_valid[k]) begin
        entry_r[PTR_W'(tail_r+k)] <= '{
          sub: i_push_sub[k],
          row: i_push_row[k],
          bit_index: i_push_bit[k],
          payload: i_push_payload[k]
        };
      end
    end
  end

  // ==========================================================================
  // Issue choice
  // ==========================================================================

  // A flip is picked in cycle c, reads its macro in c + 1 and writes it back
  // in c + 2, so the pick needs the stream accesses of c + 1 and c + 2 and
  // stays off the macro enables. Pick slot k takes the macros whose index in
  // the engine has k as its low bit, so the two picks never meet on a macro
  // and never wait for each other. Each slot picks the oldest entry, counted
  // from the head, whose macro is free. Picks are one-hot over the ring, so
  // no entry is rotated.
  //
  // In the read cycle of a pick, the oldest entry on its macro row with
  // another bit is chosen to join its write, and leaves. Its macro is not
  // free then, so no pick can take it too.

  localparam int SLOTS = 2;

  logic       [    MACROS-1:0] reading;
  logic       [(1<<SUB_W)-1:0] macro_free;
  slot_mask_t                  from_head;
  slot_mask_t                  can;
  slot_mask_t [     SLOTS-1:0] pick;
  slot_mask_t [     SLOTS-1:0] merge_pick;
  slot_mask_t [     SLOTS-1:0] merge_can;
  entry_t     [     SLOTS-1:0] picked;
  logic       [     SLOTS-1:0] pick_found;
  logic       [     SLOTS-1:0] merge_found;

  logic       [     SLOTS-1:0] read_valid_r;
  entry_t     [     SLOTS-1:0] read_entry_r;
  logic       [     SLOTS-1:0] write_valid_r;
  entry_t     [     SLOTS-1:0] write_entry_r;
  logic       [     SLOTS-1:0] merge_valid_r;
  piece_bit_t [     SLOTS-1:0] merge_bit_r;
  logic       [     SLOTS-1:0] merge_payload_r;

  // Oldest set bit counted from the head
  function automatic slot_mask_t oldest(slot_mask_t candidates, slot_mask_t after_head);
    slot_mask_t chosen;
    slot_mask_t upper;
    upper  = candidates & after_head;
    chosen = '0;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (upper != '0) begin
        if (upper[i]) chosen = slot_mask_t'(1) << i;
      end else if (candidates[i]) begin
        chosen = slot_mask_t'(1) << i;
      end
    end
    return chosen;
  endfunction

  function automatic entry_t select(slot_mask_t chosen, entry_t [DEPTH-1:0] entries);
    entry_t value;
    value = '0;
    for (int i = 0; i < DEPTH; i++) begin
      value |= entries[i] & {$bits(entry_t) {chosen[i]}};
    end
    return value;
  endfunction

  // Indices past the engine's macros read as busy
  always_comb begin
    macro_free = '0;
    for (int s = 0; s < MACROS; s++) begin
      reading[s]    = read_valid_r[s%SLOTS] && (read_entry_r[s%SLOTS].sub == SUB_W'(s));
      macro_free[s] = !i_busy_next[s] && !i_busy_later[s] && !reading[s];
    end
    for (int i = 0; i < DEPTH; i++) begin
      from_head[i] = (PTR_W'(i) >= PTR_W'(head_r));
      can[i]       = valid_r[i] && macro_free[entry_r[i].sub];
    end
  end

  always_comb begin
    leave = '0;
    for (int k = 0; k < SLOTS; k++) begin
      slot_mask_t slot_can;
      for (int i = 0; i < DEPTH; i++) begin
        slot_can[i] = can[i] && (entry_r[i].sub[0] == k[0]);
        merge_can[k][i] = valid_r[i] && read_valid_r[k] && (entry_r[i].sub == read_entry_r[k].sub) &&
            (entry_r[i].row == read_entry_r[k].row) &&
            (entry_r[i].bit_index != read_entry_r[k].bit_index);
      end
      pick[k]        = oldest(slot_can, from_head);
      pick_found[k]  = (slot_can != '0);
      picked[k]      = select(pick[k], entry_r);
      merge_pick[k]  = oldest(merge_can[k], from_head);
      merge_found[k] = (merge_can[k] != '0);
      leave          = leave | pick[k] | merge_pick[k];
    end
  end

  // The head follows the entries one cycle late: it moves to the oldest entry
  // that was valid at the start of the cycle, so the free count can lag the
  // picks by a cycle but never the pushes.
  always_comb begin
    slot_mask_t           head_pick;
    logic       [PTR_W:0] pushed;
    logic       [PTR_W:0] head_offset;
    head_pick   = oldest(valid_r, from_head);
    head_offset = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (head_pick[i]) head_offset = (PTR_W + 1)'(PTR_W'(PTR_W'(i) - PTR_W'(head_r)));
    end
    head_nxt = (valid_r == '0) ? tail_r : head_r + head_offset;

    pushed   = '0;
    for (int k = 0; k < PUSH; k++) begin
      pushed = pushed + (PTR_W + 1)'(i_push_valid[k]);
    end
    tail_nxt  = tail_r + pushed;

    valid_nxt = valid_r & ~leave;
    for (int k = 0; k < PUSH; k++) begin
      if (i_push_valid[k]) valid_nxt[PTR_W'(tail_r+k)] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r       <= '0;
      head_r        <= '0;
      tail_r        <= '0;
      read_valid_r  <= '0;
      write_valid_r <= '0;
      merge_valid_r <= '0;
    end else begin
      valid_r       <= valid_nxt;
      head_r        <= head_nxt;
      tail_r        <= tail_nxt;
      read_valid_r  <= pick_found;
      write_valid_r <= read_valid_r;
      merge_valid_r <= merge_found;
    end
  end

  always_ff @(posedge i_clk) begin
    read_entry_r  <= picked;
    write_entry_r <= read_entry_r;
    for (int k = 0; k < SLOTS; k++) begin
      merge_bit_r[k]     <= select(merge_pick[k], entry_r).bit_index;
      merge_payload_r[k] <= select(merge_pick[k], entry_r).payload;
    end
  end

  // ==========================================================================
  // Macro ports
  // ==========================================================================

  // Flip masks from predecoded bit halves
  localparam int HALF_W = 3;
  localparam int HALF_N = 1 << HALF_W;

  function automatic logic [PIECE_W-1:0] bit_mask(piece_bit_t first_bit, piece_bit_t second_bit,
                                                  logic second_valid);
    logic [ HALF_N-1:0] first_hi;
    logic [ HALF_N-1:0] first_lo;
    logic [ HALF_N-1:0] second_hi;
    logic [ HALF_N-1:0] second_lo;
    logic [PIECE_W-1:0] mask;
    first_hi                                 = '0;
    first_lo                                 = '0;
    second_hi                                = '0;
    second_lo                                = '0;
    first_hi[first_bit[2*HALF_W-1:HALF_W]]   = 1'b1;
    first_lo[first_bit[HALF_W-1:0]]          = 1'b1;
    second_hi[second_bit[2*HALF_W-1:HALF_W]] = second_valid;
    second_lo[second_bit[HALF_W-1:0]]        = 1'b1;
    for (int b = 0; b < PIECE_W; b++) begin
      mask[b] = (first_hi[b/HALF_N] && first_lo[b%HALF_N]) ||
          (second_hi[b/HALF_N] && second_lo[b%HALF_N]);
    end
    return mask;
  endfunction

  logic [SLOTS-1:0][PIECE_W-1:0] write_mask;
  logic [SLOTS-1:0][PIECE_W-1:0] write_rdata;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      write_mask[k]  = bit_mask(write_entry_r[k].bit_index, merge_bit_r[k], merge_valid_r[k]);
      write_rdata[k] = '0;
      for (int s = k; s < MACROS; s += SLOTS) begin
        if (write_entry_r[k].sub == SUB_W'(s)) write_rdata[k] = i_rdata[s];
      end
    end
  end

  // A macro is read by a flip of the read stage or written by one of the
  // write stage, never both, since a macro being read was not free for the
  // picks of the cycle before.
  always_comb begin
    for (int s = 0; s < MACROS; s++) begin
      logic read_here;
      logic write_here;
      read_here      = read_valid_r[s%SLOTS] && (read_entry_r[s%SLOTS].sub == SUB_W'(s));
      write_here     = write_valid_r[s%SLOTS] && (write_entry_r[s%SLOTS].sub == SUB_W'(s));
      o_ram_en[s]    = read_here || write_here;
      o_ram_we[s]    = write_here;
      o_land_two[s]  = write_here && merge_valid_r[s%SLOTS];
      o_ram_row[s]   = write_here ? write_entry_r[s%SLOTS].row : read_entry_r[s%SLOTS].row;
      o_ram_wdata[s] = i_rdata[s] ^ write_mask[s%SLOTS];
    end
  end

  // ==========================================================================
  // Landed bits
  // ==========================================================================

  always_comb begin
    o_land_ones  = '0;
    o_land_zeros = '0;
    for (int k = 0; k < SLOTS; k++) begin
      logic first_one;
      logic merged_one;
      first_one  = write_rdata[k][write_entry_r[k].bit_index];
      merged_one = write_rdata[k][merge_bit_r[k]];
      if (write_valid_r[k] && write_entry_r[k].payload) begin
        if (first_one) o_land_ones = o_land_ones + 1'b1;
        else o_land_zeros = o_land_zeros + 1'b1;
      end
      if (merge_valid_r[k] && merge_payload_r[k]) begin
        if (merged_one) o_land_ones = o_land_ones + 1'b1;
        else o_land_zeros = o_land_zeros + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    a_depth :
    assert ((DEPTH >= 4) && ((DEPTH & (DEPTH - 1)) == 0))
    else $fatal(1, "zf_flip_engine: the queue depth must be a power of two of at least 4");
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(i_push_valid) <= int'(o_free))
  else $error("zf_flip_engine: push beyond the free entries");

  a_push_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_push_valid & ~((i_push_valid << 1) | PUSH'(1))) == '0)
  else $error("zf_flip_engine: push slots not filled in order");

  a_merge_with_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (merge_valid_r & ~write_valid_r) == '0)
  else $error("zf_flip_engine: merged flip without the write it joins");

  a_pick_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (read_valid_r[0] -> !read_entry_r[0].sub[0]) &&
    (read_valid_r[1] -> read_entry_r[1].sub[0]))
  else $error("zf_flip_engine: pick on a macro of the other slot");

  a_head_settles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((used != '0) && !valid_r[PTR_W'(head_r)]) |=> (head_r != $past(
    head_r
  )))
  else $error("zf_flip_engine: head stays on an entry that has left");

  a_used_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used <= (PTR_W + 1)'(DEPTH))
  else $error("zf_flip_engine: queue holds more than its depth");

  for (genvar k = 0; k < PUSH; k++) begin : g_push_check
    a_push_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_valid[k] |-> !$isunknown(
      {i_push_sub[k], i_push_row[k], i_push_bit[k], i_push_payload[k]}
    ))
    else $error("zf_flip_engine: unknown flip in push slot %0d", k);
  end
`endif

endmodule
