// ============================================================================
// zf_pkg.sv
// Shared parameters, types and field arithmetic
// ============================================================================

package zf_pkg;

  // The constant columns are aligned by hand.
  // verilog_format: off

  // ==========================================================================
  // Frame
  // ==========================================================================

  localparam int WORD_W        = 320;
  localparam int ROW_WORDS     = 102;
  localparam int ROW_BITS      = 32640;
  localparam int FRAME_ROWS    = 4;
  localparam int BLOCK_ROWS    = 8;
  localparam int FRAME_WORDS   = FRAME_ROWS * ROW_WORDS;  // 408
  localparam int BLOCK_WORDS   = BLOCK_ROWS * ROW_WORDS;  // 816
  localparam int PAYLOAD_BITS  = 30592;                   // per row, overhead included
  localparam int OUTER_PAR_P   = 30592;                   // first outer parity bit of a row
  localparam int INNER_PAR_P   = 31360;                   // first inner parity bit of a row
  localparam int PAYLOAD_WORDS = 96;                      // words 0..95 hold payload bits
  localparam int FAS_BITS      = 48;

  localparam logic [47:0] FAS_PATTERN = 48'hF6F6F6_282828;

  localparam int ROW_W   = 3;
  localparam int WORDI_W = 7;

  typedef logic [WORD_W-1:0] word_t;

  // ==========================================================================
  // Codes
  // ==========================================================================

  localparam int IN_M     = 10;
  localparam int IN_N     = 996;
  localparam int IN_K     = 956;
  localparam int IN_T     = 4;
  localparam int IN_PAR   = 40;
  localparam int IN_CW    = 256;
  localparam int IN_COLS  = 956;

  localparam int OUT_M    = 12;
  localparam int OUT_N    = 3920;
  localparam int OUT_K    = 3824;
  localparam int OUT_T    = 8;
  localparam int OUT_PAR  = 96;
  localparam int OUT_CW   = 64;                           // per block, 8 per row

  localparam logic [IN_M:0]  IN_PRIM  = 11'h409;          // x^10 + x^3 + 1
  localparam logic [OUT_M:0] OUT_PRIM = 13'h1053;         // x^12 + x^6 + x^4 + x + 1

  // Generator polynomials, bit i is the coefficient of x^i
  localparam logic [IN_PAR:0]  IN_GEN  = 41'h182_EBE9_1E9B;
  localparam logic [OUT_PAR:0] OUT_GEN = 97'h1_B946_268E_6527_C3E1_CD4B_A01D;

  typedef logic [IN_M-1:0]  gf10_t;
  typedef logic [OUT_M-1:0] gf12_t;

  // Odd syndromes only: index s holds S_(2s+1)
  typedef gf10_t [IN_T-1:0]  in_syn_t;                    // 40 bits
  typedef gf12_t [OUT_T-1:0] out_syn_t;                   // 96 bits

  typedef logic [9:0]  in_deg_t;                          // 0..995
  typedef logic [11:0] out_deg_t;                         // 0..3919
  typedef logic [7:0]  in_cw_t;                           // 0..255
  typedef logic [5:0]  out_cw_t;                          // 0..63

  // ==========================================================================
  // Receive store
  // ==========================================================================

  localparam int RX_DELAY    = 2652;                      // words, 26 rows
  localparam int PIECE_W     = 64;
  localparam int PIECES      = 5;
  localparam int RX_MACROS   = 52;
  localparam int MACRO_DEPTH = 256;
  localparam int TX_MACROS   = 15;
  localparam int RX_ADDR_W   = 12;

  typedef logic [RX_ADDR_W-1:0] rx_addr_t;                // 0..2651
  typedef logic [5:0]           macro_t;                  // 0..51
  typedef logic [7:0]           macro_row_t;              // 0..255
  typedef logic [5:0]           piece_bit_t;              // 0..63

  // ==========================================================================
  // Schedule
  // ==========================================================================

  localparam int SLOT_WORDS      = 136;
  localparam int SLOTS_PER_BLOCK = 6;
  localparam int MAX_ITER        = 6;
  localparam int LIMIT_ITERS     = 2;                     // inner decodes of 4 refused up to here
  localparam int LIMIT_ERRORS    = 3;
  localparam int CHIEN_BUDGET    = 16;
  localparam int FLIP_BUDGET_IN  = 20;
  localparam int FLIP_BUDGET_OUT = 13;
  localparam int FLIP_ROUND_IN   = 8;                     // per class and 32 inner codewords
  localparam int FLIP_ROUND_OUT  = 8;                     // per class and 4 Chien decodes
  localparam int INNER_CAP       = 160;                   // corrected bits per inner half
  localparam int INNER_ENGINES   = 4;
  localparam int CHIEN_ENGINES   = 4;
  localparam int CHIEN_WIDTH     = 128;                   // positions per cycle and engine
  localparam int UPDATE_PORTS    = 8;                     // syndrome increments per bank and cycle
  localparam int FLIP_PORTS      = 8;                     // flip requests per cycle
  localparam int FLIP_QUEUE_DEPTH = 4;                    // queue entries per macro engine

  // Update groups. Outer group g holds the outer codewords with cw mod 8 = g
  // and inner group g the inner codewords 32g to 32g+31, so the crossings of
  // one codeword of either code spread evenly over the other code's groups.
  localparam int UPD_GROUPS      = 8;
  localparam int OUT_GROUP_CW    = OUT_CW / UPD_GROUPS;    // 8
  localparam int IN_GROUP_CW     = IN_CW / UPD_GROUPS;     // 32
  localparam int GROUP_RATE      = 2;                      // codeword writes per group port and cycle
  localparam int GROUP_BUDGET_IN  = 16;                    // crossings per outer group and inner half
  localparam int GROUP_BUDGET_OUT = 12;                    // crossings per inner group and outer half
  localparam int SCHED_GROUPS    = IN_CW / INNER_ENGINES;  // inner reads per half
  localparam int KES_RATE        = 4;                      // outer codewords per solver read cycle
  localparam int SCHED_KES_READS = OUT_CW / KES_RATE;      // solver reads per half
  localparam int SCHED_DONE_WAIT = 1;                      // zf_outer done to a settled busy

  // Scheduler counter and index widths, at least one bit at reduced sizes
  localparam int SCHED_GROUP_W     = (SCHED_GROUPS > 1) ? $clog2(SCHED_GROUPS) : 1;
  localparam int SCHED_KES_W      = (SCHED_KES_READS > 1) ? $clog2(SCHED_KES_READS) : 1;
  localparam int SCHED_IN_COUNT_W  = $clog2(IN_CW + 1);    // inner codewords not clean
  localparam int SCHED_OUT_COUNT_W = $clog2(OUT_CW + 1);   // outer codewords not clean

  typedef logic [2:0] iter_t;                             // 1..6
  typedef logic       lane_t;

  // ==========================================================================
  // Tags and settings carried with aligned words
  // ==========================================================================

  localparam int OFFSET_W      = 9;                       // window offsets 0..319
  localparam int MFAS_W        = 8;
  localparam int LOF_TIME_W    = 16;
  localparam int ALIGN_LATENCY = 7;                       // zf_rx_align, input to aligned word
  localparam int BUFCTL_LATENCY = 4;                      // zf_bufctl, write word to read word
  localparam int XUPD_CLEAR_LATENCY = 4;                  // zf_xupd, decode result to clear, queues empty
  localparam int XUPD_FLIP_LATENCY  = 6;                  // zf_xupd, decode result to flip, queues empty
  localparam int XUPD_INC_LATENCY   = 6;                  // zf_xupd, decode result to increment, queues empty
  localparam int MAP_LATENCY   = 3;                       // zf_rx_map, aligned word to o_word_valid
  localparam int INNER_LATENCY = 12;                      // zf_inner, codeword group to decode result
  localparam int OUTER_COMMIT_GAP  = 14;                  // zf_outer, last solver read to commit start, at least
  localparam int OUTER_FIRST_DEC   = 20;                  // zf_outer, commit start to first decode, at least
  localparam int OUTER_DONE_LATENCY = 130;                // zf_outer, commit start to o_done, at most
  localparam int OUTER_SEARCH_START = 15;                 // zf_outer, fourth Chien job's read to first search
  localparam int OUTER_ROUND_CYCLES = 31;                 // zf_outer, search cycles of a Chien round of CHIEN_ENGINES jobs
  localparam int OUTER_ROUND_DEC    = 6;                  // zf_outer, last search cycle of a round to its first decode, at most
  localparam int TX_LATENCY    = 4;                       // zf_tx, client word k+816 to line word k

  // ==========================================================================
  // Worst-case halves at full rate
  // ==========================================================================

  // Group port writes after the first one of a full group budget
  localparam int SCHED_IN_DRAIN    = (GROUP_BUDGET_IN + GROUP_RATE - 1) / GROUP_RATE - 1;
  localparam int SCHED_OUT_DRAIN   = (GROUP_BUDGET_OUT + GROUP_RATE - 1) / GROUP_RATE - 1;

  // Cycles from a half's step to its evaluation, at most
  localparam int SCHED_INNER_BOUND = 1 + SCHED_GROUPS + INNER_LATENCY + 1 + XUPD_INC_LATENCY
                                   + SCHED_IN_DRAIN + 1 + SCHED_KES_READS + 1;         // 109
  localparam int SCHED_OUTER_BOUND = OUTER_DONE_LATENCY + XUPD_INC_LATENCY + SCHED_OUT_DRAIN
                                   + SCHED_DONE_WAIT + 1;                              // 143

  localparam int APB_ADDR_W = 12;

  typedef struct packed {
    logic [ROW_W-1:0]   row;                              // block row 0..7
    logic [WORDI_W-1:0] word;                             // 0..101
    logic               in_frame;                         // IF and multiframe locked
    logic               relock;                           // first word of a new alignment
  } rx_tag_t;

  typedef struct packed {
    logic  decode_en;
    iter_t iterations;
  } dec_cfg_t;

  // ==========================================================================
  // Decode path transactions
  // ==========================================================================

  // One inner decode result, positions valid below count
  typedef struct packed {
    logic                 ok;
    logic [2:0]           count;
    in_deg_t [IN_T-1:0]   pos;
  } in_dec_t;

  // Side information that travels with a group of four inner codewords
  typedef struct packed {
    lane_t      lane;
    iter_t      iter;
    logic [5:0] group;                                    // codewords 4*group .. 4*group+3
    logic       last;                                     // last group of the half
  } in_tag_t;

  // One outer decode result, positions valid below count
  typedef struct packed {
    lane_t                 lane;
    out_cw_t               cw;
    logic [3:0]            count;
    out_deg_t [OUT_T-1:0]  pos;
  } out_dec_t;

  // Syndrome increment to one codeword of a lane bank
  typedef struct packed {
    lane_t   lane;
    in_cw_t  cw;
    in_syn_t inc;
  } in_inc_t;

  typedef struct packed {
    lane_t    lane;
    out_cw_t  cw;
    out_syn_t inc;
  } out_inc_t;

  // Block tags. A block takes the next tag in admission order when its first
  // half starts, so the blocks in flight and in the store never share one.
  localparam int BLK_TAGS      = 4;
  localparam int FLIP_ACCEPT_W = 5;                       // flips accepted per tag and cycle

  typedef logic [1:0] blk_tag_t;                          // decoded blocks in order, modulo 4

  // Single-bit correction of the receive store
  typedef struct packed {
    blk_tag_t   tag;                                      // block of the flip
    macro_t     macro;
    macro_row_t row;
    piece_bit_t bit_index;
    logic       payload;                                  // counted by the correction counters
  } flip_req_t;

  // Internal error events, one cycle each. Bit order is that of the
  // INT_ERROR register.
  typedef struct packed {
    logic flip_late;                                      // flip pending at its block's first read
    logic queue_full;                                     // push into a full flip engine queue
    logic group_full;                                     // push into a full group FIFO
    logic store_full;                                     // write into a full flip store bank
  } int_err_t;

  // ==========================================================================
  // Counter events, summed by zf_rx_out every cycle
  // ==========================================================================

  // Every macro engine can land two flips in one cycle
  localparam int CORR_EVENT_W = 7;

  typedef struct packed {
    logic [CORR_EVENT_W-1:0] corr_ones;
    logic [CORR_EVENT_W-1:0] corr_zeros;
    logic [MAX_ITER-1:0][5:0] corr_iter;
    logic [8:0]           uncorr_inner;
    logic [6:0]           uncorr_outer;
    logic [5:0]           chien_defer;
    logic [5:0]           flip_defer;
    logic                 blk_decoded;
    logic                 blk_undecoded;
    logic                 blk_cut;
    logic                 blk_clean;
  } cnt_evt_t;

  localparam int CNT_CORR_ONES     = 0;
  localparam int CNT_CORR_ZEROS    = 1;
  localparam int CNT_UNCORR_INNER  = 2;
  localparam int CNT_UNCORR_OUTER  = 3;
  localparam int CNT_CORR_ITER1    = 4;                   // 4..9 for iterations 1..6
  localparam int CNT_CHIEN_DEFER   = 10;
  localparam int CNT_FLIP_DEFER    = 11;
  localparam int CNT_BLK_DECODED   = 12;
  localparam int CNT_BLK_UNDECODED = 13;
  localparam int CNT_BLK_CUT       = 14;
  localparam int CNT_BLK_CLEAN     = 15;
  localparam int CNT_NUM           = 16;
  localparam int CNT_W             = 32;
  localparam int RX_OUT_LATENCY    = 2;                   // zf_rx_out, read word to client word

  // ==========================================================================
  // Field arithmetic
  // ==========================================================================

  function automatic gf10_t gf10_mul(gf10_t a, gf10_t b);
    logic [2*IN_M-2:0] product;
    product = '0;
    for (int i = 0; i < IN_M; i++) begin
      if (b[i]) product ^= ({{(IN_M - 1) {1'b0}}, a} << i);
    end
    for (int i = 2 * IN_M - 2; i >= IN_M; i--) begin
      if (product[i]) product ^= ({{(IN_M - 2) {1'b0}}, IN_PRIM} << (i - IN_M));
    end
    return product[IN_M-1:0];
  endfunction

  function automatic gf12_t gf12_mul(gf12_t a, gf12_t b);
    logic [2*OUT_M-2:0] product;
    product = '0;
    for (int i = 0; i < OUT_M; i++) begin
      if (b[i]) product ^= ({{(OUT_M - 1) {1'b0}}, a} << i);
    end
    for (int i = 2 * OUT_M - 2; i >= OUT_M; i--) begin
      if (product[i]) product ^= ({{(OUT_M - 2) {1'b0}}, OUT_PRIM} << (i - OUT_M));
    end
    return product[OUT_M-1:0];
  endfunction

  function automatic logic [2:0] out_group(out_cw_t cw);
    return cw[2:0];
  endfunction

  function automatic logic [2:0] in_group(in_cw_t cw);
    return cw[7:5];
  endfunction

  function automatic gf10_t gf10_sqr(gf10_t a);
    return gf10_mul(a, a);
  endfunction

  function automatic gf12_t gf12_sqr(gf12_t a);
    return gf12_mul(a, a);
  endfunction

  // verilog_format: on

endpackage
