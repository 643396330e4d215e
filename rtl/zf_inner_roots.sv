// ============================================================================
// zf_inner_roots.sv
// Roots to error degrees, acceptance and ordering
// ============================================================================

module zf_inner_roots
  import zf_pkg::*;
  import zf_gf10_pkg::*;
  import zf_gf10_tab_pkg::*;
  import zf_inner_pkg::*;
(
  input  logic      i_clk,
  input  logic      i_check_en,
  input  solution_t i_solution,
  input  side_t     i_side,
  output in_dec_t   o_dec
);

  localparam int SLOTS = IN_T;
  localparam gf10_log_t DEG_LIMIT = gf10_log_t'(IN_N);

  // Side information still needed after the roots are formed
  typedef struct packed {
    logic cw_valid;
    logic limit;
    logic length_ok;
    len_t length;
  } late_side_t;

  // ==========================================================================
  // Stage 1: roots from the solution set
  // ==========================================================================

  // Every root is a^d = a^(log A - log B - offset). B is 1 except for the
  // quartic transform, where the root is (rho + 1/V) / L1 for a solution V.

  gf10_t             rho_power   [IN_M];
  gf10_t [SLOTS-1:0] member;
  gf10_t [SLOTS-1:0] rho_member;
  gf10_t             rho_x0;
  gf10_t             rho_k1;
  gf10_t             rho_k2;
  gf10_t [SLOTS-1:0] numerator;
  gf10_t [SLOTS-1:0] denominator;
  free_t             free_needed;
  logic              solved;

  always_comb begin
    member[0] = i_solution.x0;
    member[1] = i_solution.x0 ^ i_solution.k1;
    member[2] = i_solution.x0 ^ i_solution.k2;
    member[3] = i_solution.x0 ^ i_solution.k1 ^ i_solution.k2;

    // rho times each member, from three products by linearity. The products
    // are sums of rho a^j, which are formed while the solution is read out,
    // to keep the late operand off the multiplier tree.
    for (int j = 0; j < IN_M; j++) begin
      rho_power[j] = gf10_mul(i_side.root_term, GF10_POWER[j]);
    end
    rho_x0        = gf10_linear(i_solution.x0, rho_power);
    rho_k1        = gf10_linear(i_solution.k1, rho_power);
    rho_k2        = gf10_linear(i_solution.k2, rho_power);
    rho_member[0] = rho_x0;
    rho_member[1] = rho_x0 ^ rho_k1;
    rho_member[2] = rho_x0 ^ rho_k2;
    rho_member[3] = rho_x0 ^ rho_k1 ^ rho_k2;

    case (i_side.length)
      len_t'(1): free_needed = free_t'(0);
      len_t'(2): free_needed = free_t'(1);
      default:   free_needed = free_t'(2);
    endcase
    solved = i_solution.consistent && (i_solution.free == free_needed);

    for (int i = 0; i < SLOTS; i++) begin
      numerator[i]   = member[i];
      denominator[i] = gf10_t'(1);
    end
    case (i_side.kind)
      KIND_THREE: begin
        // The kernel member 0 stands for the extra root of the depressed form
        for (int i = 0; i < SLOTS - 1; i++) begin
          numerator[i] = i_side.root_term ^ member[i+1];
        end
        numerator[SLOTS-1] = gf10_t'(1);
      end
      KIND_MOBIUS: begin
        for (int i = 0; i < SLOTS; i++) begin
          numerator[i]   = gf10_t'(1) ^ rho_member[i];
          denominator[i] = member[i];
        end
      end
      default: ;
    endcase
  end

  gf10_t           [SLOTS-1:0] s1_numerator_r;
  gf10_t           [SLOTS-1:0] s1_denominator_coordinates_r;
  logic                        s1_solved_r;
  late_side_t                  s1_side_r;
  gf10_log_parts_t             s1_offset_r;

  // The denominator is ready early, so its change of basis is taken here
  always_ff @(posedge i_clk) begin
    s1_numerator_r <= numerator;
    for (int i = 0; i < SLOTS; i++) begin
      s1_denominator_coordinates_r[i] <= gf10_to_subfield(denominator[i]);
    end
    s1_solved_r <= solved;
    s1_side_r <= '{
      cw_valid: i_side.cw_valid,
      limit: i_side.limit,
      length_ok: i_side.length_ok,
      length: i_side.length
    };
    s1_offset_r <= gf10_log_parts(i_side.scale);
  end

  // ==========================================================================
  // Stage 2: logarithms
  // ==========================================================================

  // The six parts of numerator, denominator and offset meet in a chain of
  // four carry-save levels, so stage 3 starts with one carry-propagate add.
  // Parts join in the order they arrive: the offset from registers, then
  // the denominator, whose change of basis was taken in stage 1, and the
  // numerator last. The fine part of the numerator, the latest, passes a
  // single level.
  function automatic gf10_log_csa_t degree_pair(
    gf10_log_parts_t numerator_log, gf10_log_parts_t denominator_log, gf10_log_parts_t offset_log);
    gf10_log_csa_t early;
    gf10_log_csa_t middle;
    gf10_log_csa_t late;
    early  = log_csa(~offset_log.coarse, ~offset_log.fine, ~denominator_log.coarse);
    middle = log_csa(early.sum, early.carry, ~denominator_log.fine);
    late   = log_csa(middle.sum, middle.carry, numerator_log.coarse);
    return log_csa(late.sum, late.carry, numerator_log.fine);
  endfunction

  gf10_log_parts_t [SLOTS-1:0] numerator_parts;
  gf10_log_parts_t [SLOTS-1:0] denominator_parts;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      numerator_parts[i]   = gf10_log_parts(s1_numerator_r[i]);
      denominator_parts[i] = gf10_log_subfield(s1_denominator_coordinates_r[i]);
    end
  end

  gf10_log_csa_t [SLOTS-1:0] s2_degree_r;
  logic                      s2_solved_r;
  late_side_t                s2_side_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      s2_degree_r[i] <= degree_pair(numerator_parts[i], denominator_parts[i], s1_offset_r);
    end
    s2_solved_r <= s1_solved_r;
    s2_side_r   <= s1_side_r;
  end

  // ==========================================================================
  // Stage 3: degrees, range, acceptance and ascending order
  // ==========================================================================

  // Unused slots sort last as all ones, then read as zero. Every pair is
  // compared at once and each degree goes to the place of its rank, which
  // is shallower than a network of exchanges. Ties, which only unused
  // slots can have, go by slot index.

  typedef gf10_log_t [SLOTS-1:0] degrees_t;
  typedef logic [$clog2(SLOTS)-1:0] rank_t;

  degrees_t             degree;
  logic                 in_range;
  logic                 accept;
  degrees_t             value;
  rank_t    [SLOTS-1:0] rank;
  degrees_t             order;
  in_dec_t              dec;

  always_comb begin
    in_range = 1'b1;
    for (int i = 0; i < SLOTS; i++) begin
      degree[i] = log_resolve(s2_degree_r[i]);
      if ((len_t'(i) < s2_side_r.length) && (degree[i] >= DEG_LIMIT)) in_range = 1'b0;
    end
    accept = s2_side_r.cw_valid && s2_side_r.length_ok
          && (s2_side_r.length == '0 || (s2_solved_r && in_range))
          && !(s2_side_r.limit && s2_side_r.length == len_t'(IN_T));

    for (int i = 0; i < SLOTS; i++) begin
      value[i] = (len_t'(i) < s2_side_r.length) ? degree[i] : '1;
    end
    for (int i = 0; i < SLOTS; i++) begin
      rank[i] = '0;
      for (int j = 0; j < SLOTS; j++) begin
        if ((j != i) && ((value[j] < value[i]) || ((value[j] == value[i]) && (j < i)))) begin
          rank[i] = rank[i] + 1'b1;
        end
      end
    end
    order = '0;
    for (int place = 0; place < SLOTS; place++) begin
      for (int i = 0; i < SLOTS; i++) begin
        if (rank[i] == rank_t'(place)) order[place] = order[place] | value[i];
      end
    end

    dec.ok    = accept;
    dec.count = accept ? s2_side_r.length : '0;
    for (int i = 0; i < SLOTS; i++) begin
      dec.pos[i] = (accept && len_t'(i) < s2_side_r.length) ? in_deg_t'(order[i]) : '0;
    end
  end

  in_dec_t s3_dec_r;

  always_ff @(posedge i_clk) begin
    s3_dec_r <= dec;
  end

  assign o_dec = s3_dec_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_accept_length :
  assert property (@(posedge i_clk) disable iff (!i_check_en) s3_dec_r.ok |-> s3_dec_r.count <= 3'(IN_T));
`endif

endmodule
