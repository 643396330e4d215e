// ============================================================================
// zf_flip_queue.sv
// Flip storage and read-modify-write of one macro
// ============================================================================

module zf_flip_queue
  import zf_pkg::*;
#(
  parameter int DEPTH = FLIP_BUDGET_IN + FLIP_BUDGET_OUT
) (
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  // Enqueue
  input  logic                     i_push,
  input  macro_row_t               i_push_row,
  input  piece_bit_t               i_push_bit,
  // Stream occupancy of the macro
  input  logic                     i_busy,
  input  logic                     i_busy_next,
  // Macro access
  input  logic       [PIECE_W-1:0] i_rdata,
  output logic                     o_ram_en,
  output logic                     o_ram_we,
  output macro_row_t               o_ram_row,
  output logic       [PIECE_W-1:0] o_ram_wdata,
  output logic                     o_merge,
  // Landing
  output logic                     o_land,
  output logic                     o_land_one
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  typedef struct packed {
    macro_row_t row;
    piece_bit_t bit_index;
  } entry_t;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_WRITE,
    ST_MERGED
  } state_e;

  // ==========================================================================
  // Storage
  // ==========================================================================

  // Entries shift toward entry 0 on every pop, so the head and the entry
  // behind it need no read multiplexer. At most one entry leaves per cycle.

  entry_t [  DEPTH-1:0] entries_r;
  entry_t [  DEPTH-1:0] entries_nxt;
  logic   [COUNT_W-1:0] count_r;
  logic   [COUNT_W-1:0] count_nxt;
  logic   [COUNT_W-1:0] write_index;
  entry_t               push_entry;
  entry_t               head;
  entry_t               second;
  logic                 pop;

  assign push_entry  = '{row: i_push_row, bit_index: i_push_bit};
  assign head        = entries_r[0];
  assign second      = entries_r[1];
  assign write_index = pop ? count_r - 1'b1 : count_r;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      if (i_push && (write_index == COUNT_W'(i))) begin
        entries_nxt[i] = push_entry;
      end else if (pop && (i < DEPTH - 1)) begin
        entries_nxt[i] = entries_r[(i+1)%DEPTH];
      end else begin
        entries_nxt[i] = entries_r[i];
      end
    end
    case ({
      i_push, pop
    })
      2'b10:   count_nxt = count_r + 1'b1;
      2'b01:   count_nxt = count_r - 1'b1;
      default: count_nxt = count_r;
    endcase
  end

  always_ff @(posedge i_clk) begin
    entries_r <= entries_nxt;
  end

  // ==========================================================================
  // Read-modify-write
  // ==========================================================================

  // The read is issued only when the macro is free in this cycle and the
  // next, so the write follows at once and takes the data straight from the
  // macro output. A second entry on the same macro row with another bit is
  // merged into the write mask and leaves in the cycle after the write.

  state_e state_r;
  state_e state_nxt;
  logic   issue;
  logic   merge;
  logic   merged_one_r;

  assign issue = (state_r == ST_IDLE) && (count_r != '0) && !i_busy && !i_busy_next;
  assign merge = (state_r == ST_WRITE) && (count_r >= COUNT_W'(2)) &&
      (second.row == head.row) && (second.bit_index != head.bit_index);
  assign pop = (state_r == ST_WRITE) || (state_r == ST_MERGED);

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE:   if (issue) state_nxt = ST_WRITE;
      ST_WRITE:  state_nxt = merge ? ST_MERGED : ST_IDLE;
      ST_MERGED: state_nxt = ST_IDLE;
      default:   state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      count_r <= '0;
    end else begin
      state_r <= state_nxt;
      count_r <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (merge) begin
      merged_one_r <= i_rdata[second.bit_index];
    end
  end

  // ==========================================================================
  // Macro port
  // ==========================================================================

  logic [PIECE_W-1:0] flip_mask;

  always_comb begin
    flip_mask                 = '0;
    flip_mask[head.bit_index] = 1'b1;
    if (merge) begin
      flip_mask[second.bit_index] = 1'b1;
    end
  end

  assign o_ram_en    = issue || (state_r == ST_WRITE);
  assign o_ram_we    = (state_r == ST_WRITE);
  assign o_ram_row   = head.row;
  assign o_ram_wdata = i_rdata ^ flip_mask;

  assign o_merge     = merge;
  assign o_land      = pop;
  assign o_land_one  = (state_r == ST_MERGED) ? merged_one_r : i_rdata[head.bit_index];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    a_depth :
    assert (DEPTH >= 2)
    else $fatal(1, "zf_flip_queue: merging needs a depth of at least 2");
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> (count_r < COUNT_W'(DEPTH)) || pop)
  else $error("zf_flip_queue: push into a full queue");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH))
  else $error("zf_flip_queue: count %0d beyond depth", count_r);

  a_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_WRITE) |-> !i_busy)
  else $error("zf_flip_queue: flip write meets a stream access");

  a_merged_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_MERGED) |-> (count_r != '0))
  else $error("zf_flip_queue: merged entry missing");

  a_push_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !$isunknown(
    {i_push_row, i_push_bit}
  ))
  else $error("zf_flip_queue: unknown flip address");
`endif

endmodule
