// ============================================================================
// tb_zf_top.sv
// Top-level testbench of zf_top against the reference model
// ============================================================================

`timescale 1ns / 1ps

module tb_zf_top;

  import zf_pkg::*;
  import zf_tb_pkg::*;

  `include "zf_model_dpi.svh"

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam longint FIRST_ERROR_BLOCK = 2;
  localparam longint DRAIN_WORDS = longint'(RX_DELAY + 13 * SLOT_WORDS + 2 * BLOCK_WORDS);
  localparam longint DELAY_WORDS = longint'(RX_DELAY);
  localparam longint TX_WORDS = longint'(BLOCK_WORDS);
  localparam longint FRAME_LENGTH = longint'(FRAME_WORDS);
  localparam longint ROW_LENGTH = longint'(ROW_WORDS);
  localparam int QUIET_CYCLES = 400;
  localparam int HAMMING_LIMIT = 64;
  localparam int STATUS_GAP = 37;  // prime, so that polls move through the slot

  // Relock scenarios: the block admitted before the relock slot, and the
  // distance between a block's stream word and its first aligned word
  localparam longint RELOCK_ENTRY_BLOCK = 6;
  localparam longint RELOCK_WAIT_BLOCK = 7;
  localparam longint BLOCK_SLACK = 8;

  // Stop reasons of the model's block record. A block in decode still
  // holds STOP_NONE.
  localparam int STOP_NONE = 0;
  localparam int STOP_CLEAN = 2;
  localparam int STOP_ITERATIONS = 3;
  localparam int STOP_CUT = 4;

  // Block records that the directed loads produce in the model
  localparam int WAIT_LOAD_FLIPS = 208;
  localparam int BURST_FLIPS = 128;
  localparam int ENGINE_TAIL_FLIPS = 80;
  localparam longint EARLY_STOP_BLOCK = 6;
  localparam int EARLY_STOP_FLIPS = 192;
  localparam int MISCORRECT_FLIPS = 26;
  localparam int RESTORED_BITS = 3;
  localparam int PLAIN_FLIPS = 48;

  // Full-rate worst cases and stress
  localparam int ROUND_MACRO_FLIPS = 240;
  localparam int BURST_RUN_FLIPS = 176;
  localparam int WORST_HALVES_FLIPS = 248;
  localparam int STRESS_CI_BLOCKS = 8;

  // counter_distance: errored blocks every third stream block
  localparam int COUNTER_SPACING = 3;
  localparam int COUNTER_STREAM_BLOCKS = 28;
  localparam int COUNTER_LEAST_DECODED = 8;

  // reset_edge_read: values other than the reset values, written before
  // every reset, and the line run before a reset under traffic
  localparam logic [31:0] CTRL_STALE = 32'h0000_007B;  // five iterations
  localparam logic [31:0] LOF_TIME_STALE = 32'h0000_1234;
  localparam logic [31:0] IRQ_ENABLE_STALE = 32'h0000_0055;
  localparam longint EDGE_TRAFFIC_WORDS = 6 * longint'(BLOCK_WORDS);
  localparam int EDGE_REGISTERS = 8;

  // reset_pulse_decode: one-cycle resets, the status reads ahead of each,
  // the errored blocks after the last and the least resets in an outer half
  localparam int PULSE_RESETS = 6;
  localparam longint PULSE_LEAD = 40;
  localparam int PULSE_BLOCKS = 4;
  localparam int PULSE_LEAST_OUTER = 2;

  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_CTRL = 12'h004;
  localparam logic [11:0] ADDR_LOF_TIME = 12'h008;
  localparam logic [11:0] ADDR_STATUS = 12'h00C;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h010;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] ADDR_SNAPSHOT = 12'h018;
  localparam logic [11:0] ADDR_INT_ERROR = 12'h01C;
  localparam logic [11:0] ADDR_COUNTER = 12'h100;

  localparam logic [31:0] ID_VALUE = 32'h5A46_0100;
  localparam logic [31:0] CTRL_RESET = 32'h0000_007D;
  localparam logic [31:0] LOF_TIME_RESET = 32'h0000_0A09;
  localparam logic [31:0] STATUS_RESET = 32'h0000_0002;
  localparam int IRQ_CAUSES = 7;
  localparam int INT_ERROR_BITS = 4;

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic         clk;
  logic         rst_n;
  logic         line_rx_valid;
  word_t        line_rx_data;
  logic         rx_valid;
  word_t        rx_data;
  logic         rx_sof;
  logic         rx_in_frame;
  logic         tx_valid;
  word_t        tx_data;
  logic         tx_sof;
  logic         line_tx_valid;
  word_t        line_tx_data;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic  [11:0] paddr;
  logic  [31:0] pwdata;
  logic  [31:0] prdata;
  logic         pready;
  logic         pslverr;
  logic         irq;

  zf_top dut (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_line_rx_valid(line_rx_valid),
    .i_line_rx_data (line_rx_data),
    .o_rx_valid     (rx_valid),
    .o_rx_data      (rx_data),
    .o_rx_sof       (rx_sof),
    .o_rx_in_frame  (rx_in_frame),
    .i_tx_valid     (tx_valid),
    .i_tx_data      (tx_data),
    .i_tx_sof       (tx_sof),
    .o_line_tx_valid(line_tx_valid),
    .o_line_tx_data (line_tx_data),
    .i_psel         (psel),
    .i_penable      (penable),
    .i_pwrite       (pwrite),
    .i_paddr        (paddr),
    .i_pwdata       (pwdata),
    .o_prdata       (prdata),
    .o_pready       (pready),
    .o_pslverr      (pslverr),
    .o_irq          (irq)
  );

  initial clk = 1'b0;
  always #1.176 clk = ~clk;

  // ==========================================================================
  // Scenario settings
  // ==========================================================================

  string test_name;
  string channel_file;
  int unsigned seed;
  int unsigned data_seed;

  bit loopback;
  bit gaps;
  bit hamming_on;
  bit cfg_every_slot;
  bit block_settings;  // one iteration for odd stream blocks, six for even ones
  bit engine_loads;  // prints the flips of every half on the loaded engine
  bit status_reads;  // STATUS and IRQ_STATUS read under traffic (+status_reads)
  int blocks;
  int offsets[$];
  longint slip_word[$];
  int slip_amount[$];
  longint los_word[$];
  int los_length[$];
  longint reset_word;  // stream word that starts a reset
  longint reset_client;  // client word that starts a reset
  bit reset_in_apb;  // that reset meets an APB write
  longint stray_sof;  // client word with a misplaced start of frame
  logic [IRQ_CAUSES-1:0] irq_expected;  // interrupt causes that a run must set
  int lof_time;
  int decode_en;
  bit plain_line;  // scrambler, descrambler and FEC area off
  int iterations;
  longint max_cycles;

  channel errors;
  word_t scrambler[FRAME_WORDS];

  // ==========================================================================
  // Bench state
  // ==========================================================================

  longint cycle;
  bit in_reset;
  bit pulse_edge;  // the next edge ends a one-cycle reset
  bit release_reset;
  int out_of_reset;  // edges since the last reset edge
  bit setup_after_reset;  // APB setup phase in the first such edge
  bit tx_on;
  bit rx_on;
  int offset;

  line_stream stream;
  valid_pattern tx_pattern;
  valid_pattern rx_pattern;

  longint tx_index;  // client words driven
  longint stream_words;  // framed words put on the line
  longint model_tx_in;  // client words given to the model
  word_t tx_ref[longint];  // model line words by index
  word_t loop_queue[$];
  int los_left;
  longint error_end;  // first stream word without errors
  longint channel_base;  // channel word of stream word 0

  longint rx_in_count;
  longint rx_out_count;
  longint rx_accept[longint];
  longint rx_latency;
  bit tx_started;
  longint tx_in_count;
  longint tx_out_count;
  longint tx_accept[longint];
  longint tx_latency;

  int hamming_ones[longint];  // received one, delivered zero
  int hamming_zeros[longint];  // received zero, delivered one
  int block_distance[int];  // per model block with every output word
  bit hamming_skipped[int];  // model blocks left out for a repeated flip
  bit errored[longint];  // channel error in the output word
  longint map_stream;  // stream word of the current output word
  bit map_valid;

  int ctrl_shadow;
  int lof_shadow;
  bit config_pending;
  bit snapshot_pending;

  // Corrected-bit counters read after the first output word of each
  // errored block of counter_distance, and the sum of every read
  longint counted_blocks[$];
  int unsigned counted_ones[$];
  int unsigned counted_zeros[$];
  longint counted_before;
  int edge_cases;

  // One-cycle resets that met a block in decode, and an outer half
  int pulse_in_decode;
  int pulse_in_outer;

  // DUT outputs as sampled by the bench cycle, for the sequential tasks
  event tick;
  logic [31:0] sampled_prdata;
  logic sampled_pready;
  logic sampled_pslverr;
  logic sampled_irq;

  int compared_rx;
  int compared_tx;
  int failures;

  // ==========================================================================
  // Cover groups
  // ==========================================================================

  // Blocks as the model closed them
  covergroup cg_block with function sample (int stop_reason, int halves, int flips, bit repeated);
    reason: coverpoint stop_reason {
      bins not_admitted = {0};
      bins clean_at_admission = {1};
      bins clean = {2};
      bins iterations = {3};
      bins cut = {4};
    }
    length: coverpoint halves {
      bins one = {1};
      bins two = {2};
      bins three_four = {[3 : 4]};
      bins five_eleven = {[5 : 11]};
      bins all_twelve = {12};
    }
    corrections: coverpoint flips {
      bins none = {0};
      bins few = {[1 : 64]};
      bins many = {[65 : 511]};
      bins capped = {[512 : 1_000_000]};
    }
    twice: coverpoint repeated;
  endgroup

  // Budgets, cuts and outcomes over one run, from the model's counters
  covergroup cg_outcome with function sample (
    bit chien_defer, bit flip_defer, bit cut, bit undecoded, bit uncorrectable, bit late_correction
  );
    chien_budget_exhausted: coverpoint chien_defer {bins seen = {1};}
    flip_budget_exhausted: coverpoint flip_defer {bins seen = {1};}
    relock_cut: coverpoint cut {bins seen = {1};}
    passed_undecoded: coverpoint undecoded {bins seen = {1};}
    left_uncorrectable: coverpoint uncorrectable {bins seen = {1};}
    corrected_after_iteration_2: coverpoint late_correction {bins seen = {1};}
  endgroup

  // Interrupt causes set over one run
  covergroup cg_irq with function sample (logic [IRQ_CAUSES-1:0] causes);
    oof: coverpoint causes[0] {bins seen = {1};}
    lof: coverpoint causes[1] {bins seen = {1};}
    relock: coverpoint causes[2] {bins seen = {1};}
    tx_sof_error: coverpoint causes[3] {bins seen = {1};}
    uncorrectable: coverpoint causes[4] {bins seen = {1};}
  endgroup

  // Completed APB transfers
  covergroup cg_apb with function sample (
    logic [11:0] addr, bit write, bit error, bit reset, bit first_cycle
  );
    register: coverpoint addr {
      bins id = {ADDR_ID};
      bins ctrl = {ADDR_CTRL};
      bins lof_time = {ADDR_LOF_TIME};
      bins status = {ADDR_STATUS};
      bins irq_status = {ADDR_IRQ_STATUS};
      bins irq_enable = {ADDR_IRQ_ENABLE};
      bins snapshot = {ADDR_SNAPSHOT};
      bins int_error = {ADDR_INT_ERROR};
      bins counter = {[ADDR_COUNTER : ADDR_COUNTER + 12'h3C]};
      bins unmapped = default;
    }
    direction: coverpoint write;
    response: coverpoint error;
    in_reset: coverpoint reset {bins seen = {1};}
    after_reset: coverpoint first_cycle {bins seen = {1};}
    register_x_direction: cross register, direction;
  endgroup

  // What is under way when reset is asserted, and what the DUT takes in its
  // first cycle after it
  covergroup cg_reset with function sample (bit entry, bit line_word, bit client_word, bit apb);
    edge_kind: coverpoint entry {bins asserted = {1}; bins released = {0};}
    line: coverpoint line_word;
    client: coverpoint client_word;
    transfer: coverpoint apb;
    kind_x_line: cross edge_kind, line;
    kind_x_client: cross edge_kind, client;
    kind_x_transfer: cross edge_kind, transfer;
  endgroup

  // Line conditions of each run
  covergroup cg_traffic with function sample (
    int bit_offset, bit with_gaps, bit looped, bit slips, bit signal_loss
  );
    offset_range: coverpoint bit_offset {
      bins zero = {0}; bins low = {[1 : 159]}; bins high = {[160 : 318]}; bins last = {319};
    }
    rate: coverpoint with_gaps;
    loopback_run: coverpoint looped;
    slip_run: coverpoint slips {bins seen = {1};}
    los_run: coverpoint signal_loss {bins seen = {1};}
  endgroup

  cg_block   block_cov = new();
  cg_outcome outcome_cov = new();
  cg_irq     irq_cov = new();
  cg_apb     apb_cov = new();
  cg_reset   reset_cov = new();
  cg_traffic traffic_cov = new();

  // ==========================================================================
  // Checks
  // ==========================================================================

  function automatic void fail(string message);
    failures++;
    $error("[%0d] %s", cycle, message);
    if (failures >= 10) begin
      report_step_late();
      $fatal(1, "too many mismatches");
    end
  endfunction

  function automatic word_t channel_mask(longint index);
    if (index >= error_end) return '0;
    return errors.mask(channel_base + index);
  endfunction

  function automatic word_t clean_word(longint index);
    if (plain_line) return model_line_word(index);
    return model_line_word(index) ^ scrambler[int'(index%FRAME_LENGTH)];
  endfunction

  // Model line word by index, pulling client words through the model as needed
  function automatic word_t model_line_word(longint index);
    word_t word;
    while (!tx_ref.exists(
      index
    )) begin
      if (zfm_tx_pop(word) != 0) begin
        tx_ref[longint'(tx_ref.num())] = word;
      end else begin
        zfm_tx_push(client_word(data_seed, model_tx_in), int'(sof_at(model_tx_in)));
        model_tx_in++;
      end
    end
    return tx_ref[index];
  endfunction

  function automatic bit sof_at(longint index);
    return client_sof(index) || index == stray_sof;
  endfunction

  function automatic void apply_config();
    int iter;
    iter = (ctrl_shadow >> 1) & 7;
    zfm_rx_config(ctrl_shadow & 1, iter, (ctrl_shadow >> 4) & 1, lof_shadow);
    zfm_tx_config((ctrl_shadow >> 5) & 1, (ctrl_shadow >> 6) & 1);
  endfunction

  typedef struct {
    int admitted;
    int stop_reason;
    int halves;
    int flips;
    int repeated;
    int first_word;
  } block_info_t;

  function automatic block_info_t model_block(int index);
    block_info_t info;
    void'(zfm_rx_block_info(
      index,
      info.admitted,
      info.stop_reason,
      info.halves,
      info.flips,
      info.repeated,
      info.first_word
    ));
    return info;
  endfunction

  function automatic void restart_models();
    zfm_rx_reset();
    zfm_tx_reset();
    ctrl_shadow = CTRL_RESET;
    lof_shadow  = LOF_TIME_RESET;
    apply_config();
    zfm_tx_config(1, 1);
    tx_ref.delete();
    loop_queue.delete();
    rx_accept.delete();
    tx_accept.delete();
    hamming_ones.delete();
    hamming_zeros.delete();
    errored.delete();
    block_distance.delete();
    hamming_skipped.delete();
    stream = new();
    stream.slip(-offset);
    tx_pattern   = new(gaps);
    rx_pattern   = new(gaps);
    tx_index     = 0;
    stream_words = 0;
    model_tx_in  = 0;
    los_left     = 0;
    error_end    = 64'h7FFF_FFFF_FFFF_FFFF;
    rx_in_count  = 0;
    rx_out_count = 0;
    rx_latency   = -1;
    tx_started   = 1'b0;
    tx_in_count  = 0;
    tx_out_count = 0;
    tx_latency   = -1;
    map_valid    = 1'b0;
  endfunction

  // Frame of the stream that an output start of frame belongs to
  function automatic void locate_frame(word_t word);
    int     best;
    int     distance;
    longint frame;
    best      = HAMMING_LIMIT;
    map_valid = 1'b0;
    for (frame = 0; frame * FRAME_WORDS < stream_words; frame++) begin
      distance = $countones((clean_word(frame * FRAME_WORDS) ^ word) & payload_mask(0));
      if (distance < best) begin
        best       = distance;
        map_stream = frame * FRAME_WORDS;
        map_valid  = 1'b1;
      end
    end
  endfunction

  function automatic void check_rx_word();
    word_t  expected;
    word_t  received;
    word_t  payload;
    int     sof;
    int     in_frame;
    longint latency;
    longint source;

    source = rx_out_count + DELAY_WORDS;
    if (!rx_accept.exists(source)) begin
      fail($sformatf("output word %0d before line word %0d", rx_out_count, source));
      return;
    end
    latency = cycle - rx_accept[source];
    if (rx_latency < 0) begin
      rx_latency = latency;
      $display("receive latency %0d cycles", latency);
    end else if (latency != rx_latency) begin
      fail($sformatf("receive latency %0d, was %0d", latency, rx_latency));
    end
    rx_accept.delete(source);

    if (zfm_rx_pop(expected, sof, in_frame) == 0) begin
      fail($sformatf("model has no output word %0d", rx_out_count));
      return;
    end
    if (rx_data !== expected || rx_sof !== sof[0] || rx_in_frame !== in_frame[0]) begin
      fail($sformatf(
           "output word %0d: sof %b/%0d in_frame %b/%0d data differs in %0d bits",
           rx_out_count,
           rx_sof,
           sof,
           rx_in_frame,
           in_frame,
           $countones(
             rx_data ^ expected
           )
           ));
    end
    compared_rx++;

    // Hamming distance from the received payload
    if (hamming_on) begin
      if (rx_sof && rx_in_frame) locate_frame(rx_data);
      else if (map_valid) map_stream++;
      if (map_valid && map_stream < stream_words) begin
        received                    = clean_word(map_stream) ^ channel_mask(map_stream);
        payload                     = payload_mask(int'(map_stream % ROW_LENGTH));
        hamming_ones[rx_out_count]  = $countones(received & ~rx_data & payload);
        hamming_zeros[rx_out_count] = $countones(~received & rx_data & payload);
        errored[rx_out_count]       = channel_mask(map_stream) != '0;
      end
    end
    rx_out_count++;
  endfunction

  function automatic void check_tx_word();
    word_t  expected;
    longint latency;
    longint source;

    source = tx_out_count + TX_WORDS;
    if (!tx_accept.exists(source)) begin
      fail($sformatf("line word %0d before client word %0d", tx_out_count, source));
    end else begin
      latency = cycle - tx_accept[source];
      if (tx_latency < 0) begin
        tx_latency = latency;
        $display("transmit latency %0d cycles", latency);
      end else if (latency != tx_latency) begin
        fail($sformatf("transmit latency %0d, was %0d", latency, tx_latency));
      end
      tx_accept.delete(source);
    end
    expected = model_line_word(tx_out_count);
    if (line_tx_data !== expected) begin
      fail($sformatf(
           "line word %0d differs in %0d bits", tx_out_count, $countones(line_tx_data ^ expected)));
    end
    compared_tx++;
    if (loopback) loop_queue.push_back(line_tx_data);
    tx_out_count++;
  endfunction

  function automatic void watch_apb();
    if (!(psel && penable && pready && pwrite && !pslverr)) return;
    case (paddr)
      ADDR_CTRL: begin
        ctrl_shadow = pwdata & 32'h7F;
        if (((ctrl_shadow >> 1) & 7) == 0) ctrl_shadow = (ctrl_shadow & ~32'hE) | 32'h2;
        if (((ctrl_shadow >> 1) & 7) == 7) ctrl_shadow = (ctrl_shadow & ~32'hE) | 32'hC;
        config_pending = 1'b1;
      end
      ADDR_LOF_TIME: begin
        lof_shadow     = pwdata & 32'hFFFF;
        config_pending = 1'b1;
      end
      ADDR_SNAPSHOT: snapshot_pending = pwdata[0];
      default:       ;
    endcase
  endfunction

  // Inputs as the DUT takes them in this edge
  function automatic void cover_apb_and_reset();
    out_of_reset = rst_n ? out_of_reset + 1 : 0;
    if (psel && !penable) setup_after_reset = out_of_reset == 1;
    if (psel && penable && pready === 1'b1) begin
      apb_cov.sample(paddr, pwrite, pslverr === 1'b1, !rst_n, setup_after_reset);
    end
    if (!rst_n && !in_reset) reset_cov.sample(1'b1, line_rx_valid, tx_valid, psel);
    if (rst_n && in_reset) reset_cov.sample(1'b0, line_rx_valid, tx_valid, psel);
  endfunction

  function automatic void cover_blocks();
    block_info_t info;
    for (int index = 0; index < zfm_rx_blocks(); index++) begin
      info = model_block(index);
      block_cov.sample(info.stop_reason, info.halves, info.flips, info.repeated != 0);
    end
  endfunction

  function automatic void cover_outcome(int unsigned counters[CNT_NUM]);
    int unsigned late;
    late = 0;
    for (int i = CNT_CORR_ITER1 + 2; i < CNT_CORR_ITER1 + MAX_ITER; i++) late += counters[i];
    outcome_cov.sample(counters[CNT_CHIEN_DEFER] != 0, counters[CNT_FLIP_DEFER] != 0,
                       counters[CNT_BLK_CUT] != 0, counters[CNT_BLK_UNDECODED] != 0,
                       counters[CNT_UNCORR_INNER] + counters[CNT_UNCORR_OUTER] != 0, late != 0);
  endfunction

  // ==========================================================================
  // Line source
  // ==========================================================================

  function automatic void feed_stream();
    word_t word;
    if (loopback) begin
      if (loop_queue.size() == 0) return;
      word = loop_queue.pop_front();
      void'(model_line_word(stream_words));
    end else begin
      word = model_line_word(stream_words);
    end
    stream.push(word ^ channel_mask(stream_words));
    stream_words++;
    while (slip_word.size() > 0 && slip_word[0] <= stream_words) begin
      void'(slip_word.pop_front());
      stream.slip(slip_amount.pop_front());
    end
    while (los_word.size() > 0 && los_word[0] <= stream_words) begin
      void'(los_word.pop_front());
      los_left = los_length.pop_front();
    end
  endfunction

  function automatic void drive_inputs();
    bit take;

    // Client transmit
    tx_valid <= 1'b0;
    tx_sof   <= 1'b0;
    if (tx_on && tx_pattern.next()) begin
      tx_valid <= 1'b1;
      tx_data  <= client_word(data_seed, tx_index);
      tx_sof   <= sof_at(tx_index);
      tx_index++;
    end

    // Line receive
    line_rx_valid <= 1'b0;
    if (!rx_on) return;
    if (loopback) begin
      if (!stream.ready()) feed_stream();
      take = stream.ready();
    end else begin
      take = rx_pattern.next();
      while (take && !stream.ready()) feed_stream();
    end
    if (!take) return;

    line_rx_valid <= 1'b1;
    if (los_left > 0) begin
      void'(stream.pop());
      line_rx_data <= '0;
      los_left--;
    end else begin
      line_rx_data <= stream.pop();
    end
  endfunction

  // ==========================================================================
  // Bench cycle
  // ==========================================================================

  always @(posedge clk) begin
    cycle++;
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);

    cover_apb_and_reset();

    if (!rst_n) begin
      // The outputs of the first reset cycle still belong to the traffic
      // before it.
      if (!in_reset && pulse_edge) begin
        if (rx_valid) check_rx_word();
        if (line_tx_valid) check_tx_word();
      end

      // Outputs are known from the second reset cycle, since reset is synchronous.
      if (in_reset && (rx_valid !== 1'b0 || line_tx_valid !== 1'b0))
        fail("valid output during reset");
      if (!in_reset) restart_models();
      in_reset = 1'b1;
    end else begin
      in_reset         = 1'b0;
      config_pending   = 1'b0;
      snapshot_pending = 1'b0;
      watch_apb();

      if (line_rx_valid) begin
        zfm_rx_push(line_rx_data);
        rx_accept[rx_in_count] = cycle;
        rx_in_count++;
      end
      if (tx_valid && (tx_started || tx_sof)) begin
        tx_started             = 1'b1;
        tx_accept[tx_in_count] = cycle;
        tx_in_count++;
      end
      if (rx_valid) check_rx_word();
      if (line_tx_valid) check_tx_word();

      // A write applies from the cycle after its access phase.
      if (config_pending) apply_config();
      if (snapshot_pending) zfm_rx_snapshot();
    end

    if (in_reset && !release_reset) begin
      tx_valid      <= 1'b0;
      line_rx_valid <= 1'b0;
    end else begin
      drive_inputs();
    end
    if (release_reset) begin
      rst_n <= 1'b1;
      release_reset = 1'b0;
    end

    // Tasks wait on this event, not on the clock, so that they always run
    // after the sampling above in the same time step.
    sampled_prdata  = prdata;
    sampled_pready  = pready;
    sampled_pslverr = pslverr;
    sampled_irq     = irq;
    ->tick;
  end

  // ==========================================================================
  // APB master
  // ==========================================================================

  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            output logic [31:0] read_data, output logic error);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= data;
    @(tick);
    penable <= 1'b1;
    @(tick);
    while (sampled_pready !== 1'b1) @(tick);
    read_data = sampled_prdata;
    error     = sampled_pslverr;
    // One idle cycle between transfers: Verilator keeps the first of two
    // nonblocking writes to one signal in a time step, so an idle write and
    // the next setup must not meet.
    psel    <= 1'b0;
    penable <= 1'b0;
    @(tick);
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    logic        error;
    apb_access(1'b1, addr, data, unused, error);
    if (error !== 1'b0) fail($sformatf("write of 0x%03x gave an error", addr));
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    logic error;
    apb_access(1'b0, addr, 32'h0, data, error);
    if (error !== 1'b0) fail($sformatf("read of 0x%03x gave an error", addr));
  endtask

  task automatic apb_expect(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    apb_read(addr, data);
    if (data !== expected)
      fail($sformatf("0x%03x reads 0x%08x, expected 0x%08x", addr, data, expected));
  endtask

  task automatic apb_expect_error(input bit write, input logic [11:0] addr);
    logic [31:0] data;
    logic        error;
    apb_access(write, addr, 32'hFFFF_FFFF, data, error);
    if (error !== 1'b1)
      fail($sformatf("%s of 0x%03x gave no error", write ? "write" : "read", addr));
  endtask

  // A write whose setup phase is the last cycle before reset, so that its
  // access phase ends in the first reset cycle. It must end with an error
  // and change nothing. Reset then lasts length cycles in all.
  task automatic apb_write_into_reset(input logic [11:0] addr, input logic [31:0] data, int length);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= addr;
    pwdata  <= data;
    @(tick);
    penable <= 1'b1;
    enter_reset();
    @(tick);
    if (sampled_pready !== 1'b1 || sampled_pslverr !== 1'b1) begin
      fail($sformatf(
           "write of 0x%03x into reset: pready %b pslverr %b", addr, sampled_pready, sampled_pslverr
           ));
    end
    psel    <= 1'b0;
    penable <= 1'b0;
    leave_reset(length - 1, 1'b1);
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================

  task automatic wait_cycles(int count);
    repeat (count) @(tick);
  endtask

  task automatic enter_reset();
    rx_on <= 1'b0;
    tx_on <= 1'b0;
    rst_n <= 1'b0;
  endtask

  // The bench cycle releases reset and drives the first line and client
  // words in the same edge, so the DUT takes them in its first cycle out of
  // reset. A task that starts an APB access after this one returns puts its
  // setup phase into that cycle as well. Length counts the cycles from the
  // last reset edge so far and must be at least 2.
  task automatic leave_reset(int length, bit start);
    wait_cycles(length - 1);
    rx_on <= start;
    tx_on <= start;
    release_reset = 1'b1;
    @(tick);
  endtask

  // Reset for length cycles. The line and client start in the first cycle
  // after reset unless start is clear.
  task automatic do_reset(int length, bit start);
    enter_reset();
    leave_reset(length, start);
  endtask

  task automatic configure();
    logic [31:0] ctrl;
    ctrl = (CTRL_RESET & ~32'h7F) | (plain_line ? 32'h0 : 32'h70) | (iterations << 1) | decode_en;
    if (lof_time != int'(LOF_TIME_RESET)) apb_write(ADDR_LOF_TIME, lof_time);
    if (ctrl != CTRL_RESET) apb_write(ADDR_CTRL, ctrl);
  endtask

  task automatic run_until_stream(longint words);
    while (stream_words < words) @(tick);
  endtask

  // Writes of the decode settings in every slot of the traffic
  task automatic slot_writes(longint words);
    int value;
    while (stream_words < words) begin
      wait_cycles(SLOT_WORDS - 4);
      value = $urandom_range(0, 7);
      apb_write(ADDR_CTRL, (CTRL_RESET & ~32'hF) | (value << 1) | 32'($urandom_range(0, 5) != 0));
    end
  endtask

  // Decode settings written in the middle of every block, six iterations
  // for even stream blocks and one for odd ones
  task automatic block_setting_writes(longint words);
    longint block;
    int     count;
    block = 0;
    while (stream_words < words) begin
      while (stream_words < block * TX_WORDS + TX_WORDS / 2) @(tick);
      count = block % 2 == 0 ? MAX_ITER : 1;
      apb_write(ADDR_CTRL, (CTRL_RESET & ~32'hF) | (count << 1) | 32'h1);
      block++;
    end
  endtask

  // Reads of the status registers while the line runs, for the known-output
  // check of a netlist started from x
  task automatic status_polls(longint words);
    logic [31:0] value;
    while (stream_words < words) begin
      wait_cycles(STATUS_GAP);
      apb_read(ADDR_STATUS, value);
      apb_read(ADDR_IRQ_STATUS, value);
      apb_read(ADDR_INT_ERROR, value);
    end
  endtask

  task automatic traffic();
    longint words;
    words = (FIRST_ERROR_BLOCK + longint'(blocks) + 1) * TX_WORDS;
    if (cfg_every_slot) begin
      fork
        run_until_stream(words);
        slot_writes(words);
      join
    end else if (block_settings) begin
      fork
        run_until_stream(words);
        block_setting_writes(words);
      join
    end else if (status_reads) begin
      fork
        run_until_stream(words);
        status_polls(words);
      join
    end else if (test_name == "counter_distance") begin
      fork
        run_until_stream(words);
        counter_snapshots();
      join
    end else begin
      run_until_stream(words);
    end
  endtask

  // A snapshot, then every counter against the model's after settle cycles
  task automatic check_counters(input int settle, input string when,
                                output int unsigned counters[CNT_NUM]);
    logic [31:0] value;
    apb_write(ADDR_SNAPSHOT, 32'h1);
    wait_cycles(settle);
    for (int i = 0; i < CNT_NUM; i++) begin
      counters[i] = zfm_rx_counter(i);
      apb_read(ADDR_COUNTER + 12'(4 * i), value);
      if (value !== counters[i]) begin
        fail($sformatf("counter %0d reads %0d%s, model %0d", i, value, when, counters[i]));
      end
    end
  endtask

  // Clean line until every admitted block is out, then quiet, then compare
  task automatic drain_and_check();
    int unsigned        counters  [CNT_NUM];
    logic        [31:0] value;
    int                 in_frame;
    int                 oof;
    int                 lof;
    int                 mfas_lock;

    error_end = stream_words;
    wait_cycles(int'(DRAIN_WORDS));
    tx_on <= 1'b0;
    rx_on <= 1'b0;
    wait_cycles(QUIET_CYCLES);

    check_int_error();

    // Status
    void'(zfm_rx_status(in_frame, oof, lof, mfas_lock));
    apb_read(ADDR_STATUS, value);
    if (value[3:0] !== {mfas_lock[0], lof[0], oof[0], in_frame[0]}) begin
      fail($sformatf(
           "STATUS 0x%02x, model in_frame %0d oof %0d lof %0d mfas_lock %0d",
           value,
           in_frame,
           oof,
           lof,
           mfas_lock
           ));
    end
    if (value[4] !== 1'b1) fail("transmit not locked");

    // Counters
    check_counters(2, "", counters);
    $display("counters: corrected %0d/%0d, decoded %0d, undecoded %0d, cut %0d, clean %0d",
             counters[CNT_CORR_ONES], counters[CNT_CORR_ZEROS], counters[CNT_BLK_DECODED],
             counters[CNT_BLK_UNDECODED], counters[CNT_BLK_CUT], counters[CNT_BLK_CLEAN]);

    if (hamming_on)
      check_hamming(
        counted_before + longint'(counters[CNT_CORR_ONES]) + longint'(counters[CNT_CORR_ZEROS]));
    cover_blocks();
    cover_outcome(counters);

    // Interrupt line against its registers, then every cause cleared by
    // writing one to it. The line is quiet, so no cause can come back.
    apb_read(ADDR_IRQ_STATUS, value);
    irq_cov.sample(value[IRQ_CAUSES-1:0]);
    if ((value[IRQ_CAUSES-1:0] & irq_expected) !== irq_expected) begin
      fail($sformatf("IRQ_STATUS 0x%02x lacks the causes 0x%02x", value, irq_expected));
    end
    begin
      logic [31:0] enable;
      apb_read(ADDR_IRQ_ENABLE, enable);
      wait_cycles(2);
      if (sampled_irq !== |(value & enable)) fail("o_irq disagrees with IRQ_STATUS and IRQ_ENABLE");
    end
    apb_write(ADDR_IRQ_STATUS, value);
    apb_expect(ADDR_IRQ_STATUS, 32'h0);

    if (test_name == "counter_distance") check_counter_distance();
  endtask

  // Internal errors of the design. Legal traffic sets none, so a set bit is
  // a design fault. Its message names the register, which no other check
  // prints, so that no known failure can stand for it.
  task automatic check_int_error();
    logic [31:0] errors;
    logic [31:0] causes;
    apb_read(ADDR_INT_ERROR, errors);
    apb_read(ADDR_IRQ_STATUS, causes);
    if (errors !== 32'h0) begin
      fail($sformatf(
           "internal error: INT_ERROR 0x%08x (store full %b, group full %b, queue full %b, flip late %b)",
           errors,
           errors[0],
           errors[1],
           errors[2],
           errors[3]
           ));
      apb_write(ADDR_INT_ERROR, errors);
      apb_expect(ADDR_INT_ERROR, 32'h0);
    end
    if (causes[6] !== |errors[INT_ERROR_BITS-1:0]) begin
      fail($sformatf("internal error: IRQ_STATUS 0x%02x, INT_ERROR 0x%02x", causes, errors));
    end
  endtask

  // Payload distance of the block that starts at an output word, split into
  // corrected ones and zeros. Returns 0 while an output word is missing.
  function automatic bit payload_distance(input longint first_word, output int ones,
                                          output int zeros);
    ones  = 0;
    zeros = 0;
    for (int w = 0; w < BLOCK_WORDS; w++) begin
      if (!hamming_ones.exists(first_word + w)) return 1'b0;
      ones += hamming_ones[first_word+w];
      zeros += hamming_zeros[first_word+w];
    end
    return 1'b1;
  endfunction

  // Input-output distance against the flips of every block without a
  // repeated flip, and against the counters when no block has one
  task automatic check_hamming(longint counted);
    block_info_t info;
    longint      first_word;
    int          distance;
    int          distance_ones;
    int          distance_zeros;
    bit          complete;
    bit          received_clean;
    bit          exact;
    longint      total;
    int          checked;

    exact   = 1'b1;
    total   = 0;
    checked = 0;
    for (int index = 0; index < zfm_rx_blocks(); index++) begin
      info = model_block(index);
      if (info.admitted == 0) continue;
      first_word     = longint'(info.first_word);
      complete       = payload_distance(first_word, distance_ones, distance_zeros);
      distance       = distance_ones + distance_zeros;
      received_clean = 1'b1;
      for (int k = 0; k < BLOCK_WORDS && complete; k++) begin
        if (errored[first_word+k]) received_clean = 1'b0;
      end
      // An error-free block passes unchanged, with zero corrections.
      if (complete && received_clean && info.flips != 0) begin
        fail($sformatf("block %0d arrived without errors and has %0d flips", index, info.flips));
      end
      if (complete) block_distance[index] = distance;
      if (complete && info.repeated != 0) hamming_skipped[index] = 1'b1;
      if (!complete || info.repeated != 0) begin
        exact = 1'b0;
        continue;
      end
      checked++;
      total += longint'(distance);
      if (distance != info.flips) begin
        fail($sformatf(
             "block %0d: output differs from input in %0d payload bits, %0d flips (stop %0d after %0d halves)",
             index,
             distance,
             info.flips,
             info.stop_reason,
             info.halves
             ));
      end
    end
    $display("hamming check on %0d blocks, %0d bits", checked, total);
    if (exact && total != counted) begin
      fail($sformatf("corrected-bit counters %0d, input-output distance %0d", counted, total));
    end
  endtask

  // ==========================================================================
  // Counters against the distance
  // ==========================================================================

  // A snapshot after the first output word of every errored block. The
  // interface places a block's counts before its first output word, and
  // gives no earlier bound. The next errored block is three blocks later,
  // so it has not arrived by then, and the counts read are those of one
  // block with errors and two error-free blocks.
  task automatic counter_snapshots();
    block_info_t        info;
    longint             stream_block;
    int                 index;
    logic        [31:0] ones;
    logic        [31:0] zeros;

    for (int k = 0; k * COUNTER_SPACING < blocks; k++) begin
      stream_block = FIRST_ERROR_BLOCK + longint'(k * COUNTER_SPACING);
      index        = record_of(stream_block);
      while (index < 0) begin
        wait_cycles(16);
        index = record_of(stream_block);
      end
      info = model_block(index);
      while (rx_out_count <= longint'(info.first_word)) @(tick);

      apb_write(ADDR_SNAPSHOT, 32'h1);
      apb_read(ADDR_COUNTER + 12'(4 * CNT_CORR_ONES), ones);
      apb_read(ADDR_COUNTER + 12'(4 * CNT_CORR_ZEROS), zeros);
      if (ones !== zfm_rx_counter(CNT_CORR_ONES) || zeros !== zfm_rx_counter(CNT_CORR_ZEROS)) begin
        fail($sformatf(
             "snapshot after block %0d: corrected ones %0d zeros %0d, model %0d and %0d",
             stream_block,
             ones,
             zeros,
             zfm_rx_counter(
               CNT_CORR_ONES
             ),
             zfm_rx_counter(
               CNT_CORR_ZEROS
             )
             ));
      end
      counted_blocks.push_back(stream_block);
      counted_ones.push_back(ones);
      counted_zeros.push_back(zeros);
      counted_before += longint'(ones) + longint'(zeros);
    end
  endtask

  // CORR_ONES and CORR_ZEROS of every errored block against the distance
  // between its received payload, after descrambling, and its output
  // payload. A bit that was one on the line and is zero at the output
  // counts as a corrected one. A bit flipped k times adds k / 2, rounded
  // down, to each counter beyond the distance, which the model's flips give.
  function automatic void check_counter_distance();
    block_info_t info;
    int          index;
    longint      first_word;
    int          distance_ones;
    int          distance_zeros;
    int          excess_ones;
    int          excess_zeros;
    int          repeated_bits;
    int          repeated_excess;
    int          decoded;
    int          exceeded;
    bit          complete;
    string       first_case;

    decoded  = 0;
    exceeded = 0;
    foreach (counted_blocks[k]) begin
      index = record_of(counted_blocks[k]);
      if (index < 0) begin
        fail($sformatf("no block starts at stream block %0d", counted_blocks[k]));
        continue;
      end
      info = model_block(index);
      if (info.admitted != 0 && (info.stop_reason == STOP_CLEAN
                                 || info.stop_reason == STOP_ITERATIONS))
        decoded++;
      first_word = longint'(info.first_word);
      complete   = payload_distance(first_word, distance_ones, distance_zeros);
      if (!complete) begin
        fail($sformatf("block %0d: output incomplete", counted_blocks[k]));
        continue;
      end
      void'(zfm_rx_block_repeats(index, repeated_bits, repeated_excess));
      excess_ones  = int'(counted_ones[k]) - distance_ones;
      excess_zeros = int'(counted_zeros[k]) - distance_zeros;
      $display(
        "block %0d: counted ones %0d zeros %0d, distance ones %0d zeros %0d, %0d payload flips, %0d payload bits flipped more than once (excess %0d), stop %0d after %0d halves",
        counted_blocks[k], counted_ones[k], counted_zeros[k], distance_ones, distance_zeros,
        info.flips, repeated_bits, repeated_excess, info.stop_reason, info.halves);

      if (excess_ones != excess_zeros || excess_ones != repeated_excess) begin
        fail($sformatf(
             "block %0d: counters exceed the distance by %0d ones and %0d zeros, the model's repeated flips by %0d each",
             counted_blocks[k],
             excess_ones,
             excess_zeros,
             repeated_excess
             ));
      end
      if (excess_ones != 0 || excess_zeros != 0) begin
        if (exceeded == 0) begin
          first_case = $sformatf(
            "block %0d: CORR_ONES %0d CORR_ZEROS %0d, distance %0d ones %0d zeros, %0d bits flipped more than once",
            counted_blocks[k],
            counted_ones[k],
            counted_zeros[k],
            distance_ones,
            distance_zeros,
            repeated_bits
          );
        end
        exceeded++;
      end
    end
    $display("counter check on %0d errored blocks, %0d decoded", counted_blocks.size(), decoded);

    if (decoded < COUNTER_LEAST_DECODED) begin
      fail($sformatf("%0d errored blocks decoded, not %0d or more", decoded, COUNTER_LEAST_DECODED
           ));
    end

    // One line for all blocks, last, since Verilator stops at the first error
    if (exceeded != 0) begin
      fail($sformatf(
           "counters differ from the distance in %0d of %0d blocks, first %s",
           exceeded,
           counted_blocks.size(),
           first_case
           ));
    end
  endfunction

  // ==========================================================================
  // Scenario outcome
  // ==========================================================================

  // Record of the block that starts near a stream word, or none
  function automatic bit block_near(longint stream_word, output block_info_t found);
    block_info_t info;
    for (int index = 0; index < zfm_rx_blocks(); index++) begin
      info = model_block(index);
      if (longint'(info.first_word) >= stream_word - BLOCK_SLACK
          && longint'(info.first_word) <= stream_word + BLOCK_SLACK) begin
        found = info;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Stop, halves and flips of the block that starts at a stream block, with
  // -1 for a field that is not checked
  function automatic void expect_block(longint stream_block, int stop_reason, int halves,
                                       int flips);
    block_info_t info;
    if (!block_near(stream_block * TX_WORDS, info)) begin
      fail($sformatf("no block starts at stream block %0d", stream_block));
      return;
    end
    if ((stop_reason >= 0 && info.stop_reason != stop_reason)
        || (halves >= 0 && info.halves != halves) || (flips >= 0 && info.flips != flips)) begin
      fail($sformatf(
           "block %0d stops %0d after %0d halves with %0d flips, not %0d, %0d and %0d",
           stream_block,
           info.stop_reason,
           info.halves,
           info.flips,
           stop_reason,
           halves,
           flips
           ));
    end
  endfunction

  // Every block with a restored bit is left out of the Hamming check, and
  // its distance falls short of its flips by two per restored bit. Every
  // other block is checked.
  function automatic void check_restored();
    block_info_t info;
    bit          loaded;
    int          index;
    for (longint block = FIRST_ERROR_BLOCK; block < FIRST_ERROR_BLOCK + blocks; block++) begin
      loaded = block % 2 == 0;
      index  = -1;
      for (int k = 0; k < zfm_rx_blocks(); k++) begin
        info = model_block(k);
        if (longint'(info.first_word) >= block * TX_WORDS - BLOCK_SLACK
            && longint'(info.first_word) <= block * TX_WORDS + BLOCK_SLACK) begin
          index = k;
          break;
        end
      end
      if (index < 0) begin
        fail($sformatf("no block starts at stream block %0d", block));
      end else if ((info.repeated != 0) != loaded || hamming_skipped.exists(index) != loaded) begin
        fail($sformatf(
             "block %0d: repeated flip %0d, left out of the Hamming check %0d",
             block,
             info.repeated,
             hamming_skipped.exists(
               index
             )
             ));
      end else if (loaded && !block_distance.exists(index)) begin
        fail($sformatf("block %0d: output incomplete", block));
      end else if (loaded && block_distance[index] != info.flips - 2 * RESTORED_BITS) begin
        fail($sformatf(
             "block %0d: %0d flips, distance %0d", block, info.flips, block_distance[index]));
      end
    end
    $display("%0d blocks with a restored bit left out of the Hamming check", hamming_skipped.num());
  endfunction

  // Admission by slots
  localparam longint NINE_CHIEN_BLOCK = 6;
  localparam int NINE_CHIEN_JOBS = 9;
  localparam int NINE_CHIEN_FLIPS = 164;
  localparam int UNSETTLED_JOBS = 16;
  localparam int UNSETTLED_FLIPS = 192;
  localparam int READ_OPEN_FLIPS = 244;
  localparam int LAST_INNER_FLIPS = 720;

  // Model record index of the block that starts at a stream block, or -1
  function automatic int record_of(longint stream_block);
    block_info_t info;
    for (int index = 0; index < zfm_rx_blocks(); index++) begin
      info = model_block(index);
      if (longint'(info.first_word) >= stream_block * TX_WORDS - BLOCK_SLACK
          && longint'(info.first_word) <= stream_block * TX_WORDS + BLOCK_SLACK)
        return index;
    end
    return -1;
  endfunction

  // Lane of a stream block's record, or -1
  function automatic int model_lane(longint stream_block);
    int index;
    int lane;
    int held;
    int early;
    int chien;
    index = record_of(stream_block);
    if (index < 0 || zfm_rx_block_lane(index, lane, held, early, chien) == 0) return -1;
    return lane;
  endfunction

  // Wait, wait for an early stop and Chien jobs of the last half of a
  // stream block, with -1 for a field that is not checked
  function automatic void expect_admission(longint stream_block, int held, int early_stop,
                                           int chien);
    int index;
    int lane;
    int is_held;
    int is_early;
    int jobs;
    index = record_of(stream_block);
    if (index < 0 || zfm_rx_block_lane(index, lane, is_held, is_early, jobs) == 0) begin
      fail($sformatf("no block starts at stream block %0d", stream_block));
      return;
    end
    $display("block %0d: lane %0d, waited %0d, for an early stop %0d, %0d Chien jobs last",
             stream_block, lane, is_held, is_early, jobs);
    if ((held >= 0 && is_held != held) || (early_stop >= 0 && is_early != early_stop)
        || (chien >= 0 && jobs != chien)) begin
      fail($sformatf(
           "block %0d waited %0d, for an early stop %0d, %0d Chien jobs, not %0d, %0d and %0d",
           stream_block,
           is_held,
           is_early,
           jobs,
           held,
           early_stop,
           chien
           ));
    end
  endfunction

  // Flip engine loads
  localparam int LOAD_ENGINE = 0;
  localparam int ENGINE_INNER_LEAST = 85;
  localparam longint MFAS_LOADED_BLOCK = 8;  // loaded, and a frame carries a moved MFAS
  localparam longint LOS_BLOCK = 12;  // lost signal from word 50 on
  localparam int ENGINE_CUT_LEAST = 1;
  localparam int FLIP_ENGINE_MACROS = 7;  // macros of a loaded set 0 to 3

  // The scenarios load the macros m with m mod 8 = e, and the outer loads
  // cover every other macro of that set.
  localparam int LOAD_STRIDE = 8;
  localparam int OUTER_LOAD_STEP = 2;
  localparam int SHARE_OUTER_LEAST = 240;
  localparam int SHARE_FULL_MACROS = 16;
  localparam int SHARE_LIGHT_LEAST = 100;
  localparam int SHARE_LIGHT_FULL = 5;
  localparam int SHARE_SHORT_LEAST = 184;
  localparam int SHARE_SHORT_FULL = 10;

  // Class whose pieces a macro holds in a block. Store word a puts piece j
  // in macro (5a + j) mod 52, so a block turns its classes by five macros
  // for each word of its first address.
  function automatic int macro_class(int first_word, int macro);
    return ((macro - 5 * (first_word % RX_DELAY)) % RX_MACROS + RX_MACROS) % RX_MACROS;
  endfunction

  // Engine of the macro that holds piece 0 of the word stored first
  function automatic int first_word_engine(int first_word);
    return 5 * (first_word % RX_DELAY) % RX_MACROS % LOAD_STRIDE;
  endfunction

  // Engine that a block's loads aim at. In flip_tail_read_first and
  // flip_outer_store_short an even block loads the engine of the next
  // block's first word and an odd block that of its own.
  function automatic int loaded_engine(longint stream_block, int first_word);
    if (test_name != "flip_tail_read_first" && test_name != "flip_outer_store_short")
      return LOAD_ENGINE;
    if (stream_block % 2 == 0) return first_word_engine(first_word + int'(TX_WORDS));
    return first_word_engine(first_word);
  endfunction

  // Flips of one half of a model record on every macro of an engine
  function automatic void engine_flips(int index, int first_word, int half, int engine,
                                       output int flips[FLIP_ENGINE_MACROS], output int total);
    int macro;
    total = 0;
    for (int k = 0; k < FLIP_ENGINE_MACROS; k++) begin
      macro = engine + k * LOAD_STRIDE;
      flips[k] = macro < RX_MACROS ?
        zfm_rx_half_class_flips(index, half, macro_class(first_word, macro)) : 0;
      total += flips[k];
    end
  endfunction

  // Prints the engine loads of every half as the model applies it, so that
  // a run that an assertion stops still shows the loads of the halves that
  // came before.
  task automatic watch_engine_loads();
    int          printed      [int];
    block_info_t info;
    longint      stream_block;
    int          engine;
    int          flips        [FLIP_ENGINE_MACROS];
    int          total;
    int          every;
    string       loads;
    forever begin
      wait_cycles(SLOT_WORDS);
      for (int index = 0; index < zfm_rx_blocks(); index++) begin
        info = model_block(index);
        if (info.admitted == 0) continue;
        if (!printed.exists(index)) printed[index] = 0;
        stream_block = (longint'(info.first_word) + BLOCK_SLACK) / TX_WORDS;
        engine       = loaded_engine(stream_block, info.first_word);
        for (int half = printed[index]; half < info.halves; half++) begin
          engine_flips(index, info.first_word, half, engine, flips, total);
          loads = "";
          for (int k = 0; k < FLIP_ENGINE_MACROS; k++) begin
            if (engine + k * LOAD_STRIDE < RX_MACROS) loads = {loads, $sformatf(" %2d", flips[k])};
          end
          every = 0;
          for (int macro = 0; macro < RX_MACROS; macro++) begin
            every += zfm_rx_half_class_flips(index, half, macro_class(info.first_word, macro));
          end
          $display(
            "[%0d] block %0d %s half %0d: engine %0d flips by macro%s, %0d in all, %0d on every macro",
            cycle, stream_block, half % 2 == 0 ? "inner" : "outer", half / 2 + 1, engine, loads,
            total, every);
        end
        printed[index] = info.halves;
      end
    end
  endtask

  // The engine loads of every half of a stream block: the outer class
  // budget on every other macro of the set in every outer half, and at least
  // ENGINE_INNER_LEAST on the engine in every inner half that is loaded
  function automatic void check_engine_loads(longint stream_block, bit inner_loaded = 1'b1,
                                             bit outer_loaded = 1'b1);
    block_info_t info;
    int          index;
    int          engine;
    int          flips        [FLIP_ENGINE_MACROS];
    int          total;
    int          short_macros;

    index = record_of(stream_block);
    if (index < 0) begin
      fail($sformatf("no block starts at stream block %0d", stream_block));
      return;
    end
    info   = model_block(index);
    engine = loaded_engine(stream_block, info.first_word);
    for (int half = 0; half < info.halves; half++) begin
      engine_flips(index, info.first_word, half, engine, flips, total);
      short_macros = 0;
      for (int k = 0; k < FLIP_ENGINE_MACROS; k += OUTER_LOAD_STEP) begin
        if (engine + k * LOAD_STRIDE < RX_MACROS && flips[k] != FLIP_BUDGET_OUT) short_macros++;
      end
      if (inner_loaded && half % 2 == 0 && total < ENGINE_INNER_LEAST) begin
        fail($sformatf(
             "block %0d inner half %0d puts %0d flips on engine %0d, not %0d or more",
             stream_block,
             half / 2 + 1,
             total,
             engine,
             ENGINE_INNER_LEAST
             ));
      end
      if (outer_loaded && half % 2 == 1 && short_macros != 0) begin
        fail($sformatf(
             "block %0d outer half %0d leaves %0d even macros of the set below %0d flips",
             stream_block,
             half / 2 + 1,
             short_macros,
             FLIP_BUDGET_OUT
             ));
      end
    end
  endfunction

  // The inner class budget on every macro of the loaded engine in the
  // first inner half of a stream block
  function automatic void check_first_inner_half(longint stream_block);
    block_info_t info;
    int          index;
    int          engine;
    int          flips  [FLIP_ENGINE_MACROS];
    int          total;

    index = record_of(stream_block);
    if (index < 0) begin
      fail($sformatf("no block starts at stream block %0d", stream_block));
      return;
    end
    info   = model_block(index);
    engine = loaded_engine(stream_block, info.first_word);
    engine_flips(index, info.first_word, 0, engine, flips, total);
    for (int k = 0; k < FLIP_ENGINE_MACROS; k++) begin
      if (engine + k * LOAD_STRIDE < RX_MACROS && flips[k] != FLIP_BUDGET_IN) begin
        fail($sformatf(
             "block %0d inner half puts %0d flips on macro %0d, not %0d",
             stream_block,
             flips[k],
             engine + k * LOAD_STRIDE,
             FLIP_BUDGET_IN
             ));
      end
    end
  endfunction

  // A one-iteration block of flip_tail_read_first: its inner half puts the
  // inner class budget on every macro of its first word's engine, and its
  // outer half the outer round budget on the macro of its first word.
  function automatic void check_read_first(longint stream_block);
    int index;
    int first;
    check_first_inner_half(stream_block);
    index = record_of(stream_block);
    if (index < 0) return;
    first = zfm_rx_half_class_flips(index, 1, 0);
    $display("block %0d outer half 1: %0d flips on the macro of its first word", stream_block,
             first);
    if (first != FLIP_ROUND_OUT) begin
      fail($sformatf(
           "block %0d outer half puts %0d flips on the macro of its first word, not %0d",
           stream_block,
           first,
           FLIP_ROUND_OUT
           ));
    end
  endfunction

  // A one-iteration block of flip_port_share: no inner flip, and an outer
  // half of at least least_flips on the other engines' macros, least_full of
  // them at the class budget
  function automatic void check_port_share(longint stream_block, int least_flips, int least_full);
    block_info_t info;
    int          index;
    int          flips;
    int          inner_total;
    int          outer_total;
    int          engine_total;
    int          full;
    string       loads;

    index = record_of(stream_block);
    if (index < 0) begin
      fail($sformatf("no block starts at stream block %0d", stream_block));
      return;
    end
    info         = model_block(index);
    inner_total  = 0;
    outer_total  = 0;
    engine_total = 0;
    full         = 0;
    loads        = "";
    for (int macro = 0; macro < RX_MACROS; macro++) begin
      inner_total += zfm_rx_half_class_flips(index, 0, macro_class(info.first_word, macro));
      flips = zfm_rx_half_class_flips(index, 1, macro_class(info.first_word, macro));
      outer_total += flips;
      if (macro % LOAD_STRIDE == LOAD_ENGINE) engine_total += flips;
      if (flips == FLIP_BUDGET_OUT) full++;
      if (flips != 0) loads = {loads, $sformatf(" %0d:%0d", macro, flips)};
    end
    $display("block %0d outer half 1: %0d flips, %0d macros at %0d, macro:flips%s", stream_block,
             outer_total, full, FLIP_BUDGET_OUT, loads);
    if (inner_total != 0 || engine_total != 0 || outer_total < least_flips || full < least_full)
    begin
      fail($sformatf(
           "block %0d: %0d inner flips, %0d outer flips, %0d on engine %0d, %0d macros at %0d",
           stream_block,
           inner_total,
           outer_total,
           engine_total,
           LOAD_ENGINE,
           full,
           FLIP_BUDGET_OUT
           ));
    end
  endfunction

  // Inner half 3 of a flip_engine_tail block puts the class budget on one
  // class. The round budget holds its last result to FLIP_ROUND_IN flips of
  // that class, not the 16 that the scenario was first written for.
  localparam int TAIL_HALF = 4;

  function automatic void check_tail_class(longint stream_block);
    int index;
    int most;
    index = record_of(stream_block);
    if (index < 0) return;
    most = 0;
    for (int class_index = 0; class_index < RX_MACROS; class_index++) begin
      most = zfm_rx_half_class_flips(index, TAIL_HALF, class_index) > most ?
        zfm_rx_half_class_flips(index, TAIL_HALF, class_index) : most;
    end
    if (most != FLIP_BUDGET_IN) begin
      fail($sformatf(
           "block %0d inner half 3 puts at most %0d flips on a class, not %0d",
           stream_block,
           most,
           FLIP_BUDGET_IN
           ));
    end
  endfunction

  // The directed scenarios check that the model's schedule reached the case
  // they were written for, so that a change of a count rule cannot turn one
  // into a test of nothing.
  task automatic check_outcome();
    block_info_t info;
    int          full;
    longint      target;
    int          halves;
    int          lane_now;
    int          lane_before;
    int          cut;

    full = 0;
    for (int index = 0; index < zfm_rx_blocks(); index++) begin
      info = model_block(index);
      if (info.admitted != 0 && info.stop_reason == STOP_ITERATIONS && info.halves == 2 * MAX_ITER)
        full++;
    end
    $display("%0d blocks ran all %0d halves", full, 2 * MAX_ITER);

    case (test_name)
      "wait_solver_read", "wait_worst_halves", "retire_class_burst", "outer_drain_meet",
      "flip_budget_macro": begin
        if (full < blocks) fail($sformatf("%0d of %0d blocks ran all halves", full, blocks));
      end
      "relock_lane_entry", "relock_drop_wait": begin
        target = test_name == "relock_lane_entry" ? RELOCK_ENTRY_BLOCK : RELOCK_WAIT_BLOCK;
        halves = test_name == "relock_lane_entry" ? 1 : 0;
        if (!block_near(target * TX_WORDS, info)) begin
          fail($sformatf("no block starts at stream block %0d", target));
        end else begin
          $display("block %0d: stop %0d after %0d halves", target, info.stop_reason, info.halves);
          if (info.stop_reason != STOP_CUT || info.halves != halves) begin
            fail($sformatf(
                 "block %0d stops %0d after %0d halves, not cut after %0d",
                 target,
                 info.stop_reason,
                 info.halves,
                 halves
                 ));
          end
        end
      end
      "wait_group0_read", "wait_last_iterations": begin
        for (longint block = FIRST_ERROR_BLOCK; block < FIRST_ERROR_BLOCK + blocks; block++) begin
          expect_block(block, STOP_ITERATIONS, 2 * MAX_ITER, WAIT_LOAD_FLIPS);
        end
      end
      "group_fifo_bursts": begin
        for (longint block = FIRST_ERROR_BLOCK; block < FIRST_ERROR_BLOCK + blocks; block++) begin
          expect_block(block, STOP_ITERATIONS, 2 * MAX_ITER, BURST_FLIPS);
        end
      end
      "flip_engine_tail": begin
        for (longint block = FIRST_ERROR_BLOCK; block < FIRST_ERROR_BLOCK + blocks; block++) begin
          expect_block(block, STOP_CLEAN, 5, ENGINE_TAIL_FLIPS);
          check_tail_class(block);
        end
      end
      "early_stop_relock": begin
        expect_block(EARLY_STOP_BLOCK, STOP_CLEAN, 6, EARLY_STOP_FLIPS);
        expect_block(EARLY_STOP_BLOCK + 1, STOP_CUT, 0, 0);
        expect_admission(EARLY_STOP_BLOCK + 1, 1, 1, -1);
      end
      "miscorrect_restore": begin
        for (longint block = FIRST_ERROR_BLOCK; block < FIRST_ERROR_BLOCK + blocks; block++) begin
          if (block % 2 == 0) expect_block(block, STOP_CLEAN, 4, MISCORRECT_FLIPS);
          else expect_block(block, STOP_CLEAN, 1, PLAIN_FLIPS);
        end
        check_restored();
      end
      "admit_nine_chien_relock": begin
        expect_block(NINE_CHIEN_BLOCK, STOP_CLEAN, 6, NINE_CHIEN_FLIPS);
        expect_admission(NINE_CHIEN_BLOCK, 0, 0, NINE_CHIEN_JOBS);
        expect_block(NINE_CHIEN_BLOCK + 1, STOP_CUT, 0, 0);
        expect_admission(NINE_CHIEN_BLOCK + 1, 1, 1, -1);
      end
      "admit_unsettled_clean": begin
        for (longint block = FIRST_ERROR_BLOCK; block < FIRST_ERROR_BLOCK + blocks; block++) begin
          if (block % 2 == 0) begin
            expect_block(block, STOP_CLEAN, 6, UNSETTLED_FLIPS);
            expect_admission(block, 0, 0, UNSETTLED_JOBS);
          end else begin
            expect_block(block, STOP_ITERATIONS, 2 * MAX_ITER, 0);
            expect_admission(block, 1, 1, -1);
          end
        end
      end
      "admit_read_open": begin
        for (longint block = FIRST_ERROR_BLOCK; block < FIRST_ERROR_BLOCK + blocks; block++) begin
          expect_block(block, STOP_ITERATIONS, 2 * MAX_ITER, READ_OPEN_FLIPS);
          expect_admission(block, int'(block % 2), 0, -1);
          if (block % 2 == 1 && block >= FIRST_ERROR_BLOCK + 2) begin
            lane_now    = model_lane(block);
            lane_before = model_lane(block - 2);
            if (lane_now != lane_before)
              fail($sformatf("block %0d waits for another lane than block %0d", block, block - 2));
          end
        end
      end
      "last_inner_bursts": begin
        for (longint block = FIRST_ERROR_BLOCK; block < FIRST_ERROR_BLOCK + blocks; block++) begin
          expect_block(block, STOP_ITERATIONS, 2 * MAX_ITER, LAST_INNER_FLIPS);
        end
      end
      "flip_round_macro": begin
        for (longint block = FIRST_ERROR_BLOCK; block < FIRST_ERROR_BLOCK + blocks; block++) begin
          expect_block(block, STOP_ITERATIONS, 2 * MAX_ITER, ROUND_MACRO_FLIPS);
        end
      end
      "group_burst_runs": begin
        for (longint block = FIRST_ERROR_BLOCK; block < FIRST_ERROR_BLOCK + blocks; block++) begin
          expect_block(block, STOP_CLEAN, 2, BURST_RUN_FLIPS);
        end
      end
      "worst_halves_lane", "stress_worst": begin
        for (longint block = FIRST_ERROR_BLOCK; block < FIRST_ERROR_BLOCK + blocks; block++) begin
          expect_block(block, STOP_ITERATIONS, 2 * MAX_ITER, WORST_HALVES_FLIPS);
        end
      end
      "stress_random", "stress_awgn_5e3", "stress_awgn_1e2": begin
        if (full < blocks) fail($sformatf("%0d of %0d blocks ran all halves", full, blocks));
      end
      "flip_engine_flood", "flip_engine_gaps", "stress_flip_engine", "flip_cluster_inner",
      "flip_cluster_both": begin
        for (longint block = FIRST_ERROR_BLOCK; block < FIRST_ERROR_BLOCK + blocks; block++) begin
          expect_block(block, STOP_ITERATIONS, 2 * MAX_ITER, -1);
          check_engine_loads(block);
        end
      end
      "flip_tail_read_first": begin
        for (longint block = FIRST_ERROR_BLOCK; block < FIRST_ERROR_BLOCK + blocks; block++) begin
          if (block % 2 == 0) begin
            expect_block(block, STOP_ITERATIONS, 2 * MAX_ITER, -1);
            check_engine_loads(block);
          end else begin
            expect_block(block, STOP_ITERATIONS, 2, -1);
            check_read_first(block);
          end
        end
      end
      "flip_port_share", "flip_port_share_gaps", "flip_share_light": begin
        for (longint block = FIRST_ERROR_BLOCK; block < FIRST_ERROR_BLOCK + blocks; block++) begin
          if (block % 2 == 0) begin
            expect_block(block, STOP_ITERATIONS, 2 * MAX_ITER, -1);
            check_engine_loads(block, 1'b1, 1'b0);
          end else if (test_name == "flip_share_light") begin
            expect_block(block, STOP_ITERATIONS, 2, -1);
            check_port_share(block, SHARE_LIGHT_LEAST, SHARE_LIGHT_FULL);
          end else begin
            expect_block(block, STOP_ITERATIONS, 2, -1);
            check_port_share(block, SHARE_OUTER_LEAST, SHARE_FULL_MACROS);
          end
        end
      end
      "flip_share_short": begin
        expect_block(FIRST_ERROR_BLOCK + 1, STOP_ITERATIONS, 2, -1);
        check_port_share(FIRST_ERROR_BLOCK + 1, SHARE_SHORT_LEAST, SHARE_SHORT_FULL);
      end
      "flip_inner_store_short": begin
        expect_block(FIRST_ERROR_BLOCK, STOP_ITERATIONS, 2 * MAX_ITER, -1);
        check_engine_loads(FIRST_ERROR_BLOCK);
        expect_block(FIRST_ERROR_BLOCK + 1, STOP_ITERATIONS, 2 * MAX_ITER, -1);
        check_first_inner_half(FIRST_ERROR_BLOCK + 1);
      end
      "flip_outer_store_short": begin
        expect_block(FIRST_ERROR_BLOCK, STOP_ITERATIONS, 2 * MAX_ITER, -1);
        check_engine_loads(FIRST_ERROR_BLOCK, 1'b0);
        expect_block(FIRST_ERROR_BLOCK + 1, STOP_ITERATIONS, 2, -1);
        check_read_first(FIRST_ERROR_BLOCK + 1);
      end
      "flip_engine_relock": begin
        // Blocks that a relock cuts or that arrive out of frame run fewer
        // halves, and the loads of every half that ran are still checked.
        // Only even blocks are loaded. Block 8 carries a moved MFAS byte as
        // an error, and the blocks from the loss of signal on carry zeros,
        // so they are left out of the load check.
        cut = 0;
        for (longint block = FIRST_ERROR_BLOCK; block < FIRST_ERROR_BLOCK + blocks; block++) begin
          if (!block_near(block * TX_WORDS, info) || info.admitted == 0) continue;
          if (info.stop_reason == STOP_CUT) cut++;
          if (block % 2 == 1 || block == MFAS_LOADED_BLOCK || block >= LOS_BLOCK) continue;
          check_engine_loads(block);
        end
        $display("%0d blocks cut", cut);
        if (cut < ENGINE_CUT_LEAST) fail("no block was cut by the relocks");
        if (full < blocks / 2) fail($sformatf("%0d of %0d blocks ran all halves", full, blocks));
      end
      "reset_pulse_decode": begin
        check_pulses();
      end
      default: ;
    endcase
  endtask

  // The scheduler keeps, in simulation only, the most cycles by which a
  // lane step came after its slot boundary.
  // A netlist has no such record, so its runs report none.
  function automatic void report_step_late();
`ifndef ZF_NETLIST
    int unsigned latest;
    latest = dut.u_sched.g_lane[0].u_lane.step_late_max;
    if (dut.u_sched.g_lane[1].u_lane.step_late_max > latest) begin
      latest = dut.u_sched.g_lane[1].u_lane.step_late_max;
    end
    $display("latest lane step after its boundary: %0d cycles", latest);
`else
    $display("latest lane step after its boundary: not recorded in a netlist run");
`endif
  endfunction

  // ==========================================================================
  // Register checks
  // ==========================================================================

  // The first access is in the first cycle after reset.
  task automatic register_checks();
    apb_expect(ADDR_ID, ID_VALUE);
    apb_expect(ADDR_CTRL, CTRL_RESET);
    apb_expect(ADDR_LOF_TIME, LOF_TIME_RESET);
    apb_expect(ADDR_IRQ_ENABLE, 32'h0);
    apb_expect(ADDR_IRQ_STATUS, 32'h0);
    apb_expect(ADDR_INT_ERROR, 32'h0);

    apb_write(ADDR_CTRL, 32'h0000_0070);
    apb_expect(ADDR_CTRL, 32'h0000_0072);
    apb_write(ADDR_CTRL, 32'hFFFF_FFFF);
    apb_expect(ADDR_CTRL, 32'h0000_007D);
    apb_write(ADDR_CTRL, 32'h0000_0077);
    apb_expect(ADDR_CTRL, 32'h0000_0077);
    apb_write(ADDR_CTRL, CTRL_RESET);
    apb_write(ADDR_LOF_TIME, 32'h0001_2345);
    apb_expect(ADDR_LOF_TIME, 32'h0000_2345);
    apb_write(ADDR_LOF_TIME, LOF_TIME_RESET);
    apb_write(ADDR_IRQ_ENABLE, 32'hFFFF_FFFF);
    apb_expect(ADDR_IRQ_ENABLE, 32'h0000_007F);
    apb_write(ADDR_IRQ_ENABLE, 32'h0);
    apb_write(ADDR_INT_ERROR, 32'hFFFF_FFFF);
    apb_expect(ADDR_INT_ERROR, 32'h0);

    apb_expect_error(1'b1, ADDR_ID);
    apb_expect_error(1'b1, ADDR_STATUS);
    apb_expect_error(1'b0, ADDR_SNAPSHOT);
    apb_expect_error(1'b0, 12'h020);
    apb_expect_error(1'b1, 12'h7FC);
    apb_expect_error(1'b1, ADDR_COUNTER);
  endtask

  // An access while reset is asserted ends with an error and changes nothing.
  task automatic access_in_reset();
    logic [31:0] data;
    logic        error;
    rst_n <= 1'b0;
    wait_cycles(2);
    apb_access(1'b1, ADDR_CTRL, 32'h0, data, error);
    if (error !== 1'b1) fail("write during reset gave no error");
    rst_n <= 1'b1;
    apb_expect(ADDR_CTRL, CTRL_RESET);
  endtask

  // ==========================================================================
  // Transfers set up in the last reset cycle
  // ==========================================================================

  function automatic logic [11:0] edge_address(int register_index);
    case (register_index)
      0:       return ADDR_ID;
      1:       return ADDR_CTRL;
      2:       return ADDR_LOF_TIME;
      3:       return ADDR_STATUS;
      4:       return ADDR_IRQ_STATUS;
      5:       return ADDR_IRQ_ENABLE;
      6:       return ADDR_INT_ERROR;
      default: return ADDR_COUNTER;
    endcase
  endfunction

  function automatic logic [31:0] reset_value(logic [11:0] addr);
    case (addr)
      ADDR_ID:       return ID_VALUE;
      ADDR_CTRL:     return CTRL_RESET;
      ADDR_LOF_TIME: return LOF_TIME_RESET;
      ADDR_STATUS:   return STATUS_RESET;
      default:       return 32'h0;
    endcase
  endfunction

  // Registers that hold another value than their reset value before the
  // reset. ID never changes, and legal traffic sets no INT_ERROR cause.
  function automatic bit holds_other_value(logic [11:0] addr, bit traffic);
    case (addr)
      ADDR_CTRL, ADDR_LOF_TIME, ADDR_IRQ_ENABLE:  return 1'b1;
      ADDR_STATUS, ADDR_IRQ_STATUS, ADDR_COUNTER: return traffic;
      default:                                    return 1'b0;
    endcase
  endfunction

  // Reset for length cycles, the last of which carries the setup phase of
  // a transfer, so that its access phase is the first cycle after reset.
  // With traffic set, the line and client run up to the reset and again
  // from the first cycle after it.
  task automatic reset_edge_access(
    input bit write, input logic [11:0] addr, input logic [31:0] data, input int length,
    input bit traffic, output logic [31:0] read_data, output logic ready, output logic error);
    rst_n <= 1'b0;
    rx_on <= traffic;
    tx_on <= traffic;
    wait_cycles(length - 1);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= data;
    release_reset = 1'b1;
    @(tick);
    penable <= 1'b1;
    @(tick);
    read_data = sampled_prdata;
    ready     = sampled_pready;
    error     = sampled_pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
    @(tick);
    edge_cases++;
  endtask

  // Registers written away from their reset values, then a read set up in
  // the last cycle of a reset, which must return the reset value
  task automatic edge_read(input int register_index, input int length, input bit traffic);
    logic [11:0] addr;
    logic [31:0] expected;
    logic [31:0] previous;
    logic [31:0] data;
    logic        ready;
    logic        error;

    addr     = edge_address(register_index);
    expected = reset_value(addr);
    if (traffic) begin
      rx_on <= 1'b1;
      tx_on <= 1'b1;
      run_until_stream(EDGE_TRAFFIC_WORDS);
      apb_write(ADDR_SNAPSHOT, 32'h1);
    end
    apb_write(ADDR_CTRL, CTRL_STALE);
    apb_write(ADDR_LOF_TIME, LOF_TIME_STALE);
    apb_write(ADDR_IRQ_ENABLE, IRQ_ENABLE_STALE);
    apb_read(addr, previous);
    if (holds_other_value(addr, traffic) && previous === expected) begin
      fail($sformatf("0x%03x reads its reset value 0x%08x before the reset", addr, previous));
    end

    reset_edge_access(1'b0, addr, 32'h0, length, traffic, data, ready, error);
    if (ready !== 1'b1 || error !== 1'b0 || data !== expected) begin
      fail($sformatf(
           "reset edge read of 0x%03x, %0d reset cycles, traffic %0b: pready %b pslverr %b data 0x%08x (0x%08x before reset), expected 1, 0 and 0x%08x",
           addr,
           length,
           traffic,
           ready,
           error,
           data,
           previous,
           expected
           ));
    end
  endtask

  // A write set up in the last cycle of a reset is taken as any other:
  // readback is what a read then returns, and a write to a read-only
  // register ends with an error
  task automatic edge_write(input logic [11:0] addr, input logic [31:0] data,
                            input logic [31:0] readback, input bit readable, input bit refused,
                            input int length, input bit traffic);
    logic [31:0] unused;
    logic [31:0] value;
    logic        ready;
    logic        error;

    if (traffic) begin
      rx_on <= 1'b1;
      tx_on <= 1'b1;
      run_until_stream(2 * TX_WORDS);
    end
    reset_edge_access(1'b1, addr, data, length, traffic, unused, ready, error);
    if (ready !== 1'b1 || error !== refused) begin
      fail($sformatf(
           "reset edge write of 0x%08x to 0x%03x, %0d reset cycles, traffic %0b: pready %b pslverr %b, expected 1 and %b",
           data,
           addr,
           length,
           traffic,
           ready,
           error,
           refused
           ));
    end
    if (readable) begin
      apb_read(addr, value);
      if (value !== readback) begin
        fail($sformatf(
             "reset edge write of 0x%08x to 0x%03x, %0d reset cycles, traffic %0b: reads 0x%08x, expected 0x%08x",
             data,
             addr,
             length,
             traffic,
             value,
             readback
             ));
      end
    end
  endtask

  // ==========================================================================
  // One-cycle resets in mid decode
  // ==========================================================================

  // Blocks that the model holds in decode, with the halves each has run.
  // The model runs a half at the end of its slot, so a block with an odd
  // count is in an outer half.
  function automatic int blocks_in_decode(output bit outer_half, output string halves);
    block_info_t info;
    int          count;
    count      = 0;
    outer_half = 1'b0;
    halves     = "";
    for (int index = 0; index < zfm_rx_blocks(); index++) begin
      info = model_block(index);
      if (info.admitted == 0 || info.stop_reason != STOP_NONE) continue;
      count++;
      if (info.halves % 2 == 1) outer_half = 1'b1;
      halves = {halves, $sformatf(" %0d", info.halves)};
    end
    return count;
  endfunction

  // Reads ahead of a reset: the receive path in frame with the multiframe
  // locked, in the model and in STATUS, and no internal error, since the
  // reset clears INT_ERROR
  task automatic check_locked(int reset_index);
    logic [31:0] value;
    int          in_frame;
    int          oof;
    int          lof;
    int          mfas_lock;
    void'(zfm_rx_status(in_frame, oof, lof, mfas_lock));
    apb_read(ADDR_STATUS, value);
    if (in_frame == 0 || mfas_lock == 0 || value[0] !== 1'b1 || value[3] !== 1'b1) begin
      fail($sformatf(
           "before reset %0d: STATUS 0x%02x, model in_frame %0d mfas_lock %0d, not locked",
           reset_index,
           value,
           in_frame,
           mfas_lock
           ));
    end
    check_int_error();
  endtask

  // i_rst_n low for exactly one cycle. The line and client words go on,
  // and the bench cycle of the reset edge restarts the models and drives
  // the first words after it.
  task automatic reset_pulse();
    rst_n <= 1'b0;
    pulse_edge    = 1'b1;
    release_reset = 1'b1;
    @(tick);
    pulse_edge = 1'b0;
  endtask

  // Reads from the first cycle after a reset, the first set up in that
  // cycle. Then the snapshot registers, and the live counters against the
  // model's through a snapshot.
  task automatic reads_after_pulse();
    int unsigned counters[CNT_NUM];
    apb_expect(ADDR_STATUS, STATUS_RESET);
    apb_expect(ADDR_CTRL, CTRL_RESET);
    apb_expect(ADDR_IRQ_STATUS, 32'h0);
    apb_expect(ADDR_INT_ERROR, 32'h0);
    for (int i = 0; i < CNT_NUM; i++) apb_expect(ADDR_COUNTER + 12'(4 * i), 32'h0);
    check_counters(0, " after reset", counters);
  endtask

  // Every reset must meet a block in decode, and some an outer half. The
  // error pattern must reach the last errored word of the run.
  function automatic void check_pulses();
    longint last;
    $display("%0d of %0d one-cycle resets met a block in decode, %0d an outer half",
             pulse_in_decode, PULSE_RESETS, pulse_in_outer);
    if (pulse_in_decode < PULSE_RESETS || pulse_in_outer < PULSE_LEAST_OUTER) begin
      fail($sformatf(
           "%0d resets met a block in decode and %0d an outer half, not %0d and %0d or more",
           pulse_in_decode,
           pulse_in_outer,
           PULSE_RESETS,
           PULSE_LEAST_OUTER
           ));
    end
    if (errors.masks.last(last) == 0 || channel_base + error_end > last + 1) begin
      fail($sformatf("error pattern ends before channel word %0d", channel_base + error_end));
    end
  endfunction

  // Line at the operating point, and a reset of one cycle once the given
  // count of line words has been accepted since the reset before it. Each
  // run after a reset takes the next part of the error pattern at another
  // bit offset. The run after the last reset is the scenario's traffic.
  task automatic start_reset_pulses();
    longint words        [PULSE_RESETS] = '{3000, 4921, 3483, 5400, 3962, 4443};
    int     offsets_after[PULSE_RESETS] = '{211, 5, 160, 298, 91, 319};
    int     in_decode;
    bit     outer_half;
    string  halves;

    do_reset(3, 1'b1);
    foreach (words[k]) begin
      while (rx_in_count < words[k] - PULSE_LEAD) @(tick);
      check_locked(k);
      while (rx_in_count < words[k]) @(tick);

      in_decode = blocks_in_decode(outer_half, halves);
      $display(
        "[%0d] reset %0d after %0d line words, reset edge %0d: %0d blocks in decode, halves run%s%s",
        cycle, k, rx_in_count, cycle + 1, in_decode, halves, outer_half ? ", outer half" : "");
      if (in_decode != 0) pulse_in_decode++;
      if (outer_half) pulse_in_outer++;

      channel_base += stream_words;
      offset = offsets_after[k];
      reset_pulse();
      reads_after_pulse();
    end
  endtask

  // ==========================================================================
  // Starts
  // ==========================================================================

  // Register checks from the first cycle after reset, then traffic
  task automatic start_with_register_checks();
    do_reset(4, 1'b0);
    register_checks();
    access_in_reset();
    rx_on <= 1'b1;
    tx_on <= 1'b1;
  endtask

  // Settings written before the first word, so that both paths take them
  // from their first frame
  task automatic start_configured();
    do_reset(4, 1'b0);
    configure();
    rx_on <= 1'b1;
    tx_on <= 1'b1;
  endtask

  // Traffic, then a reset at the scenario's stream or client word, then a
  // line word, a client word and an APB read in the first cycle after it.
  // The traffic that is checked starts with that reset.
  task automatic start_after_second_reset();
    do_reset(3, 1'b1);
    configure();
    while (stream_words < reset_word && tx_index < reset_client) @(tick);
    if (reset_in_apb) apb_write_into_reset(ADDR_CTRL, CTRL_RESET & ~32'h1, 5);
    else do_reset(5, 1'b1);
    apb_expect(ADDR_CTRL, CTRL_RESET);
    apb_expect(ADDR_INT_ERROR, 32'h0);
    configure();
  endtask

  // Reads of every register set up in the last cycle of resets of several
  // lengths, first with the line stopped and then under traffic, and writes
  // in the same place. The last reset leaves the line running.
  task automatic start_reset_edge_reads();
    int lengths        [7] = '{1, 2, 3, 4, 6, 11, 32};
    int traffic_lengths[4] = '{1, 2, 3, 7};

    do_reset(3, 1'b0);
    foreach (lengths[i]) begin
      for (int r = 0; r < EDGE_REGISTERS; r++) edge_read(r, lengths[i], 1'b0);
    end

    edge_write(ADDR_CTRL, 32'h0000_0033, 32'h0000_0033, 1'b1, 1'b0, 1, 1'b0);
    edge_write(ADDR_CTRL, 32'h0000_0070, 32'h0000_0072, 1'b1, 1'b0, 5, 1'b0);
    edge_write(ADDR_LOF_TIME, 32'h0001_0321, 32'h0000_0321, 1'b1, 1'b0, 2, 1'b0);
    edge_write(ADDR_IRQ_ENABLE, 32'hFFFF_FFFF, 32'h0000_007F, 1'b1, 1'b0, 3, 1'b0);
    edge_write(ADDR_SNAPSHOT, 32'h0000_0001, 32'h0, 1'b0, 1'b0, 1, 1'b0);
    edge_write(ADDR_ID, 32'h0000_0000, ID_VALUE, 1'b1, 1'b1, 1, 1'b0);

    for (int r = 0; r < EDGE_REGISTERS; r++) begin
      edge_read(r, traffic_lengths[r%4], 1'b1);
    end
    edge_write(ADDR_CTRL, CTRL_STALE, CTRL_STALE, 1'b1, 1'b0, 2, 1'b1);
    edge_read(1, 1, 1'b1);
    $display("%0d transfers set up in the last cycle of a reset", edge_cases);
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  function automatic void set_scenario();
    loopback       = 1'b0;
    gaps           = 1'b0;
    hamming_on     = 1'b1;
    cfg_every_slot = 1'b0;
    block_settings = 1'b0;
    blocks         = 8;
    offsets        = '{37};
    reset_word     = 64'h7FFF_FFFF_FFFF_FFFF;
    reset_client   = 64'h7FFF_FFFF_FFFF_FFFF;
    reset_in_apb   = 1'b0;
    stray_sof      = -1;
    irq_expected   = '0;
    lof_time       = LOF_TIME_RESET;
    decode_en      = 1;
    plain_line     = 1'b0;
    iterations     = 6;

    case (test_name)
      "tx_loopback_clean": begin
        loopback = 1'b1;
        offsets  = '{0};
        blocks   = 6;
      end
      "tx_loopback_gaps": begin
        loopback = 1'b1;
        gaps     = 1'b1;
        offsets  = '{211};
        blocks   = 6;
      end
      "offsets": begin
        offsets = '{1, 160, 319};
        blocks  = 3;
      end
      "bit_slip": begin
        hamming_on = 1'b0;
        blocks     = 16;
        for (int i = 0; i < 5; i++) begin
          slip_word.push_back(longint'(3 + 3 * i) * TX_WORDS + longint'(137 * i));
          slip_amount.push_back(((i % 2) != 0 ? -1 : 1) * (1 + i));
        end
      end
      "los_relock": begin
        hamming_on = 1'b0;
        lof_time   = 2;
        blocks     = 12;
        los_word.push_back(4 * TX_WORDS + 50);
        los_length.push_back(8 * FRAME_WORDS);
        slip_word.push_back(4 * TX_WORDS + 60);
        slip_amount.push_back(5);
      end
      "lof_mid_block": begin
        hamming_on = 1'b0;
        lof_time   = 1;
        blocks     = 12;
        los_word.push_back(3 * TX_WORDS + TX_WORDS / 2);
        los_length.push_back(7 * FRAME_WORDS);
      end
      "decode_off": begin
        decode_en = 0;
      end
      "plain_line": begin
        blocks     = 3;
        decode_en  = 0;
        plain_line = 1'b1;
      end
      "awgn", "burst", "intersect_t_t1", "shortened_miscorrect", "same_cycle_outer",
      "chien_budget", "flip_class_adversarial", "worst_case_budget", "inner_outer_group",
      "outer_inner_group", "flip_classes", "two_engine_outer", "back_to_back",
      "inner_tail_group", "chien_round_group", "chien_degree8", "wait_solver_read",
      "wait_worst_halves", "retire_class_burst", "outer_drain_meet", "chien_inner_group0",
      "flip_budget_macro", "flip_queue_hold", "wait_group0_read", "wait_last_iterations",
      "group_fifo_bursts", "flip_engine_tail", "miscorrect_restore": begin
        blocks = 12;
      end
      "relock_lane_entry", "relock_drop_wait", "early_stop_relock": begin
        hamming_on = 1'b0;
        blocks     = 12;
      end
      "flip_round_macro", "group_burst_runs", "worst_halves_lane": begin
        blocks = 12;
      end
      "flip_engine_flood": begin
        engine_loads = 1'b1;
        blocks       = 12;
      end
      "flip_engine_gaps": begin
        engine_loads = 1'b1;
        gaps         = 1'b1;
        blocks       = 12;
      end
      "flip_tail_read_first": begin
        engine_loads   = 1'b1;
        block_settings = 1'b1;
        blocks         = 12;
      end
      "flip_inner_store_short": begin
        engine_loads = 1'b1;
        blocks       = 2;
      end
      // A shorter stream of the same loads runs with +blocks and the
      // channel script's --blocks.
      "flip_cluster_inner", "flip_cluster_both": begin
        engine_loads = 1'b1;
        blocks       = 12;
        void'($value$plusargs("blocks=%d", blocks));
      end
      "flip_port_share", "flip_port_share_gaps", "flip_share_light": begin
        engine_loads   = 1'b1;
        block_settings = 1'b1;
        gaps           = test_name == "flip_port_share_gaps";
        blocks         = 12;
        void'($value$plusargs("blocks=%d", blocks));
      end
      "flip_share_short", "flip_outer_store_short": begin
        engine_loads   = 1'b1;
        block_settings = 1'b1;
        blocks         = 2;
      end
      "flip_engine_relock": begin
        // The channel moves the multiframe at block 8 and back, which cuts
        // loaded blocks in both lanes. Lost signal and a bit slip in block
        // 12 then take the frame down and bring it back at a new offset.
        engine_loads = 1'b1;
        hamming_on   = 1'b0;
        gaps         = 1'b1;
        lof_time     = 2;
        blocks       = 12;
        los_word.push_back(LOS_BLOCK * TX_WORDS + 50);
        los_length.push_back(8 * FRAME_WORDS);
        slip_word.push_back(LOS_BLOCK * TX_WORDS + 60);
        slip_amount.push_back(5);
      end
      "stress_random", "stress_awgn_5e3", "stress_awgn_1e2", "stress_worst",
      "stress_flip_engine": begin
        // Random words hide the frame from the Hamming check's frame search.
        hamming_on   = test_name != "stress_random";
        engine_loads = test_name == "stress_flip_engine";
        blocks       = STRESS_CI_BLOCKS;
        void'($value$plusargs("blocks=%d", blocks));
      end
      "nonconverge_full_rate": begin
        blocks = 12;
      end
      "cfg_every_slot": begin
        blocks         = 8;
        cfg_every_slot = 1'b1;
      end
      "reset_mid_traffic": begin
        blocks     = 6;
        reset_word = 3 * TX_WORDS + 311;
      end
      "reset_mid_decode": begin
        blocks     = 6;
        reset_word = (FIRST_ERROR_BLOCK + 1) * TX_WORDS + 60;
      end
      "reset_mid_apb": begin
        blocks       = 6;
        reset_word   = (FIRST_ERROR_BLOCK + 1) * TX_WORDS + 400;
        reset_in_apb = 1'b1;
      end
      "reset_mid_tx": begin
        blocks       = 6;
        reset_client = 3 * TX_WORDS + 500;
        stray_sof    = TX_WORDS + 184;
        irq_expected = 7'b000_1000;
      end
      "apb_first_cycle": begin
        blocks = 3;
      end
      "reset_edge_read": begin
        blocks       = 3;
        stray_sof    = TX_WORDS + 184;
        irq_expected = 7'b000_1000;
      end
      "counter_distance": begin
        blocks = COUNTER_STREAM_BLOCKS;
      end
      "reset_pulse_decode": begin
        blocks = PULSE_BLOCKS;
      end
      "admit_nine_chien_relock": begin
        hamming_on = 1'b0;
        blocks     = 12;
      end
      "admit_unsettled_clean", "admit_read_open", "last_inner_bursts": begin
        blocks = 12;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    max_cycles = ((FIRST_ERROR_BLOCK + longint'(blocks) + 2) * TX_WORDS + DRAIN_WORDS) * 2
                 * offsets.size() + 200_000;
    if (test_name == "reset_edge_read") max_cycles += 12 * EDGE_TRAFFIC_WORDS;
    if (test_name == "reset_pulse_decode") max_cycles += PULSE_RESETS * 12 * longint'(BLOCK_WORDS);
  endfunction

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    rst_n             = 1'b0;
    psel              = 1'b0;
    penable           = 1'b0;
    pwrite            = 1'b0;
    paddr             = '0;
    pwdata            = '0;
    tx_valid          = 1'b0;
    tx_data           = '0;
    tx_sof            = 1'b0;
    line_rx_valid     = 1'b0;
    line_rx_data      = '0;
    cycle             = 0;
    in_reset          = 1'b0;
    pulse_edge        = 1'b0;
    release_reset     = 1'b0;
    out_of_reset      = 0;
    setup_after_reset = 1'b0;
    tx_on             = 1'b0;
    rx_on             = 1'b0;
    offset            = 0;
    failures          = 0;
    compared_rx       = 0;
    compared_tx       = 0;
    counted_before    = 0;
    edge_cases        = 0;
    channel_base      = 0;
    pulse_in_decode   = 0;
    pulse_in_outer    = 0;
    max_cycles        = 1_000_000;

    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test given");
    if (!$value$plusargs("channel=%s", channel_file)) $fatal(1, "no +channel given");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    data_seed = seed * 32'h0101_0101 + 7;

    errors    = new();
    errors.load(channel_file);
    scrambler_frame(scrambler);
    set_scenario();
    status_reads = $test$plusargs("status_reads");
    $display("test %s, seed %0d, %0d channel flips", test_name, seed, errors.flips);
    if (engine_loads) begin
      fork
        watch_engine_loads();
      join_none
    end

    foreach (offsets[epoch]) begin
      offset = offsets[epoch];

      case (test_name)
        "apb_first_cycle": start_with_register_checks();
        "reset_edge_read": start_reset_edge_reads();
        "reset_pulse_decode": start_reset_pulses();
        "reset_mid_traffic", "reset_mid_decode", "reset_mid_apb", "reset_mid_tx":
        start_after_second_reset();
        "plain_line": start_configured();
        default: begin
          do_reset(3 + epoch, 1'b1);
          configure();
        end
      endcase

      traffic_cov.sample(offset, gaps, loopback, slip_word.size() != 0, los_word.size() != 0);
      traffic();
      drain_and_check();
      check_outcome();
      report_step_late();
      $display("offset %0d: %0d output words and %0d line words compared", offset, compared_rx,
               compared_tx);
    end

    if (test_name == "apb_first_cycle") begin
      // Reset in mid-traffic, then a write in the first cycle after it
      do_reset(2, 1'b1);
      run_until_stream(TX_WORDS);
      do_reset(2, 1'b1);
      apb_write(ADDR_LOF_TIME, 32'h0000_0003);
      apb_expect(ADDR_LOF_TIME, 32'h0000_0003);
    end

    if (compared_rx == 0 || compared_tx == 0) fail("no output word was compared");
    if (failures != 0) $fatal(1, "%0d mismatches", failures);
    $display("PASS tb_zf_top");
    $finish;
  end

endmodule
