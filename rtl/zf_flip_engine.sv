// ============================================================================
// zf_flip_engine.sv
// Flip queue and read-modify-write of one macro
// ============================================================================

module zf_flip_engine
  import zf_pkg::*;
#(
  parameter  int DEPTH   = FLIP_QUEUE_DEPTH,
  localparam int COUNT_W = $clog2(DEPTH + 1)
) (
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  // Taken flip
  input  logic                     i_push_valid,
  input  macro_row_t               i_push_row,
  input  piece_bit_t               i_push_bit,
  input  logic                     i_push_payload,
  input  blk_tag_t                 i_push_tag,
  output logic       [COUNT_W-1:0] o_free,
  // Stream accesses of the macro in the next two cycles
  input  logic                     i_busy_next,
  input  logic                     i_busy_later,
  // Macro access
  input  logic       [PIECE_W-1:0] i_rdata,
  output logic                     o_ram_en,
  output logic                     o_ram_we,
  output macro_row_t               o_ram_row,
  output logic       [PIECE_W-1:0] o_ram_wdata,
  // Landing
  output logic                     o_land_two,
  output blk_tag_t                 o_land_tag,
  output logic       [        1:0] o_land_ones,
  output logic       [        1:0] o_land_zeros
);

  localparam int PTR_W = $clog2(DEPTH);

  typedef struct packed {
    blk_tag_t   tag;
    macro_row_t row;
    piece_bit_t bit_index;
    logic       payload;
  } entry_t;

  // ==========================================================================
  // Queue
  // ==========================================================================

  entry_t [DEPTH-1:0] entry_r;
  logic   [  PTR_W:0] head_r;
  logic   [  PTR_W:0] head_nxt;
  logic   [  PTR_W:0] tail_r;
  logic   [  PTR_W:0] used;
  entry_t             head_entry;
  logic               head_valid;
  logic               full;
  logic               push;

  // A push into a full queue is dropped, which keeps the queue consistent.
  // The room rule of the ports never offers one.
  assign used       = tail_r - head_r;
  assign o_free     = COUNT_W'(DEPTH) - used;
  assign head_valid = (used != '0);
  assign head_entry = entry_r[PTR_W'(head_r)];
  assign full       = used[PTR_W];
  assign push       = i_push_valid && !full;

  always_ff @(posedge i_clk) begin
    if (push) begin
      entry_r[PTR_W'(tail_r)] <= '{
        tag: i_push_tag,
        row: i_push_row,
        bit_index: i_push_bit,
        payload: i_push_payload
      };
    end
  end

  // ==========================================================================
  // Pick, read and write
  // ==========================================================================

  // The head is picked in cycle c when the macro has no stream access in
  // c + 1 and c + 2 and is not being read by the previous flip. It reads its
  // row in c + 1 and writes it back in c + 2. In the read cycle the new head
  // joins the write when it names the same row and another bit. Two flips of
  // one bit are never merged, so both land. A merge also needs the same block
  // tag, so that a write with two flips lands two of one block.

  logic       pick;
  logic       merge;
  logic       read_valid_r;
  logic       write_valid_r;
  logic       merge_valid_r;
  entry_t     op_r;
  piece_bit_t merge_bit_r;
  logic       merge_payload_r;

  assign pick = head_valid && !i_busy_next && !i_busy_later && !read_valid_r;
  assign merge = read_valid_r && head_valid && (head_entry.row == op_r.row) &&
      (head_entry.bit_index != op_r.bit_index) && (head_entry.tag == op_r.tag);

  assign head_nxt = head_r + (PTR_W + 1)'(pick || merge);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r        <= '0;
      tail_r        <= '0;
      read_valid_r  <= 1'b0;
      write_valid_r <= 1'b0;
      merge_valid_r <= 1'b0;
    end else begin
      head_r        <= head_nxt;
      tail_r        <= tail_r + (PTR_W + 1)'(push);
      read_valid_r  <= pick;
      write_valid_r <= read_valid_r;
      merge_valid_r <= merge;
    end
  end

  // The operation register holds the picked flip through its read and its
  // write. A new pick can load it only in the write cycle.
  always_ff @(posedge i_clk) begin
    if (pick) op_r <= head_entry;
    if (merge) begin
      merge_bit_r     <= head_entry.bit_index;
      merge_payload_r <= head_entry.payload;
    end
  end

  // ==========================================================================
  // Macro port
  // ==========================================================================

  // Flip mask from predecoded bit halves
  localparam int HALF_W = 3;
  localparam int HALF_N = 1 << HALF_W;

  logic [ HALF_N-1:0] first_hi;
  logic [ HALF_N-1:0] first_lo;
  logic [ HALF_N-1:0] second_hi;
  logic [ HALF_N-1:0] second_lo;
  logic [PIECE_W-1:0] write_mask;

  always_comb begin
    first_hi                                    = '0;
    first_lo                                    = '0;
    second_hi                                   = '0;
    second_lo                                   = '0;
    first_hi[op_r.bit_index[2*HALF_W-1:HALF_W]] = 1'b1;
    first_lo[op_r.bit_index[HALF_W-1:0]]        = 1'b1;
    second_hi[merge_bit_r[2*HALF_W-1:HALF_W]]   = merge_valid_r;
    second_lo[merge_bit_r[HALF_W-1:0]]          = 1'b1;
    for (int b = 0; b < PIECE_W; b++) begin
      write_mask[b] = (first_hi[b/HALF_N] && first_lo[b%HALF_N]) ||
          (second_hi[b/HALF_N] && second_lo[b%HALF_N]);
    end
  end

  assign o_ram_en    = read_valid_r || write_valid_r;
  assign o_ram_we    = write_valid_r;
  assign o_ram_row   = op_r.row;
  assign o_ram_wdata = i_rdata ^ write_mask;
  assign o_land_two  = write_valid_r && merge_valid_r;
  assign o_land_tag  = op_r.tag;

  // ==========================================================================
  // Landed bits
  // ==========================================================================

  always_comb begin
    logic first_one;
    logic merged_one;
    logic first_counted;
    logic merged_counted;
    first_one      = i_rdata[op_r.bit_index];
    merged_one     = i_rdata[merge_bit_r];
    first_counted  = write_valid_r && op_r.payload;
    merged_counted = write_valid_r && merge_valid_r && merge_payload_r;
    o_land_ones    = 2'(first_counted && first_one) + 2'(merged_counted && merged_one);
    o_land_zeros   = 2'(first_counted && !first_one) + 2'(merged_counted && !merged_one);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    a_depth :
    assert ((DEPTH >= 2) && ((DEPTH & (DEPTH - 1)) == 0))
    else $fatal(1, "zf_flip_engine: the queue depth must be a power of two of at least 2");
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_valid |-> !full)
  else $error("zf_flip_engine: push into a full queue");

  a_used_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used <= (PTR_W + 1)'(DEPTH))
  else $error("zf_flip_engine: queue holds more than its depth");

  a_merge_with_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) merge_valid_r |-> write_valid_r)
  else $error("zf_flip_engine: merged flip without the write it joins");

  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(read_valid_r && write_valid_r))
  else $error("zf_flip_engine: read and write of one flip in the same cycle");

  a_push_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_valid |-> !$isunknown(
    {i_push_tag, i_push_row, i_push_bit, i_push_payload}
  ))
  else $error("zf_flip_engine: unknown flip pushed");
`endif

endmodule
