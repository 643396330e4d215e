// ============================================================================
// zf_block.cpp
// Syndrome-domain decoding of one block
// ============================================================================

#include "zf_block.h"

#include <algorithm>

namespace zf {

// ============================================================================
// Power tables
// ============================================================================

PowerTables::PowerTables() : inner(IN_N), outer(OUT_N) {
  const Bch& in = inner_code();
  const Bch& out = outer_code();
  for (int d = 0; d < IN_N; d++) {
    inner[d] = Syndromes{};
    in.add_position(inner[d], d);
  }
  for (int d = 0; d < OUT_N; d++) {
    outer[d] = Syndromes{};
    out.add_position(outer[d], d);
  }
}

const PowerTables& power_tables() {
  static const PowerTables tables;
  return tables;
}

static inline void add_syndromes(Syndromes& target, const Syndromes& increment) {
  for (int s = 0; s < MAX_T; s++) target[s] ^= increment[s];
}

// ============================================================================
// Syndrome state
// ============================================================================

void BlockDecoder::clear() {
  for (Syndromes& s : inner) s = Syndromes{};
  for (Syndromes& s : outer) s = Syndromes{};
  outer_failed.fill(false);
}

void BlockDecoder::add_bit(int row, int p) {
  const BlockMap& map = block_map();
  const PowerTables& tables = power_tables();
  int i = BlockMap::index(row, p);
  if (map.inner_cw[i] >= 0) add_syndromes(inner[map.inner_cw[i]], tables.inner[map.inner_degree[i]]);
  if (map.outer_cw[i] >= 0) add_syndromes(outer[map.outer_cw[i]], tables.outer[map.outer_degree[i]]);
}

bool BlockDecoder::all_clean() const { return unclean_inner() == 0 && unclean_outer() == 0; }

int BlockDecoder::unclean_inner() const {
  int count = 0;
  for (const Syndromes& s : inner) count += Bch::is_clean(s) ? 0 : 1;
  return count;
}

int BlockDecoder::unclean_outer() const {
  int count = 0;
  for (const Syndromes& s : outer) count += Bch::is_clean(s) ? 0 : 1;
  return count;
}

// ============================================================================
// Flip budget and corrections
// ============================================================================

bool BlockDecoder::apply(const std::vector<RowBit>& positions, const Budgets& budgets, HalfResult& result,
                         BlockBits& bits, std::vector<Flip>* flips, bool inner_half, int round) {
  const BlockMap& map = block_map();
  const PowerTables& tables = power_tables();
  int class_budget = inner_half ? budgets.flip_in : budgets.flip_out;
  int round_budget = inner_half ? budgets.flip_round_in : budgets.flip_round_out;
  int group_budget = inner_half ? budgets.group_in : budgets.group_out;

  // A new round restarts its class counts, whether or not the decode is
  // taken. A decode outside the rounds neither restarts nor adds to them.
  if (round >= 0 && round != result.round) {
    result.round_flips.fill(0);
    result.round = round;
  }

  // Correction cap of the half
  if (inner_half && budgets.cap_in > 0 && result.corrections + static_cast<int>(positions.size()) > budgets.cap_in) {
    result.flip_defer++;
    result.cap_defer++;
    return false;
  }

  // Class and group loads of the whole decode
  std::array<int, RX_MACROS> class_need{};
  std::array<int, UPD_GROUPS> group_need{};
  for (const RowBit& bit : positions) {
    int i = BlockMap::index(bit.row, bit.p);
    class_need[map.cls[i]]++;
    if (inner_half && map.outer_cw[i] >= 0) group_need[out_group(map.outer_cw[i])]++;
    if (!inner_half && map.inner_cw[i] >= 0) group_need[in_group(map.inner_cw[i])]++;
  }
  for (int c = 0; c < RX_MACROS; c++) {
    bool over_half = class_budget > 0 && result.class_flips[c] + class_need[c] > class_budget;
    bool over_round = round >= 0 && round_budget > 0 && result.round_flips[c] + class_need[c] > round_budget;
    if (class_need[c] && (over_half || over_round)) {
      result.flip_defer++;
      result.class_defer++;
      return false;
    }
  }
  if (group_budget > 0) {
    for (int g = 0; g < UPD_GROUPS; g++) {
      if (group_need[g] && result.group_updates[g] + group_need[g] > group_budget) {
        result.flip_defer++;
        result.group_defer++;
        return false;
      }
    }
  }

  // Flips and crossing increments
  for (int g = 0; g < UPD_GROUPS; g++) result.group_updates[g] += group_need[g];
  bool zero_flip = false;
  for (const RowBit& bit : positions) {
    int i = BlockMap::index(bit.row, bit.p);
    result.class_flips[map.cls[i]]++;
    if (round >= 0) result.round_flips[map.cls[i]]++;
    int before = bits.flip(bit.row, bit.p);
    zero_flip = zero_flip || !before;
    if (bit.p < PAYLOAD_BITS) {
      if (before) result.ones++;
      else result.zeros++;
    }
    result.corrections++;
    if (flips) flips->push_back(Flip{bit.row, bit.p});
    if (inner_half) {
      if (map.outer_cw[i] >= 0) {
        add_syndromes(outer[map.outer_cw[i]], tables.outer[map.outer_degree[i]]);
        outer_failed[map.outer_cw[i]] = false;
      }
    } else {
      if (map.inner_cw[i] >= 0 && !freeze_inner) {
        add_syndromes(inner[map.inner_cw[i]], tables.inner[map.inner_degree[i]]);
      }
    }
  }
  result.zero_flip_decodes += zero_flip ? 1 : 0;
  result.accepted++;
  return true;
}

// ============================================================================
// Inner half
// ============================================================================

HalfResult BlockDecoder::inner_half(int iteration, const Budgets& budgets, BlockBits& bits,
                                    std::vector<Flip>* flips) {
  const Bch& code = inner_code();
  HalfResult result;
  result.inner = true;
  result.iteration = iteration;
  int limit = iteration <= budgets.limited_iterations ? LIMIT_ERRORS : code.t();

  // Inner decodes touch only outer syndromes and their own, so reading the
  // live bank in index order equals reading the snapshot of the half start
  for (int cw = 0; cw < IN_CW; cw++) {
    if (Bch::is_clean(inner[cw])) continue;
    Decode decode = code.decode(inner[cw], limit);
    if (!decode.accepted) continue;
    std::vector<RowBit> positions;
    for (int degree : decode.positions) {
      RowBit bit;
      int ocw;
      int odeg;
      inner_to_row(cw, degree, bit, ocw, odeg);
      positions.push_back(bit);
    }
    if (apply(positions, budgets, result, bits, flips, true, cw / IN_ROUND_CW)) inner[cw] = Syndromes{};
  }
  return result;
}

// ============================================================================
// Outer half
// ============================================================================

HalfResult BlockDecoder::outer_half(int iteration, const Budgets& budgets, BlockBits& bits,
                                    std::vector<Flip>* flips) {
  const Bch& code = outer_code();
  HalfResult result;
  result.inner = false;
  result.iteration = iteration;

  // The last half of a block sets no failure mark, because the lane may
  // already hold the next block's outer syndromes when its searches end
  bool mark = !freeze_inner;
  bool limited = iteration <= budgets.outer_limit_iterations;

  // Locators of the half start
  std::vector<Decode> closed;
  std::vector<int> closed_cw;
  std::vector<Decode> searched;
  std::vector<int> searched_cw;
  int candidates = 0;
  for (int cw = 0; cw < OUT_CW; cw++) {
    if (Bch::is_clean(outer[cw])) continue;
    Decode decode = code.locate(outer[cw]);
    if (decode.length > code.t() || decode.degree != decode.length) {
      if (mark) outer_failed[cw] = true;
      continue;
    }
    if (decode.length <= 3) {
      closed.push_back(decode);
      closed_cw.push_back(cw);
      continue;
    }

    // Chien candidate rules ahead of the budget
    result.chien_locators++;
    if (limited && decode.length >= budgets.outer_limit_degree) {
      result.limit_refusals++;
      continue;
    }
    if (budgets.skip_unchanged && outer_failed[cw]) {
      result.unchanged_skips++;
      continue;
    }
    bool room = budgets.chien <= 0 || result.chien_searches < budgets.chien;
    bool tested = budgets.split_first ||
                  (room && candidates >= CHIEN_ENGINES && result.split_tests < budgets.split_tests);
    candidates++;
    if (tested && !budgets.split_first) result.split_tests++;
    if (tested && !code.splits(decode.locator, decode.degree)) {
      result.split_rejects++;
      if (mark) outer_failed[cw] = true;
      continue;
    }
    if (room) {
      result.chien_searches++;
      searched.push_back(decode);
      searched_cw.push_back(cw);
    } else {
      result.chien_defer++;
    }
  }

  // Closed-form decodes by index, then Chien decodes by index. Only the
  // Chien decodes that find their roots form rounds.
  int chien_solved = 0;
  std::vector<Decode>* lists[2] = {&closed, &searched};
  std::vector<int>* indices[2] = {&closed_cw, &searched_cw};
  for (int list = 0; list < 2; list++) {
    for (size_t k = 0; k < lists[list]->size(); k++) {
      Decode& decode = (*lists[list])[k];
      int cw = (*indices[list])[k];
      if (!code.solve(decode, code.t())) {
        if (mark) outer_failed[cw] = true;
        continue;
      }
      std::vector<RowBit> positions;
      for (int degree : decode.positions) {
        RowBit bit;
        int icw;
        int ideg;
        outer_to_row(cw, degree, bit, icw, ideg);
        positions.push_back(bit);
      }
      int round = (list == 0) ? -1 : chien_solved++ / OUT_ROUND_DECODES;
      if (apply(positions, budgets, result, bits, flips, false, round)) outer[cw] = Syndromes{};
    }
  }
  return result;
}

HalfResult BlockDecoder::half(int index, const Budgets& budgets, BlockBits& bits, std::vector<Flip>* flips) {
  int iteration = index / 2 + 1;
  if (index % 2 == 0) return inner_half(iteration, budgets, bits, flips);
  return outer_half(iteration, budgets, bits, flips);
}

// ============================================================================
// Whole block
// ============================================================================

BlockRun decode_block(BlockDecoder& decoder, int iterations, const Budgets& budgets, BlockBits& bits,
                      std::vector<Flip>* flips) {
  BlockRun run;
  if (decoder.all_clean()) {
    run.stop = STOP_CLEAN_AT_ADMISSION;
    return run;
  }
  for (int h = 0; h < 2 * iterations; h++) {
    decoder.freeze_inner = h == 2 * iterations - 1;
    run.results.push_back(decoder.half(h, budgets, bits, flips));
    run.halves++;
    if (decoder.all_clean()) {
      run.stop = STOP_CLEAN;
      return run;
    }
  }
  run.stop = STOP_ITERATIONS;
  return run;
}

}  // namespace zf
