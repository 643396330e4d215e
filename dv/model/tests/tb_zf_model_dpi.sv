// ============================================================================
// tb_zf_model_dpi.sv
// Loopback of the model through its DPI-C imports
// ============================================================================

module tb_zf_model_dpi;

  `include "zf_model_dpi.svh"

  localparam int FRAMES = 16;
  localparam int FRAME_WORDS = 408;
  localparam int ROW_WORDS = 102;
  localparam int WORDS = FRAMES * FRAME_WORDS;

  bit [319:0] client[WORDS];

  // Client word as the receiver delivers it
  function automatic bit [319:0] expected_word(int index);
    bit [319:0] word;
    int         row_word;
    word     = client[index];
    row_word = index % ROW_WORDS;
    if (index % FRAME_WORDS == 0) begin
      word[319:272] = 48'hF6F6F6_282828;
      word[271:264] = 8'(index / FRAME_WORDS);
    end
    if (row_word == 95) word[127:0] = '0;
    if (row_word > 95) word = '0;
    return word;
  endfunction

  initial begin
    bit [319:0] line;
    bit [319:0] out;
    bit [ 39:0] syn40;
    bit [ 39:0] pos40;
    bit [ 39:0] deg40;
    int         sof;
    int         in_frame;
    int         out_index;
    int         compared;
    int         count;
    int         accepted;

    // Codec through the imports
    deg40 = {10'd0, 10'd900, 10'd41, 10'd7};
    zfm_inner_syndromes(3, deg40, syn40);
    accepted = zfm_inner_decode(syn40, 1, pos40, count);
    if (accepted != 1 || count != 3 || pos40[29:0] != {10'd900, 10'd41, 10'd7}) begin
      $fatal(1, "inner decode %0d %0d %h", accepted, count, pos40);
    end

    // Transmit to receive, bit offset zero
    zfm_tx_reset();
    zfm_rx_reset();
    zfm_tx_config(1, 1);
    zfm_rx_config(1, 6, 1, 2569);
    out_index = 0;
    compared  = 0;
    for (int k = 0; k < WORDS; k++) begin
      for (int i = 0; i < 10; i++) client[k][32*i+:32] = $urandom();
      zfm_tx_push(client[k], k == 0 ? 1 : 0);
      while (zfm_tx_pop(
        line
      ) != 0) begin
        zfm_rx_push(line);
        while (zfm_rx_pop(
          out, sof, in_frame
        ) != 0) begin
          // Output word k carries line word k - 1 at offset zero
          if (in_frame != 0) begin
            if (out != expected_word(out_index - 1))
              $fatal(1, "output word %0d differs", out_index);
            compared++;
          end
          out_index++;
        end
      end
    end

    zfm_rx_snapshot();
    if (compared < 816) $fatal(1, "only %0d words compared", compared);
    if (zfm_rx_counter(0) != 0 || zfm_rx_counter(1) != 0) $fatal(1, "corrections on a clean link");
    if (zfm_rx_counter(15) == 0) $fatal(1, "no clean block counted");
    $display("%0d words compared, %0d blocks", compared, zfm_rx_blocks());
    $display("PASS tb_zf_model_dpi");
    $finish;
  end

endmodule
