// ============================================================================
// zf_map.h
// Frame layout and the bit-to-codeword map
// ============================================================================

#pragma once

#include <cstdint>
#include <vector>

namespace zf {

// ============================================================================
// Frame constants
// ============================================================================

constexpr int WORD_BITS     = 320;
constexpr int ROW_WORDS     = 102;
constexpr int ROW_BITS      = 32640;
constexpr int FRAME_ROWS    = 4;
constexpr int BLOCK_ROWS    = 8;
constexpr int FRAME_WORDS   = FRAME_ROWS * ROW_WORDS;
constexpr int BLOCK_WORDS   = BLOCK_ROWS * ROW_WORDS;
constexpr int PAYLOAD_BITS  = 30592;
constexpr int INNER_PAR_P   = 31360;
constexpr int BLOCK_PAYLOAD = BLOCK_ROWS * PAYLOAD_BITS;
constexpr int IN_N          = 996;
constexpr int IN_PAR        = 40;
constexpr int IN_CW         = 256;
constexpr int OUT_N         = 3920;
constexpr int OUT_PAR       = 96;
constexpr int OUT_CW        = 64;
constexpr int OUT_PER_ROW   = 8;
constexpr int RX_MACROS     = 52;
constexpr int PIECE_BITS    = 64;
constexpr int PIECES        = 5;
constexpr int RX_DELAY      = 2652;
constexpr int SLOT_WORDS    = 136;
constexpr int MAX_ITER      = 6;
constexpr int LIMIT_ITERS   = 2;
constexpr int LIMIT_ERRORS  = 3;
constexpr int CHIEN_BUDGET  = 16;
constexpr int CHIEN_ENGINES = 4;
constexpr int FLIP_BUDGET_IN  = 20;
constexpr int INNER_CAP       = 160;
constexpr int FLIP_BUDGET_OUT = 13;
constexpr int FLIP_ROUND_IN   = 8;   // per class and 32 inner codewords
constexpr int FLIP_ROUND_OUT  = 8;   // per class and 4 Chien decodes
constexpr int IN_ROUND_CW     = 32;
constexpr int OUT_ROUND_DECODES = 4;
constexpr int GROUP_BUDGET_IN  = 16;
constexpr int GROUP_BUDGET_OUT = 12;

// ============================================================================
// Update groups
// ============================================================================

constexpr int UPD_GROUPS   = 8;
constexpr int IN_GROUP_CW  = IN_CW / UPD_GROUPS;

inline int out_group(int cw) { return cw % UPD_GROUPS; }
inline int in_group(int cw) { return cw / IN_GROUP_CW; }

// ============================================================================
// Map between row bits and codeword positions
// ============================================================================

struct RowBit {
  int row;
  int p;
};

// Inner position to row bit; true when it crosses an outer codeword
bool inner_to_row(int cw, int degree, RowBit& bit, int& outer_cw, int& outer_degree);

// Outer position (block-wide codeword) to row bit; true when it crosses an inner codeword
bool outer_to_row(int cw, int degree, RowBit& bit, int& inner_cw, int& inner_degree);

// Macro class of a row bit, with its block word, piece and piece bit
int macro_class(int row, int p, int* word_in_block, int* piece, int* piece_bit);

// Per-bit lookup over a whole block, -1 where a bit is in no codeword
struct BlockMap {
  std::vector<int16_t> inner_cw;
  std::vector<int16_t> inner_degree;
  std::vector<int8_t> outer_cw;
  std::vector<int16_t> outer_degree;
  std::vector<int8_t> cls;

  BlockMap();
  static int index(int row, int p) { return row * ROW_BITS + p; }
};

const BlockMap& block_map();

}  // namespace zf
