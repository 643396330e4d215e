// ============================================================================
// zf_tb_pkg.sv
// Line source, channel and helpers of the top testbench
// ============================================================================

package zf_tb_pkg;

  import zf_pkg::*;

  localparam int FRAME_BITS = FRAME_ROWS * ROW_BITS;
  localparam int STREAM_W = 4 * WORD_W;
  localparam int GAP_VALID = 1118;  // OTU4 rate against the clock,
  localparam int GAP_PERIOD = 1360;  // 111.8 of 136 Gb/s

  // ==========================================================================
  // Client data
  // ==========================================================================

  function automatic longint unsigned mix64(longint unsigned value);
    value = value + 64'h9E37_79B9_7F4A_7C15;
    value = (value ^ (value >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    value = (value ^ (value >> 27)) * 64'h94D0_49BB_1331_11EB;
    return value ^ (value >> 31);
  endfunction

  // Client word by index, the same for every consumer
  function automatic word_t client_word(int unsigned seed, longint unsigned index);
    word_t word;
    for (int lane = 0; lane < WORD_W / 64; lane++) begin
      word[lane*64+:64] = mix64({seed, 32'(lane)} ^ (index * 64'd7919));
    end
    return word;
  endfunction

  function automatic bit client_sof(longint unsigned index);
    return (index % longint'(FRAME_WORDS)) == 0;
  endfunction

  // ==========================================================================
  // Valid patterns
  // ==========================================================================

  class valid_pattern;
    bit gaps;
    int unsigned level;

    function new(bit with_gaps);
      gaps       = with_gaps;
      this.level = 0;
    endfunction

    function bit next();
      if (!gaps) return 1'b1;
      level += GAP_VALID;
      if (level >= GAP_PERIOD) begin
        level -= GAP_PERIOD;
        return 1'b1;
      end
      return 1'b0;
    endfunction
  endclass

  // ==========================================================================
  // Line bit stream
  // ==========================================================================

  // Bits enter as aligned words and leave as line words. The oldest bit is
  // held at the top, so line bit order matches bus bit 319 first.
  class line_stream;
    logic [STREAM_W-1:0] bits;
    int count;

    function new();
      bits  = '0;
      count = 0;
    endfunction

    function void push(word_t word);
      bits[STREAM_W-1-count-:WORD_W] = word;
      count += WORD_W;
    endfunction

    function bit ready();
      return count >= WORD_W;
    endfunction

    function word_t pop();
      word_t word;
      word = bits[STREAM_W-1-:WORD_W];
      bits = bits << WORD_W;
      count -= WORD_W;
      return word;
    endfunction

    // Positive: bits lost; negative: bits repeated
    function void slip(int amount);
      if (amount > 0) begin
        if (amount > count) amount = count;
        bits = bits << amount;
        count -= amount;
      end else if (amount < 0) begin
        bits = bits >> -amount;
        count += -amount;
        for (int i = 0; i < -amount; i++) begin
          bits[STREAM_W-1-i] = bits[STREAM_W-1+amount];
        end
      end
    endfunction
  endclass

  // ==========================================================================
  // Error channel
  // ==========================================================================

  class channel;
    word_t masks[longint];
    int    flips;

    function new();
      flips = 0;
    endfunction

    function void load(string path);
      int     handle;
      int     fields;
      longint index;
      word_t  mask;
      handle = $fopen(path, "r");
      if (handle == 0) $fatal(1, "cannot open channel file %s", path);
      while (!$feof(
        handle
      )) begin
        fields = $fscanf(handle, "%d %h\n", index, mask);
        if (fields == 2) begin
          masks[index] = mask;
          flips += $countones(mask);
        end else if (fields > 0) begin
          $fatal(1, "malformed line in %s", path);
        end else begin
          break;
        end
      end
      $fclose(handle);
    endfunction

    function word_t mask(longint index);
      if (masks.exists(index)) return masks[index];
      return '0;
    endfunction
  endclass

  // ==========================================================================
  // Frame helpers
  // ==========================================================================

  // Scrambler sequence over one frame, zero on the FAS bits
  function automatic void scrambler_frame(ref word_t key_stream[FRAME_WORDS]);
    logic [15:0] history;
    int          bit_index;
    logic        value;
    foreach (key_stream[w]) key_stream[w] = '0;
    history = '1;
    for (int k = 0; k < FRAME_BITS - FAS_BITS; k++) begin
      if (k < 16) value = 1'b1;
      else value = history[0] ^ history[2] ^ history[11] ^ history[15];
      history                                                   = {history[14:0], value};
      bit_index                                                 = FAS_BITS + k;
      key_stream[bit_index/WORD_W][WORD_W-1-(bit_index%WORD_W)] = value;
    end
  endfunction

  // Payload bits of a row word, overhead included
  function automatic word_t payload_mask(int word_in_row);
    if (word_in_row < PAYLOAD_WORDS - 1) return '1;
    if (word_in_row == PAYLOAD_WORDS - 1)
      return {{(PAYLOAD_BITS % WORD_W) {1'b1}}, {(WORD_W - PAYLOAD_BITS % WORD_W) {1'b0}}};
    return '0;
  endfunction

endpackage
