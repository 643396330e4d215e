// ============================================================================
// zf_outer_pkg.sv
// Types shared by the outer decoder submodules
// ============================================================================

package zf_outer_pkg;

  import zf_pkg::*;
  import zf_gf_pow_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int LEN_W = 4;  // BM length 0..15
  localparam int CLOSED_MAX = 3;  // closed-form degrees 1..3
  localparam int READS = SCHED_KES_READS;  // solver reads of a half
  localparam int READ_W = SCHED_KES_W;
  localparam int JOB_W = 5;  // 0..16 jobs
  localparam int DEFER_W = 6;  // 0..48 deferrals
  localparam int CHIEN_CYCLES = OUTER_ROUND_CYCLES;  // ceil(3920 / 128)
  localparam int CHIEN_LAST_K = OUT_N - (CHIEN_CYCLES - 1) * CHIEN_WIDTH;  // 80
  localparam int CHIEN_ROUNDS = CHIEN_BUDGET / CHIEN_ENGINES;  // 4
  localparam int ROUND_W = 2;
  localparam int CYCLE_W = 5;
  localparam int GROUP_W = 8;  // positions per root record
  localparam int GROUPS = CHIEN_WIDTH / GROUP_W;  // 16
  localparam int GROUP_IW = 4;
  localparam int RECORDS = OUT_T;
  localparam int GE_ROWS = OUT_M + 1;  // 12 basis rows and the affine row

  // ==========================================================================
  // Locators and buffered work
  // ==========================================================================

  typedef gf12_t [OUT_T:0] locator_t;  // coefficient i at index i
  typedef gf12_t [CLOSED_MAX:0] short_locator_t;

  typedef struct packed {
    logic [1:0]     len;
    short_locator_t lambda;
  } closed_entry_t;

  typedef struct packed {
    out_cw_t          cw;
    logic [LEN_W-1:0] len;
    locator_t         lambda;
  } chien_job_t;

  // ==========================================================================
  // Chien root records
  // ==========================================================================

  // Hits of one group of eight positions in one search cycle
  typedef struct packed {
    logic [CYCLE_W-1:0]  cycle;
    logic [GROUP_IW-1:0] group;
    logic [GROUP_W-1:0]  mask;
    logic [3:0]          found;  // hits in the mask
  } root_record_t;

  typedef struct packed {
    logic                       valid;
    out_cw_t                    cw;
    logic [LEN_W-1:0]           len;
    logic [3:0]                 used;      // records written, 0..8
    logic                       overflow;  // more than 8 hit groups
    root_record_t [RECORDS-1:0] records;
    logic [RECORDS-1:0][4:0]    base;      // hits in the records below
    logic [4:0]                 total;     // hits in all records
  } chien_result_t;

  // Listed result of one Chien job, positions ascending and zero past count
  typedef struct packed {
    logic                 accept;
    out_cw_t              cw;
    logic [3:0]           count;
    out_deg_t [OUT_T-1:0] pos;
  } chien_dec_t;

  // ==========================================================================
  // Gaussian elimination rows of the closed-form solver
  // ==========================================================================

  // Every row keeps image = A * tag + affine * b
  typedef struct packed {
    logic  affine;
    gf12_t tag;
    gf12_t image;
  } ge_row_t;

  typedef ge_row_t [GE_ROWS-1:0] ge_rows_t;

  // Pivot rows of one stage, one-hot over the basis rows: the lowest row
  // holding the first bit, the second bit, or exactly one of the two
  typedef struct packed {
    logic [OUT_M-1:0] low;
    logic [OUT_M-1:0] clear;
    logic [OUT_M-1:0] flip;
  } ge_select_t;

  function automatic logic [OUT_M-1:0] lowest_row(logic [OUT_M-1:0] candidate);
    logic [OUT_M-1:0] select;
    for (int r = 0; r < OUT_M; r++) begin
      select[r] = candidate[r] && !(|(candidate & ((OUT_M'(1) << r) - 1'b1)));
    end
    return select;
  endfunction

  function automatic ge_select_t ge_select(ge_rows_t rows, logic [OUT_M-1:0] pivoted, int low);
    logic       [OUT_M-1:0] candidate_low;
    logic       [OUT_M-1:0] candidate_clear;
    logic       [OUT_M-1:0] candidate_flip;
    ge_select_t             select;
    for (int r = 0; r < OUT_M; r++) begin
      candidate_low[r]   = !pivoted[r] && rows[r].image[low];
      candidate_clear[r] = !pivoted[r] && rows[r].image[low+1];
      candidate_flip[r]  = !pivoted[r] && (rows[r].image[low+1] ^ rows[r].image[low]);
    end
    select.low   = lowest_row(candidate_low);
    select.clear = lowest_row(candidate_clear);
    select.flip  = lowest_row(candidate_flip);
    return select;
  endfunction

  // ==========================================================================
  // General multiplier
  // ==========================================================================

  // Same product as zf_pkg::gf12_mul, formed by two Karatsuba levels
  // (12 = 2 x 6, 6 = 2 x 3), which takes about a fifth fewer cells.
  function automatic logic [4:0] poly3_mul(logic [2:0] a, logic [2:0] b);
    logic [4:0] result;
    result = '0;
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 3; j++) result[i+j] ^= a[i] & b[j];
    end
    return result;
  endfunction

  function automatic logic [10:0] poly6_mul(logic [5:0] a, logic [5:0] b);
    logic [4:0] low;
    logic [4:0] high;
    logic [4:0] middle;
    low    = poly3_mul(a[2:0], b[2:0]);
    high   = poly3_mul(a[5:3], b[5:3]);
    middle = poly3_mul(a[2:0] ^ a[5:3], b[2:0] ^ b[5:3]) ^ low ^ high;
    return 11'(low) ^ (11'(middle) << 3) ^ (11'(high) << 6);
  endfunction

  function automatic gf12_t gf12_mul_karatsuba(gf12_t a, gf12_t b);
    logic [       10:0] low;
    logic [       10:0] high;
    logic [       10:0] middle;
    logic [2*OUT_M-2:0] product;
    low = poly6_mul(a[5:0], b[5:0]);
    high = poly6_mul(a[11:6], b[11:6]);
    middle = poly6_mul(a[5:0] ^ a[11:6], b[5:0] ^ b[11:6]) ^ low ^ high;
    product = (2 * OUT_M - 1)'(low) ^ ((2 * OUT_M - 1)'(middle) << 6)
        ^ ((2 * OUT_M - 1)'(high) << 12);
    for (int i = 2 * OUT_M - 2; i >= OUT_M; i--) begin
      if (product[i]) product ^= (2 * OUT_M - 1)'(OUT_PRIM) << (i - OUT_M);
    end
    return product[OUT_M-1:0];
  endfunction

  // ==========================================================================
  // Linear field maps
  // ==========================================================================

  function automatic gf12_t gf12_square(gf12_t a);
    gf12_t result;
    result = '0;
    for (int i = 0; i < OUT_M; i++) begin
      if (a[i]) result ^= GF12_EXP[2*i];
    end
    return result;
  endfunction

  // a^(2^k) as one linear map, for k up to 3
  function automatic gf12_t gf12_frobenius(gf12_t a, int k);
    gf12_t result;
    result = '0;
    for (int i = 0; i < OUT_M; i++) begin
      if (a[i]) result ^= GF12_EXP[i<<k];
    end
    return result;
  endfunction

  // S_j for any j from 1 to 2t, even ones by repeated squaring
  function automatic gf12_t syndrome_at(out_syn_t syn, int j);
    int odd;
    int squares;
    odd     = j;
    squares = 0;
    for (int n = 0; n < 4; n++) begin
      if ((odd & 1) == 0) begin
        odd     = odd >> 1;
        squares = squares + 1;
      end
    end
    return gf12_frobenius(syn[(odd-1)>>1], squares);
  endfunction

endpackage
