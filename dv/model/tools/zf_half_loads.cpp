// ============================================================================
// zf_half_loads.cpp
// Count-rule loads of every half of a channel pattern
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <map>

#include "zf_block.h"
#include "zf_channel_bits.h"

using namespace zf;

namespace {

// The loads do not depend on the data, since a clean block is a codeword.
class ErrorBits : public BlockBits {
 public:
  int flip(int, int) override { return 1; }
};

int largest(const int* first, const int* last, int* where) {
  const int* top = std::max_element(first, last);
  *where = static_cast<int>(top - first);
  return *top;
}

}  // namespace

// Usage: zf_half_loads CHANNEL_FILE [ITERATIONS]
// Each block of the channel file (lines "WORD MASK", word 816 b starting
// block b) is decoded alone from its error bits, with the specification's
// budgets, and every half is printed with its loads.
int main(int argc, char** argv) {
  if (argc < 2) {
    std::fprintf(stderr, "usage: %s CHANNEL_FILE [ITERATIONS]\n", argv[0]);
    return 2;
  }
  int iterations = argc > 2 ? std::atoi(argv[2]) : MAX_ITER;

  // Error bits by block
  std::map<long, BlockDecoder> blocks;
  bool read = read_channel_bits(argv[1], [&](long block, int row, int p) {
    blocks[block].add_bit(row, p);
  });
  if (!read) return 1;

  // Halves
  ErrorBits bits;
  Budgets budgets;
  std::printf("half       accepted  bits  chien jobs/locators  deferred chien/class/group/cap"
              "  group load (group)  class load (class)\n");
  for (auto& [index, decoder] : blocks) {
    BlockRun run = decode_block(decoder, iterations, budgets, bits, nullptr);
    std::printf("block %ld: %d halves, stop %d\n", index, run.halves, run.stop);
    for (const HalfResult& r : run.results) {
      int group = 0;
      int cls = 0;
      int group_load = largest(r.group_updates.data(), r.group_updates.data() + UPD_GROUPS, &group);
      int class_load = largest(r.class_flips.data(), r.class_flips.data() + RX_MACROS, &cls);
      std::printf("%s %d  %8d  %4d  %10d/%-9d  %7d/%d/%d/%d  %14d (%d)  %14d (%d)\n", r.inner ? "inner" : "outer",
                  r.iteration, r.accepted, r.corrections, r.chien_searches, r.chien_locators, r.chien_defer,
                  r.class_defer, r.group_defer, r.cap_defer, group_load, group, class_load, cls);
    }
  }
  return 0;
}
