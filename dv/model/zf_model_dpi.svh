// ============================================================================
// zf_model_dpi.svh
// DPI-C imports of the reference model
// ============================================================================

`ifndef ZF_MODEL_DPI_SVH
`define ZF_MODEL_DPI_SVH

// ============================================================================
// Codecs and map
// ============================================================================

import "DPI-C" function int zfm_inner_decode(
  input  bit [39:0] syn40,
  input  int        iteration,
  output bit [39:0] pos40,
  output int        count
);
import "DPI-C" function int zfm_outer_decode(
  input  bit [95:0] syn96,
  output bit [95:0] pos96,
  output int        count,
  output int        length
);
import "DPI-C" function void zfm_inner_syndromes(
  input  int        count,
  input  bit [39:0] deg40,
  output bit [39:0] syn40
);
import "DPI-C" function void zfm_outer_syndromes(
  input  int        count,
  input  bit [95:0] deg96,
  output bit [95:0] syn96
);
import "DPI-C" function void zfm_inner_increment(
  input int        degree,
  inout bit [39:0] syn40
);
import "DPI-C" function void zfm_outer_increment(
  input int        degree,
  inout bit [95:0] syn96
);
import "DPI-C" function int zfm_map_inner(
  input  int cw,
  input  int degree,
  output int row,
  output int p,
  output int outer_cw,
  output int outer_degree
);
import "DPI-C" function int zfm_map_outer(
  input  int cw,
  input  int degree,
  output int row,
  output int p,
  output int inner_cw,
  output int inner_degree
);
import "DPI-C" function int zfm_macro_class(
  input  int row,
  input  int p,
  output int word_in_block,
  output int piece,
  output int piece_bit
);

// ============================================================================
// Receive path
// ============================================================================

import "DPI-C" function void zfm_rx_reset();
import "DPI-C" function void zfm_rx_config(
  input int decode_en,
  input int iterations,
  input int descramble_en,
  input int lof_time
);
import "DPI-C" function void zfm_rx_push(input bit [319:0] word320);
import "DPI-C" function int zfm_rx_pop(
  output bit [319:0] word320,
  output int         sof,
  output int         in_frame
);
import "DPI-C" function int zfm_rx_status(
  output int in_frame,
  output int oof,
  output int lof,
  output int mfas_lock
);
import "DPI-C" function void zfm_rx_snapshot();
import "DPI-C" function int unsigned zfm_rx_counter(input int id);
import "DPI-C" function int zfm_rx_blocks();
import "DPI-C" function int zfm_rx_block_info(
  input  int index,
  output int admitted,
  output int stop_reason,
  output int halves,
  output int flips,
  output int repeated_flip,
  output int first_word
);
import "DPI-C" function int zfm_rx_block_repeats(
  input  int index,
  output int bits,
  output int excess
);
import "DPI-C" function int zfm_rx_block_lane(
  input  int index,
  output int lane,
  output int held,
  output int held_by_early_stop,
  output int last_chien
);
import "DPI-C" function int zfm_rx_half_class_flips(
  input int index,
  input int half,
  input int macro_class
);

// ============================================================================
// Transmit path
// ============================================================================

import "DPI-C" function void zfm_tx_reset();
import "DPI-C" function void zfm_tx_config(
  input int scramble_en,
  input int fec_en
);
import "DPI-C" function void zfm_tx_push(
  input bit [319:0] word320,
  input int         sof
);
import "DPI-C" function int zfm_tx_pop(output bit [319:0] word320);

`endif
