// ============================================================================
// zf_block.h
// Syndrome-domain decoding of one block
// ============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "zf_code.h"
#include "zf_map.h"

namespace zf {

// ============================================================================
// Settings and results
// ============================================================================

// A budget of zero or less is no budget. The Chien candidate rules are off
// by default, and only the error-rate tool turns them on or changes the
// number of iterations with limited inner correction.
struct Budgets {
  int chien = CHIEN_BUDGET;
  int flip_in = FLIP_BUDGET_IN;
  int flip_out = FLIP_BUDGET_OUT;
  int cap_in = INNER_CAP;
  int group_in = GROUP_BUDGET_IN;
  int group_out = GROUP_BUDGET_OUT;
  bool skip_unchanged = false;
  bool split_first = false;
  int limited_iterations = LIMIT_ITERS;
  int flip_round_in = FLIP_ROUND_IN;
  int flip_round_out = FLIP_ROUND_OUT;

  // Outer locators of outer_limit_degree or more are refused up to
  // iteration outer_limit_iterations
  int outer_limit_iterations = 0;
  int outer_limit_degree = MAX_T;

  // Split tests a half on the candidates after the first Chien round
  int split_tests = 0;

  static Budgets none() {
    Budgets result;
    result.chien = 0;
    result.flip_in = 0;
    result.flip_out = 0;
    result.cap_in = 0;
    result.group_in = 0;
    result.group_out = 0;
    result.flip_round_in = 0;
    result.flip_round_out = 0;
    return result;
  }

  // No budgets and no candidate rules, same inner iteration limit
  Budgets unbudgeted() const {
    Budgets result = none();
    result.limited_iterations = limited_iterations;
    return result;
  }
};

struct Flip {
  int row;
  int p;
};

// Bits of one block as the decoder sees them
class BlockBits {
 public:
  virtual ~BlockBits() = default;
  // Inverts one bit and returns its value before the flip
  virtual int flip(int row, int p) = 0;
};

// Corrections count every flipped bit, ones and zeros only payload bits
struct HalfResult {
  bool inner = true;
  int iteration = 0;
  int corrections = 0;
  int ones = 0;
  int zeros = 0;
  int accepted = 0;
  int chien_searches = 0;
  int chien_defer = 0;
  int flip_defer = 0;
  std::array<int, RX_MACROS> class_flips{};

  // Flips per class in the current round of decodes, and that round
  std::array<int, RX_MACROS> round_flips{};
  int round = -1;

  // Crossing corrections per group of the other code
  std::array<int, UPD_GROUPS> group_updates{};

  // Causes of flip deferrals, each decode counted once
  int cap_defer = 0;
  int class_defer = 0;
  int group_defer = 0;

  // Outer locators of length 4 to 8 with matching degree, and those that the
  // candidate rules took out before the Chien budget
  int chien_locators = 0;
  int unchanged_skips = 0;
  int split_rejects = 0;
  int split_tests = 0;
  int limit_refusals = 0;

  // Accepted decodes that flipped a bit that was zero. On an error pattern
  // these are the miscorrections.
  int zero_flip_decodes = 0;
};

enum StopReason {
  STOP_NOT_ADMITTED = 0,
  STOP_CLEAN_AT_ADMISSION = 1,
  STOP_CLEAN = 2,
  STOP_ITERATIONS = 3,
  STOP_CUT = 4,
};

// ============================================================================
// Block decoder
// ============================================================================

class BlockDecoder {
 public:
  std::array<Syndromes, IN_CW> inner{};
  std::array<Syndromes, OUT_CW> outer{};

  // Outer codewords whose last decode failed and that no increment has
  // reached since
  std::array<bool, OUT_CW> outer_failed{};

  // Set for the last half of a block, whose outer decodes add nothing to the
  // inner syndromes. The next block may already own that inner bank.
  bool freeze_inner = false;

  void clear();
  void add_bit(int row, int p);
  bool all_clean() const;
  int unclean_inner() const;
  int unclean_outer() const;

  HalfResult inner_half(int iteration, const Budgets& budgets, BlockBits& bits, std::vector<Flip>* flips);
  HalfResult outer_half(int iteration, const Budgets& budgets, BlockBits& bits, std::vector<Flip>* flips);

  // Half h (0-based) of a block is inner when even, in iteration h / 2 + 1
  HalfResult half(int index, const Budgets& budgets, BlockBits& bits, std::vector<Flip>* flips);

 private:
  // round is the decode's round of the flip round budget, or -1 for none
  bool apply(const std::vector<RowBit>& positions, const Budgets& budgets, HalfResult& result, BlockBits& bits,
             std::vector<Flip>* flips, bool inner_half, int round);
};

// Runs halves until the block is clean or its iterations are done
struct BlockRun {
  StopReason stop = STOP_CLEAN_AT_ADMISSION;
  int halves = 0;
  std::vector<HalfResult> results;
};

BlockRun decode_block(BlockDecoder& decoder, int iterations, const Budgets& budgets, BlockBits& bits,
                      std::vector<Flip>* flips);

// Table of a^(j d) for the odd syndromes of both codes
struct PowerTables {
  std::vector<Syndromes> inner;
  std::vector<Syndromes> outer;
  PowerTables();
};

const PowerTables& power_tables();

}  // namespace zf
