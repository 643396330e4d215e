// ============================================================================
// zf_inner_bm.sv
// Simplified inversionless Berlekamp-Massey, t = 4, three stages
// ============================================================================

module zf_inner_bm
  import zf_pkg::*;
  import zf_gf10_pkg::*;
(
  input  logic             i_clk,
  input  in_syn_t          i_syn,
  output gf10_t   [IN_T:0] o_locator,
  output logic    [   2:0] o_length
);

  localparam int LEN_W = 3;

  typedef logic [LEN_W-1:0] len_t;

  // ==========================================================================
  // Stage 1: S1^3
  // ==========================================================================

  gf10_t s1_syn1_r;
  gf10_t s1_syn3_r;
  gf10_t s1_syn5_r;
  gf10_t s1_syn7_r;
  gf10_t s1_cube_r;

  always_ff @(posedge i_clk) begin
    s1_syn1_r <= i_syn[0];
    s1_syn3_r <= i_syn[1];
    s1_syn5_r <= i_syn[2];
    s1_syn7_r <= i_syn[3];
    s1_cube_r <= gf10_product(i_syn[0], gf10_square(i_syn[0]));
  end

  // ==========================================================================
  // Stage 2: iterations 0 and 1 in closed form, discrepancy of iteration 2
  // ==========================================================================

  // After two iterations the locator is S1 + S1^2 x + D1 x^2 when S1 is
  // nonzero and 1 + S3 x^3 otherwise (D1 = S3 + S1^3). The correction term
  // B is x + S1 x^2, x^3, x or x^4, kept as three flags and S1. The x^4 term
  // only reaches degree 5 and beyond, which the length check refuses.

  gf10_t            syn2;
  gf10_t            syn4;
  gf10_t            delta1;
  logic             syn1_nz;
  logic             delta1_nz;
  logic             syn3_nz;

  gf10_t [IN_T-1:1] lambda2;  // lambda2_0 is S1, or 1
  logic  [IN_T-1:1] corr2;  // B = corr2[1] x + corr2[2] S1 x^2 + corr2[3] x^3
  gf10_t            gamma2;
  gf10_t            syn13;
  gf10_t            scaled0;  // gamma2 lambda2_0
  len_t             len2;
  gf10_t            delta2;
  gf10_t            next_p;  // sum of lambda2_i S_(7-i)
  gf10_t            next_q;  // sum of B_(i-1) S_(7-i)
  logic             update2;

  always_comb begin
    syn2      = gf10_square(s1_syn1_r);
    syn4      = gf10_square(syn2);
    delta1    = s1_syn3_r ^ s1_cube_r;
    syn1_nz   = (s1_syn1_r != '0);
    delta1_nz = (delta1 != '0);
    syn3_nz   = (s1_syn3_r != '0);
    syn13     = gf10_product(s1_syn1_r, s1_syn3_r);

    if (syn1_nz) begin
      lambda2 = {gf10_t'(0), delta1, syn2};
      delta2 = gf10_product(s1_syn1_r, s1_syn5_r) ^ gf10_square(s1_cube_r) ^
        gf10_product(delta1, s1_syn3_r);
      next_p = gf10_product(s1_syn1_r, s1_syn7_r) ^ gf10_square(syn13) ^
        gf10_product(delta1, s1_syn5_r);
      if (delta1_nz) begin
        corr2   = 3'b011;
        gamma2  = delta1;
        len2    = len_t'(2);
        next_q  = s1_syn5_r ^ gf10_product(s1_syn1_r, syn4);
        scaled0 = syn13 ^ syn4;  // D1 S1 = S1 S3 + S1^4
      end else begin
        corr2   = 3'b100;
        gamma2  = s1_syn1_r;
        len2    = len_t'(1);
        next_q  = s1_syn3_r;
        scaled0 = syn2;
      end
    end else begin
      lambda2 = {s1_syn3_r, gf10_t'(0), gf10_t'(0)};
      delta2  = s1_syn5_r;
      next_p  = s1_syn7_r;
      if (syn3_nz) begin
        corr2  = 3'b001;
        gamma2 = s1_syn3_r;
        len2   = len_t'(3);
        next_q = s1_syn5_r;
      end else begin
        corr2  = 3'b000;
        gamma2 = gf10_t'(1);
        len2   = len_t'(0);
        next_q = '0;
      end
      scaled0 = gamma2;
    end

    // The update decision of iteration 2 is registered, because it selects
    // the multiplier of every product of stage 3.
    update2 = (delta2 != '0) && (len2 <= len_t'(2));
  end

  gf10_t [IN_T-1:1] s2_lambda_r;
  gf10_t            s2_scaled0_r;
  logic  [IN_T-1:1] s2_corr_r;
  gf10_t            s2_syn1_r;
  gf10_t            s2_gamma_r;
  len_t             s2_len_r;
  gf10_t            s2_delta_r;
  gf10_t            s2_p_r;
  gf10_t            s2_q_r;
  logic             s2_update2_r;

  always_ff @(posedge i_clk) begin
    s2_lambda_r  <= lambda2;
    s2_scaled0_r <= scaled0;
    s2_corr_r    <= corr2;
    s2_syn1_r    <= s1_syn1_r;
    s2_gamma_r   <= gamma2;
    s2_len_r     <= len2;
    s2_delta_r   <= delta2;
    s2_p_r       <= next_p;
    s2_q_r       <= next_q;
    s2_update2_r <= update2;
  end

  // ==========================================================================
  // Stage 3: iterations 2 and 3
  // ==========================================================================

  // This stage chains two product levels, which fit in one period because
  // both start from registers.

  gf10_t [     2:0] lambda3;  // degrees 3 and 4 in closed form below
  gf10_t [IN_T-1:1] corr3;
  gf10_t            lambda2_0;
  gf10_t            gamma3;
  len_t             len3;
  gf10_t            delta3;

  // lambda2_0 is S1, or 1 when S1 is zero.
  assign lambda2_0 = (s2_syn1_r != '0) ? s2_syn1_r : gf10_t'(1);

  always_comb begin
    // Update of iteration 2, lambda3 = gamma2 lambda2 + delta2 x B2. Where
    // lambda2_2 is nonzero, gamma2 equals it, so that product is a square.
    // gamma2 lambda2_0 comes from stage 2.
    lambda3[0] = s2_scaled0_r;
    lambda3[1] = gf10_product(s2_gamma_r, s2_lambda_r[1]);
    lambda3[2] = gf10_square(s2_lambda_r[2]) ^ (s2_corr_r[1] ? s2_delta_r : '0);

    delta3     = gf10_product(s2_gamma_r, s2_p_r) ^ gf10_product(s2_delta_r, s2_q_r);

    if (s2_update2_r) begin
      corr3[1] = lambda2_0;
      for (int i = 2; i < IN_T; i++) begin
        corr3[i] = s2_lambda_r[i-1];
      end
      gamma3 = s2_delta_r;
      len3   = len_t'(5) - s2_len_r;
    end else begin
      corr3    = '0;
      corr3[3] = s2_corr_r[1] ? gf10_t'(1) : '0;
      gamma3   = s2_gamma_r;
      len3     = s2_len_r;
    end
  end

  // Update of iteration 3
  gf10_t [IN_T:0] lambda4;
  gf10_t          high_left;
  gf10_t          high_right;
  len_t           len4;
  logic           update3;

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      lambda4[i] = gf10_product(gamma3, lambda3[i]);
    end

    // gamma3 times degrees 3 and 4 of lambda3 in closed form. When B2 has an
    // S1 x^2 or x^3 term, l2 is at most 2, so gamma3 is d2 whenever d2 is
    // nonzero, and the terms are d2^2 S1 and d2^2. Otherwise degree 3 of
    // lambda3 is lambda2_3^2 (gamma2 equals lambda2_3 where it is nonzero) and
    // degree 4 is zero.
    high_left  = s2_corr_r[2] ? gf10_square(s2_delta_r) : gamma3;
    high_right = s2_corr_r[2] ? s2_syn1_r : gf10_square(s2_lambda_r[3]);
    lambda4[3] = gf10_product(high_left, high_right);
    lambda4[4] = s2_corr_r[3] ? gf10_square(s2_delta_r) : '0;

    for (int i = 2; i <= IN_T; i++) begin
      lambda4[i] ^= gf10_product(delta3, corr3[i-1]);
    end

    update3 = (delta3 != '0) && (len3 <= len_t'(3));
    len4    = update3 ? len_t'(7) - len3 : len3;
  end

  gf10_t [IN_T:0] s3_lambda_r;
  len_t           s3_len_r;

  always_ff @(posedge i_clk) begin
    s3_lambda_r <= lambda4;
    s3_len_r    <= len4;
  end

  assign o_locator = s3_lambda_r;
  assign o_length  = s3_len_r;

endmodule
