// ============================================================================
// zf_inner_pkg.sv
// Types shared by the inner decode engine stages
// ============================================================================

package zf_inner_pkg;

  import zf_pkg::*;
  import zf_gf10_pkg::*;

  localparam int LEN_W = 3;  // BM length 0..7
  localparam int FREE_W = 2;  // kernel dimension 0..2

  typedef logic [LEN_W-1:0] len_t;
  typedef logic [FREE_W-1:0] free_t;

  // Form of the affine equation that the solver is given
  typedef enum logic [2:0] {
    KIND_NONE,   // length 0 or no decode
    KIND_ONE,    // Z = L1
    KIND_TWO,    // Z^2 + L1 Z = L0 L2
    KIND_THREE,  // kernel of the depressed cubic
    KIND_FOUR,   // quartic with L1 = 0, in Z
    KIND_MOBIUS  // quartic with L1 != 0, in V
  } kind_t;

  // Affine equation c4 v^4 + c2 v^2 + c1 v = c0
  typedef struct packed {
    gf10_t c4;
    gf10_t c2;
    gf10_t c1;
    gf10_t c0;
  } equation_t;

  // The same equation as the solver is given: column j of the matrix is the
  // image of a^j, and the right-hand side is c0
  typedef struct packed {
    gf10_t [IN_M-1:0] column;
    gf10_t            c0;
  } affine_t;

  // Side information that runs beside the solver
  typedef struct packed {
    logic  cw_valid;
    logic  limit;      // iteration limit: refuse length 4
    logic  length_ok;  // length <= 4 and degree = length
    len_t  length;
    kind_t kind;
    gf10_t root_term;  // L1 for KIND_THREE, sqrt(L1 L3) for KIND_MOBIUS
    gf10_t scale;      // L0, or L1 for KIND_MOBIUS
  } side_t;

  // Solution set x0 + span(k1, k2) of the affine equation
  typedef struct packed {
    logic  consistent;
    free_t free;
    gf10_t x0;
    gf10_t k1;
    gf10_t k2;
  } solution_t;

endpackage
