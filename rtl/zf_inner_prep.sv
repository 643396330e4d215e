// ============================================================================
// zf_inner_prep.sv
// Locator to affine equation, two stages
// ============================================================================

module zf_inner_prep
  import zf_pkg::*;
  import zf_gf10_pkg::*;
  import zf_gf10_tab_pkg::*;
  import zf_inner_pkg::*;
(
  input  logic             i_clk,
  input  logic             i_check_en,
  input  gf10_t   [IN_T:0] i_locator,
  input  len_t             i_length,
  input  logic             i_cw_valid,
  input  logic             i_limit,
  output affine_t          o_affine,
  output side_t            o_side
);

  // ==========================================================================
  // Stage 1: case and first products
  // ==========================================================================

  // Six multipliers are shared between the cases, so their operands are
  // chosen by the case. The comments give the product of each case.

  localparam int PRODUCTS = 5;
  localparam int KINDS = int'(KIND_MOBIUS) + 1;

  gf10_t                lambda_square0;
  gf10_t                lambda_square1;
  kind_t                kind;
  logic                 length_ok;
  gf10_t [PRODUCTS-1:0] left;
  gf10_t [PRODUCTS-1:0] right;
  gf10_t [PRODUCTS-1:0] product;

  always_comb begin
    lambda_square0 = gf10_square(i_locator[0]);
    lambda_square1 = gf10_square(i_locator[1]);

    case (i_length)
      len_t'(0): length_ok = 1'b1;
      len_t'(1): length_ok = (i_locator[1] != '0);
      len_t'(2): length_ok = (i_locator[2] != '0);
      len_t'(3): length_ok = (i_locator[3] != '0);
      len_t'(4): length_ok = (i_locator[4] != '0);
      default:   length_ok = 1'b0;
    endcase

    case (i_length)
      len_t'(1): kind = KIND_ONE;
      len_t'(2): kind = KIND_TWO;
      len_t'(3): kind = KIND_THREE;
      len_t'(4): kind = (i_locator[1] == '0) ? KIND_FOUR : KIND_MOBIUS;
      default:   kind = KIND_NONE;
    endcase
    if (!length_ok) kind = KIND_NONE;

    // L0 L2, or L1 L3
    left[0]  = (kind == KIND_MOBIUS) ? i_locator[1] : i_locator[0];
    right[0] = (kind == KIND_MOBIUS) ? i_locator[3] : i_locator[2];

    // L1 L2 (three), L0^2 L3 (four), or L1^3
    case (kind)
      KIND_THREE: begin
        left[1]  = i_locator[1];
        right[1] = i_locator[2];
      end
      KIND_MOBIUS: begin
        left[1]  = i_locator[1];
        right[1] = lambda_square1;
      end
      default: begin
        left[1]  = lambda_square0;
        right[1] = i_locator[3];
      end
    endcase

    // L0 L3 (three), L0 L4 (four), or L0 L1^2
    left[2] = i_locator[0];
    case (kind)
      KIND_THREE:  right[2] = i_locator[3];
      KIND_MOBIUS: right[2] = lambda_square1;
      default:     right[2] = i_locator[4];
    endcase

    // L2 L3 and L1^4 L4, quartic transform only
    left[3]  = i_locator[2];
    right[3] = i_locator[3];
    left[4]  = gf10_square(lambda_square1);
    right[4] = i_locator[4];

    for (int i = 0; i < PRODUCTS; i++) begin
      product[i] = gf10_product(left[i], right[i]);
    end
  end

  gf10_t                s1_lambda0_r;
  gf10_t                s1_lambda1_r;
  gf10_t                s1_lambda2_r;
  gf10_t                s1_lambda3_r;
  gf10_t [PRODUCTS-1:0] s1_product_r;
  side_t                s1_side_r;
  logic  [   KINDS-1:0] s1_kind_r;

  always_ff @(posedge i_clk) begin
    s1_lambda0_r        <= i_locator[0];
    s1_lambda1_r        <= i_locator[1];
    s1_lambda2_r        <= i_locator[2];
    s1_lambda3_r        <= i_locator[3];
    s1_product_r        <= product;
    s1_side_r.cw_valid  <= i_cw_valid;
    s1_side_r.limit     <= i_limit;
    s1_side_r.length_ok <= length_ok;
    s1_side_r.length    <= i_length;
    s1_side_r.kind      <= kind;
    s1_kind_r           <= KINDS'(1) << kind;
    s1_side_r.root_term <= '0;
    s1_side_r.scale     <= '0;
  end

  // ==========================================================================
  // Stage 2: second products and the equation
  // ==========================================================================

  gf10_t     rho;
  gf10_t     square0;
  gf10_t     square1;
  gf10_t     second_left;
  gf10_t     second_right;
  gf10_t     second;
  gf10_t     mixed;
  gf10_t     rho_term;
  equation_t equation;
  affine_t   affine;

  always_comb begin
    square0 = gf10_square(s1_lambda0_r);
    square1 = gf10_square(s1_lambda1_r);
    rho     = gf10_root(s1_product_r[0]);

    // L0 (L1 L2 + L0 L3), L0^2 L0 L4, or L0 L1^2 L3^2. The case comes
    // one-hot from its own register, because its decode loads every select
    // ahead of the products.
    if (s1_kind_r[KIND_THREE]) begin
      second_left  = s1_lambda0_r;
      second_right = s1_product_r[1] ^ s1_product_r[2];
    end else if (s1_kind_r[KIND_FOUR]) begin
      second_left  = square0;
      second_right = s1_product_r[2];
    end else begin
      second_left  = s1_product_r[2];
      second_right = gf10_square(s1_lambda3_r);
    end
    second   = gf10_product(second_left, second_right);
    mixed    = gf10_product(s1_product_r[1], s1_product_r[3]);

    // L1^2 L2 + L1^2 rho, as one product
    rho_term = gf10_product(square1, s1_lambda2_r ^ rho);

    equation.c4 = '0;
    equation.c2 = '0;
    equation.c1 = gf10_t'(1);
    equation.c0 = '0;
    if (s1_kind_r[KIND_ONE]) begin
      equation.c0 = s1_lambda1_r;
    end
    if (s1_kind_r[KIND_TWO]) begin
      equation.c2 = gf10_t'(1);
      equation.c1 = s1_lambda1_r;
      equation.c0 = s1_product_r[0];
    end
    if (s1_kind_r[KIND_THREE]) begin
      equation.c4 = gf10_t'(1);
      equation.c2 = square1 ^ s1_product_r[0];
      equation.c1 = second;
    end
    if (s1_kind_r[KIND_FOUR]) begin
      equation.c4 = gf10_t'(1);
      equation.c2 = s1_product_r[0];
      equation.c1 = s1_product_r[1];
      equation.c0 = second;
    end
    if (s1_kind_r[KIND_MOBIUS]) begin
      equation.c4 = second ^ mixed ^ s1_product_r[4];
      equation.c2 = rho_term;
      equation.c1 = square1;
      equation.c0 = s1_lambda0_r;
    end

    // Matrix of the solver
    //
    // The columns are formed here, behind the products, so that the first
    // solver stage starts its eliminations and its look-ahead pivot pick
    // straight from registers.
    for (int j = 0; j < IN_M; j++) begin
      affine.column[j] = gf10_mul(equation.c4, GF10_POWER[4*j]) ^
        gf10_mul(equation.c2, GF10_POWER[2*j]) ^ gf10_mul(equation.c1, GF10_POWER[j]);
    end
    affine.c0 = equation.c0;
  end

  affine_t s2_affine_r;
  side_t   s2_side_r;

  always_ff @(posedge i_clk) begin
    s2_affine_r         <= affine;
    s2_side_r           <= s1_side_r;
    s2_side_r.root_term <= s1_kind_r[KIND_MOBIUS] ? rho : s1_lambda1_r;
    s2_side_r.scale     <= s1_kind_r[KIND_MOBIUS] ? s1_lambda1_r : s1_lambda0_r;
  end

  assign o_affine = s2_affine_r;
  assign o_side   = s2_side_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // One-hot case against the encoded one
  a_kind_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_check_en) s1_kind_r == KINDS'(1) << s1_side_r.kind);

  // The constant term is the product of the scale factors, never zero
  a_constant_term :
  assert property (@(posedge i_clk) disable iff (!i_check_en) i_cw_valid |-> i_locator[0] != '0);

  a_cubic_homogeneous :
  assert property (@(posedge i_clk) disable iff (!i_check_en)
      s1_side_r.cw_valid && s1_side_r.kind == KIND_THREE |-> equation.c0 == '0 && equation.c4 == gf10_t'(1));

  // A Moebius equation has a linear term and no zero solution
  a_mobius_terms :
  assert property (@(posedge i_clk) disable iff (!i_check_en)
      s1_side_r.cw_valid && s1_side_r.kind == KIND_MOBIUS |-> equation.c1 != '0 && equation.c0 != '0);
`endif

endmodule
