// ============================================================================
// tb_zf_bufctl.sv
// Unit testbench of the receive store
// ============================================================================

module tb_zf_bufctl;
  import zf_pkg::*;

  localparam int MAX_CYCLES = 90000;
  localparam int FLIP_MARGIN = 300;  // words between a flip and its readout
  localparam int HIST_SIZE = 65536;
  localparam int BURST_MACRO = 17;
  localparam int CONFLICT_PCT = 40;
  localparam int PAYLOAD_PCT = 75;  // share of random flips marked as payload
  localparam int FREE_TAG = BLK_TAGS - 1;  // tag of flips whose block is never armed
  localparam int ACCEPT_MAX = (1 << FLIP_ACCEPT_W) - 1;

  // Late checks: a base is read two cycles after the word that replaces it is
  // presented, and its event follows two cycles after the read. A flip that
  // lands in the cycle before the read is in time.
  localparam int READ_DELAY = 2;
  localparam int LATE_DELAY = 2;
  localparam int BOUNDARY_LEAD = 40;  // words from an arm to its read
  localparam int BOUNDARY_TRIALS = 60;
  localparam int BUSY_FLIPS = 30;  // more than one engine lands before the read
  localparam int BUSY_LEAD = 60;
  localparam int HELD_FLIPS = 5;
  localparam int HELD_LEAD = 100;
  localparam int OVERFLOW_MACRO = 41;
  localparam int OVERFLOW_FLIPS = 24;

  // Least flips that one macro lands in any window of L cycles at full rate
  // while its queue holds flips for it, 20 * L / 52 - 1 (specification
  // section 9.3), and the windows that the burst measures
  localparam int SERVICE_LEAD = 12;
  localparam int SERVICE_ROUND = 20;

  // Tail of a block's last half (specification section 9.3): its last flips
  // are offered 133 cycles after the half's boundary, the block's first word
  // is read 73 cycles later, and the queue and the round budgets put at most
  // 20 flips on one macro from then on, which land within L(20) + 4 = 59
  // cycles.
  localparam int TAIL_FLIPS = FLIP_QUEUE_DEPTH + FLIP_ROUND_IN + FLIP_ROUND_OUT;
  localparam int TAIL_READ = 73;
  localparam int TAIL_BOUND = 59;

  // ==========================================================================
  // Clock, reset and design
  // ==========================================================================

  logic                                            clk;
  logic                                            rst_n;
  logic                                            wr_valid;
  word_t                                           wr_data;
  rx_addr_t                                        wr_addr;
  logic                                            rd_valid;
  word_t                                           rd_data;
  logic      [  FLIP_PORTS-1:0]                    flip_valid;
  flip_req_t [  FLIP_PORTS-1:0]                    flip;
  logic      [  FLIP_PORTS-1:0]                    flip_ready;
  logic      [CORR_EVENT_W-1:0]                    corr_ones;
  logic      [CORR_EVENT_W-1:0]                    corr_zeros;
  logic      [    BLK_TAGS-1:0][FLIP_ACCEPT_W-1:0] flip_accept;
  logic                                            tag_arm;
  blk_tag_t                                        tag_arm_tag;
  rx_addr_t                                        tag_arm_base;
  logic                                            err_queue_full;
  logic                                            err_flip_late;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  zf_bufctl u_dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_wr_valid      (wr_valid),
    .i_wr_data       (wr_data),
    .o_wr_addr       (wr_addr),
    .o_rd_valid      (rd_valid),
    .o_rd_data       (rd_data),
    .i_flip_valid    (flip_valid),
    .i_flip          (flip),
    .o_flip_ready    (flip_ready),
    .o_corr_ones     (corr_ones),
    .o_corr_zeros    (corr_zeros),
    .i_flip_accept   (flip_accept),
    .i_tag_arm       (tag_arm),
    .i_tag_arm_tag   (tag_arm_tag),
    .i_tag_arm_base  (tag_arm_base),
    .o_err_queue_full(err_queue_full),
    .o_err_flip_late (err_flip_late)
  );


  // ==========================================================================
  // Reference
  // ==========================================================================

  // Words are kept by input index since the last reset. A flip inverts one
  // bit of the held copy when it is taken, and the expected output of word k
  // is that copy.
  word_t  hist           [HIST_SIZE];
  int     words_in;
  int     cycle;
  int     expect_cycle   [        $];
  int     expect_index   [        $];
  longint model_ones;
  longint model_zeros;
  longint dut_ones;
  longint dut_zeros;
  int     words_out;
  int     flips_sent;
  int     flips_held;
  int     depth;
  int     deadline_macro;
  int     deadline_row;
  int     deadline_land;
  int     payload_pct;

  // Events and the checks of armed bases
  int     late_events;
  int     late_at        [        $];
  int     full_events;
  int     checks_done;
  int     read_at        [        $];
  int     late_expected;
  int     full_expected;

  function automatic word_t random_word();
    word_t value;
    for (int i = 0; i < WORD_W / 32; i++) begin
      value[i*32+:32] = $urandom();
    end
    return value;
  endfunction

  // Spec placement of a bit: piece j of store word a is in macro (5a+j) mod 52,
  // row (5a+j) div 52, and macro bit b carries bus bit 256 - 64j + b.
  function automatic flip_req_t place(int index, int piece, int bit_index, bit payload);
    flip_req_t req;
    int        address;
    address       = index % RX_DELAY;
    req.macro     = macro_t'((5 * address + piece) % RX_MACROS);
    req.row       = macro_row_t'((5 * address + piece) / RX_MACROS);
    req.bit_index = piece_bit_t'(bit_index);
    req.payload   = payload;
    return req;
  endfunction

  function automatic int bus_bit(int piece, int bit_index);
    return WORD_W - PIECE_W * (piece + 1) + bit_index;
  endfunction

  // Piece of word `index` that lies in `macro`, or -1
  function automatic int piece_in(int index, int macro);
    for (int piece = 0; piece < PIECES; piece++) begin
      if ((5 * (index % RX_DELAY) + piece) % RX_MACROS == macro) return piece;
    end
    return -1;
  endfunction

  // ==========================================================================
  // Requester
  // ==========================================================================

  // Each port presents the head of its own offer queue from its cycle on and
  // holds it until it is taken. Only flips marked as payload count.
  typedef struct {
    int index;
    int piece;
    int bit_index;
    int not_before;
    bit payload;
    int tag;
    bit accepted;
  } offer_t;

  offer_t port_q[FLIP_PORTS][$];

  // A flip is accepted in the first cycle it is offered, unless it was
  // accepted ahead of its offer with accept_ahead.
  function automatic void offer(int port, int index, int piece, int bit_index, int not_before,
                                bit payload = 1'b1, int tag = FREE_TAG, bit accepted = 1'b0);
    offer_t item;
    item.index      = index;
    item.piece      = piece;
    item.bit_index  = bit_index;
    item.not_before = not_before;
    item.payload    = payload;
    item.tag        = tag;
    item.accepted   = accepted;
    port_q[port].push_back(item);
    flips_sent++;
  endfunction

  // Acceptances with no offer yet, and arms, driven in the next free cycles
  int accept_ahead[BLK_TAGS];
  int arm_q_tag   [$];
  int arm_q_base  [$];

  function automatic void arm(int tag, int index);
    arm_q_tag.push_back(tag);
    arm_q_base.push_back(index % RX_DELAY);
  endfunction

  function automatic int offers_left();
    int total;
    total = 0;
    for (int p = 0; p < FLIP_PORTS; p++) total += port_q[p].size();
    return total;
  endfunction

  always @(negedge clk) begin
    logic      [FLIP_PORTS-1:0]                    valid_vec;
    flip_req_t [FLIP_PORTS-1:0]                    req_vec;
    int                                            accept_vec [BLK_TAGS];
    logic      [  BLK_TAGS-1:0][FLIP_ACCEPT_W-1:0] accept_bus;
    valid_vec = '0;
    req_vec   = '0;
    for (int t = 0; t < BLK_TAGS; t++) accept_vec[t] = 0;
    tag_arm <= 1'b0;
    if (rst_n) begin
      for (int p = 0; p < FLIP_PORTS; p++) begin
        if (port_q[p].size() != 0 && port_q[p][0].not_before <= cycle) begin
          valid_vec[p] = 1'b1;
          req_vec[p] = place(port_q[p][0].index, port_q[p][0].piece, port_q[p][0].bit_index,
                             port_q[p][0].payload);
          req_vec[p].tag = blk_tag_t'(port_q[p][0].tag);
          if (!port_q[p][0].accepted) begin
            accept_vec[port_q[p][0].tag]++;
            port_q[p][0].accepted = 1'b1;
          end
        end
      end
      for (int t = 0; t < BLK_TAGS; t++) begin
        while (accept_ahead[t] > 0 && accept_vec[t] < ACCEPT_MAX) begin
          accept_vec[t]++;
          accept_ahead[t]--;
        end
      end
      if (arm_q_tag.size() != 0) begin
        tag_arm      <= 1'b1;
        tag_arm_tag  <= blk_tag_t'(arm_q_tag.pop_front());
        tag_arm_base <= rx_addr_t'(arm_q_base.pop_front());
      end
    end
    for (int t = 0; t < BLK_TAGS; t++) accept_bus[t] = FLIP_ACCEPT_W'(accept_vec[t]);
    flip_valid  <= valid_vec;
    flip        <= req_vec;
    flip_accept <= accept_bus;
  end

  // A take applies the flip to the reference and checks the ready rule: a
  // port is never ready while a lower port offers to its macro or while its
  // macro's queue is full, and it is always ready when no lower port offers
  // to its macro and the macro's queue is empty.
  int engine_used[RX_MACROS];

  for (genvar m = 0; m < RX_MACROS; m++) begin : g_used
    always_comb engine_used[m] = int'(u_dut.g_engine[m].u_engine.used);
  end

  // A push into a full queue, which only the forced room of the overflow
  // case makes, drops the flip taken for that macro in the cycle before, so
  // the reference takes it back.
  typedef struct {
    int macro;
    int index;
    int bus_index;
    bit payload;
    bit was_one;
  } take_t;

  take_t prev_take[$];
  take_t this_take[$];
  int    drops;
  bit    forcing;

  always @(posedge clk) begin
    if (!rst_n) begin
      prev_take.delete();
    end else begin
      for (int m = 0; m < RX_MACROS; m++) begin
        if (u_dut.push_valid[m] && engine_used[m] == FLIP_QUEUE_DEPTH) begin
          foreach (prev_take[i]) begin
            if (prev_take[i].macro == m) begin
              hist[prev_take[i].index%HIST_SIZE][prev_take[i].bus_index] ^= 1'b1;
              if (prev_take[i].payload && prev_take[i].was_one) model_ones--;
              if (prev_take[i].payload && !prev_take[i].was_one) model_zeros--;
              drops++;
            end
          end
        end
      end
      this_take.delete();
      for (int p = 0; p < FLIP_PORTS; p++) begin
        int rank;
        int macro;
        macro = int'(flip[p].macro);
        rank  = 0;
        for (int q = 0; q < p; q++) begin
          if (flip_valid[q] && (int'(flip[q].macro) == macro)) rank++;
        end
        if (flip_valid[p] && flip_ready[p] && !forcing &&
            (rank != 0 || engine_used[macro] == FLIP_QUEUE_DEPTH)) begin
          $fatal(1, "port %0d ready behind %0d lower offers to macro %0d, %0d queued, at cycle %0d",
                 p, rank, macro, engine_used[macro], cycle);
        end
        if (flip_valid[p] && !flip_ready[p] && !forcing && rank == 0 && engine_used[macro] == 0)
        begin
          $fatal(1, "port %0d not ready for the empty queue of macro %0d at cycle %0d", p, macro,
                 cycle);
        end
        if (flip_valid[p] && flip_ready[p]) begin
          offer_t item;
          take_t  taken;
          int     bus_index;
          item      = port_q[p].pop_front();
          bus_index = bus_bit(item.piece, item.bit_index);
          if (item.payload) begin
            if (hist[item.index%HIST_SIZE][bus_index]) model_ones++;
            else model_zeros++;
          end
          taken.macro     = macro;
          taken.index     = item.index;
          taken.bus_index = bus_index;
          taken.payload   = item.payload;
          taken.was_one   = hist[item.index%HIST_SIZE][bus_index];
          this_take.push_back(taken);
          hist[item.index%HIST_SIZE][bus_index] ^= 1'b1;
        end else if (flip_valid[p]) begin
          flips_held++;
        end
      end
      prev_take = this_take;
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      cycle     <= cycle + 1;
      dut_ones  <= dut_ones + longint'(corr_ones);
      dut_zeros <= dut_zeros + longint'(corr_zeros);
      if (rd_valid) begin
        if (expect_cycle.size() == 0) begin
          $fatal(1, "unexpected output word at cycle %0d", cycle);
        end
        if (expect_cycle[0] != cycle) begin
          $fatal(1, "word %0d out at cycle %0d, expected %0d", expect_index[0], cycle,
                 expect_cycle[0]);
        end
        if (rd_data !== hist[expect_index[0]%HIST_SIZE]) begin
          $fatal(1, "word %0d differs: got %h expected %h", expect_index[0], rd_data,
                 hist[expect_index[0]%HIST_SIZE]);
        end
        void'(expect_cycle.pop_front());
        void'(expect_index.pop_front());
        words_out <= words_out + 1;
      end else if (expect_cycle.size() != 0 && expect_cycle[0] <= cycle) begin
        $fatal(1, "word %0d missing at cycle %0d", expect_index[0], cycle);
      end
    end
  end

  // The word sampled at this edge becomes input word words_in.
  always @(posedge clk) begin
    if (rst_n && wr_valid) begin
      if (int'(wr_addr) != words_in % RX_DELAY) begin
        $fatal(1, "word %0d given address %0d", words_in, wr_addr);
      end
      hist[words_in%HIST_SIZE] = wr_data;
      if (words_in >= RX_DELAY) begin
        expect_cycle.push_back(cycle + BUFCTL_LATENCY);
        expect_index.push_back(words_in - RX_DELAY);
      end
      words_in = words_in + 1;
    end
  end

  // Occupancy of every queue, writes, merges and last landing of every macro
  int max_used [RX_MACROS];
  int writes   [RX_MACROS];
  int merges   [RX_MACROS];
  int mixed    [RX_MACROS];
  int last_land[RX_MACROS];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int m = 0; m < RX_MACROS; m++) begin
        if (engine_used[m] > max_used[m]) max_used[m] = engine_used[m];
        if (u_dut.flip_we[m]) begin
          writes[m]++;
          last_land[m] = cycle;
        end
        if (u_dut.flip_we[m] && u_dut.flip_two[m]) merges[m]++;
      end
    end
  end

  // A merged pair whose two flips carry different payload marks
  for (genvar m = 0; m < RX_MACROS; m++) begin : g_mixed
    always @(posedge clk) begin
      if (rst_n && u_dut.g_engine[m].u_engine.merge_valid_r &&
          (u_dut.g_engine[m].u_engine.op_r.payload != u_dut.g_engine[m].u_engine.merge_payload_r))
      begin
        mixed[m]++;
      end
    end
  end

  function automatic void clear_class_stats();
    for (int m = 0; m < RX_MACROS; m++) begin
      max_used[m]  = 0;
      writes[m]    = 0;
      merges[m]    = 0;
      mixed[m]     = 0;
      last_land[m] = 0;
    end
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  task automatic clear_model();
    words_in = 0;
    expect_cycle.delete();
    expect_index.delete();
    for (int p = 0; p < FLIP_PORTS; p++) port_q[p].delete();
  endtask

  // Oldest word that a random flip may name now. During the first fill the
  // words near the start are overwritten soonest, so the margin applies there
  // too.
  function automatic int lowest_target();
    return (words_in + FLIP_MARGIN > RX_DELAY) ? words_in - RX_DELAY + FLIP_MARGIN : 0;
  endfunction

  // One cycle of input. gap_pct sets the share of idle cycles, flip_count the
  // number of random flips offered on idle ports. With conflict_pct, a port
  // may name the macro of a lower port, which then holds it back.
  task automatic drive(int gap_pct, int flip_count, int burst_macro, int conflict_pct = 0);
    int lowest;
    int highest;
    int index;
    int piece;
    int bit_index;
    int port;
    int macro_of_port[FLIP_PORTS];

    wr_valid <= 1'b0;
    if ($urandom_range(99) >= gap_pct) begin
      wr_valid <= 1'b1;
      wr_data  <= random_word();
    end

    lowest  = lowest_target();
    highest = words_in - 3;
    port    = 0;
    for (int p = 0; p < FLIP_PORTS; p++) begin
      macro_of_port[p] = (port_q[p].size() != 0) ?
          (5 * (port_q[p][0].index % RX_DELAY) + port_q[p][0].piece) % RX_MACROS : p;
    end
    if (highest >= lowest && highest >= 0) begin
      for (int n = 0; n < flip_count && port < FLIP_PORTS; n++, port++) begin
        if (port_q[port].size() != 0) continue;
        index     = $urandom_range(highest, lowest);
        piece     = $urandom_range(PIECES - 1);
        bit_index = $urandom_range(PIECE_W - 1);
        // A burst aims every flip at one macro
        if (burst_macro >= 0) begin
          for (int tries = 0; tries < 1000 && piece_in(index, burst_macro) < 0; tries++) begin
            index = $urandom_range(highest, lowest);
          end
          piece = piece_in(index, burst_macro);
          if (piece < 0) continue;
        end else if (port > 0 && $urandom_range(99) < conflict_pct) begin
          int other;
          other = macro_of_port[$urandom_range(port-1)];
          for (int tries = 0; tries < 1000 && piece_in(index, other) < 0; tries++) begin
            index = $urandom_range(highest, lowest);
          end
          if (piece_in(index, other) >= 0) piece = piece_in(index, other);
        end
        macro_of_port[port] = (5 * (index % RX_DELAY) + piece) % RX_MACROS;
        offer(port, index, piece, bit_index, cycle, $urandom_range(99) < payload_pct);
      end
    end
  endtask

  // A burst keeps its class a few entries below full, so that it stays busy
  // without offering more than the depth covers
  task automatic run(int cycles, int gap_pct, int flip_max, int burst_macro, int conflict_pct = 0);
    int count;
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      if (burst_macro >= 0) begin
        count = engine_used[burst_macro] + offers_left();
        drive(gap_pct, (count + 3 <= depth) ? 1 : 0, burst_macro, conflict_pct);
      end else begin
        drive(gap_pct, $urandom_range(flip_max), burst_macro, conflict_pct);
      end
    end
  endtask

  // Full-rate cycles with no new flips until every offer has been taken
  task automatic settle(int extra);
    int guard;
    guard = 0;
    while (offers_left() != 0) begin
      @(negedge clk);
      drive(0, 0, -1);
      guard++;
      if (guard > 5000) $fatal(1, "%0d offers never taken", offers_left());
    end
    run(extra, 0, 0, -1);
  endtask

  // Flips that target one word's bits more than once, all in one macro
  task automatic repeat_flips(int index);
    for (int n = 0; n < 6; n++) begin
      offer(0, index, 2, (n < 4) ? 5 : 17, cycle + n);
    end
    settle(20);
  endtask

  // A word of `macro` at or after word `index`, so that every flip names a
  // word of its own
  function automatic int next_word_in(int macro, int index);
    while (piece_in(index, macro) < 0) index++;
    return index;
  endfunction

  // ==========================================================================
  // Budget scenarios
  // ==========================================================================

  // Every macro takes FLIP_BUDGET_IN + FLIP_BUDGET_OUT flips on distinct
  // rows, the most that the two halves of a slot can put on it, offered on
  // all ports at once.
  task automatic fill_all_macros();
    int base;
    int start;
    int finish;
    int deepest;
    int port;
    int index   [RX_MACROS];
    clear_class_stats();
    base  = lowest_target() + 600;
    start = cycle + 2;
    for (int m = 0; m < RX_MACROS; m++) index[m] = base;
    port = 0;
    for (int n = 0; n < FLIP_BUDGET_IN + FLIP_BUDGET_OUT; n++) begin
      for (int m = 0; m < RX_MACROS; m++) begin
        index[m] = next_word_in(m, index[m]);
        offer(port, index[m], piece_in(index[m], m), $urandom_range(PIECE_W - 1), start);
        index[m]++;
        port = (port + 1) % FLIP_PORTS;
      end
    end
    settle(40);
    finish  = 0;
    deepest = 0;
    for (int m = 0; m < RX_MACROS; m++) begin
      if (last_land[m] > finish) finish = last_land[m];
      if (writes[m] + merges[m] != FLIP_BUDGET_IN + FLIP_BUDGET_OUT) begin
        $fatal(1, "macro %0d landed %0d flips", m, writes[m] + merges[m]);
      end
    end
    for (int m = 0; m < RX_MACROS; m++) begin
      if (max_used[m] > deepest) deepest = max_used[m];
    end
    $display("all macros filled: %0d flips a macro landed in %0d cycles, fullest queue %0d of %0d",
             FLIP_BUDGET_IN + FLIP_BUDGET_OUT, finish - start, deepest, FLIP_QUEUE_DEPTH);
    // A slot carries at most FLIP_BUDGET_IN + FLIP_BUDGET_OUT flips per macro
    // class and 432 in all (160 capped inner and 272 outer flips), so these
    // 1,716 flips are about four slots' worth and must land within four slots.
    if (finish - start > 4 * SLOT_WORDS) begin
      $fatal(1, "all macros filled: last flip landed %0d cycles after the first offer",
             finish - start);
    end
  endtask

  // Flips of one piece behind a backlog: pairs on distinct bits are merged
  // into one write, and a bit flipped twice in a row lands twice
  task automatic merge_piece();
    int macro;
    int index;
    int piece_index;
    clear_class_stats();
    macro = 9;
    index = next_word_in(macro, lowest_target() + 100);
    for (int n = 0; n < 10; n++) begin
      index = next_word_in(macro, index + 1);
      offer(0, index, piece_in(index, macro), $urandom_range(PIECE_W - 1), cycle + 2);
    end
    piece_index = next_word_in(macro, index + 1);
    for (int n = 0; n < 12; n++) begin
      offer(0, piece_index, piece_in(piece_index, macro), 3 * n, cycle + 2);
    end
    offer(0, piece_index, piece_in(piece_index, macro), 40, cycle + 2);
    offer(0, piece_index, piece_in(piece_index, macro), 40, cycle + 2);
    settle(20);
    $display("merge on one piece: 24 flips, %0d writes, %0d merged", writes[macro], merges[macro]);
    if (merges[macro] < 4 || writes[macro] + merges[macro] != 24) begin
      $fatal(1, "merge on one piece: %0d writes and %0d merges for 24 flips", writes[macro],
             merges[macro]);
    end
  endtask

  // Counters against the reference once every offer has landed
  task automatic check_counts(string name);
    if (dut_ones != model_ones || dut_zeros != model_zeros) begin
      $fatal(1, "%s: counted ones %0d zeros %0d, expected %0d and %0d", name, dut_ones, dut_zeros,
             model_ones, model_zeros);
    end
  endtask

  // Marked and unmarked flips in turn on distinct bits of one piece behind
  // a backlog, so that merged pairs mix the two marks
  task automatic merge_payload();
    int macro;
    int index;
    int piece_index;
    clear_class_stats();
    macro = 23;
    index = next_word_in(macro, lowest_target() + 100);
    for (int n = 0; n < 10; n++) begin
      index = next_word_in(macro, index + 1);
      offer(0, index, piece_in(index, macro), $urandom_range(PIECE_W - 1), cycle + 2, n % 2);
    end
    piece_index = next_word_in(macro, index + 1);
    for (int n = 0; n < 16; n++) begin
      offer(0, piece_index, piece_in(piece_index, macro), 4 * n + 1, cycle + 2, n % 2 == 0);
    end
    settle(20);
    $display("payload merge: 26 flips, %0d writes, %0d merged, %0d of them mixed", writes[macro],
             merges[macro], mixed[macro]);
    if (mixed[macro] < 2 || writes[macro] + merges[macro] != 26) begin
      $fatal(1, "payload merge: %0d writes, %0d merges, %0d mixed", writes[macro], merges[macro],
             mixed[macro]);
    end
    check_counts("payload merge");
  endtask

  // Parity flips only: every flip lands and no counter moves
  task automatic parity_only();
    longint ones;
    longint zeros;
    int     landed;
    clear_class_stats();
    ones        = dut_ones;
    zeros       = dut_zeros;
    payload_pct = 0;
    run(600, 0, 8, -1);
    settle(20);
    payload_pct = PAYLOAD_PCT;
    landed      = 0;
    for (int m = 0; m < RX_MACROS; m++) landed += writes[m] + merges[m];
    $display("parity flips: %0d landed, counters moved by %0d ones and %0d zeros", landed,
             dut_ones - ones, dut_zeros - zeros);
    if (landed == 0 || dut_ones != ones || dut_zeros != zeros) begin
      $fatal(1, "parity flips: %0d landed, counters moved by %0d and %0d", landed, dut_ones - ones,
             dut_zeros - zeros);
    end
    check_counts("parity flips");
  endtask

  // Tail of a block's last half on one macro at full rate: the engine's queue
  // full of flips for the macro when the last result comes, then the round
  // budgets' flips on it, the last one on the word that is read TAIL_READ
  // cycles later.
  task automatic tail_deadline();
    int macro;
    int index;
    int deadline_index;
    int last_result;
    int landed_after;
    int checks;
    clear_class_stats();
    settle(0);
    checks         = checks_done;
    last_result    = cycle + 4;
    deadline_index = words_in + (last_result - cycle) + TAIL_READ - 2 - RX_DELAY;
    arm(0, deadline_index);
    macro          = (5 * (deadline_index % RX_DELAY)) % RX_MACROS;
    deadline_macro = macro;
    deadline_row   = (5 * (deadline_index % RX_DELAY)) / RX_MACROS;
    deadline_land  = 0;
    index          = deadline_index + 1;
    for (int n = 0; n < TAIL_FLIPS - 1; n++) begin
      index = next_word_in(macro, index);
      offer(n % FLIP_PORTS, index, piece_in(index, macro), $urandom_range(PIECE_W - 1),
            last_result - 2, 1'b1, 0);
      index++;
    end
    offer((TAIL_FLIPS - 1) % FLIP_PORTS, deadline_index, 0, $urandom_range(PIECE_W - 1),
          last_result, 1'b1, 0);
    while (cycle < last_result + TAIL_READ) begin
      @(negedge clk);
      drive(0, 0, -1);
    end
    landed_after   = deadline_land - last_result;
    deadline_macro = -1;
    settle(20);
    $display(
      "tail: macro %0d, %0d flips, the last landed %0d cycles after the last result, bound %0d, read at %0d",
      macro, TAIL_FLIPS, landed_after, TAIL_BOUND, TAIL_READ);
    if (deadline_land == 0 || landed_after > TAIL_BOUND) $fatal(1, "tail bound missed");
    if (checks_done != checks + 1) $fatal(1, "tail: the armed base was not checked");
    check_events("tail");
  endtask

  // Cycle in which the flip of the deadline word was written
  always @(posedge clk) begin
    if (rst_n && deadline_macro >= 0) begin
      if (u_dut.flip_we[deadline_macro] && int'(u_dut.ram_row[deadline_macro]) == deadline_row)
      begin
        deadline_land = cycle;
      end
    end
  end

  // ==========================================================================
  // Late flips and full queues
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      if (err_flip_late) begin
        late_events++;
        late_at.push_back(cycle);
      end
      if (err_queue_full) full_events++;
      if (u_dut.u_pending.check_r != '0) checks_done++;
      if (u_dut.u_pending.read_r != '0) read_at.push_back(cycle);
    end
  end

  task automatic check_events(string name);
    if (late_events != late_expected || full_events != full_expected) begin
      $fatal(1, "%s: %0d late and %0d queue full events, expected %0d and %0d", name, late_events,
             full_events, late_expected, full_expected);
    end
  endtask

  // Cycle in which the old word at the address of word `index` is read, at
  // full rate from the word presented in this cycle on
  function automatic int read_cycle(int index);
    return cycle + (index + RX_DELAY - words_in) + READ_DELAY;
  endfunction

  task automatic idle_until(int last);
    while (cycle < last) begin
      @(negedge clk);
      drive(0, 0, -1);
    end
  endtask

  task automatic expect_late(string name, int read, bit late);
    if (read_at.size() == 0 || read_at[$] != read) begin
      $fatal(1, "%s: armed base read at %0d, expected %0d", name,
             (read_at.size() != 0) ? read_at[$] : -1, read);
    end
    if (late) begin
      late_expected++;
      if (late_at.size() == 0 || late_at[$] != read + LATE_DELAY) begin
        $fatal(1, "%s: late event at %0d, expected %0d", name,
               (late_at.size() != 0) ? late_at[$] : -1, read + LATE_DELAY);
      end
    end
    check_events(name);
  endtask

  // One tagged flip a trial, offered from eight to three cycles before the
  // read of its armed base, until one has landed in the cycle before the
  // read and one in the cycle of the read
  task automatic late_boundary();
    int seen_last;
    int seen_late;
    int trials;
    int base;
    int target;
    int piece;
    int read;
    int tag;
    seen_last = 0;
    seen_late = 0;
    trials    = 0;
    while (trials < BOUNDARY_TRIALS && (seen_last == 0 || seen_late == 0)) begin
      @(negedge clk);
      drive(0, 0, -1);
      tag    = trials % (BLK_TAGS - 1);
      base   = words_in + BOUNDARY_LEAD - RX_DELAY;
      read   = read_cycle(base);
      target = base + 300 + trials;
      piece  = trials % PIECES;
      arm(tag, base);
      deadline_macro = (5 * (target % RX_DELAY) + piece) % RX_MACROS;
      deadline_row   = (5 * (target % RX_DELAY) + piece) / RX_MACROS;
      deadline_land  = 0;
      offer(trials % FLIP_PORTS, target, piece, $urandom_range(PIECE_W - 1), read - 8 + trials % 6,
            1'b1, tag);
      idle_until(read + LATE_DELAY + 2);
      if (deadline_land == 0) $fatal(1, "late boundary: flip of trial %0d never landed", trials);
      if (deadline_land == read - 1) seen_last++;
      if (deadline_land == read) seen_late++;
      expect_late("late boundary", read, deadline_land >= read);
      deadline_macro = -1;
      trials++;
    end
    $display("late boundary: %0d trials, %0d landed in the cycle before the read, %0d in its cycle",
             trials, seen_last, seen_late);
    if (seen_last == 0 || seen_late == 0) $fatal(1, "late boundary: both sides not reached");
  endtask

  // Flips accepted ahead and held back until after their base is read, then
  // the same tag armed again with nothing pending
  task automatic late_held();
    int base;
    int read;
    int tag;
    int checks;
    tag = 2;
    @(negedge clk);
    drive(0, 0, -1);
    base = words_in + HELD_LEAD - RX_DELAY;
    read = read_cycle(base);
    arm(tag, base);
    accept_ahead[tag] += HELD_FLIPS;
    for (int n = 0; n < HELD_FLIPS; n++) begin
      offer(n, base + 400 + 13 * n, n % PIECES, $urandom_range(PIECE_W - 1), read + 1 + n, 1'b1,
            tag, 1'b1);
    end
    idle_until(read + LATE_DELAY + 2);
    expect_late("held flips", read, 1'b1);
    settle(20);
    @(negedge clk);
    drive(0, 0, -1);
    checks = checks_done;
    base   = words_in + HELD_LEAD - RX_DELAY;
    read   = read_cycle(base);
    arm(tag, base);
    idle_until(read + LATE_DELAY + 2);
    expect_late("held flips, tag armed again", read, 1'b0);
    if (checks_done != checks + 1) $fatal(1, "held flips: the second base was not checked");
    $display("held flips: %0d flips offered after their base was read", HELD_FLIPS);
  endtask

  // More flips on one macro than its engine lands between their offer and
  // the read of their base, each on a word read long after
  task automatic late_busy();
    int macro;
    int index;
    int base;
    int read;
    int tag;
    int landed;
    macro = 31;
    tag   = 1;
    @(negedge clk);
    drive(0, 0, -1);
    clear_class_stats();
    base = words_in + BUSY_LEAD - RX_DELAY;
    read = read_cycle(base);
    arm(tag, base);
    index = base + 400;
    for (int n = 0; n < BUSY_FLIPS; n++) begin
      index = next_word_in(macro, index);
      offer(n % FLIP_PORTS, index, piece_in(index, macro), $urandom_range(PIECE_W - 1), cycle + 1,
            1'b1, tag);
      index++;
    end
    idle_until(read);
    landed = writes[macro] + merges[macro];
    idle_until(read + LATE_DELAY + 2);
    expect_late("busy engine", read, landed < BUSY_FLIPS);
    settle(20);
    $display("busy engine: %0d of %0d flips landed before the read", landed, BUSY_FLIPS);
    if (landed >= BUSY_FLIPS) $fatal(1, "busy engine: every flip landed before the read");
    if (writes[macro] + merges[macro] != BUSY_FLIPS) $fatal(1, "busy engine: flips lost");
    check_counts("busy engine");
  endtask

  // The room rule never lets a port push into a full queue, so this case
  // forces the room of every queue high while one macro takes a flip every
  // cycle. The checks that the room rule holds are off
  // meanwhile. The flipped words are read only after the reset that
  // follows, since the simulation shadow of pending flips does not follow a
  // dropped push.
  task automatic queue_overflow();
    int index;
    int first_drop;
    @(negedge clk);
    drive(0, 0, -1);
    first_drop = drops;
    index      = words_in - RX_DELAY / 2;
    forcing    = 1'b1;
    $assertoff(0, u_dut.u_ports.u_room_props);
    $assertoff(0, u_dut.g_engine[OVERFLOW_MACRO].u_engine);
    force u_dut.u_ports.engine_room = '1;
    for (int n = 0; n < OVERFLOW_FLIPS; n++) begin
      index = next_word_in(OVERFLOW_MACRO, index);
      offer(n % FLIP_PORTS, index, piece_in(index, OVERFLOW_MACRO), $urandom_range(PIECE_W - 1),
            cycle + 1);
      index++;
    end
    settle(0);
    release u_dut.u_ports.engine_room;
    settle(30);
    forcing = 1'b0;
    $asserton(0, u_dut.u_ports.u_room_props);
    $asserton(0, u_dut.g_engine[OVERFLOW_MACRO].u_engine);
    full_expected += drops - first_drop;
    $display("queue overflow: %0d flips, %0d pushes into the full queue", OVERFLOW_FLIPS,
             drops - first_drop);
    if (drops == first_drop) $fatal(1, "queue overflow: no push into a full queue");
    check_events("queue overflow");
    check_counts("queue overflow");
  endtask

  // ==========================================================================
  // Queue service
  // ==========================================================================

  // While measuring, every cycle records whether the burst macro's queue was
  // busy and whether a flip landed there.
  bit measuring;
  bit service_busy[$];
  int service_land[$];

  always @(posedge clk) begin
    if (rst_n && measuring) begin
      service_busy.push_back(engine_used[BURST_MACRO] != 0);
      service_land.push_back(
        int'(u_dut.flip_we[BURST_MACRO]) + int'(
                             u_dut.flip_we[BURST_MACRO] && u_dut.flip_two[BURST_MACRO]));
    end
  end

  task automatic check_service(int length);
    int worst;
    int windows;
    int least;
    least   = SERVICE_ROUND * length / RX_MACROS - 1;
    worst   = length;
    windows = 0;
    for (int start = SERVICE_LEAD; start + length <= service_busy.size(); start++) begin
      int landed;
      bit starved;
      landed  = 0;
      starved = 1'b0;
      for (int n = start - SERVICE_LEAD; n < start + length; n++) begin
        if (!service_busy[n]) starved = 1'b1;
        if (n >= start) landed += service_land[n];
      end
      if (!starved) begin
        windows++;
        if (landed < worst) worst = landed;
      end
    end
    if (windows < RX_MACROS) begin
      $fatal(1, "queue service: only %0d full windows of %0d cycles", windows, length);
    end
    $display("queue service: at least %0d flips in every %0d cycles (%0d windows)", worst, length,
             windows);
    if (worst < least) begin
      $fatal(1, "queue service: %0d flips in %0d cycles, expected at least %0d", worst, length,
             least);
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    rst_n          = 1'b0;
    wr_valid       = 1'b0;
    wr_data        = '0;
    flip_valid     = '0;
    flip           = '0;
    cycle          = 0;
    model_ones     = 0;
    model_zeros    = 0;
    dut_ones       = 0;
    dut_zeros      = 0;
    words_out      = 0;
    flips_sent     = 0;
    flips_held     = 0;
    measuring      = 1'b0;
    deadline_macro = -1;
    payload_pct    = PAYLOAD_PCT;
    flip_accept    = '0;
    tag_arm        = 1'b0;
    tag_arm_tag    = '0;
    tag_arm_base   = '0;
    drops          = 0;
    forcing        = 1'b0;
    late_events    = 0;
    full_events    = 0;
    checks_done    = 0;
    late_expected  = 0;
    full_expected  = 0;
    for (int t = 0; t < BLK_TAGS; t++) accept_ahead[t] = 0;
    depth = FLIP_QUEUE_DEPTH;
    clear_model();
    clear_class_stats();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("%0d macro engines of %0d queue entries", RX_MACROS, FLIP_QUEUE_DEPTH);

    // Fill at full rate, then random gaps with random flips
    run(RX_DELAY, 0, 0, -1);
    run(3000, 30, 8, -1);

    // Back-pressure: ports that name one macro in one cycle
    run(2000, 0, 8, -1, CONFLICT_PCT);
    settle(0);
    $display("back-pressure: %0d flip cycles held", flips_held);
    if (flips_held == 0) $fatal(1, "back-pressure: no flip was held");

    // Full rate with dense flips, and a burst into one macro
    run(1000, 0, 8, -1);
    settle(0);
    measuring = 1'b1;
    run(240, 0, 1, BURST_MACRO);
    run(150, 0, 0, -1);
    measuring = 1'b0;
    check_service(70);
    check_service(48);
    repeat_flips(words_in - 1000);

    // Budgets, merges and the deadline
    fill_all_macros();
    merge_piece();
    merge_payload();
    parity_only();
    tail_deadline();

    // Late flips against armed bases
    late_boundary();
    late_held();
    late_busy();

    // Reset under traffic once every offered flip has landed, then refill
    // with a word in the first cycle out of reset. The forced queue overflow
    // comes last, since its words are not read before the reset.
    run(500, 10, 4, -1);
    settle(200);
    queue_overflow();
    @(negedge clk);
    rst_n = 1'b0;
    wr_valid <= 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    clear_model();
    cycle = 0;
    drive(0, 0, -1);
    run(RX_DELAY + 800, 20, 6, -1, CONFLICT_PCT);

    // Drain every flipped word through the output
    settle(RX_DELAY + 50);
    repeat (BUFCTL_LATENCY + 4) @(negedge clk);
    wr_valid <= 1'b0;
    repeat (BUFCTL_LATENCY + 4) @(negedge clk);

    if (expect_cycle.size() != 0) $fatal(1, "%0d output words missing", expect_cycle.size());
    if (dut_ones != model_ones || dut_zeros != model_zeros) begin
      $fatal(1, "counters: ones %0d zeros %0d, expected %0d and %0d", dut_ones, dut_zeros,
             model_ones, model_zeros);
    end
    check_events("end of test");
    $display("events: %0d late, %0d queue full, %0d armed bases checked", late_events, full_events,
             checks_done);
    $display("words out %0d, flips %0d (ones %0d, zeros %0d)", words_out, flips_sent, model_ones,
             model_zeros);
    $display("PASS tb_zf_bufctl");
    $finish;
  end

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
  end

endmodule
