// ============================================================================
// zf_xupd_pkg.sv
// Crossing update types and map constants
// ============================================================================

package zf_xupd_pkg;
  import zf_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int IN_POS = IN_T;  // positions per inner decode
  localparam int OUT_POS = OUT_T;  // positions per outer decode
  localparam int IN_ITEMS = INNER_ENGINES * IN_POS;  // 16 per inner group
  localparam int OUT_ITEMS = OUT_POS;  // 8 per outer decode
  localparam int CLASS_W = 6;
  localparam int QROW_W = 7;  // piece rows within a block, 0..78
  localparam int TARGET_W = 8;  // crossing codeword, inner or outer
  localparam int DEGREE_W = 12;  // crossing degree, inner or outer
  localparam int BUDGET_W = 6;  // per-class flip count, 0..32
  localparam int GROUP_W = 6;  // per-group crossing count, 0..GROUP_BUDGET_*
  localparam int BANKS = FLIP_PORTS;  // flip store banks, one per port
  localparam int IN_QUEUE_ROWS = (2 * INNER_CAP + BANKS - 1) / BANKS;  // two inner halves
  // One outer half at most: closed-form decodes of up to 3 positions and
  // CHIEN_BUDGET decodes of up to OUT_POS, 272 positions
  localparam int OUT_CLOSED_POS = 3;
  localparam int OUT_HALF_FLIPS = (OUT_CW - CHIEN_BUDGET) * OUT_CLOSED_POS + CHIEN_BUDGET * OUT_POS;
  localparam int OUT_QUEUE_ROWS = (OUT_HALF_FLIPS + BANKS - 1) / BANKS;
  localparam int OUT_INDEX_W = $clog2(OUT_GROUP_CW);  // outer codeword within its group
  localparam int IN_INDEX_W = $clog2(IN_GROUP_CW);  // inner codeword within its group

  // ==========================================================================
  // Map constants
  // ==========================================================================

  localparam int STREAM_W = 18;  // payload stream index n, 0..244735
  localparam int ROW_P_W = 15;  // row bit p, 0..32639
  localparam int CLASS_SUM_W = 10;  // 42 r + (p >> 6), 0..803
  localparam int ROW_CLASS_OFF = 42;  // 510 mod 52
  localparam int ROW_PIECE_ROWS = 9;  // 510 div 52
  localparam int IN_PAYLOAD_DEG = IN_PAR;  // inner degrees below are parity
  localparam int IN_TOP_DEG = IN_N - 1;  // 995
  localparam int OUT_TOP_DEG = OUT_N - 1;  // 3919
  localparam int STORE_PIECE_ROWS = RX_DELAY * PIECES / RX_MACROS;  // 255

  // ==========================================================================
  // Types
  // ==========================================================================

  // One mapped position, before the lane base is applied
  typedef struct packed {
    logic [CLASS_W-1:0]  class_index;
    logic [QROW_W-1:0]   qrow;
    piece_bit_t          bit_index;
    logic                crosses;
    logic [TARGET_W-1:0] target;
    logic [DEGREE_W-1:0] degree;
  } map_item_t;

  // One accepted position on its way to the item queue
  typedef struct packed {
    lane_t               lane;
    flip_req_t           flip;
    logic                crosses;
    logic [TARGET_W-1:0] target;
    logic [DEGREE_W-1:0] degree;
  } drain_item_t;

  // Accepted crossing on its way to a group port, with a^degree in the
  // field of the crossing codeword
  typedef struct packed {
    lane_t               lane;
    logic [TARGET_W-1:0] target;
    logic [DEGREE_W-1:0] power;
  } cross_item_t;

  // Entry of a group FIFO, the codeword given by its index within the group
  typedef struct packed {
    lane_t                 lane;
    logic [IN_INDEX_W-1:0] index;
    logic [DEGREE_W-1:0]   degree;
  } group_entry_t;

endpackage
