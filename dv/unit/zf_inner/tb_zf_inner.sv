// ============================================================================
// tb_zf_inner.sv
// Unit testbench of the inner decode engines
// ============================================================================

module tb_zf_inner;

  import zf_pkg::*;

  // ==========================================================================
  // Reference model and brute-force reference
  // ==========================================================================

  import "DPI-C" function int zfm_inner_decode(
    input  bit [39:0] syn40,
    input  int        iteration,
    output bit [39:0] pos40,
    output int        count
  );

  import "DPI-C" function void zfm_inner_syndromes(
    input  int        count,
    input  bit [39:0] deg40,
    output bit [39:0] syn40
  );

  import "DPI-C" function void zfm_inner_increment(
    input int        degree,
    inout bit [39:0] syn40
  );

  import "DPI-C" function void zfi_ref_syndromes(
    input  int count,
    input  int d0,
    input  int d1,
    input  int d2,
    input  int d3,
    input  int d4,
    input  int d5,
    output int s1,
    output int s3,
    output int s5,
    output int s7
  );

  import "DPI-C" function int zfi_ref_sum_degree(
    input int d0,
    input int d1,
    input int d2
  );

  import "DPI-C" function int zfi_ref_decode(
    input  int s1,
    input  int s3,
    input  int s5,
    input  int s7,
    input  int iteration,
    output int count,
    output int p0,
    output int p1,
    output int p2,
    output int p3
  );

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int MAX_ERRORS = 6;
  localparam int RESET_CYCLES = 4;

  int unsigned                     cycles;
  int unsigned                     watchdog;

  // ==========================================================================
  // Device
  // ==========================================================================

  logic                            clk;
  logic                            rst_n;
  logic                            in_valid;
  logic        [INNER_ENGINES-1:0] in_cw_valid;
  in_tag_t                         in_tag;
  in_syn_t     [INNER_ENGINES-1:0] in_syn;
  logic                            out_valid;
  logic        [INNER_ENGINES-1:0] out_cw_valid;
  in_tag_t                         out_tag;
  in_dec_t     [INNER_ENGINES-1:0] out_dec;

  zf_inner u_dut (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_valid   (in_valid),
    .i_cw_valid(in_cw_valid),
    .i_tag     (in_tag),
    .i_syn     (in_syn),
    .o_valid   (out_valid),
    .o_cw_valid(out_cw_valid),
    .o_tag     (out_tag),
    .o_dec     (out_dec)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  typedef struct {
    logic                        cw_valid_mask;
    logic [INNER_ENGINES-1:0]    cw_valid;
    in_tag_t                     tag;
    in_dec_t [INNER_ENGINES-1:0] dec;
  } expect_t;

  expect_t     queue   [     $];
  int unsigned sent;
  int unsigned checked;
  int unsigned accepted[IN_T+1];
  int unsigned refused;
  int unsigned limited;

  // Error degrees of one codeword; the kind is drawn first
  function automatic void draw_codeword(output in_syn_t syn, input iter_t iter,
                                        output in_dec_t dec);
    int count;
    int degree[MAX_ERRORS];
    int kind;
    int s1, s3, s5, s7;
    int ok, ref_count, p0, p1, p2, p3;
    int        sum;
    bit [39:0] degrees;
    bit [39:0] model_syn;
    bit [39:0] model_pos;
    degrees = '0;
    kind    = $urandom_range(99);
    count   = $urandom_range(MAX_ERRORS);
    for (int e = 0; e < MAX_ERRORS; e++) begin
      // distinct degrees
      do begin
        if (kind < 70) degree[e] = $urandom_range(IN_N - 1);
        else if (kind < 80) degree[e] = $urandom_range(IN_PAR - 1);
        else if (kind < 88) degree[e] = $urandom_range(1022, IN_N - 8);
        else degree[e] = $urandom_range(1022);
        sum = 0;
        for (int k = 0; k < e; k++) if (degree[k] == degree[e]) sum = 1;
      end while (sum != 0);
    end
    // Four errors whose locators add to zero
    if (kind >= 88 && kind < 94) begin
      count = 4;
      do begin
        for (int e = 0; e < 3; e++) begin
          degree[e] = $urandom_range(IN_N - 1);
        end
        sum = zfi_ref_sum_degree(degree[0], degree[1], degree[2]);
      end while (sum < 0 || sum == degree[0] || sum == degree[1] || sum == degree[2] ||
                 degree[0] == degree[1] || degree[1] == degree[2] || degree[0] == degree[2]);
      degree[3] = sum;
    end
    for (int e = 0; e < IN_T; e++) begin
      degrees[e*IN_M+:IN_M] = in_deg_t'(degree[e]);
    end
    zfm_inner_syndromes((count < IN_T) ? count : IN_T, degrees, model_syn);
    for (int e = IN_T; e < count; e++) begin
      zfm_inner_increment(degree[e], model_syn);
    end
    zfi_ref_syndromes(count, degree[0], degree[1], degree[2], degree[3], degree[4], degree[5], s1,
                      s3, s5, s7);
    if (model_syn !== {10'(s7), 10'(s5), 10'(s3), 10'(s1)}) begin
      $fatal(1, "model and brute-force syndromes differ");
    end
    // Arbitrary syndromes
    if (kind >= 94) begin
      s1        = ($urandom_range(3) == 0) ? 0 : $urandom_range(1023);
      s3        = ($urandom_range(3) == 0) ? 0 : $urandom_range(1023);
      s5        = ($urandom_range(3) == 0) ? 0 : $urandom_range(1023);
      s7        = $urandom_range(1023);
      model_syn = {10'(s7), 10'(s5), 10'(s3), 10'(s1)};
    end
    syn       = in_syn_t'(model_syn);

    ok        = zfm_inner_decode(model_syn, int'(iter), model_pos, ref_count);
    dec.ok    = (ok != 0);
    dec.count = 3'(ref_count);
    dec.pos   = model_pos;

    ok        = zfi_ref_decode(s1, s3, s5, s7, int'(iter), ref_count, p0, p1, p2, p3);
    if (dec.ok != (ok != 0) || dec.count != 3'(ref_count) || dec.pos[0] != in_deg_t'(p0)
        || dec.pos[1] != in_deg_t'(p1) || dec.pos[2] != in_deg_t'(p2)
        || dec.pos[3] != in_deg_t'(p3)) begin
      $fatal(1, "model and brute-force decodes differ");
    end
  endfunction

  task automatic drive(input logic valid, input logic full_rate);
    expect_t                     entry;
    in_dec_t                     dec;
    in_tag_t                     tag;
    in_syn_t [INNER_ENGINES-1:0] syn;
    tag.lane  = lane_t'($urandom_range(1));
    tag.iter  = iter_t'($urandom_range(MAX_ITER, 1));
    tag.group = 6'($urandom_range(63));
    tag.last  = 1'($urandom_range(1));
    in_valid <= valid;
    in_tag   <= tag;
    entry.tag = tag;
    for (int e = 0; e < INNER_ENGINES; e++) begin
      draw_codeword(syn[e], tag.iter, dec);
      entry.cw_valid[e] = full_rate ? 1'b1 : ($urandom_range(7) != 0);
      entry.dec[e]      = entry.cw_valid[e] ? dec : '0;
    end
    in_cw_valid <= entry.cw_valid;
    in_syn      <= syn;
    if (valid) begin
      queue.push_back(entry);
      sent++;
    end
  endtask

  // ==========================================================================
  // Checker
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      expect_t entry;
      if (queue.size() == 0) $fatal(1, "output without input");
      entry = queue.pop_front();
      if (out_cw_valid !== entry.cw_valid) begin
        $fatal(1, "cw_valid %b, expected %b", out_cw_valid, entry.cw_valid);
      end
      if (out_tag !== entry.tag) $fatal(1, "tag %h, expected %h", out_tag, entry.tag);
      for (int e = 0; e < INNER_ENGINES; e++) begin
        if (out_dec[e] !== entry.dec[e]) begin
          $fatal(
            1,
            "engine %0d: ok %b count %0d pos %0d %0d %0d %0d, expected ok %b count %0d pos %0d %0d %0d %0d (iter %0d)",
            e, out_dec[e].ok, out_dec[e].count, out_dec[e].pos[0], out_dec[e].pos[1],
            out_dec[e].pos[2], out_dec[e].pos[3], entry.dec[e].ok, entry.dec[e].count,
            entry.dec[e].pos[0], entry.dec[e].pos[1], entry.dec[e].pos[2], entry.dec[e].pos[3],
            entry.tag.iter);
        end
        if (entry.cw_valid[e]) begin
          if (entry.dec[e].ok) accepted[entry.dec[e].count]++;
          else refused++;
        end
      end
      checked++;
    end else if (rst_n && out_cw_valid != '0) begin
      $fatal(1, "cw_valid without valid");
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 10000;
    watchdog    = 4 * cycles + 1000;
    rst_n       = 1'b0;
    in_valid    = 1'b0;
    in_cw_valid = '0;
    in_tag      = '0;
    in_syn      = '0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    // Full rate, back to back
    for (int c = 0; c < cycles / 2; c++) begin
      drive(1'b1, 1'b1);
      @(posedge clk);
    end

    // Gaps and missing codewords
    for (int c = 0; c < cycles / 2; c++) begin
      drive($urandom_range(3) != 0, 1'b0);
      @(posedge clk);
    end

    // Reset in mid-traffic drops everything in flight
    for (int c = 0; c < 5; c++) begin
      drive(1'b1, 1'b1);
      @(posedge clk);
    end
    rst_n    <= 1'b0;
    in_valid <= 1'b0;
    @(posedge clk);
    queue.delete();
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    for (int c = 0; c < 200; c++) begin
      drive(1'b1, 1'b1);
      @(posedge clk);
    end

    in_valid <= 1'b0;
    repeat (INNER_LATENCY + 2) @(posedge clk);
    if (queue.size() != 0) $fatal(1, "%0d groups not delivered", queue.size());
    $display("groups %0d, accepted by count %0d %0d %0d %0d %0d, refused %0d", checked,
             accepted[0], accepted[1], accepted[2], accepted[3], accepted[4], refused);
    $display("PASS tb_zf_inner");
    $finish;
  end

  initial begin
    #1;
    repeat (watchdog) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
