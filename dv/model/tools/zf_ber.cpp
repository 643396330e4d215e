// ============================================================================
// zf_ber.cpp
// Residual error rate of the block decoder
// ============================================================================

#include <algorithm>
#include <array>
#include <atomic>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <mutex>
#include <random>
#include <string>
#include <thread>
#include <vector>

#include "zf_block.h"
#include "zf_map.h"

using namespace zf;

namespace {

constexpr double CODE_RATE = 3824.0 / 4080.0;
constexpr int BLOCK_BITS = BLOCK_ROWS * ROW_BITS;
constexpr double TARGET_BITS = 4e9;
constexpr long TARGET_ERRORS = 10;
constexpr int HALVES = 2 * MAX_ITER;

// ============================================================================
// Settings
// ============================================================================

struct Settings {
  double probability = 3.83e-3;
  long blocks = 16345;
  double report_probability = -1.0;
  long report_blocks = 0;
  std::vector<double> sweep;
  int threads = 8;
  uint64_t seed = 1;
  int iterations = MAX_ITER;
  bool unbudgeted = true;
  bool loads = true;
  bool analyse = false;
  long first_block = 0;
  Budgets budgets;
};

// ============================================================================
// Load histograms
// ============================================================================

class Histogram {
 public:
  static constexpr int SIZE = 1100;

  void add(int value) {
    counts_[std::min(std::max(value, 0), SIZE - 1)]++;
    total_++;
  }
  void merge(const Histogram& other) {
    for (int v = 0; v < SIZE; v++) counts_[v] += other.counts_[v];
    total_ += other.total_;
  }
  long total() const { return total_; }
  int max() const {
    for (int v = SIZE - 1; v >= 0; v--) {
      if (counts_[v]) return v;
    }
    return 0;
  }
  // Smallest value that at least the fraction q of the samples do not exceed
  int quantile(double q) const {
    long need = static_cast<long>(std::ceil(q * static_cast<double>(total_)));
    long seen = 0;
    for (int v = 0; v < SIZE; v++) {
      seen += counts_[v];
      if (seen >= need && seen > 0) return v;
    }
    return 0;
  }

 private:
  std::vector<long> counts_ = std::vector<long>(SIZE, 0);
  long total_ = 0;
};

enum LoadKind { LOAD_GROUP = 0, LOAD_CLASS = 1, LOAD_LOCATORS = 2, LOAD_SPLIT = 3, LOAD_SKIPS = 4, LOAD_KINDS = 5 };

// ============================================================================
// Totals of one schedule
// ============================================================================

struct Totals {
  long blocks = 0;
  long residual = 0;
  long failed_blocks = 0;
  long chien_defer = 0;
  long flip_defer = 0;
  long cap_defer = 0;
  long class_defer = 0;
  long group_defer = 0;
  long blocks_chien_defer = 0;
  long blocks_flip_defer = 0;
  long halves = 0;
  int max_halves = 0;
  long repeated_flip_blocks = 0;
  long limit_refusals = 0;
  long unchanged_skips = 0;
  long split_tests = 0;
  long split_rejects = 0;
  long inner_miscorrections = 0;
  long outer_miscorrections = 0;
  std::array<std::array<Histogram, LOAD_KINDS>, HALVES> loads;

  void add(const Totals& other) {
    blocks += other.blocks;
    residual += other.residual;
    failed_blocks += other.failed_blocks;
    chien_defer += other.chien_defer;
    flip_defer += other.flip_defer;
    cap_defer += other.cap_defer;
    class_defer += other.class_defer;
    group_defer += other.group_defer;
    blocks_chien_defer += other.blocks_chien_defer;
    blocks_flip_defer += other.blocks_flip_defer;
    halves += other.halves;
    max_halves = std::max(max_halves, other.max_halves);
    repeated_flip_blocks += other.repeated_flip_blocks;
    limit_refusals += other.limit_refusals;
    unchanged_skips += other.unchanged_skips;
    split_tests += other.split_tests;
    split_rejects += other.split_rejects;
    inner_miscorrections += other.inner_miscorrections;
    outer_miscorrections += other.outer_miscorrections;
    for (int h = 0; h < HALVES; h++) {
      for (int k = 0; k < LOAD_KINDS; k++) loads[h][k].merge(other.loads[h][k]);
    }
  }
};

struct PointTotals {
  long blocks = 0;
  long raw_errors = 0;
  std::vector<long> unbudgeted_failures;
  Totals budgeted;
  Totals unbudgeted;
};

// ============================================================================
// Block bits and error patterns
// ============================================================================

class PatternBits : public BlockBits {
 public:
  std::vector<uint8_t> bits = std::vector<uint8_t>(BLOCK_BITS, 0);
  int flip(int row, int p) override {
    uint8_t& bit = bits[BlockMap::index(row, p)];
    int before = bit;
    bit ^= 1;
    return before;
  }
};

uint64_t mix(uint64_t value) {
  value += 0x9E3779B97F4A7C15ull;
  value = (value ^ (value >> 30)) * 0xBF58476D1CE4E5B9ull;
  value = (value ^ (value >> 27)) * 0x94D049BB133111EBull;
  return value ^ (value >> 31);
}

// Bernoulli errors by geometric gaps, one stream per block
std::vector<int> error_pattern(uint64_t seed, long block, double probability) {
  std::mt19937_64 rng(mix(seed * 0x100000001B3ull + static_cast<uint64_t>(block)));
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  const double scale = 1.0 / std::log1p(-probability);
  std::vector<int> positions;
  double position = -1.0;
  for (;;) {
    double u = uniform(rng);
    while (u <= 0.0) u = uniform(rng);
    position += 1.0 + std::floor(std::log(u) * scale);
    if (position >= BLOCK_BITS) break;
    positions.push_back(static_cast<int>(position));
  }
  return positions;
}

// Decodes one error pattern, adds its outcome to a schedule's totals and
// returns its residual payload errors
long decode(const std::vector<int>& errors, int iterations, const Budgets& budgets, PatternBits& bits,
            Totals& totals) {
  std::fill(bits.bits.begin(), bits.bits.end(), 0);
  BlockDecoder decoder;
  for (int i : errors) {
    bits.bits[i] = 1;
    decoder.add_bit(i / ROW_BITS, i % ROW_BITS);
  }
  std::vector<Flip> flips;
  BlockRun run = decode_block(decoder, iterations, budgets, bits, &flips);

  // Residual payload errors
  long residual = 0;
  for (int row = 0; row < BLOCK_ROWS; row++) {
    const uint8_t* base = &bits.bits[BlockMap::index(row, 0)];
    for (int p = 0; p < PAYLOAD_BITS; p++) residual += base[p];
  }
  std::vector<int> flipped;
  for (const Flip& flip : flips) flipped.push_back(BlockMap::index(flip.row, flip.p));
  std::sort(flipped.begin(), flipped.end());
  bool repeated = std::adjacent_find(flipped.begin(), flipped.end()) != flipped.end();

  totals.blocks++;
  totals.residual += residual;
  totals.failed_blocks += residual ? 1 : 0;
  totals.halves += run.halves;
  totals.max_halves = std::max(totals.max_halves, run.halves);
  totals.repeated_flip_blocks += repeated ? 1 : 0;

  // Deferrals and loads per half
  long chien = 0;
  long flip = 0;
  for (size_t h = 0; h < run.results.size(); h++) {
    const HalfResult& half = run.results[h];
    chien += half.chien_defer;
    flip += half.flip_defer;
    totals.cap_defer += half.cap_defer;
    totals.class_defer += half.class_defer;
    totals.group_defer += half.group_defer;
    totals.limit_refusals += half.limit_refusals;
    totals.unchanged_skips += half.unchanged_skips;
    totals.split_tests += half.split_tests;
    totals.split_rejects += half.split_rejects;
    (half.inner ? totals.inner_miscorrections : totals.outer_miscorrections) += half.zero_flip_decodes;
    if (h >= static_cast<size_t>(HALVES)) continue;
    std::array<Histogram, LOAD_KINDS>& load = totals.loads[h];
    load[LOAD_GROUP].add(*std::max_element(half.group_updates.begin(), half.group_updates.end()));
    load[LOAD_CLASS].add(*std::max_element(half.class_flips.begin(), half.class_flips.end()));
    if (!half.inner) {
      load[LOAD_LOCATORS].add(half.chien_locators);
      load[LOAD_SPLIT].add(half.split_rejects);
      load[LOAD_SKIPS].add(half.unchanged_skips);
    }
  }
  totals.chien_defer += chien;
  totals.flip_defer += flip;
  totals.blocks_chien_defer += chien ? 1 : 0;
  totals.blocks_flip_defer += flip ? 1 : 0;
  return residual;
}

// ============================================================================
// One error rate
// ============================================================================

PointTotals simulate(const Settings& settings, double probability, long blocks) {
  std::atomic<long> next{0};
  std::mutex lock;
  PointTotals totals;
  auto worker = [&]() {
    PointTotals local;
    PatternBits bits;
    for (;;) {
      long block = next.fetch_add(1);
      if (block >= blocks) break;
      block += settings.first_block;
      std::vector<int> errors = error_pattern(settings.seed, block, probability);
      local.blocks++;
      local.raw_errors += static_cast<long>(errors.size());
      decode(errors, settings.iterations, settings.budgets, bits, local.budgeted);
      if (settings.unbudgeted &&
          decode(errors, settings.iterations, settings.budgets.unbudgeted(), bits, local.unbudgeted) > 0) {
        local.unbudgeted_failures.push_back(block);
      }
    }
    std::lock_guard<std::mutex> guard(lock);
    totals.blocks += local.blocks;
    totals.raw_errors += local.raw_errors;
    totals.budgeted.add(local.budgeted);
    totals.unbudgeted.add(local.unbudgeted);
    totals.unbudgeted_failures.insert(totals.unbudgeted_failures.end(), local.unbudgeted_failures.begin(),
                                      local.unbudgeted_failures.end());
  };
  std::vector<std::thread> pool;
  for (int t = 0; t < settings.threads; t++) pool.emplace_back(worker);
  for (std::thread& thread : pool) thread.join();
  std::sort(totals.unbudgeted_failures.begin(), totals.unbudgeted_failures.end());
  return totals;
}

// ============================================================================
// Blocks that the decoder without budgets leaves with errors
// ============================================================================

struct Outcome {
  long residual = 0;
  int halves = 0;
  int inner_miscorrections = 0;
  int outer_miscorrections = 0;
};

Outcome run_pattern(const std::vector<int>& errors, int iterations, const Budgets& budgets, PatternBits& bits) {
  std::fill(bits.bits.begin(), bits.bits.end(), 0);
  BlockDecoder decoder;
  for (int i : errors) {
    bits.bits[i] = 1;
    decoder.add_bit(i / ROW_BITS, i % ROW_BITS);
  }
  BlockRun run = decode_block(decoder, iterations, budgets, bits, nullptr);
  Outcome outcome;
  outcome.halves = run.halves;
  for (const HalfResult& half : run.results) {
    (half.inner ? outcome.inner_miscorrections : outcome.outer_miscorrections) += half.zero_flip_decodes;
  }
  for (int row = 0; row < BLOCK_ROWS; row++) {
    const uint8_t* base = &bits.bits[BlockMap::index(row, 0)];
    for (int p = 0; p < PAYLOAD_BITS; p++) outcome.residual += base[p];
  }
  return outcome;
}

// Error bits left after the decode, by the error weight of their codewords
void print_end_state(const PatternBits& bits) {
  const BlockMap& map = block_map();
  std::array<int, IN_CW> inner{};
  std::array<int, OUT_CW> outer{};
  std::vector<int> left;
  for (int i = 0; i < BLOCK_BITS; i++) {
    if (!bits.bits[i]) continue;
    left.push_back(i);
    if (map.inner_cw[i] >= 0) inner[map.inner_cw[i]]++;
    if (map.outer_cw[i] >= 0) outer[map.outer_cw[i]]++;
  }
  int inner_heavy = 0;
  int inner_light = 0;
  int outer_heavy = 0;
  int outer_light = 0;
  for (int n : inner) {
    inner_heavy += n > inner_code().t() ? 1 : 0;
    inner_light += n > 0 && n <= inner_code().t() ? 1 : 0;
  }
  for (int n : outer) {
    outer_heavy += n > outer_code().t() ? 1 : 0;
    outer_light += n > 0 && n <= outer_code().t() ? 1 : 0;
  }

  // A bit is held by an intersection pattern when both of its codewords
  // carry more errors than they can correct
  int held = 0;
  for (int i : left) {
    bool inner_over = map.inner_cw[i] < 0 || inner[map.inner_cw[i]] > inner_code().t();
    bool outer_over = map.outer_cw[i] < 0 || outer[map.outer_cw[i]] > outer_code().t();
    held += inner_over && outer_over ? 1 : 0;
  }
  std::printf("      end: %zu error bits, %d on intersections of two overloaded codewords; inner codewords over t %d, "
              "1 to t %d; outer codewords over t %d, 1 to t %d\n",
              left.size(), held, inner_heavy, inner_light, outer_heavy, outer_light);
}

void analyse_failures(const Settings& settings, double probability, const std::vector<long>& failures) {
  std::printf("  blocks left with errors without budgets\n");
  PatternBits bits;
  Budgets plain = settings.budgets.unbudgeted();
  for (long block : failures) {
    std::vector<int> errors = error_pattern(settings.seed, block, probability);
    Outcome six = run_pattern(errors, settings.iterations, plain, bits);
    std::printf("    block %ld: %zu raw errors, residual %ld after %d halves, miscorrected decodes inner %d outer %d\n",
                block, errors.size(), six.residual, six.halves, six.inner_miscorrections, six.outer_miscorrections);
    print_end_state(bits);

    // Error bits left after each half
    std::fill(bits.bits.begin(), bits.bits.end(), 0);
    BlockDecoder decoder;
    for (int i : errors) {
      bits.bits[i] = 1;
      decoder.add_bit(i / ROW_BITS, i % ROW_BITS);
    }
    std::printf("      error bits after each half:");
    for (int h = 0; h < 2 * settings.iterations && !decoder.all_clean(); h++) {
      decoder.freeze_inner = h == 2 * settings.iterations - 1;
      decoder.half(h, plain, bits, nullptr);
      long left = 0;
      for (uint8_t bit : bits.bits) left += bit;
      std::printf(" %ld", left);
    }
    std::printf("\n");
  }
}

// Eb/N0 per line bit; the payload figure is higher by 10 log10(4080/3824)
double raw_probability(double ebn0_db) { return 0.5 * std::erfc(std::sqrt(std::pow(10.0, ebn0_db / 10.0))); }

double line_ebn0(double probability) {
  double low = 0.0;
  double high = 20.0;
  for (int step = 0; step < 60; step++) {
    double middle = 0.5 * (low + high);
    if (raw_probability(middle) > probability) low = middle;
    else high = middle;
  }
  return 0.5 * (low + high);
}

// ============================================================================
// Report
// ============================================================================

void print_loads(const char* name, const Totals& totals) {
  std::printf("  loads per half, %s schedule (max / 99.9%% / 99%% of the halves run)\n", name);
  std::printf("    half      runs   group updates     class flips      Chien locators   split rejects  unchanged skips\n");
  for (int h = 0; h < HALVES; h++) {
    const std::array<Histogram, LOAD_KINDS>& load = totals.loads[h];
    if (load[LOAD_GROUP].total() == 0) continue;
    char label[16];
    std::snprintf(label, sizeof label, "%s %d", h % 2 == 0 ? "inner" : "outer", h / 2 + 1);
    std::printf("    %-8s %6ld", label, load[LOAD_GROUP].total());
    for (int k = 0; k < LOAD_KINDS; k++) {
      if (h % 2 == 0 && k >= LOAD_LOCATORS) break;
      std::printf("   %4d %4d %4d", load[k].max(), load[k].quantile(0.999), load[k].quantile(0.99));
    }
    std::printf("\n");
  }
  int worst[2][2] = {};
  for (int h = 0; h < HALVES; h++) {
    worst[h % 2][0] = std::max(worst[h % 2][0], totals.loads[h][LOAD_GROUP].max());
    worst[h % 2][1] = std::max(worst[h % 2][1], totals.loads[h][LOAD_CLASS].max());
  }
  std::printf("    largest group load inner %d outer %d, largest class load inner %d outer %d\n", worst[0][0],
              worst[1][0], worst[0][1], worst[1][1]);
}

void print_schedule(const char* name, const Totals& totals, double payload) {
  std::printf("  %-10s residual %ld in %ld blocks (BER %.3g), Chien deferrals %ld in %ld blocks, flip deferrals %ld in %ld blocks (cap %ld, class %ld, group %ld)\n",
              name, totals.residual, totals.failed_blocks, totals.residual / payload, totals.chien_defer,
              totals.blocks_chien_defer, totals.flip_defer, totals.blocks_flip_defer, totals.cap_defer,
              totals.class_defer, totals.group_defer);
  std::printf("  %-10s halves per block mean %.2f max %d, blocks with a repeated flip %ld\n", name,
              totals.halves / static_cast<double>(std::max(1L, totals.blocks)), totals.max_halves,
              totals.repeated_flip_blocks);
  std::printf("  %-10s limit refusals %ld, unchanged skips %ld, split tests %ld, split rejects %ld\n", name,
              totals.limit_refusals, totals.unchanged_skips, totals.split_tests, totals.split_rejects);
  std::printf("  %-10s miscorrected decodes per block inner %.2f outer %.4f\n", name,
              totals.inner_miscorrections / static_cast<double>(std::max(1L, totals.blocks)),
              totals.outer_miscorrections / static_cast<double>(std::max(1L, totals.blocks)));
}

// Returns false when the run is long enough to judge and misses the target
bool report(const Settings& settings, double probability, const PointTotals& totals, double seconds, bool judge) {
  double payload = static_cast<double>(totals.blocks) * BLOCK_PAYLOAD;
  double ebn0 = line_ebn0(probability);
  const Budgets& b = settings.budgets;
  std::printf("raw p %.4g (measured %.4g), Eb/N0 %.2f dB per line bit or %.2f dB per payload bit, %ld blocks, %.4g payload bits\n",
              probability, totals.raw_errors / (static_cast<double>(totals.blocks) * BLOCK_BITS), ebn0,
              ebn0 - 10.0 * std::log10(CODE_RATE), totals.blocks, payload);
  std::printf("  iterations %d, budgets: Chien %d, flip inner %d outer %d, flip round inner %d outer %d, inner cap %d, "
              "group inner %d outer %d\n",
              settings.iterations, b.chien, b.flip_in, b.flip_out, b.flip_round_in, b.flip_round_out, b.cap_in,
              b.group_in, b.group_out);
  std::printf("  Chien candidate rules: outer limit %d:%d, unchanged skip %s, split test first %s, split tests %d; "
              "limited inner iterations %d\n",
              b.outer_limit_iterations, b.outer_limit_degree, b.skip_unchanged ? "on" : "off",
              b.split_first ? "on" : "off", b.split_tests, b.limited_iterations);
  std::printf("  seed %llu, blocks %ld to %ld\n", static_cast<unsigned long long>(settings.seed), settings.first_block,
              settings.first_block + totals.blocks - 1);
  print_schedule("budgeted", totals.budgeted, payload);
  if (settings.unbudgeted) print_schedule("unbudgeted", totals.unbudgeted, payload);
  if (settings.analyse) analyse_failures(settings, probability, totals.unbudgeted_failures);
  if (settings.loads) {
    print_loads("budgeted", totals.budgeted);
    if (settings.unbudgeted) print_loads("unbudgeted", totals.unbudgeted);
  }
  std::printf("  run time %.1f s on %d threads\n", seconds, settings.threads);
  bool judged = judge && payload >= TARGET_BITS;
  bool met = totals.budgeted.residual < TARGET_ERRORS;
  if (judge) {
    std::printf("  target of fewer than %ld residual errors in %.0e payload bits: %s\n", TARGET_ERRORS, TARGET_BITS,
                !judged ? "not judged, run too short" : (met ? "met" : "missed"));
  }
  std::fflush(stdout);
  return !judged || met;
}

void usage() {
  std::fprintf(stderr,
               "usage: zf_ber [--p P | --ebn0 DB | --sweep FROM:TO:STEP] [--blocks N] [--report-p P] [--report-blocks N]\n"
               "              [--threads N] [--seed N] [--iterations N] [--chien N] [--flip-in N] [--flip-out N]\n"
               "              [--flip-round-in N] [--flip-round-out N]\n"
               "              [--cap-in N] [--group-in N] [--group-out N] [--group N] [--skip-unchanged] [--split-first]\n"
               "              [--outer-limit ITERATIONS:DEGREE] [--split-tests N] [--limited-iterations N]\n"
               "              [--first-block N] [--budgeted-only] [--no-loads] [--analyse]\n"
               "Eb/N0 is per line bit, a budget of 0 is none\n");
}

}  // namespace

// ============================================================================
// Main
// ============================================================================

int main(int argc, char** argv) {
  Settings settings;
  settings.threads = static_cast<int>(std::max(1u, std::thread::hardware_concurrency()));
  for (int i = 1; i < argc; i++) {
    std::string option = argv[i];

    // Switches
    if (option == "--skip-unchanged") {
      settings.budgets.skip_unchanged = true;
      continue;
    }
    if (option == "--split-first") {
      settings.budgets.split_first = true;
      continue;
    }
    if (option == "--budgeted-only") {
      settings.unbudgeted = false;
      continue;
    }
    if (option == "--no-loads") {
      settings.loads = false;
      continue;
    }
    if (option == "--analyse") {
      settings.analyse = true;
      continue;
    }

    // Options with a value
    if (i + 1 >= argc) {
      usage();
      return 2;
    }
    std::string value = argv[++i];
    if (option == "--p") settings.probability = std::stod(value);
    else if (option == "--ebn0") settings.probability = raw_probability(std::stod(value));
    else if (option == "--blocks") settings.blocks = std::stol(value);
    else if (option == "--report-p") settings.report_probability = std::stod(value);
    else if (option == "--report-blocks") settings.report_blocks = std::stol(value);
    else if (option == "--threads") settings.threads = std::max(1, std::stoi(value));
    else if (option == "--seed") settings.seed = std::stoull(value);
    else if (option == "--iterations") settings.iterations = std::min(std::max(std::stoi(value), 1), 64);
    else if (option == "--chien") settings.budgets.chien = std::stoi(value);
    else if (option == "--flip-in") settings.budgets.flip_in = std::stoi(value);
    else if (option == "--flip-out") settings.budgets.flip_out = std::stoi(value);
    else if (option == "--flip-round-in") settings.budgets.flip_round_in = std::stoi(value);
    else if (option == "--flip-round-out") settings.budgets.flip_round_out = std::stoi(value);
    else if (option == "--cap-in") settings.budgets.cap_in = std::stoi(value);
    else if (option == "--group-in") settings.budgets.group_in = std::stoi(value);
    else if (option == "--group-out") settings.budgets.group_out = std::stoi(value);
    else if (option == "--group") settings.budgets.group_in = settings.budgets.group_out = std::stoi(value);
    else if (option == "--limited-iterations") settings.budgets.limited_iterations = std::max(0, std::stoi(value));
    else if (option == "--split-tests") settings.budgets.split_tests = std::max(0, std::stoi(value));
    else if (option == "--first-block") settings.first_block = std::max(0L, std::stol(value));
    else if (option == "--outer-limit") {
      int iterations;
      int degree;
      if (std::sscanf(value.c_str(), "%d:%d", &iterations, &degree) != 2 || degree < 4 || degree > MAX_T) {
        usage();
        return 2;
      }
      settings.budgets.outer_limit_iterations = std::max(0, iterations);
      settings.budgets.outer_limit_degree = degree;
    }
    else if (option == "--sweep") {
      double from;
      double to;
      double step;
      if (std::sscanf(value.c_str(), "%lf:%lf:%lf", &from, &to, &step) != 3 || step <= 0) {
        usage();
        return 2;
      }
      for (double x = from; x <= to + 1e-9; x += step) settings.sweep.push_back(raw_probability(x));
    } else {
      usage();
      return 2;
    }
  }

  // A sweep is a survey; a single point is a check of the target
  if (!settings.sweep.empty()) {
    for (double probability : settings.sweep) {
      auto start = std::chrono::steady_clock::now();
      PointTotals totals = simulate(settings, probability, settings.blocks);
      double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
      report(settings, probability, totals, seconds, false);
    }
    return 0;
  }

  auto start = std::chrono::steady_clock::now();
  PointTotals totals = simulate(settings, settings.probability, settings.blocks);
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  bool met = report(settings, settings.probability, totals, seconds, true);

  // Second error rate, reported and not judged
  if (settings.report_probability > 0) {
    long blocks = settings.report_blocks > 0 ? settings.report_blocks : settings.blocks;
    start = std::chrono::steady_clock::now();
    totals = simulate(settings, settings.report_probability, blocks);
    seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
    report(settings, settings.report_probability, totals, seconds, false);
  }
  return met ? 0 : 1;
}
