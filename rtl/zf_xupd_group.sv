// ============================================================================
// zf_xupd_group.sv
// Crossing FIFO and power units of one group port
// ============================================================================

module zf_xupd_group
  import zf_pkg::*;
  import zf_xupd_pkg::*;
#(
  parameter  bit OUTER_BANK = 1'b1,
  parameter  int GROUP      = 0,
  localparam int ITEMS      = OUTER_BANK ? IN_ITEMS : OUT_ITEMS,
  localparam int DEPTH      = OUTER_BANK ? GROUP_BUDGET_IN : GROUP_BUDGET_OUT,
  localparam int INDEX_W    = OUTER_BANK ? OUT_INDEX_W : IN_INDEX_W,
  localparam int POWER_W    = OUTER_BANK ? OUT_M : IN_M,
  localparam int SYN_W      = OUTER_BANK ? $bits(out_syn_t) : $bits(in_syn_t)
) (
  input  logic                                         i_clk,
  input  logic                                         i_rst_n,
  // Accepted crossings of one result, any group
  input  logic        [     ITEMS-1:0]                 i_cross_valid,
  input  cross_item_t [     ITEMS-1:0]                 i_cross_item,
  input  logic        [     ITEMS-1:0][GROUP_RATE-1:0] i_cross_head,
  // Group port
  output logic        [GROUP_RATE-1:0]                 o_inc_valid,
  output lane_t       [GROUP_RATE-1:0]                 o_inc_lane,
  output logic        [GROUP_RATE-1:0][   INDEX_W-1:0] o_inc_index,
  output logic        [GROUP_RATE-1:0][     SYN_W-1:0] o_inc,
  // Lane activity
  output logic        [           1:0]                 o_busy,
  // Push into a full FIFO
  output logic                                         o_full
);

  localparam int RATE = GROUP_RATE;
  localparam int LEVEL_W = $clog2(DEPTH + 1);
  localparam int RANK_W = $clog2(ITEMS + 1);
  localparam int STEPS = $clog2(ITEMS);
  localparam int TAKE_W = $clog2(RATE + 1);

  typedef struct packed {
    lane_t              lane;
    logic [INDEX_W-1:0] index;
    logic [POWER_W-1:0] power;
  } entry_t;

  // ==========================================================================
  // Crossings of this group
  // ==========================================================================

  // Inner codewords 32g to 32g+31 take the index from the low bits, outer
  // codewords with cw mod 8 = g from the bits above the group.
  logic   [ITEMS-1:0] match;
  entry_t [ITEMS-1:0] item;

  always_comb begin
    for (int x = 0; x < ITEMS; x++) begin
      item[x].lane  = i_cross_item[x].lane;
      item[x].power = POWER_W'(i_cross_item[x].power);
      if (OUTER_BANK) begin
        match[x]      = i_cross_valid[x] && (i_cross_item[x].target[2:0] == 3'(GROUP));
        item[x].index = INDEX_W'(i_cross_item[x].target[5:3]);
      end else begin
        match[x]      = i_cross_valid[x] && (i_cross_item[x].target[7:5] == 3'(GROUP));
        item[x].index = INDEX_W'(i_cross_item[x].target[4:0]);
      end
    end
  end

  // Rank among the crossings of the cycle. The count is a prefix sum in log
  // steps, because a running sum over all slots was the slowest path of the
  // port. Each step runs from the top slot down, so it reads the sums of the
  // step before.
  logic [ ITEMS-1:0][RANK_W-1:0] rank;
  logic [RANK_W-1:0]             arrivals;

  always_comb begin
    logic [ITEMS-1:0][RANK_W-1:0] prefix;
    for (int x = 0; x < ITEMS; x++) begin
      prefix[x] = RANK_W'(match[x]);
    end
    for (int s = 0; s < STEPS; s++) begin
      for (int x = ITEMS - 1; x >= (1 << s); x--) begin
        prefix[x] = prefix[x] + prefix[x-(1<<s)];
      end
    end
    rank[0] = '0;
    for (int x = 1; x < ITEMS; x++) begin
      rank[x] = prefix[x-1];
    end
    arrivals = prefix[ITEMS-1];
  end

  // ==========================================================================
  // FIFO
  // ==========================================================================

  // A ring of DEPTH entries. Up to RATE entries leave from the head in every
  // cycle, and the crossings of the cycle are written behind the tail in
  // slot order, each entry by at most one of them. The group budget bounds
  // the crossings of a half, and a half drains before the next half of its
  // kind begins, so the ring holds the budget. The head pointer is one-hot,
  // so every read is an AND-OR over the entries and never indexes past the
  // end of a ring that is not a power of two.
  //
  // Should a push still meet a full ring, the crossings beyond the room are
  // dropped, the ring stays consistent and the event is raised. The room and
  // the tail of a full ring come from registers, so the arrivals only select.

  localparam int PTR_W = $clog2(DEPTH);
  localparam int SUM_W = PTR_W + 1;

  logic   [  DEPTH-1:0]            read_r;
  logic   [  PTR_W-1:0]            write_r;
  logic   [LEVEL_W-1:0]            level_r;
  logic   [  DEPTH-1:0]            valid_r;
  entry_t [  DEPTH-1:0]            entry_r;
  logic   [  LEVEL_W:0]            level_nxt;
  logic   [ TAKE_W-1:0]            take;
  logic   [  DEPTH-1:0]            read_nxt;
  logic   [  DEPTH-1:0]            popped;
  logic   [  ITEMS-1:0][PTR_W-1:0] slot;
  logic   [  DEPTH-1:0]            written;
  entry_t [  DEPTH-1:0]            entry_nxt;
  logic   [  LEVEL_W:0]            room;
  logic                            over;
  logic   [  PTR_W-1:0]            write_full;
  logic                            full_r;

  function automatic logic [PTR_W-1:0] ring_add(logic [PTR_W-1:0] base, logic [RANK_W-1:0] step);
    logic [SUM_W+RANK_W-1:0] sum;
    sum = (SUM_W + RANK_W)'(base) + (SUM_W + RANK_W)'(step);
    if (sum >= (SUM_W + RANK_W)'(DEPTH)) sum = sum - (SUM_W + RANK_W)'(DEPTH);
    return PTR_W'(sum);
  endfunction

  function automatic logic [DEPTH-1:0] rotate(logic [DEPTH-1:0] pointer, int step);
    logic [DEPTH-1:0] result;
    for (int e = 0; e < DEPTH; e++) result[(e+step)%DEPTH] = pointer[e];
    return result;
  endfunction

  function automatic entry_t ring_read(entry_t [DEPTH-1:0] entries, logic [DEPTH-1:0] pointer);
    entry_t result;
    result = '0;
    for (int e = 0; e < DEPTH; e++) begin
      if (pointer[e]) result = result | entries[e];
    end
    return result;
  endfunction

  assign take       = (level_r >= LEVEL_W'(RATE)) ? TAKE_W'(RATE) : TAKE_W'(level_r);
  assign level_nxt  = (LEVEL_W + 1)'(level_r) - (LEVEL_W + 1)'(take) + (LEVEL_W + 1)'(arrivals);

  // Room after the pops, and the tail of the ring once filled
  assign room       = (LEVEL_W + 1)'(DEPTH) - (LEVEL_W + 1)'(level_r) + (LEVEL_W + 1)'(take);
  assign write_full = ring_add(write_r, RANK_W'(room));
  assign over       = level_nxt > (LEVEL_W + 1)'(DEPTH);

  // Pops
  always_comb begin
    read_nxt = read_r;
    popped   = '0;
    for (int t = 0; t < RATE; t++) begin
      if (TAKE_W'(t) < take) begin
        popped   = popped | rotate(read_r, t);
        read_nxt = rotate(read_r, t + 1);
      end
    end
  end

  // Writes
  always_comb begin
    for (int x = 0; x < ITEMS; x++) begin
      slot[x] = ring_add(write_r, rank[x]);
    end
    written   = '0;
    entry_nxt = '0;
    for (int e = 0; e < DEPTH; e++) begin
      for (int x = 0; x < ITEMS; x++) begin
        if (match[x] && ((LEVEL_W + 1)'(rank[x]) < room) && (slot[x] == PTR_W'(e))) begin
          written[e]   = 1'b1;
          entry_nxt[e] = entry_nxt[e] | item[x];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r  <= DEPTH'(1);
      write_r <= '0;
      level_r <= '0;
      valid_r <= '0;
      full_r  <= 1'b0;
    end else begin
      read_r  <= read_nxt;
      write_r <= over ? write_full : ring_add(write_r, arrivals);
      level_r <= over ? LEVEL_W'(DEPTH) : LEVEL_W'(level_nxt);
      valid_r <= (valid_r & ~popped) | written;
      full_r  <= over;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (written[e]) entry_r[e] <= entry_nxt[e];
    end
  end

  assign o_full = full_r;

  // ==========================================================================
  // Head copies
  // ==========================================================================

  // The lane and codeword of the RATE oldest entries are also kept in
  // registers of their own, and their powers go straight into the power
  // units, whose registers stand in for the power copies. After
  // the pops of a cycle, copy k takes the entry k places behind the new
  // head: a stored one while the ring holds it, otherwise the crossing of
  // the cycle whose rank follows the stored ones. Which rank that is depends
  // on the level alone.
  typedef struct packed {
    lane_t              lane;
    logic [INDEX_W-1:0] index;
  } head_t;

  logic   [LEVEL_W-1:0] behind;
  logic   [   RATE-1:0] stored_behind;
  logic   [  ITEMS-1:0] own_group;
  entry_t [   RATE-1:0] pick;
  entry_t [   RATE-1:0] head_nxt;
  head_t  [   RATE-1:0] head_r;

  assign behind = level_r - LEVEL_W'(take);

  // The front end flags each crossing with its rank within its group, up
  // to RATE, from registers. Only the group compare is left here.
  always_comb begin
    for (int x = 0; x < ITEMS; x++) begin
      if (OUTER_BANK) begin
        own_group[x] = (i_cross_item[x].target[2:0] == 3'(GROUP));
      end else begin
        own_group[x] = (i_cross_item[x].target[7:5] == 3'(GROUP));
      end
    end
    for (int r = 0; r < RATE; r++) begin
      pick[r] = '0;
      for (int x = 0; x < ITEMS; x++) begin
        if (i_cross_head[x][r] && own_group[x]) pick[r] = pick[r] | item[x];
      end
    end
  end

  always_comb begin
    for (int k = 0; k < RATE; k++) begin
      stored_behind[k] = (behind > LEVEL_W'(k));
      head_nxt[k]      = '0;
      if (stored_behind[k]) begin
        head_nxt[k] = ring_read(entry_r, rotate(read_r, RATE + k));
      end else begin
        for (int r = 0; r <= k; r++) begin
          if (behind == LEVEL_W'(k - r)) head_nxt[k] = pick[r];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < RATE; k++) begin
      head_r[k].lane  <= head_nxt[k].lane;
      head_r[k].index <= head_nxt[k].index;
    end
  end

  // ==========================================================================
  // Power units and port registers
  // ==========================================================================

  logic  [RATE-1:0][   RATE-1:0] head_join;
  logic  [RATE-1:0][  SYN_W-1:0] power;
  logic  [RATE-1:0][  SYN_W-1:0] inc_sum;
  logic  [RATE-1:0]              inc_valid_r;
  lane_t [RATE-1:0]              inc_lane_r;
  logic  [RATE-1:0][INDEX_W-1:0] inc_index_r;
  logic  [RATE-1:0][  SYN_W-1:0] inc_r;
  logic  [RATE-1:0][   RATE-1:0] join_r;

  // Copies of one codeword and lane leave in one write. A later copy joins
  // the first earlier copy of its codeword, which carries the sum of both
  // powers, and its own sub-port stays idle. The bank takes one increment
  // per codeword and cycle, so two sub-ports must never name the same one.
  // The choice is made here and the sum after the port registers (below).
  always_comb begin
    head_join = '0;
    for (int k = 1; k < RATE; k++) begin
      logic found;
      found = 1'b0;
      for (int j = 0; j < k; j++) begin
        if (!found && (level_r > LEVEL_W'(k)) && (head_r[j].lane == head_r[k].lane) &&
            (head_r[j].index == head_r[k].index)) begin
          head_join[k][j] = 1'b1;
          found           = 1'b1;
        end
      end
    end
  end

  for (genvar k = 0; k < RATE; k++) begin : g_rate
    if (OUTER_BANK) begin : g_power12
      zf_xupd_power12 u_power (
        .i_clk (i_clk),
        .i_beta(gf12_t'(head_nxt[k].power)),
        .o_inc (power[k])
      );
    end else begin : g_power10
      zf_xupd_power10 u_power (
        .i_clk  (i_clk),
        .i_gamma(gf10_t'(head_nxt[k].power)),
        .o_inc  (power[k])
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inc_valid_r <= '0;
      join_r      <= '0;
    end else begin
      for (int k = 0; k < RATE; k++) begin
        inc_valid_r[k] <= (level_r > LEVEL_W'(k)) && (head_join[k] == '0);
      end
      join_r <= head_join;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < RATE; k++) begin
      inc_lane_r[k]  <= head_r[k].lane;
      inc_index_r[k] <= head_r[k].index;
    end
    inc_r <= power;
  end

  // The powers of a joined pair are added behind the port registers, because
  // the products ahead of them fill their stage. The XOR takes a small part
  // of the input budget that the constraints give the bank.
  always_comb begin
    for (int j = 0; j < RATE; j++) begin
      inc_sum[j] = inc_r[j];
      for (int k = j + 1; k < RATE; k++) begin
        if (join_r[k][j]) inc_sum[j] = inc_sum[j] ^ inc_r[k];
      end
    end
  end

  assign o_inc_valid = inc_valid_r;
  assign o_inc_lane  = inc_lane_r;
  assign o_inc_index = inc_index_r;
  assign o_inc       = inc_sum;

  // ==========================================================================
  // Lane activity
  // ==========================================================================

  // A head copy stays in the ring until it leaves, so the entries and the
  // port registers cover every crossing owed.
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      o_busy[lane] = 1'b0;
      for (int k = 0; k < RATE; k++) begin
        if (inc_valid_r[k] && (inc_lane_r[k] == lane_t'(lane))) o_busy[lane] = 1'b1;
      end
      for (int e = 0; e < DEPTH; e++) begin
        if (valid_r[e] && (entry_r[e].lane == lane_t'(lane))) o_busy[lane] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert ((RATE >= 1) && (RATE <= DEPTH) && (RATE <= ITEMS))
    else $fatal(1, "zf_xupd_group: GROUP_RATE %0d does not fit the ring", RATE);
  end

  a_valid_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(valid_r) == level_r)
  else $error("zf_xupd_group: entry valid bits disagree with the level");

  a_read_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(read_r))
  else $error("zf_xupd_group: head pointer is not one-hot");

  a_fifo_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_nxt <= (LEVEL_W + 1)'(DEPTH))
  else $error("zf_xupd_group: group %0d holds more crossings than its budget", GROUP);

  // A full ring keeps exactly the crossings that fit, and the event
  // follows the push by one cycle
  a_full_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) over |-> ($countones(
    written
  ) == int'(room)))
  else $error("zf_xupd_group: group %0d kept other than the room of a full ring", GROUP);

  a_full_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_full == $past(i_rst_n && over))
  else $error("zf_xupd_group: full event of group %0d not one cycle after its push", GROUP);

  a_level_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r <= LEVEL_W'(DEPTH))
  else $error("zf_xupd_group: level of group %0d above its depth", GROUP);

  for (genvar k = 0; k < RATE; k++) begin : g_rate_check
    entry_t head_entry;

    assign head_entry = ring_read(entry_r, rotate(read_r, k));

    a_head_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (level_r > LEVEL_W'(k)) |->
      ((head_r[k].lane == head_entry.lane) && (head_r[k].index == head_entry.index)))
    else $error("zf_xupd_group: head copy %0d differs from its entry", k);

    // Sub-ports fill from the first, and a later one never repeats a
    // codeword of the lane.
    a_sub_port_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_inc_valid[k] |-> o_inc_valid[0])
    else $error("zf_xupd_group: sub-port %0d carries an increment while sub-port 0 is idle", k);

    for (genvar j = 0; j < k; j++) begin : g_before
      a_sub_port_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_inc_valid[k] && o_inc_valid[j] && (o_inc_lane[k] == o_inc_lane[j])) |->
        (o_inc_index[k] != o_inc_index[j]))
      else $error("zf_xupd_group: sub-ports %0d and %0d name one codeword", j, k);
    end

    // A power unit gives the power a^d of its head copy first, and
    // every further term is the previous one times the square of the first.
    // Both are checked ahead of the joins.
    if (OUTER_BANK) begin : g_outer_powers
      a_odd_powers :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (level_r > LEVEL_W'(k)) |-> outer_powers(
        out_syn_t'(power[k]), gf12_t'(head_entry.power)
      ))
      else $error("zf_xupd_group: power unit %0d gives wrong powers", k);
    end else begin : g_inner_powers
      a_odd_powers :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (level_r > LEVEL_W'(k)) |-> inner_powers(
        in_syn_t'(power[k]), gf10_t'(head_entry.power)
      ))
      else $error("zf_xupd_group: power unit %0d gives wrong powers", k);
    end
  end

  function automatic logic outer_powers(out_syn_t terms, gf12_t beta);
    if (terms[0] != beta) return 1'b0;
    for (int s = 1; s < OUT_T; s++) begin
      if (terms[s] != gf12_mul(terms[s-1], gf12_mul(terms[0], terms[0]))) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic inner_powers(in_syn_t terms, gf10_t gamma);
    if (terms[0] != gamma) return 1'b0;
    for (int s = 1; s < IN_T; s++) begin
      if (terms[s] != gf10_mul(terms[s-1], gf10_mul(terms[0], terms[0]))) return 1'b0;
    end
    return 1'b1;
  endfunction
`endif

endmodule
