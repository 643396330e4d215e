// ============================================================================
// zf_channel_bits.h
// Error bits of a channel file by block
// ============================================================================

#ifndef ZF_CHANNEL_BITS_H
#define ZF_CHANNEL_BITS_H

#include <cstdio>
#include <fstream>
#include <functional>
#include <sstream>
#include <string>

#include "zf_map.h"

namespace zf {

// Calls add(block, row, p) for every error bit of a channel file (lines
// "WORD MASK", word 816 b starting block b). Returns false, with a message,
// if the file cannot be read or a line is malformed.
inline bool read_channel_bits(const char* path, const std::function<void(long, int, int)>& add) {
  std::ifstream input(path);
  if (!input) {
    std::fprintf(stderr, "cannot open %s\n", path);
    return false;
  }
  std::string line;
  while (std::getline(input, line)) {
    std::istringstream fields(line);
    long word = 0;
    std::string mask;
    if (!(fields >> word >> mask) || mask.size() != WORD_BITS / 4) {
      std::fprintf(stderr, "malformed line: %s\n", line.c_str());
      return false;
    }
    long block = word / BLOCK_WORDS;
    int in_block = static_cast<int>(word % BLOCK_WORDS);
    int row = in_block / ROW_WORDS;
    for (int digit = 0; digit < WORD_BITS / 4; digit++) {
      int value = std::stoi(mask.substr(digit, 1), nullptr, 16);
      for (int b = 0; b < 4; b++) {
        if ((value >> (3 - b) & 1) == 0) continue;
        add(block, row, (in_block % ROW_WORDS) * WORD_BITS + 4 * digit + b);
      }
    }
  }
  return true;
}

}  // namespace zf

#endif
