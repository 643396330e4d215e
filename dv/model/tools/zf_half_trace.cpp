// ============================================================================
// zf_half_trace.cpp
// Accepted decodes of every half of a channel pattern
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <set>
#include <vector>

#include "zf_block.h"
#include "zf_channel_bits.h"

using namespace zf;

namespace {

// Error state of every row bit, so that a bit flipped back is seen
class ErrorBits : public BlockBits {
 public:
  std::set<int> wrong;
  std::map<int, int> flipped;

  int flip(int row, int p) override {
    int index = BlockMap::index(row, p);
    flipped[index]++;
    if (wrong.erase(index)) return 1;
    wrong.insert(index);
    return 0;
  }
};

}  // namespace

// Usage: zf_half_trace CHANNEL_FILE [ITERATIONS]
// Every block of the channel file is decoded alone from its error bits with
// the specification's budgets. Each half prints its accepted decodes in
// decode order as codeword:bits, then the crossing corrections per group of
// the other code and its largest class load. Each block ends with its
// payload flips, the bits flipped more than once and the bits left wrong.
int main(int argc, char** argv) {
  if (argc < 2) {
    std::fprintf(stderr, "usage: %s CHANNEL_FILE [ITERATIONS]\n", argv[0]);
    return 2;
  }
  int iterations = argc > 2 ? std::atoi(argv[2]) : MAX_ITER;

  // Error bits by block
  std::map<long, BlockDecoder> blocks;
  std::map<long, ErrorBits> errors;
  bool read = read_channel_bits(argv[1], [&](long block, int row, int p) {
    blocks[block].add_bit(row, p);
    errors[block].wrong.insert(BlockMap::index(row, p));
  });
  if (!read) return 1;

  const BlockMap& map = block_map();
  Budgets budgets;
  for (auto& [index, decoder] : blocks) {
    ErrorBits& bits = errors[index];
    std::printf("block %ld\n", index);
    if (decoder.all_clean()) {
      std::printf("  clean at admission\n");
      continue;
    }
    decoder.freeze_inner = false;
    int payload_flips = 0;
    int halves = 0;
    StopReason stop = STOP_ITERATIONS;
    for (int h = 0; h < 2 * iterations; h++) {
      decoder.freeze_inner = h == 2 * iterations - 1;
      std::vector<Flip> flips;
      HalfResult r = decoder.half(h, budgets, bits, &flips);
      halves++;

      // Decodes as runs of flips of one codeword
      std::string decodes;
      int current = -1;
      int run = 0;
      for (const Flip& flip : flips) {
        int i = BlockMap::index(flip.row, flip.p);
        int cw = r.inner ? map.inner_cw[i] : map.outer_cw[i];
        if (flip.p < PAYLOAD_BITS) payload_flips++;
        if (cw != current && run) {
          decodes += " " + std::to_string(current) + ":" + std::to_string(run);
          run = 0;
        }
        current = cw;
        run++;
      }
      if (run) decodes += " " + std::to_string(current) + ":" + std::to_string(run);

      std::string groups;
      for (int g = 0; g < UPD_GROUPS; g++) groups += " " + std::to_string(r.group_updates[g]);
      auto top = std::max_element(r.class_flips.begin(), r.class_flips.end());
      std::printf("  %s %d: accepted %d, chien %d, deferred %d/%d/%d/%d, groups%s, class %d (%d)\n",
                  r.inner ? "inner" : "outer", r.iteration, r.accepted, r.chien_searches, r.chien_defer,
                  r.class_defer, r.group_defer, r.cap_defer, groups.c_str(), *top,
                  static_cast<int>(top - r.class_flips.begin()));
      std::printf("   %s\n", decodes.empty() ? " none" : decodes.c_str());
      if (decoder.all_clean()) {
        stop = STOP_CLEAN;
        break;
      }
    }
    int repeated = 0;
    for (const auto& [bit, count] : bits.flipped) repeated += count > 1 ? 1 : 0;
    std::printf("  stop %d after %d halves, %d payload flips, %d bits flipped twice, %d wrong\n", stop, halves,
                payload_flips, repeated, static_cast<int>(bits.wrong.size()));
  }
  return 0;
}
