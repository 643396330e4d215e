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
  input  logic                     i_push_payload,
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
  output logic                     o_land_one,
  output logic                     o_land_payload
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  typedef struct packed {
    macro_row_t row;
    piece_bit_t bit_index;
    logic       payload;
  } entry_t;

  typedef logic [DEPTH-1:0] slot_mask_t;

  typedef enum logic {
    ST_IDLE,
    ST_WRITE
  } state_e;

  // ==========================================================================
  // Storage
  // ==========================================================================

  // A ring of entries with one-hot write and head pointers. Each entry is
  // loaded through its own clock gate and holds the entry inverted, so the
  // inverted output of its flip-flops gives the entry with no hold
  // multiplexer and no inverter.

  entry_t     [  DEPTH-1:0] entries;
  entry_t                   push_entry;
  entry_t                   head;
  slot_mask_t               write_slot_r;
  slot_mask_t               head_slot_r;
  logic       [COUNT_W-1:0] count_r;
  logic       [COUNT_W-1:0] count_nxt;
  logic                     pop;

  assign push_entry = '{row: i_push_row, bit_index: i_push_bit, payload: i_push_payload};

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    logic   entry_clk;
    entry_t stored_n_r;

    zf_clock_gate u_gate (
      .i_clk(i_clk),
      .i_en (i_push && write_slot_r[i]),
      .o_clk(entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      stored_n_r <= ~push_entry;
    end

    assign entries[i] = ~stored_n_r;
  end

  always_comb begin
    head = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (head_slot_r[i]) head |= entries[i];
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
    if (!i_rst_n) begin
      write_slot_r <= slot_mask_t'(1);
      head_slot_r  <= slot_mask_t'(1);
      count_r      <= '0;
    end else begin
      if (i_push) write_slot_r <= {write_slot_r[DEPTH-2:0], write_slot_r[DEPTH-1]};
      if (pop) head_slot_r <= {head_slot_r[DEPTH-2:0], head_slot_r[DEPTH-1]};
      count_r <= count_nxt;
    end
  end

  // ==========================================================================
  // Read-modify-write
  // ==========================================================================

  // The read is issued only when the macro is free in this cycle and the
  // next, so the write follows at once and takes the data straight from the
  // macro output. The head leaves the storage with the read. A new head on
  // the same macro row with another bit is merged into the write mask and
  // leaves with the write.

  state_e     state_r;
  logic       issue;
  logic       merge;
  logic       merged_r;
  logic       merged_one_r;
  logic       merged_payload_r;
  macro_row_t flip_row_r;
  piece_bit_t flip_bit_r;
  logic       flip_payload_r;

  assign issue = (state_r == ST_IDLE) && (count_r != '0) && !i_busy && !i_busy_next;
  assign merge = (state_r == ST_WRITE) && (count_r != '0) && (head.row == flip_row_r) &&
      (head.bit_index != flip_bit_r);
  assign pop = issue || merge;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= ST_IDLE;
      merged_r <= 1'b0;
    end else begin
      state_r  <= issue ? ST_WRITE : ST_IDLE;
      merged_r <= merge;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      flip_row_r     <= head.row;
      flip_bit_r     <= head.bit_index;
      flip_payload_r <= head.payload;
    end
    if (merge) begin
      merged_one_r     <= i_rdata[head.bit_index];
      merged_payload_r <= head.payload;
    end
  end

  // ==========================================================================
  // Macro port
  // ==========================================================================

  // Flip mask from predecoded bit halves
  localparam int HALF_W = 3;
  localparam int HALF_N = 1 << HALF_W;

  logic [PIECE_W-1:0] flip_mask;
  logic [ HALF_N-1:0] first_hi;
  logic [ HALF_N-1:0] first_lo;
  logic [ HALF_N-1:0] second_hi;
  logic [ HALF_N-1:0] second_lo;

  always_comb begin
    first_hi                                     = '0;
    first_lo                                     = '0;
    second_hi                                    = '0;
    second_lo                                    = '0;
    first_hi[flip_bit_r[2*HALF_W-1:HALF_W]]      = 1'b1;
    first_lo[flip_bit_r[HALF_W-1:0]]             = 1'b1;
    second_hi[head.bit_index[2*HALF_W-1:HALF_W]] = merge;
    second_lo[head.bit_index[HALF_W-1:0]]        = 1'b1;
    for (int b = 0; b < PIECE_W; b++) begin
      flip_mask[b] = (first_hi[b/HALF_N] && first_lo[b%HALF_N]) ||
          (second_hi[b/HALF_N] && second_lo[b%HALF_N]);
    end
  end

  assign o_ram_en       = issue || (state_r == ST_WRITE);
  assign o_ram_we       = (state_r == ST_WRITE);
  assign o_ram_row      = (state_r == ST_WRITE) ? flip_row_r : head.row;
  assign o_ram_wdata    = i_rdata ^ flip_mask;
  assign o_merge        = merge;

  // A merged flip is counted in the cycle after its write, so a class
  // reports at most one flip a cycle.
  assign o_land         = (state_r == ST_WRITE) || merged_r;
  assign o_land_one     = merged_r ? merged_one_r : i_rdata[flip_bit_r];
  assign o_land_payload = merged_r ? merged_payload_r : flip_payload_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    a_depth :
    assert (DEPTH >= 2)
    else $fatal(1, "zf_flip_queue: the ring needs a depth of at least 2");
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

  a_report_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) merged_r |-> (state_r != ST_WRITE))
  else $error("zf_flip_queue: merged flip reported in a write cycle");

  a_slots_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(
    write_slot_r
  ) && $onehot(
    head_slot_r
  ))
  else $error("zf_flip_queue: ring pointer not one-hot");

  a_push_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !$isunknown(
    {i_push_row, i_push_bit, i_push_payload}
  ))
  else $error("zf_flip_queue: unknown flip address");
`endif

endmodule
