// ============================================================================
// zf_outer_closed.sv
// Closed-form roots of outer locators of degree 1 to 3
// ============================================================================

module zf_outer_closed
  import zf_pkg::*;
  import zf_outer_pkg::*;
  import zf_gf_pow_pkg::*;
(
  input  logic                           i_clk,
  input  logic                           i_rst_n,
  input  logic                           i_valid,
  input  out_cw_t                        i_cw,
  input  closed_entry_t                  i_entry,
  output logic                           o_valid,
  output logic                           o_accept,
  output out_cw_t                        o_cw,
  output logic          [           1:0] o_count,
  output out_deg_t      [CLOSED_MAX-1:0] o_pos,
  output logic                           o_busy
);

  localparam int GE_STAGES = 6;
  localparam int GE_BITS = OUT_M / GE_STAGES;
  localparam int LOG_STAGES = 4;
  localparam int STAGES = 6 + GE_STAGES + LOG_STAGES;
  localparam logic [11:0] LAST_DEGREE = 12'(OUT_N - 1);

  // ==========================================================================
  // Valid pipeline
  // ==========================================================================

  logic [STAGES-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  // ==========================================================================
  // Products of the reversed locator
  // ==========================================================================

  // Roots X = a^d of lambda0 X^3 + lambda1 X^2 + lambda2 X + lambda3 are
  // found as U = lambda0 X, which makes the cubic monic without an inverse.
  out_cw_t       cw_prod;
  logic    [1:0] len_prod;
  gf12_t         lambda0_prod;
  gf12_t         lambda1_prod;
  gf12_t         lambda3_prod;
  gf12_t         prod02_prod;
  gf12_t         square0_prod;
  gf12_t         square1_prod;

  always_ff @(posedge i_clk) begin
    cw_prod      <= i_cw;
    len_prod     <= i_entry.len;
    lambda0_prod <= i_entry.lambda[0];
    lambda1_prod <= i_entry.lambda[1];
    lambda3_prod <= i_entry.lambda[3];
    prod02_prod  <= gf12_mul_karatsuba(i_entry.lambda[0], i_entry.lambda[2]);
    square0_prod <= gf12_square(i_entry.lambda[0]);
    square1_prod <= gf12_square(i_entry.lambda[1]);
  end

  // ==========================================================================
  // Depressed cubic Y^3 + pY + q with U = Y + lambda1
  // ==========================================================================

  out_cw_t       cw_cubic;
  logic    [1:0] len_cubic;
  gf12_t         lambda0_cubic;
  gf12_t         lambda1_cubic;
  gf12_t         target_cubic;
  gf12_t         p_cubic;
  gf12_t         q_cubic;

  always_ff @(posedge i_clk) begin
    cw_cubic <= cw_prod;
    len_cubic <= len_prod;
    lambda0_cubic <= lambda0_prod;
    lambda1_cubic <= lambda1_prod;
    target_cubic <= prod02_prod;
    p_cubic <= square1_prod ^ prod02_prod;
    q_cubic <= gf12_mul_karatsuba(
      lambda1_prod, prod02_prod
    ) ^ gf12_mul_karatsuba(
      square0_prod, lambda3_prod
    );
  end

  // ==========================================================================
  // Linear system
  // ==========================================================================

  // For degree 3 the kernel of Y -> Y^4 + pY^2 + qY holds the three roots.
  // For degree 2, U^2 + lambda1 U = lambda0 lambda2 is solved through the affine
  // row, whose tag gives one root.
  out_cw_t        cw_system;
  logic     [1:0] len_system;
  gf12_t          lambda0_system;
  gf12_t          lambda1_system;
  logic           q_zero_system;
  ge_rows_t       rows_nxt;
  ge_rows_t       rows_system;

  always_comb begin
    for (int k = 0; k < OUT_M; k++) begin
      rows_nxt[k].affine = 1'b0;
      rows_nxt[k].tag    = gf12_t'(1) << k;
      if (len_cubic == 2'd3) begin
        rows_nxt[k].image = GF12_EXP[4*k] ^ gf12_mul(p_cubic, GF12_EXP[2*k]) ^
          gf12_mul(q_cubic, GF12_EXP[k]);
      end else begin
        rows_nxt[k].image = GF12_EXP[2*k] ^ gf12_mul(lambda1_cubic, GF12_EXP[k]);
      end
    end
    rows_nxt[OUT_M].affine = 1'b1;
    rows_nxt[OUT_M].tag    = '0;
    rows_nxt[OUT_M].image  = (len_cubic == 2'd2) ? target_cubic : '0;
  end

  always_ff @(posedge i_clk) begin
    cw_system      <= cw_cubic;
    len_system     <= len_cubic;
    lambda0_system <= lambda0_cubic;
    lambda1_system <= lambda1_cubic;
    q_zero_system  <= (q_cubic == '0);
    rows_system    <= rows_nxt;
  end

  // ==========================================================================
  // Elimination, two pivots per stage
  // ==========================================================================

  ge_rows_t             ge_rows   [GE_STAGES+1];
  logic     [OUT_M-1:0] ge_pivoted[GE_STAGES+1];

  typedef struct packed {
    out_cw_t    cw;
    logic [1:0] len;
    gf12_t      lambda0;
    gf12_t      lambda1;
    logic       q_zero;
  } ge_side_t;

  ge_side_t ge_side[GE_STAGES+1];

  assign ge_rows[0] = rows_system;
  assign ge_pivoted[0] = '0;
  assign ge_side[0] = '{
      cw: cw_system,
      len: len_system,
      lambda0: lambda0_system,
      lambda1: lambda1_system,
      q_zero: q_zero_system
    };

  for (genvar s = 0; s < GE_STAGES; s++) begin : g_ge
    zf_outer_closed_ge #(
      .FIRST_BIT(GE_BITS * s),
      .BITS     (GE_BITS)
    ) u_ge (
      .i_clk    (i_clk),
      .i_rows   (ge_rows[s]),
      .i_pivoted(ge_pivoted[s]),
      .o_rows   (ge_rows[s+1]),
      .o_pivoted(ge_pivoted[s+1])
    );

    always_ff @(posedge i_clk) ge_side[s+1] <= ge_side[s];
  end

  // ==========================================================================
  // Roots
  // ==========================================================================

  ge_side_t                  side_e;
  ge_rows_t                  rows_e;
  logic     [     OUT_M-1:0] free_rows;
  gf12_t                     kernel_first;
  gf12_t                     kernel_second;
  logic     [           3:0] kernel_count;
  gf12_t    [CLOSED_MAX-1:0] root_nxt;
  logic                      solved_nxt;

  assign side_e    = ge_side[GE_STAGES];
  assign rows_e    = ge_rows[GE_STAGES];
  assign free_rows = ~ge_pivoted[GE_STAGES];

  always_comb begin
    logic found_first;
    kernel_first  = '0;
    kernel_second = '0;
    kernel_count  = '0;
    found_first   = 1'b0;
    for (int r = 0; r < OUT_M; r++) begin
      if (free_rows[r]) begin
        kernel_count = kernel_count + 4'd1;
        if (!found_first) begin
          kernel_first = rows_e[r].tag;
          found_first  = 1'b1;
        end else if (kernel_count == 4'd2) begin
          kernel_second = rows_e[r].tag;
        end
      end
    end

    root_nxt   = '0;
    solved_nxt = 1'b0;
    case (side_e.len)
      2'd1: begin
        root_nxt[0] = side_e.lambda1;
        solved_nxt  = 1'b1;
      end
      2'd2: begin
        root_nxt[0] = rows_e[OUT_M].tag;
        root_nxt[1] = rows_e[OUT_M].tag ^ side_e.lambda1;
        solved_nxt  = (side_e.lambda1 != '0) && (rows_e[OUT_M].image == '0);
      end
      2'd3: begin
        root_nxt[0] = kernel_first ^ side_e.lambda1;
        root_nxt[1] = kernel_second ^ side_e.lambda1;
        root_nxt[2] = kernel_first ^ kernel_second ^ side_e.lambda1;
        solved_nxt  = (kernel_count == 4'd2) && !side_e.q_zero;
      end
      default: ;
    endcase
  end

  out_cw_t                  cw_root;
  logic    [           1:0] len_root;
  gf12_t                    lambda0_root;
  gf12_t   [CLOSED_MAX-1:0] root_root;
  logic                     solved_root;

  always_ff @(posedge i_clk) begin
    cw_root      <= side_e.cw;
    len_root     <= side_e.len;
    lambda0_root <= side_e.lambda0;
    root_root    <= root_nxt;
    solved_root  <= solved_nxt;
  end

  // ==========================================================================
  // Logarithms
  // ==========================================================================

  typedef struct packed {
    out_cw_t    cw;
    logic [1:0] len;
    logic       solved;
  } log_side_t;

  gf12_t     [CLOSED_MAX-1:0] root_log_log;
  gf12_t                      scale_log_log;
  log_side_t                  log_side      [LOG_STAGES+1];

  for (genvar i = 0; i < CLOSED_MAX; i++) begin : g_log
    zf_gf12_log u_log (
      .i_clk  (i_clk),
      .i_value(root_root[i]),
      .o_log  (root_log_log[i])
    );
  end

  zf_gf12_log u_scale_log (
    .i_clk  (i_clk),
    .i_value(lambda0_root),
    .o_log  (scale_log_log)
  );

  assign log_side[0] = '{cw: cw_root, len: len_root, solved: solved_root};

  for (genvar s = 0; s < LOG_STAGES; s++) begin : g_log_side
    always_ff @(posedge i_clk) log_side[s+1] <= log_side[s];
  end

  out_cw_t       cw_log;
  logic    [1:0] len_log;
  logic          solved_log;

  assign cw_log     = log_side[LOG_STAGES].cw;
  assign len_log    = log_side[LOG_STAGES].len;
  assign solved_log = log_side[LOG_STAGES].solved;

  // ==========================================================================
  // Degrees and range check
  // ==========================================================================

  out_deg_t [CLOSED_MAX-1:0] degree_nxt;
  logic                      in_range_nxt;

  always_comb begin
    in_range_nxt = 1'b1;
    for (int i = 0; i < CLOSED_MAX; i++) begin
      logic [12:0] difference;
      difference = {1'b0, root_log_log[i]} - {1'b0, scale_log_log};
      if (difference[12]) difference = difference + 13'(GF12_N);
      degree_nxt[i] = difference[11:0];
      if (2'(i) < len_log && difference[11:0] > LAST_DEGREE) in_range_nxt = 1'b0;
      if (2'(i) >= len_log) degree_nxt[i] = '1;
    end
  end

  out_cw_t                   cw_degree;
  logic     [           1:0] len_degree;
  out_deg_t [CLOSED_MAX-1:0] degree_degree;
  logic                      accept_degree;

  always_ff @(posedge i_clk) begin
    cw_degree     <= cw_log;
    len_degree    <= len_log;
    degree_degree <= degree_nxt;
    accept_degree <= solved_log && in_range_nxt;
  end

  // ==========================================================================
  // Ascending order
  // ==========================================================================

  // All three compares run side by side. Equal degrees, which only unused
  // entries have, keep their index order.
  out_deg_t [CLOSED_MAX-1:0] sorted;

  always_comb begin
    logic [CLOSED_MAX-1:0][1:0] rank;
    for (int i = 0; i < CLOSED_MAX; i++) begin
      rank[i] = '0;
      for (int j = 0; j < CLOSED_MAX; j++) begin
        if (j < i && degree_degree[j] <= degree_degree[i]) rank[i] = rank[i] + 2'd1;
        if (j > i && degree_degree[j] < degree_degree[i]) rank[i] = rank[i] + 2'd1;
      end
    end
    sorted = '0;
    for (int k = 0; k < CLOSED_MAX; k++) begin
      for (int i = 0; i < CLOSED_MAX; i++) begin
        if (rank[i] == 2'(k)) sorted[k] = sorted[k] | degree_degree[i];
      end
    end
  end

  out_cw_t                   cw_out;
  logic     [           1:0] len_out;
  out_deg_t [CLOSED_MAX-1:0] pos_out;
  logic                      accept_out;

  always_ff @(posedge i_clk) begin
    cw_out     <= cw_degree;
    len_out    <= len_degree;
    pos_out    <= sorted;
    accept_out <= accept_degree;
  end

  assign o_valid  = valid_r[STAGES-1];
  assign o_accept = accept_out;
  assign o_cw     = cw_out;
  assign o_count  = len_out;
  assign o_pos    = pos_out;
  assign o_busy   = (valid_r != '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_entry_degree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_entry.len != 2'd0 && i_entry.lambda[i_entry.len] != '0);

  a_scale_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_entry.lambda[0] != '0);
`endif

endmodule
