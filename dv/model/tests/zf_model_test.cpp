// ============================================================================
// zf_model_test.cpp
// Self-checks of the reference model
// ============================================================================

#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <map>
#include <random>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "zf_block.h"
#include "zf_code.h"
#include "zf_frame.h"
#include "zf_map.h"
#include "zf_model.h"
#include "zf_rx.h"
#include "zf_tx.h"

using namespace zf;

// ============================================================================
// Test bookkeeping
// ============================================================================

namespace {

int g_passed = 0;
int g_failed = 0;
int g_errors = 0;
std::string g_package = "rtl/zf_pkg.sv";

void check(bool condition, const char* what, long a = 0, long b = 0) {
  if (condition) return;
  g_errors++;
  if (g_errors <= 20) std::printf("  mismatch: %s (%ld, %ld)\n", what, a, b);
}

void run(const char* name, void (*body)()) {
  g_errors = 0;
  body();
  if (g_errors == 0) {
    g_passed++;
    std::printf("PASS %s\n", name);
  } else {
    g_failed++;
    std::printf("FAIL %s (%d mismatches)\n", name, g_errors);
  }
  std::fflush(stdout);
}

// ============================================================================
// Helpers
// ============================================================================

std::string generator_hex(const Bch& code) {
  const std::vector<uint8_t>& g = code.generator();
  int nibbles = (static_cast<int>(g.size()) + 3) / 4;
  std::string text;
  for (int k = nibbles - 1; k >= 0; k--) {
    int value = 0;
    for (int b = 0; b < 4; b++) {
      size_t i = 4 * k + b;
      if (i < g.size() && g[i]) value |= 1 << b;
    }
    text += "0123456789ABCDEF"[value];
  }
  return text;
}

std::string package_constant(const std::string& text, const std::string& name) {
  size_t at = text.find(name + "  =");
  if (at == std::string::npos) at = text.find(name + " =");
  if (at == std::string::npos) return "";
  size_t quote = text.find("'h", at);
  size_t end = text.find(';', quote);
  std::string value;
  for (size_t i = quote + 2; i < end; i++) {
    if (text[i] != '_') value += static_cast<char>(std::toupper(text[i]));
  }
  while (value.size() > 1 && value[0] == '0') value.erase(0, 1);
  return value;
}

// Block bits held as a plain bitmap, all zero apart from errors
class BitmapBits : public BlockBits {
 public:
  std::vector<uint8_t> bits = std::vector<uint8_t>(BLOCK_ROWS * ROW_BITS, 0);
  int flip(int row, int p) override {
    uint8_t& bit = bits[BlockMap::index(row, p)];
    int before = bit;
    bit ^= 1;
    return before;
  }
  void set(int row, int p) { bits[BlockMap::index(row, p)] ^= 1; }
  int weight() const {
    int count = 0;
    for (uint8_t bit : bits) count += bit;
    return count;
  }
  void load(BlockDecoder& decoder) const {
    decoder.clear();
    for (int row = 0; row < BLOCK_ROWS; row++) {
      for (int p = 0; p < ROW_BITS; p++) {
        if (bits[BlockMap::index(row, p)]) decoder.add_bit(row, p);
      }
    }
  }
};

// Row bits shared by inner codeword c and outer codeword j
std::vector<RowBit> intersection(int inner_cw, int outer_cw) {
  std::vector<RowBit> bits;
  for (int degree = IN_N - 1; degree >= IN_PAR; degree--) {
    RowBit bit;
    int ocw;
    int odeg;
    inner_to_row(inner_cw, degree, bit, ocw, odeg);
    if (ocw == outer_cw) bits.push_back(bit);
  }
  return bits;
}

Word random_word(std::mt19937_64& rng) {
  Word word;
  for (uint64_t& part : word.bits) part = rng();
  return word;
}

// ============================================================================
// Transmit-to-receive link
// ============================================================================

struct LineError {
  long block;
  int row;
  int p;
};

struct Link {
  int frames = 48;
  int bit_offset = 0;
  std::vector<long> slips;           // line bit positions dropped from the stream
  std::vector<LineError> errors;      // line bits inverted, by transmit block
  std::vector<std::pair<long, int>> mfas_errors;  // frame, bit of MFAS inverted
  std::vector<long> extra_errors;     // raw line bit positions inverted
  uint64_t seed = 1;
  RxConfig config;
  std::map<long, RxConfig> config_at;  // settings from input word k on
  std::vector<long> garbage;           // input words replaced by noise
  Budgets budgets;

  std::vector<Word> client;
  std::vector<Word> expected;
  std::vector<Word> output;
  std::vector<int> output_sof;
  std::vector<int> output_in_frame;
  Receiver rx;

  void run() {
    std::mt19937_64 rng(seed);
    // Eight frames more than asked, so the stream stays framed until the
    // delayed output of the last frame asked for has left the receiver
    long words = static_cast<long>(frames + 8) * FRAME_WORDS;
    client.resize(words);
    expected.resize(words);
    Transmitter tx;
    std::vector<Word> line;
    for (long k = 0; k < words; k++) {
      client[k] = random_word(rng);
      tx.push(client[k], k == 0 ? 1 : 0);
      Word out;
      while (tx.pop(out)) line.push_back(out);

      // Client word with FAS and MFAS in place and FEC columns cleared
      Word plain = client[k];
      long frame = k / FRAME_WORDS;
      if (k % FRAME_WORDS == 0) {
        for (int i = 0; i < FAS_BITS; i++) plain.set_line(i, fas_bit(i));
        for (int i = 0; i < 8; i++) plain.set_line(MFAS_BIT + i, static_cast<int>((frame & 255) >> (7 - i)) & 1);
      }
      clear_fec_columns(plain, static_cast<int>(k % ROW_WORDS));
      expected[k] = plain;
    }

    // Channel errors on line bits
    for (const LineError& e : errors) {
      long index = BLOCK_WORDS * e.block + ROW_WORDS * e.row + e.p / WORD_BITS;
      if (index < static_cast<long>(line.size())) line[index].flip_bus(bus_bit_of(e.p));
    }
    for (const auto& e : mfas_errors) {
      long index = FRAME_WORDS * e.first;
      if (index < static_cast<long>(line.size())) line[index].flip_bus(bus_bit_of(MFAS_BIT + e.second));
    }

    // Bit stream with offset and slips
    std::vector<uint8_t> stream;
    std::mt19937_64 noise(seed ^ 0x5555);
    for (int i = 0; i < bit_offset; i++) stream.push_back(static_cast<uint8_t>(noise() & 1));
    std::set<long> dropped(slips.begin(), slips.end());
    std::set<long> inverted(extra_errors.begin(), extra_errors.end());
    long position = 0;
    for (const Word& word : line) {
      for (int s = 0; s < WORD_BITS; s++, position++) {
        if (dropped.count(position)) continue;
        stream.push_back(static_cast<uint8_t>(word.line(s) ^ (inverted.count(position) ? 1 : 0)));
      }
    }

    // Receive
    rx.budgets = budgets;
    rx.config(config);
    std::set<long> noisy(garbage.begin(), garbage.end());
    for (size_t base = 0; base + WORD_BITS <= stream.size(); base += WORD_BITS) {
      Word word;
      for (int s = 0; s < WORD_BITS; s++) word.set_line(s, stream[base + s]);
      long input = static_cast<long>(base / WORD_BITS);
      if (noisy.count(input)) word = random_word(noise);
      auto setting = config_at.find(input);
      if (setting != config_at.end()) rx.config(setting->second);
      bool was = rx.aligner().in_frame();
      long relocks = rx.aligner().relocks();
      rx.push(word);
      if (std::getenv("ZF_TEST_VERBOSE") && (was != rx.aligner().in_frame() || relocks != rx.aligner().relocks())) {
        std::printf("  word %ld in_frame %d relocks %ld\n", rx.pushed() - 1, rx.aligner().in_frame(), rx.aligner().relocks());
      }
      Word out;
      int sof;
      int in_frame;
      while (rx.pop(out, sof, in_frame)) {
        output.push_back(out);
        output_sof.push_back(sof);
        output_in_frame.push_back(in_frame);
      }
    }
  }

  // Frame index carried by the output frame that starts at word k
  long output_frame(long k) const {
    int mfas = 0;
    for (int i = 0; i < 8; i++) mfas = (mfas << 1) | output[k].line(MFAS_BIT + i);
    return mfas;
  }

  // Compares the output words of every admitted block with the client data
  int compare_admitted(long from_word, int* compared) const {
    int bad = 0;
    int blocks = 0;
    for (const BlockRecord& record : rx.blocks()) {
      if (!record.admitted || record.first_word < from_word) continue;
      if (record.first_word + BLOCK_WORDS > static_cast<long>(output.size())) continue;
      long frame = output_frame(record.first_word);
      for (int i = 0; i < BLOCK_WORDS; i++) {
        long client_index = frame * FRAME_WORDS + i;
        if (client_index >= static_cast<long>(expected.size())) break;
        if (output[record.first_word + i] != expected[client_index]) bad++;
      }
      blocks++;
    }
    if (compared) *compared = blocks;
    return bad;
  }

  int count(StopReason reason) const {
    int total = 0;
    for (const BlockRecord& record : rx.blocks()) total += record.stop == reason ? 1 : 0;
    return total;
  }
};

// ============================================================================
// Codes
// ============================================================================

void test_generators() {
  std::ifstream file(g_package);
  check(file.good(), "package file readable");
  if (!file.good()) return;
  std::stringstream text;
  text << file.rdbuf();
  std::string in_gen = package_constant(text.str(), "IN_GEN");
  std::string out_gen = package_constant(text.str(), "OUT_GEN");
  check(!in_gen.empty() && in_gen == generator_hex(inner_code()), "IN_GEN equals the minimal-polynomial product");
  check(!out_gen.empty() && out_gen == generator_hex(outer_code()), "OUT_GEN equals the minimal-polynomial product");
  check(inner_code().parity() == IN_PAR, "inner parity", inner_code().parity(), IN_PAR);
  check(outer_code().parity() == OUT_PAR, "outer parity", outer_code().parity(), OUT_PAR);

  // Every generator root a^j, j = 1..2t, is a root of g(x)
  for (const Bch* code : {&inner_code(), &outer_code()}) {
    for (int j = 1; j <= 2 * code->t(); j++) {
      uint16_t value = 0;
      for (size_t i = 0; i < code->generator().size(); i++) {
        if (code->generator()[i]) value ^= code->field().exp(static_cast<int>(j * i));
      }
      check(value == 0, "a^j is a root of the generator", j);
    }
  }
}

void round_trip(const Bch& code, int trials, uint64_t seed) {
  std::mt19937_64 rng(seed);
  std::vector<uint8_t> codeword(code.n());
  for (int trial = 0; trial < trials; trial++) {
    for (int d = code.parity(); d < code.n(); d++) codeword[d] = static_cast<uint8_t>(rng() & 1);
    code.encode(codeword);
    std::vector<int> ones;
    for (int d = 0; d < code.n(); d++) {
      if (codeword[d]) ones.push_back(d);
    }
    check(Bch::is_clean(code.syndromes(ones)), "encoded codeword has zero syndromes", trial);

    int count = trial % (code.t() + 1);
    std::set<int> error;
    while (static_cast<int>(error.size()) < count) error.insert(static_cast<int>(rng() % code.n()));
    std::vector<int> received = ones;
    for (int d : error) {
      auto it = std::find(received.begin(), received.end(), d);
      if (it == received.end()) received.push_back(d);
      else received.erase(it);
    }
    Decode decode = code.decode(code.syndromes(received), code.t());
    std::vector<int> want(error.begin(), error.end());
    check(decode.accepted, "decode accepted", trial, count);
    check(decode.positions == want, "decoded positions", trial, count);
    check(decode.length == count, "locator length", decode.length, count);
  }
}

void test_inner_round_trip() {
  round_trip(inner_code(), 3000, 11);

  // Four errors are refused in iterations 1 and 2
  svBitVecVal degrees[2] = {0, 0};
  svBitVecVal syndromes[2] = {0, 0};
  svBitVecVal positions[2] = {0, 0};
  int values[4] = {3, 100, 517, 995};
  for (int i = 0; i < 4; i++) {
    for (int b = 0; b < 10; b++) {
      int bit = 10 * i + b;
      if ((values[i] >> b) & 1) degrees[bit / 32] |= 1u << (bit % 32);
    }
  }
  zfm_inner_syndromes(4, degrees, syndromes);
  int count = -1;
  for (int iteration = 1; iteration <= MAX_ITER; iteration++) {
    int accepted = zfm_inner_decode(syndromes, iteration, positions, &count);
    check(accepted == (iteration > LIMIT_ITERS ? 1 : 0), "iteration limit", iteration, accepted);
  }
  check(count == 4 && (positions[0] & 0x3FF) == 3, "inner positions through the C interface", count);
}

void test_outer_round_trip() { round_trip(outer_code(), 900, 12); }

// A full-length codeword with one bit beyond the shortened length; its other
// bits form an error pattern whose locator has a root in the shortened range
void shortened_case(const Bch& code, int high_degree) {
  std::mt19937_64 rng(5);
  const int order = code.field().order();
  Bch full(code.field(), code.t(), order);
  std::vector<uint8_t> codeword(order, 0);
  codeword[high_degree] = 1;
  for (int d = code.parity(); d < code.n(); d++) codeword[d] = (rng() % 7 == 0) ? 1 : 0;
  full.encode(codeword);

  std::vector<int> support;
  for (int d = 0; d < order; d++) {
    if (codeword[d]) support.push_back(d);
  }

  // Keep t bits (the high one and t-1 others) out of the pattern
  std::vector<int> kept{high_degree};
  std::vector<int> pattern;
  for (int d : support) {
    if (d == high_degree) continue;
    if (static_cast<int>(kept.size()) < code.t()) kept.push_back(d);
    else pattern.push_back(d);
  }
  std::sort(kept.begin(), kept.end());
  check(*std::max_element(pattern.begin(), pattern.end()) < code.n(), "pattern inside the shortened length");

  Syndromes syndromes = code.syndromes(pattern);
  Decode wide = code.decode(syndromes, code.t(), true);
  check(wide.accepted && wide.positions == kept, "full-length search finds the pattern of weight t");
  check(wide.length == code.t(), "locator length t", wide.length);

  Decode decode = code.decode(syndromes, code.t());
  check(!decode.accepted, "decode with a root beyond the shortened length is rejected");
  check(decode.length == code.t() && decode.degree == code.t(), "locator itself is regular");
}

void test_shortened_miscorrection() {
  shortened_case(inner_code(), 1000);
  shortened_case(outer_code(), 4000);

  // A random inner miscorrection with a root in the removed range
  std::mt19937_64 rng(9);
  const Bch& code = inner_code();
  bool found = false;
  for (int trial = 0; trial < 200000 && !found; trial++) {
    std::set<int> error;
    while (error.size() < 5) error.insert(static_cast<int>(rng() % code.n()));
    Syndromes syndromes = code.syndromes(std::vector<int>(error.begin(), error.end()));
    Decode wide = code.decode(syndromes, code.t(), true);
    if (!wide.accepted || wide.positions.empty() || wide.positions.back() < code.n()) continue;
    found = true;
    check(!code.decode(syndromes, code.t()).accepted, "random pattern with a root beyond 995 is rejected");
  }
  check(found, "a random five-error inner pattern reaches the removed range");
}

// The split pre-test only skips searches that cannot succeed
void test_split_shortcut() {
  std::mt19937_64 rng(21);
  for (const Bch* code : {&inner_code(), &outer_code()}) {
    int trials = code == &inner_code() ? 4000 : 400;
    for (int trial = 0; trial < trials; trial++) {
      int count = code->t() + 1 + trial % 3;
      std::set<int> error;
      while (static_cast<int>(error.size()) < count) error.insert(static_cast<int>(rng() % code->n()));
      Syndromes syndromes = code->syndromes(std::vector<int>(error.begin(), error.end()));
      Bch::split_test = true;
      Decode fast = code->decode(syndromes, code->t());
      Bch::split_test = false;
      Decode slow = code->decode(syndromes, code->t());
      Bch::split_test = true;
      check(fast.accepted == slow.accepted && fast.positions == slow.positions, "same outcome", trial, count);
    }
  }
}

// ============================================================================
// Map
// ============================================================================

void test_map_properties() {
  std::vector<int> inner_hits(BLOCK_ROWS * ROW_BITS, 0);
  std::vector<int> outer_hits(BLOCK_ROWS * ROW_BITS, 0);
  std::vector<int> payload_per_inner(IN_CW, 0);
  std::vector<std::vector<int>> shared(IN_CW, std::vector<int>(OUT_CW, 0));
  std::map<std::pair<int, int>, int> per_word;

  for (int cw = 0; cw < IN_CW; cw++) {
    for (int degree = 0; degree < IN_N; degree++) {
      RowBit bit;
      int ocw;
      int odeg;
      bool crosses = inner_to_row(cw, degree, bit, ocw, odeg);
      inner_hits[BlockMap::index(bit.row, bit.p)]++;
      check(crosses == (degree >= IN_PAR), "inner crossing flag", cw, degree);
      if (!crosses) {
        check(bit.p >= INNER_PAR_P, "inner parity lands in the inner parity columns", cw, degree);
        continue;
      }
      check(bit.p < PAYLOAD_BITS, "inner payload lands in the payload", cw, degree);
      payload_per_inner[cw]++;
      shared[cw][ocw]++;
      per_word[{cw, ROW_WORDS * bit.row + bit.p / WORD_BITS}]++;

      // Crossing back
      RowBit back;
      int icw;
      int ideg;
      bool again = outer_to_row(ocw, odeg, back, icw, ideg);
      check(again && icw == cw && ideg == degree && back.row == bit.row && back.p == bit.p, "crossing round trip", cw,
            degree);
    }
  }
  for (int cw = 0; cw < OUT_CW; cw++) {
    for (int degree = 0; degree < OUT_N; degree++) {
      RowBit bit;
      int icw;
      int ideg;
      bool crosses = outer_to_row(cw, degree, bit, icw, ideg);
      outer_hits[BlockMap::index(bit.row, bit.p)]++;
      check(crosses == (degree >= OUT_PAR), "outer crossing flag", cw, degree);
    }
  }

  // Exactly one inner and one outer codeword per payload bit
  for (int row = 0; row < BLOCK_ROWS; row++) {
    for (int p = 0; p < ROW_BITS; p++) {
      int i = BlockMap::index(row, p);
      int want_inner = (p < PAYLOAD_BITS || p >= INNER_PAR_P) ? 1 : 0;
      int want_outer = p < INNER_PAR_P ? 1 : 0;
      check(inner_hits[i] == want_inner, "inner coverage", row, p);
      check(outer_hits[i] == want_outer, "outer coverage", row, p);
    }
  }
  for (int cw = 0; cw < IN_CW; cw++) check(payload_per_inner[cw] == 956, "payload bits per inner codeword", cw);

  // 14 or 15 bits of each outer codeword in each inner codeword
  for (int cw = 0; cw < IN_CW; cw++) {
    for (int ocw = 0; ocw < OUT_CW; ocw++) {
      check(shared[cw][ocw] == 14 || shared[cw][ocw] == 15, "bits shared by an inner and an outer codeword", cw, ocw);
    }
  }

  // At most two bits of an inner codeword per word
  for (const auto& entry : per_word) check(entry.second <= 2, "inner bits per word", entry.first.first, entry.second);

  // Macro class of a few known bits
  int word;
  int piece;
  int piece_bit;
  check(macro_class(0, 0, &word, &piece, &piece_bit) == 0 && piece_bit == 63, "class of row 0 bit 0");
  check(macro_class(1, 319, &word, &piece, &piece_bit) == (5 * 102 + 4) % 52 && word == 102 && piece == 4 &&
            piece_bit == 0,
        "class of row 1 bit 319");
}

// ============================================================================
// Block decoding
// ============================================================================

void intersection_case(int count, bool expect_clean) {
  const int inner_cw = 37;
  const int outer_cw = 21;
  std::vector<RowBit> bits = intersection(inner_cw, outer_cw);
  check(static_cast<int>(bits.size()) >= count, "intersection size", static_cast<long>(bits.size()));
  BitmapBits block;
  for (int i = 0; i < count; i++) block.set(bits[i].row, bits[i].p);
  BlockDecoder decoder;
  block.load(decoder);
  std::vector<Flip> flips;
  BlockRun run = decode_block(decoder, MAX_ITER, Budgets(), block, &flips);
  if (expect_clean) {
    check(block.weight() == 0, "all intersection errors corrected", count, block.weight());
    check(run.stop == STOP_CLEAN, "stops clean", count, run.stop);
    check(static_cast<int>(flips.size()) == count, "flips equal errors", count, static_cast<long>(flips.size()));
  } else {
    check(run.stop == STOP_ITERATIONS && run.halves == 2 * MAX_ITER, "runs all iterations", count, run.halves);
    check(decoder.unclean_inner() >= 1 && decoder.unclean_outer() >= 1, "both codewords stay uncorrectable", count);
    check(flips.empty(), "no flips", count, static_cast<long>(flips.size()));
  }
}

void test_intersection_errors() {
  intersection_case(4, true);   // inner t
  intersection_case(5, true);   // inner t + 1
  intersection_case(8, true);   // outer t
  intersection_case(9, false);  // outer t + 1

  // The same nine errors through the receive chain
  Link link;
  link.frames = 24;
  std::vector<RowBit> bits = intersection(37, 21);
  for (int i = 0; i < 9; i++) link.errors.push_back({4, bits[i].row, bits[i].p});
  link.run();
  link.rx.snapshot();
  const std::vector<BlockRecord>& blocks = link.rx.blocks();
  int with_errors = 0;
  for (const BlockRecord& record : blocks) {
    if (record.stop == STOP_ITERATIONS) with_errors++;
  }
  check(with_errors == 1, "one block runs all iterations", with_errors);
  check(link.rx.counter(CNT_UNCORR_INNER) == 1, "uncorrectable inner codewords", link.rx.counter(CNT_UNCORR_INNER));
  check(link.rx.counter(CNT_UNCORR_OUTER) == 1, "uncorrectable outer codewords", link.rx.counter(CNT_UNCORR_OUTER));
  check(link.rx.counter(CNT_CORR_ONES) + link.rx.counter(CNT_CORR_ZEROS) == 0, "no corrections");
}

// ============================================================================
// Syndrome invariant
// ============================================================================

void test_syndrome_invariant() {
  // After every half the held syndromes equal those of the corrected bits
  std::mt19937_64 rng(31);
  for (int trial = 0; trial < 6; trial++) {
    BitmapBits block;
    int errors = 700 + 150 * trial;
    for (int e = 0; e < errors; e++) block.set(static_cast<int>(rng() % BLOCK_ROWS), static_cast<int>(rng() % ROW_BITS));
    BlockDecoder decoder;
    block.load(decoder);
    for (int h = 0; h < 2 * MAX_ITER && !decoder.all_clean(); h++) {
      decoder.half(h, Budgets(), block, nullptr);
      BlockDecoder fresh;
      block.load(fresh);
      check(fresh.inner == decoder.inner && fresh.outer == decoder.outer, "syndromes after a half", trial, h);
    }
  }
}

// ============================================================================
// Chien budget
// ============================================================================

void test_chien_budget() {
  // Twenty outer codewords with four errors each, on twenty inner codewords
  // with four errors each, so the first inner half refuses them all. The
  // inner codewords are spread over the update groups, at most three to a
  // group, so that no group takes more than 12 updates in an outer half and
  // the group budget defers nothing.
  const int count = 20;
  BitmapBits block;
  std::vector<LineError> errors;
  for (int a = 0; a < count; a++) {
    for (int k = 0; k < 4; k++) {
      int inner_cw = IN_GROUP_CW * (a % UPD_GROUPS) + 3 * (a / UPD_GROUPS) + 1;
      int outer_cw = 2 * ((a + k) % count) + 1;
      RowBit bit = intersection(inner_cw, outer_cw)[0];
      block.set(bit.row, bit.p);
      errors.push_back({6, bit.row, bit.p});
    }
  }
  check(block.weight() == 4 * count, "eighty distinct errors", block.weight());

  BlockDecoder decoder;
  block.load(decoder);
  HalfResult first = decoder.inner_half(1, Budgets(), block, nullptr);
  check(first.corrections == 0, "first inner half refuses four errors", first.corrections);
  HalfResult outer = decoder.outer_half(1, Budgets(), block, nullptr);
  check(outer.chien_searches == CHIEN_BUDGET, "Chien searches in the first outer half", outer.chien_searches);
  check(outer.chien_defer == count - CHIEN_BUDGET, "Chien deferrals", outer.chien_defer);
  check(outer.flip_defer == 0, "no flip deferral", outer.flip_defer);
  int most = *std::max_element(outer.group_updates.begin(), outer.group_updates.end());
  check(most <= 12, "at most 12 updates per group", most);
  for (int a = 0; a < count; a++) {
    bool clean = Bch::is_clean(decoder.outer[2 * a + 1]);
    check(clean == (a < CHIEN_BUDGET), "lowest sixteen codewords solved", a, clean);
  }

  // Whole block through the receive chain
  Link link;
  link.frames = 24;
  link.errors = errors;
  link.run();
  link.rx.snapshot();
  check(link.rx.counter(CNT_CHIEN_DEFER) == count - CHIEN_BUDGET, "deferrals counted",
        link.rx.counter(CNT_CHIEN_DEFER));
  check(link.rx.counter(CNT_CORR_ONES) + link.rx.counter(CNT_CORR_ZEROS) == 4 * count, "corrections counted",
        link.rx.counter(CNT_CORR_ONES) + link.rx.counter(CNT_CORR_ZEROS));
  check(link.rx.counter(CNT_CORR_ITER1) == 4 * CHIEN_BUDGET, "first iteration corrections",
        link.rx.counter(CNT_CORR_ITER1));
  int compared = 0;
  check(link.compare_admitted(0, &compared) == 0, "output bit exact");
  check(compared >= 6, "admitted blocks compared", compared);
}

// ============================================================================
// Chien candidate rules
// ============================================================================

// Outer degrees of a pattern with a degree-8 locator that fails its search;
// extra gives payload degrees that are added first
std::vector<int> failing_outer_pattern(std::mt19937_64& rng, int parity_errors, const std::vector<int>& extra,
                                       bool must_not_split) {
  const Bch& code = outer_code();
  for (;;) {
    std::set<int> degrees(extra.begin(), extra.end());
    while (static_cast<int>(degrees.size()) < parity_errors + static_cast<int>(extra.size())) {
      degrees.insert(static_cast<int>(rng() % OUT_PAR));
    }
    std::vector<int> list(degrees.begin(), degrees.end());
    Decode decode = code.locate(code.syndromes(list));
    if (decode.length != 8 || decode.degree != 8) continue;
    if (must_not_split && code.splits(decode.locator, decode.degree)) continue;
    if (code.solve(decode, code.t())) continue;
    return list;
  }
}

void set_outer(BitmapBits& block, int cw, const std::vector<int>& degrees) {
  for (int degree : degrees) {
    RowBit bit;
    int icw;
    int ideg;
    outer_to_row(cw, degree, bit, icw, ideg);
    block.set(bit.row, bit.p);
  }
}

void test_chien_unchanged_skip() {
  // Eight parity errors and one payload error fail; the inner half removes
  // the payload error, after which the codeword is solved
  const int cw = 13;
  const int payload_degree = 2000;
  std::mt19937_64 rng(41);
  std::vector<int> degrees = failing_outer_pattern(rng, 8, {payload_degree}, false);
  BitmapBits block;
  set_outer(block, cw, degrees);

  for (bool rule : {false, true}) {
    Budgets budgets;
    budgets.skip_unchanged = rule;
    BitmapBits work = block;
    BlockDecoder decoder;
    work.load(decoder);
    HalfResult first = decoder.outer_half(1, budgets, work, nullptr);
    check(first.chien_searches == 1 && first.corrections == 0, "first search fails", rule, first.chien_searches);
    check(decoder.outer_failed[cw], "failed codeword marked", rule);

    // Same syndromes again
    HalfResult again = decoder.outer_half(1, budgets, work, nullptr);
    check(again.chien_searches == (rule ? 0 : 1), "unchanged codeword searched only without the rule", rule,
          again.chien_searches);
    check(again.unchanged_skips == (rule ? 1 : 0), "unchanged skips", rule, again.unchanged_skips);
    check(again.chien_locators == 1, "locator counted either way", rule, again.chien_locators);

    // An increment makes it a candidate again
    HalfResult inner = decoder.inner_half(2, budgets, work, nullptr);
    check(inner.corrections == 1, "inner half corrects the payload error", rule, inner.corrections);
    check(!decoder.outer_failed[cw], "increment clears the mark", rule);
    HalfResult last = decoder.outer_half(2, budgets, work, nullptr);
    check(last.chien_searches == 1 && last.corrections == 8, "codeword solved after the increment", rule,
          last.corrections);
    check(work.weight() == 0, "block corrected", rule, work.weight());
  }

  // The receive chain keeps the rules off and the specified iteration limit
  check(!Budgets().skip_unchanged && !Budgets().split_first, "candidate rules off by default");
  check(Budgets().limited_iterations == LIMIT_ITERS && Budgets::none().limited_iterations == LIMIT_ITERS,
        "iteration limit by default");
}

void test_chien_split_first() {
  // Ten codewords whose degree-8 locators do not split, ahead of ten with
  // four errors, all on outer parity bits
  const int count = 10;
  std::mt19937_64 rng(43);
  BitmapBits block;
  for (int k = 0; k < count; k++) set_outer(block, 2 * k, failing_outer_pattern(rng, 9, {}, true));
  for (int k = 0; k < count; k++) {
    std::set<int> degrees;
    while (degrees.size() < 4) degrees.insert(static_cast<int>(rng() % OUT_PAR));
    set_outer(block, 2 * (count + k), std::vector<int>(degrees.begin(), degrees.end()));
  }

  for (bool rule : {false, true}) {
    Budgets budgets;
    budgets.split_first = rule;
    BitmapBits work = block;
    BlockDecoder decoder;
    work.load(decoder);
    HalfResult outer = decoder.outer_half(1, budgets, work, nullptr);
    check(outer.chien_locators == 2 * count, "Chien locators", rule, outer.chien_locators);
    check(outer.split_rejects == (rule ? count : 0), "split rejects", rule, outer.split_rejects);
    check(outer.chien_searches == (rule ? count : CHIEN_BUDGET), "Chien searches", rule, outer.chien_searches);
    check(outer.chien_defer == (rule ? 0 : 2 * count - CHIEN_BUDGET), "Chien deferrals", rule, outer.chien_defer);
    int solved = 0;
    for (int k = 0; k < count; k++) {
      check(!Bch::is_clean(decoder.outer[2 * k]), "locator that does not split stays", rule, k);
      solved += Bch::is_clean(decoder.outer[2 * (count + k)]) ? 1 : 0;
    }
    check(solved == (rule ? count : CHIEN_BUDGET - count), "four-error codewords solved", rule, solved);
    for (int k = 0; k < count; k++) check(decoder.outer_failed[2 * k], "rejected codeword marked", rule, k);
  }
}

// Outer degrees of a decodable pattern of count errors on parity bits
std::vector<int> parity_pattern(std::mt19937_64& rng, int count) {
  std::set<int> degrees;
  while (static_cast<int>(degrees.size()) < count) degrees.insert(static_cast<int>(rng() % OUT_PAR));
  return std::vector<int>(degrees.begin(), degrees.end());
}

void test_chien_outer_limit() {
  // Eight and seven errors on outer parity bits, which no inner decode reaches
  std::mt19937_64 rng(47);
  BitmapBits block;
  set_outer(block, 5, parity_pattern(rng, 8));
  set_outer(block, 9, parity_pattern(rng, 7));

  struct Case {
    int iterations;
    int degree;
    int first_solved;  // iteration in which each codeword is solved
    int second_solved;
  };
  const Case cases[] = {{0, 8, 1, 1}, {1, 8, 2, 1}, {2, 8, 3, 1}, {2, 7, 3, 3}};
  for (const Case& c : cases) {
    Budgets budgets;
    budgets.skip_unchanged = true;
    budgets.outer_limit_iterations = c.iterations;
    budgets.outer_limit_degree = c.degree;
    BitmapBits work = block;
    BlockDecoder decoder;
    work.load(decoder);
    for (int iteration = 1; iteration <= 3; iteration++) {
      HalfResult outer = decoder.outer_half(iteration, budgets, work, nullptr);
      int refused = (iteration < c.first_solved ? 1 : 0) + (iteration < c.second_solved ? 1 : 0);
      int label = 100 * c.iterations + 10 * c.degree + iteration;
      check(outer.limit_refusals == refused, "limit refusals", label, outer.limit_refusals);
      check(outer.chien_defer == 0 && outer.unchanged_skips == 0, "a refusal is no deferral and sets no mark", label);
      check(Bch::is_clean(decoder.outer[5]) == (iteration >= c.first_solved), "eight errors solved", label);
      check(Bch::is_clean(decoder.outer[9]) == (iteration >= c.second_solved), "seven errors solved", label);
      check(!decoder.outer_failed[5] && !decoder.outer_failed[9], "refused codewords unmarked", label);
    }
    check(work.weight() == 0, "block corrected", c.iterations, c.degree);
  }
  check(Budgets().outer_limit_iterations == 0 && Budgets().split_tests == 0, "limit and split tests off by default");
}

void test_chien_split_tests() {
  // Codewords 0 to 3 form the first round and are never tested. A locator
  // that does not split sits in codeword 2 and in codewords 4 to 9, and
  // codewords 10 to 19 hold four errors each.
  std::mt19937_64 rng(53);
  BitmapBits block;
  std::vector<int> bad = {2, 4, 5, 6, 7, 8, 9};
  std::vector<int> good = {0, 1, 3};
  for (int cw = 10; cw < 20; cw++) good.push_back(cw);
  for (int cw : bad) set_outer(block, cw, failing_outer_pattern(rng, 9, {}, true));
  for (int cw : good) set_outer(block, cw, parity_pattern(rng, 4));

  struct Case {
    int tests;
    int used;
    int rejects;
    int searches;
    int deferrals;
    int solved;
  };
  const Case cases[] = {
      {0, 0, 0, 16, 4, 9}, {4, 4, 4, 16, 0, 13}, {8, 8, 6, 14, 0, 13}, {16, 16, 6, 14, 0, 13}, {32, 16, 6, 14, 0, 13}};
  for (const Case& c : cases) {
    Budgets budgets;
    budgets.split_tests = c.tests;
    BitmapBits work = block;
    BlockDecoder decoder;
    work.load(decoder);
    HalfResult outer = decoder.outer_half(1, budgets, work, nullptr);
    check(outer.chien_locators == 20, "Chien locators", c.tests, outer.chien_locators);
    check(outer.split_tests == c.used, "split tests used", c.tests, outer.split_tests);
    check(outer.split_rejects == c.rejects, "split rejects", c.tests, outer.split_rejects);
    check(outer.chien_searches == c.searches, "Chien searches", c.tests, outer.chien_searches);
    check(outer.chien_defer == c.deferrals, "Chien deferrals", c.tests, outer.chien_defer);
    int solved = 0;
    for (int cw : good) solved += Bch::is_clean(decoder.outer[cw]) ? 1 : 0;
    check(solved == c.solved, "four-error codewords solved", c.tests, solved);
    check(!Bch::is_clean(decoder.outer[2]), "first round searched untested", c.tests);
  }

  // Tests stop once the budget is full
  BitmapBits full;
  for (int cw = 0; cw < 28; cw++) set_outer(full, cw, parity_pattern(rng, 4));
  Budgets budgets;
  budgets.split_tests = 32;
  BlockDecoder decoder;
  full.load(decoder);
  HalfResult outer = decoder.outer_half(1, budgets, full, nullptr);
  check(outer.split_tests == CHIEN_BUDGET - CHIEN_ENGINES, "tests up to a full budget", outer.split_tests);
  check(outer.chien_searches == CHIEN_BUDGET && outer.chien_defer == 28 - CHIEN_BUDGET, "searches and deferrals",
        outer.chien_searches, outer.chien_defer);
}

void test_chien_unchanged_handoff() {
  // A block's last half sets no mark, and a block loaded into a lane starts
  // with none
  const int cw = 13;
  std::mt19937_64 rng(59);
  std::vector<int> failing = failing_outer_pattern(rng, 9, {}, false);
  std::vector<int> solvable = parity_pattern(rng, 5);
  Budgets budgets;
  budgets.skip_unchanged = true;
  for (bool last : {false, true}) {
    BitmapBits work;
    set_outer(work, cw, failing);
    BlockDecoder decoder;
    work.load(decoder);
    decoder.freeze_inner = last;
    HalfResult outer = decoder.outer_half(1, budgets, work, nullptr);
    check(outer.chien_searches == 1 && outer.corrections == 0, "search fails", last);
    check(decoder.outer_failed[cw] == !last, "mark set only outside the last half", last);
    BitmapBits next;
    set_outer(next, cw, solvable);
    next.load(decoder);
    check(!decoder.outer_failed[cw], "loading clears the marks", last);
  }

  // One iteration a block, so that every outer half is a last half. The
  // failing and the solvable codeword alternate in the blocks of each lane.
  Link link;
  link.frames = 36;
  link.config.iterations = 1;
  link.budgets = budgets;
  auto place = [&](long block, const std::vector<int>& degrees) {
    for (int degree : degrees) {
      RowBit bit;
      int icw;
      int ideg;
      outer_to_row(cw, degree, bit, icw, ideg);
      link.errors.push_back({block, bit.row, bit.p});
    }
  };
  for (long block = 0; block < 18; block++) place(block, block % 4 < 2 ? failing : solvable);
  link.run();
  link.rx.snapshot();

  int solved = 0;
  int stuck = 0;
  for (const BlockRecord& record : link.rx.blocks()) {
    if (!record.admitted || !record.stopped || record.stop == STOP_CLEAN_AT_ADMISSION) continue;
    if (record.first_word + BLOCK_WORDS > static_cast<long>(link.output.size())) continue;
    long frame = link.output_frame(record.first_word);
    bool want_solved = (frame / 2) % 4 >= 2;
    int bad = 0;
    for (int i = 0; i < BLOCK_WORDS; i++) {
      long client_index = frame * FRAME_WORDS + i;
      if (client_index < static_cast<long>(link.expected.size()) &&
          link.output[record.first_word + i] != link.expected[client_index]) {
        bad++;
      }
    }
    check(record.halves == 2, "one iteration", record.first_word, record.halves);
    if (want_solved) {
      check(record.stop == STOP_CLEAN && record.flips.size() == solvable.size(), "solvable codeword corrected",
            record.first_word, record.flips.size());
      solved++;
    } else {
      check(record.stop == STOP_ITERATIONS && record.flips.empty(), "failing codeword left", record.first_word);
      stuck++;
    }
    check(bad == 0, "output bit exact", record.first_word, bad);
  }
  check(solved >= 5 && stuck >= 5, "blocks of both kinds", solved, stuck);
  check(link.rx.counter(CNT_CHIEN_DEFER) == 0, "no Chien deferral", link.rx.counter(CNT_CHIEN_DEFER));
}

// ============================================================================
// Early stop
// ============================================================================

void test_early_stop() {
  BitmapBits block;
  RowBit bit;
  int ocw;
  int odeg;
  for (int degree : {50, 400, 990}) {
    inner_to_row(100, degree, bit, ocw, odeg);
    block.set(bit.row, bit.p);
  }
  BlockDecoder decoder;
  block.load(decoder);
  BlockRun run = decode_block(decoder, MAX_ITER, Budgets(), block, nullptr);
  check(run.stop == STOP_CLEAN && run.halves == 1, "clean after the first inner half", run.halves);

  BitmapBits outer_only;
  for (int degree : {3, 40, 2000, 3900}) {
    outer_to_row(9, degree, bit, ocw, odeg);
    outer_only.set(bit.row, bit.p);
  }
  outer_only.load(decoder);
  run = decode_block(decoder, MAX_ITER, Budgets(), outer_only, nullptr);
  check(run.stop == STOP_CLEAN && run.halves == 2, "clean after the first outer half", run.halves);

  // Through the receive chain: one block stops after one half
  Link link;
  link.frames = 24;
  for (int degree : {50, 400, 990}) {
    inner_to_row(100, degree, bit, ocw, odeg);
    link.errors.push_back({5, bit.row, bit.p});
  }
  link.run();
  link.rx.snapshot();
  int early = 0;
  for (const BlockRecord& record : link.rx.blocks()) {
    if (record.stop == STOP_CLEAN && record.halves == 1) early++;
  }
  check(early == 1, "one block stopped early", early);
  check(link.rx.counter(CNT_BLK_DECODED) == 1, "decoded blocks", link.rx.counter(CNT_BLK_DECODED));
  check(link.rx.counter(CNT_CORR_ITER1) == 3, "corrections", link.rx.counter(CNT_CORR_ITER1));
  check(link.compare_admitted(0, nullptr) == 0, "output bit exact");
}

// ============================================================================
// Uncorrectable counts
// ============================================================================

void test_uncorrectable_counts() {
  // Four errors on inner codeword 60, which iterations 1 and 2 refuse, each
  // alone in its outer codeword, so the first outer half removes them all
  BitmapBits block;
  std::vector<LineError> errors;
  std::set<int> outer_used;
  for (int d : {100, 400, 700, 950}) {
    RowBit bit;
    int ocw;
    int odeg;
    inner_to_row(60, d, bit, ocw, odeg);
    outer_used.insert(ocw);
    block.set(bit.row, bit.p);
    errors.push_back({5, bit.row, bit.p});
  }
  check(outer_used.size() == 4, "four outer codewords", static_cast<long>(outer_used.size()));

  // One iteration: the outer half is the last, so the inner syndromes keep
  // the value of the inner half and the block is not clean
  BitmapBits work = block;
  BlockDecoder decoder;
  work.load(decoder);
  BlockRun run = decode_block(decoder, 1, Budgets(), work, nullptr);
  check(run.stop == STOP_ITERATIONS && run.halves == 2, "last half leaves the inner bank", run.stop, run.halves);
  check(decoder.unclean_inner() == 1 && decoder.unclean_outer() == 0, "syndromes after the last half",
        decoder.unclean_inner(), decoder.unclean_outer());
  check(work.weight() == 0, "bits corrected", work.weight());

  // Six iterations: the same outer half is not the last and the block stops clean
  work = block;
  work.load(decoder);
  run = decode_block(decoder, MAX_ITER, Budgets(), work, nullptr);
  check(run.stop == STOP_CLEAN && run.halves == 2, "clean after the first outer half", run.stop, run.halves);

  // Through the receive chain
  for (int iterations : {1, MAX_ITER}) {
    Link link;
    link.frames = 24;
    link.config.iterations = iterations;
    link.errors = errors;
    link.run();
    link.rx.snapshot();
    bool last = iterations == 1;
    check(link.count(last ? STOP_ITERATIONS : STOP_CLEAN) == 1, "stop reason", iterations);
    check(link.rx.counter(CNT_UNCORR_INNER) == (last ? 1u : 0u), "inner count of the last inner half", iterations,
          link.rx.counter(CNT_UNCORR_INNER));
    check(link.rx.counter(CNT_UNCORR_OUTER) == 0, "outer count", iterations, link.rx.counter(CNT_UNCORR_OUTER));
    check(link.rx.counter(CNT_CORR_ONES) + link.rx.counter(CNT_CORR_ZEROS) == 4, "corrected bits", iterations);
    check(link.compare_admitted(0, nullptr) == 0, "output bit exact", iterations);
  }
}

// ============================================================================
// Parity corrections
// ============================================================================

// One block with payload and parity errors through the receive chain; every
// error is corrected in the first iteration
void parity_case(const std::vector<RowBit>& bits, int payload) {
  Link link;
  link.frames = 24;
  for (const RowBit& bit : bits) link.errors.push_back({5, bit.row, bit.p});
  link.run();
  link.rx.snapshot();
  int total = static_cast<int>(bits.size());

  check(link.rx.counter(CNT_CORR_ONES) + link.rx.counter(CNT_CORR_ZEROS) == static_cast<uint32_t>(payload),
        "ones and zeros count payload flips", link.rx.counter(CNT_CORR_ONES) + link.rx.counter(CNT_CORR_ZEROS),
        payload);
  check(link.rx.counter(CNT_CORR_ITER1) == static_cast<uint32_t>(total), "iteration count includes parity",
        link.rx.counter(CNT_CORR_ITER1), total);

  int decoded = 0;
  for (const BlockRecord& record : link.rx.blocks()) {
    if (record.flips.empty()) continue;
    decoded++;
    check(record.stop == STOP_CLEAN, "block stops clean", record.stop);
    check(static_cast<int>(record.flips.size()) == total, "every flip recorded", static_cast<long>(record.flips.size()),
          total);
    check(record.payload_flips() == payload, "payload flips", record.payload_flips(), payload);
    check(!record.repeated_flip, "no repeated flip");
  }
  check(decoded == 1, "one block with flips", decoded);
  check(link.compare_admitted(0, nullptr) == 0, "output bit exact");
}

void test_parity_corrections() {
  RowBit bit;
  int cw;
  int degree;

  // Inner codeword 100: one inner parity error and two payload errors
  std::vector<RowBit> inner;
  for (int d : {5, 300, 700}) {
    check(inner_to_row(100, d, bit, cw, degree) == (d >= IN_PAR), "inner parity position", d);
    inner.push_back(bit);
  }
  check(inner[0].p >= INNER_PAR_P, "inner parity column", inner[0].p);
  parity_case(inner, 2);

  // Outer codeword 9: one outer parity error and two payload errors
  std::vector<RowBit> outer;
  for (int d : {10, 2000, 3000}) {
    check(outer_to_row(9, d, bit, cw, degree) == (d >= OUT_PAR), "outer parity position", d);
    outer.push_back(bit);
  }
  check(outer[0].p >= PAYLOAD_BITS && outer[0].p < INNER_PAR_P, "outer parity column", outer[0].p);
  parity_case(outer, 2);
}

// ============================================================================
// Framing
// ============================================================================

void test_lock_offsets() {
  for (int offset : {0, 1, 77, 160, 255, 319}) {
    Link link;
    link.frames = 20;
    link.bit_offset = offset;
    link.seed = 100 + offset;
    link.run();
    check(link.rx.aligner().offset() == offset, "offset", offset, link.rx.aligner().offset());
    check(link.rx.aligner().relocks() == 1, "one relock at the first lock", offset, link.rx.aligner().relocks());
    int compared = 0;
    check(link.compare_admitted(0, &compared) == 0, "admitted blocks bit exact", offset);
    check(compared >= 4, "blocks admitted", offset, compared);
  }
}

void test_mfas_error_at_lock() {
  // The search locks on frames 0 and 1, so frame 1 carries the first MFAS
  for (int bit : {7, 0}) {
    Link link;
    link.frames = 20;
    link.bit_offset = 33;
    link.mfas_errors.push_back({1, bit});
    link.run();
    check(link.rx.aligner().relocks() == 1, "no relock beyond the first", bit, link.rx.aligner().relocks());
    int compared = 0;
    check(link.compare_admitted(0, &compared) == 0, "blocks aligned and bit exact", bit);
    check(compared >= 4, "blocks admitted", bit, compared);
    for (const BlockRecord& record : link.rx.blocks()) {
      if (!record.admitted || record.first_word >= static_cast<long>(link.output.size())) continue;
      check(link.output_frame(record.first_word) % 2 == 0, "block starts on an even MFAS", record.first_word);
    }
  }
}

void test_wrong_mfas_load() {
  // Frames 1 and 2 carry 2 and 3 (true 1 and 2), so the count loads at
  // frame 2 with the wrong low bit; frames 3, 4 and 5 then replace it
  Link link;
  link.frames = 24;
  link.bit_offset = 5;
  link.mfas_errors.push_back({1, 6});
  link.mfas_errors.push_back({1, 7});
  link.mfas_errors.push_back({2, 7});
  link.run();
  check(link.rx.aligner().relocks() == 2, "relock when the count is replaced", link.rx.aligner().relocks());
  check(link.rx.aligner().mfas_locked(), "multiframe locked");

  // The replacement lands at frame 5, whose words start at input word 5 * 408 + 1
  long replaced = 5 * FRAME_WORDS + 1;
  int compared = 0;
  check(link.compare_admitted(replaced, &compared) == 0, "blocks after the replacement bit exact");
  check(compared >= 4, "blocks admitted after the replacement", compared);
  for (long k = replaced; k < static_cast<long>(link.output.size()); k += FRAME_WORDS) {
    check(link.output_sof[k] == 1, "frame start after the replacement", k);
  }
}

// ============================================================================
// Relock cut
// ============================================================================

void test_relock_cut() {
  // Errors away from FAS and MFAS keep every block busy for several halves;
  // a slipped bit in block 8 forces OOF and a relock while the blocks that
  // were admitted on the slipped data are still in their lanes
  Link link;
  link.frames = 40;
  link.bit_offset = 12;
  std::mt19937_64 rng(77);
  for (long block = 0; block < 20; block++) {
    for (int e = 0; e < 700; e++) {
      int row = static_cast<int>(rng() % BLOCK_ROWS);
      int p = static_cast<int>(rng() % ROW_BITS);
      if (row % FRAME_ROWS == 0 && p < MFAS_BIT + 8) continue;
      link.errors.push_back({block, row, p});
    }
  }
  link.slips.push_back((8 * BLOCK_WORDS + 300) * static_cast<long>(WORD_BITS) + 17);
  link.run();
  link.rx.snapshot();
  if (std::getenv("ZF_TEST_VERBOSE")) {
    for (const BlockRecord& r : link.rx.blocks()) {
      std::printf("  block first %ld admitted %d stop %d halves %d flips %zu\n", r.first_word, r.admitted, r.stop,
                  r.halves, r.flips.size());
    }
  }

  int cut = link.count(STOP_CUT);
  check(cut >= 1, "blocks cut by the relock", cut);
  check(link.rx.counter(CNT_BLK_CUT) == static_cast<uint32_t>(cut), "cut counter", link.rx.counter(CNT_BLK_CUT), cut);
  check(link.rx.aligner().relocks() == 2, "relocks", link.rx.aligner().relocks());

  // Every cut block stopped within its own decode window
  for (const BlockRecord& record : link.rx.blocks()) {
    if (record.stop == STOP_CUT && record.admitted) check(record.halves <= 2 * MAX_ITER, "halves of a cut block");
  }

  // Blocks admitted after the relock decode bit exact
  long after = -1;
  for (const BlockRecord& record : link.rx.blocks()) {
    if (record.stop == STOP_CUT) after = std::max(after, record.first_word + BLOCK_WORDS);
  }
  int compared = 0;
  int bad = link.compare_admitted(after + 2 * BLOCK_WORDS, &compared);
  check(bad == 0, "blocks after the relock bit exact", bad);
  check(compared >= 3, "blocks compared after the relock", compared);

  uint32_t total = link.rx.counter(CNT_BLK_DECODED) + link.rx.counter(CNT_BLK_UNDECODED) +
                   link.rx.counter(CNT_BLK_CUT) + link.rx.counter(CNT_BLK_CLEAN);
  check(total == link.rx.blocks().size(), "every block counted once", total, static_cast<long>(link.rx.blocks().size()));
}

// ============================================================================
// Loopback
// ============================================================================

void test_loopback() {
  Link link;
  link.frames = 30;
  link.bit_offset = 201;
  link.run();
  link.rx.snapshot();
  int compared = 0;
  check(link.compare_admitted(0, &compared) == 0, "admitted blocks bit exact");
  check(compared >= 10, "blocks compared", compared);
  for (int id = CNT_CORR_ONES; id <= CNT_FLIP_DEFER; id++) {
    check(link.rx.counter(id) == 0, "correction and deferral counters zero", id, link.rx.counter(id));
  }
  check(link.rx.counter(CNT_BLK_DECODED) == 0, "no block decoded", link.rx.counter(CNT_BLK_DECODED));
  check(link.rx.counter(CNT_BLK_CLEAN) == static_cast<uint32_t>(link.count(STOP_CLEAN_AT_ADMISSION)),
        "clean blocks counted", link.rx.counter(CNT_BLK_CLEAN));

  // Every in-frame word from the first admitted block on equals the client word
  long first = -1;
  for (const BlockRecord& record : link.rx.blocks()) {
    if (record.admitted) {
      first = record.first_word;
      break;
    }
  }
  int bad = 0;
  long frame = link.output_frame(first);
  for (long k = first; k < static_cast<long>(link.output.size()); k++) {
    long client = frame * FRAME_WORDS + (k - first);
    if (client >= static_cast<long>(link.expected.size())) break;
    if (link.output[k] != link.expected[client]) bad++;
    if (!link.output_in_frame[k]) bad++;
  }
  check(bad == 0, "in-frame words bit exact", bad);
}

void test_snapshot() {
  Link link;
  link.frames = 20;
  link.run();
  uint32_t clean = link.rx.live_counter(CNT_BLK_CLEAN);
  check(clean > 0, "clean blocks counted live", clean);
  link.rx.snapshot();
  check(link.rx.counter(CNT_BLK_CLEAN) == clean, "snapshot value", link.rx.counter(CNT_BLK_CLEAN), clean);
  check(link.rx.live_counter(CNT_BLK_CLEAN) == 0, "live counter cleared");
  link.rx.snapshot();
  check(link.rx.counter(CNT_BLK_CLEAN) == 0, "second snapshot empty");
}


// ============================================================================
// Holding bank
// ============================================================================

void test_holding_bank() {
  // A stall pattern in every block keeps each one busy for all its halves
  Link link;
  link.frames = 30;
  std::vector<RowBit> bits = intersection(37, 21);
  for (long block = 0; block < 14; block++) {
    for (int i = 0; i < 9; i++) link.errors.push_back({block, bits[i].row, bits[i].p});
  }
  link.run();
  int runs = 0;
  int held = 0;
  int previous_lane = -1;
  for (const BlockRecord& record : link.rx.blocks()) {
    if (!record.admitted || !record.stopped || record.stop == STOP_CLEAN_AT_ADMISSION) continue;
    long last_word = record.first_word + BLOCK_WORDS - 1;
    check(record.stop == STOP_ITERATIONS && record.halves == 2 * MAX_ITER, "all twelve halves", record.first_word);
    check(record.stop_word - last_word <= 13 * SLOT_WORDS, "last half within 1768 words", record.stop_word - last_word);
    check(record.held == (record.lane == 1), "held blocks go to lane 1", record.first_word, record.lane);
    check(record.lane != previous_lane, "lanes alternate", record.first_word, record.lane);
    check(record.flips.empty(), "stall pattern flips nothing", record.first_word);
    previous_lane = record.lane;
    held += record.held ? 1 : 0;
    runs++;
  }
  check(runs >= 8, "blocks decoded", runs);
  check(held >= runs / 2 - 1, "every other block waits", held, runs);
}

// ============================================================================
// Admission by slots
// ============================================================================

bool frame_bit(const RowBit& bit) { return bit.row % FRAME_ROWS == 0 && bit.p < MFAS_BIT + 8; }

// Errors of one block that stops clean at the end of its sixth half. Ten
// inner codewords with four errors, which iterations 1 and 2 refuse, fill
// five outer codewords to nine errors with one error each of a fifth inner
// codeword. Inner half 3 takes the four-error codewords, and outer half 3
// then solves the five outer codewords and the five-error codeword with them.
std::vector<RowBit> sixth_half_pattern(std::mt19937_64& rng) {
  for (int attempt = 0; attempt < 50; attempt++) {
    std::vector<int> inners(IN_CW);
    std::vector<int> outers(OUT_CW);
    for (int i = 0; i < IN_CW; i++) inners[i] = i;
    for (int j = 0; j < OUT_CW; j++) outers[j] = j;
    std::shuffle(inners.begin(), inners.end(), rng);
    std::shuffle(outers.begin(), outers.end(), rng);

    std::vector<RowBit> bits;
    std::set<std::pair<int, int>> used;
    bool placed = true;
    auto put = [&](int inner, int outer) {
      std::vector<RowBit> shared = intersection(inner, outer);
      std::shuffle(shared.begin(), shared.end(), rng);
      for (const RowBit& bit : shared) {
        if (frame_bit(bit) || used.count({bit.row, bit.p})) continue;
        used.insert({bit.row, bit.p});
        bits.push_back(bit);
        return;
      }
      placed = false;
    };
    for (int k = 0; k < 5; k++) put(inners[0], outers[k]);
    for (int i = 0; i < 10; i++) {
      for (int e = 0; e < 4; e++) put(inners[1 + i], outers[(4 * i + e) % 5]);
    }
    if (!placed) continue;

    BitmapBits work;
    for (const RowBit& bit : bits) work.set(bit.row, bit.p);
    BlockDecoder decoder;
    work.load(decoder);
    BlockRun run = decode_block(decoder, MAX_ITER, Budgets(), work, nullptr);
    if (run.stop == STOP_CLEAN && run.halves == 6 && work.weight() == 0) return bits;
  }
  check(false, "no pattern that stops clean after six halves");
  return {};
}

// Errors of one block that stops clean at its inner half 6. Sixteen inner
// codewords hold four errors each, all on one outer codeword of group 0,
// which therefore never decodes. The group budget takes four of them in each
// of inner halves 3 to 6.
std::vector<RowBit> eleventh_half_pattern(std::mt19937_64& rng) {
  const int outer = 8 * static_cast<int>(rng() % 8);
  std::vector<RowBit> bits;
  for (int k = 0; k < 16; k++) {
    std::vector<RowBit> shared = intersection(8 + 15 * k, outer);
    std::shuffle(shared.begin(), shared.end(), rng);
    int taken = 0;
    for (const RowBit& bit : shared) {
      if (frame_bit(bit) || taken == 4) continue;
      bits.push_back(bit);
      taken++;
    }
  }
  BitmapBits work;
  for (const RowBit& bit : bits) work.set(bit.row, bit.p);
  BlockDecoder decoder;
  work.load(decoder);
  BlockRun run = decode_block(decoder, MAX_ITER, Budgets(), work, nullptr);
  check(run.stop == STOP_CLEAN && run.halves == 11 && work.weight() == 0, "pattern stops clean after 11 halves",
        run.stop, run.halves);
  return bits;
}

// Nine errors on one crossing, which no half decodes
std::vector<RowBit> stall_pattern() {
  std::vector<RowBit> shared = intersection(37, 21);
  return std::vector<RowBit>(shared.begin(), shared.begin() + 9);
}

// Three errors in one inner codeword, solved by the first inner half
std::vector<RowBit> light_pattern(std::mt19937_64& rng) {
  std::vector<RowBit> bits;
  int inner = static_cast<int>(rng() % IN_CW);
  for (int degree : {70, 500, 900}) {
    RowBit bit;
    int outer;
    int outer_degree;
    inner_to_row(inner, degree, bit, outer, outer_degree);
    bits.push_back(bit);
  }
  return bits;
}

void place(Link& link, long block, const std::vector<RowBit>& bits) {
  for (const RowBit& bit : bits) link.errors.push_back({block, bit.row, bit.p});
}

// Decoded block records in stream order
std::vector<const BlockRecord*> decoded(const Link& link) {
  std::vector<const BlockRecord*> records;
  for (const BlockRecord& record : link.rx.blocks()) {
    if (std::getenv("ZF_TEST_VERBOSE")) {
      std::printf("  block first %ld admitted %d stop %d halves %d lane %d held %d/%d flips %zu stop word %ld\n",
                  record.first_word, record.admitted, record.stop, record.halves, record.lane, record.held,
                  record.held_by_early_stop, record.flips.size(), record.stop_word);
    }
    if (record.admitted && record.stop != STOP_CLEAN_AT_ADMISSION) records.push_back(&record);
  }
  return records;
}

// Output words of one block that differ from the client data
int block_errors(const Link& link, const BlockRecord& record) {
  if (record.first_word + BLOCK_WORDS > static_cast<long>(link.output.size())) return -1;
  long frame = link.output_frame(record.first_word);
  int bad = 0;
  for (int i = 0; i < BLOCK_WORDS; i++) {
    long client_index = frame * FRAME_WORDS + i;
    if (client_index >= static_cast<long>(link.expected.size())) return -1;
    if (link.output[record.first_word + i] != link.expected[client_index]) bad++;
  }
  return bad;
}

void test_admission_slots() {
  std::mt19937_64 rng(147);
  std::vector<RowBit> sixth = sixth_half_pattern(rng);
  std::vector<RowBit> stall = stall_pattern();

  // Early stop in the admission slot: the next block waits, also when no
  // other block is in flight (block 4). An early stop six slots before the
  // admission frees the lane (block 6 after block 4).
  {
    Link link;
    link.frames = 32;
    place(link, 4, sixth);
    place(link, 5, stall);
    place(link, 6, sixth);
    place(link, 7, stall);
    place(link, 8, stall);
    place(link, 9, light_pattern(rng));
    link.run();
    link.rx.snapshot();
    std::vector<const BlockRecord*> records = decoded(link);
    check(records.size() == 6, "six blocks decoded", static_cast<long>(records.size()));
    if (records.size() == 6) {
      const int stops[6] = {STOP_CLEAN, STOP_ITERATIONS, STOP_CLEAN, STOP_ITERATIONS, STOP_ITERATIONS, STOP_CLEAN};
      const int halves[6] = {6, 2 * MAX_ITER, 6, 2 * MAX_ITER, 2 * MAX_ITER, 1};
      const bool held[6] = {false, true, false, true, false, true};
      const bool by_stop[6] = {false, true, false, true, false, false};
      for (int k = 0; k < 6; k++) {
        const BlockRecord& record = *records[k];
        check(record.stop == stops[k] && record.halves == halves[k], "stop and halves", k, record.halves);
        check(record.held == held[k], "waits for its lane", k, record.held);
        check(record.held_by_early_stop == by_stop[k], "waits for an early stop", k, record.held_by_early_stop);
        check(record.lane == (held[k] ? 1 : 0), "lane", k, record.lane);
        if (record.stop == STOP_CLEAN) check(block_errors(link, record) == 0, "output bit exact", k);
      }
      check(records[1]->first_word - records[0]->first_word == BLOCK_WORDS, "consecutive blocks");
    }
    check(link.rx.counter(CNT_BLK_DECODED) == 6, "decoded counter", link.rx.counter(CNT_BLK_DECODED));
    check(link.rx.counter(CNT_BLK_CUT) == 0, "nothing cut", link.rx.counter(CNT_BLK_CUT));
  }

  // A block that runs its last half in the admission slot frees the lane,
  // whether it ends clean there or not
  {
    Link link;
    link.frames = 24;
    link.config.iterations = 3;
    place(link, 4, stall);
    place(link, 5, light_pattern(rng));
    place(link, 6, sixth);
    place(link, 7, light_pattern(rng));
    link.run();
    link.rx.snapshot();
    std::vector<const BlockRecord*> records = decoded(link);
    check(records.size() == 4, "four blocks decoded", static_cast<long>(records.size()));
    if (records.size() == 4) {
      check(records[0]->stop == STOP_ITERATIONS && records[0]->halves == 6, "three iterations", records[0]->halves);
      check(records[2]->stop == STOP_ITERATIONS && records[2]->halves == 6, "solved in its last half",
            records[2]->halves);
      for (int k : {1, 3}) check(!records[k]->held && records[k]->lane == 0, "enters the freed lane", k);
      for (int k : {1, 2, 3}) check(block_errors(link, *records[k]) == 0, "output bit exact", k);
    }
  }

  // The other lane's block stops clean at its half of the admission slot,
  // the last inner half (block 5). The block that waits (block 7) enters
  // that lane after the next slot, as it would after a last half.
  {
    Link link;
    link.frames = 32;
    place(link, 4, stall);
    place(link, 5, eleventh_half_pattern(rng));
    place(link, 6, stall);
    place(link, 7, light_pattern(rng));
    link.run();
    link.rx.snapshot();
    std::vector<const BlockRecord*> records = decoded(link);
    check(records.size() == 4, "four blocks decoded", static_cast<long>(records.size()));
    if (records.size() == 4) {
      check(records[1]->held && records[1]->stop == STOP_CLEAN && records[1]->halves == 11,
            "waiting block clean at its inner half 6", records[1]->stop, records[1]->halves);
      check(records[3]->held && !records[3]->held_by_early_stop && records[3]->lane == records[1]->lane,
            "next waiting block takes that lane", records[3]->lane, records[1]->lane);
      check(records[3]->stop == STOP_CLEAN && records[3]->halves == 1, "and decodes",
            records[3]->stop, records[3]->halves);
      for (int k : {1, 3}) check(block_errors(link, *records[k]) == 0, "output bit exact", k);
    }
    check(link.rx.counter(CNT_BLK_CUT) == 0, "nothing cut", link.rx.counter(CNT_BLK_CUT));
  }

  // A relock in the waiting slot drops the block that an early stop made
  // wait, with no half and no flip. Frames 10 to 12 carry the MFAS of the
  // frame after them, which flags a relock on the first word of block 6, and
  // the count is loaded back three frames later, which cuts the block that
  // was admitted in between.
  {
    Link link;
    link.frames = 32;
    place(link, 4, sixth);
    place(link, 5, light_pattern(rng));
    for (long frame = 10; frame <= 12; frame++) {
      int difference = static_cast<int>((frame ^ (frame + 1)) & 0xFF);
      for (int bit = 0; bit < 8; bit++) {
        if (difference >> bit & 1) link.mfas_errors.push_back({frame, 7 - bit});
      }
    }
    link.run();
    link.rx.snapshot();
    std::vector<const BlockRecord*> records = decoded(link);
    check(records.size() >= 2, "blocks admitted before the relock", static_cast<long>(records.size()));
    if (records.size() >= 2) {
      check(records[0]->stop == STOP_CLEAN && records[0]->halves == 6, "early stop", records[0]->halves);
      check(records[1]->held_by_early_stop, "waits for the early stop");
      check(records[1]->stop == STOP_CUT && records[1]->halves == 0 && records[1]->flips.empty(),
            "dropped from waiting", records[1]->stop, records[1]->halves);
    }
    check(link.rx.aligner().relocks() == 3, "relocks", link.rx.aligner().relocks());
    check(link.rx.counter(CNT_BLK_CUT) == static_cast<uint32_t>(link.count(STOP_CUT)), "cut counter",
          link.rx.counter(CNT_BLK_CUT), link.count(STOP_CUT));
  }
}

// ============================================================================
// Flip budget
// ============================================================================

void test_flip_budget() {
  // Inner codewords with three errors each, all in macro class 0, two more
  // than the inner flip budget takes, at most two in a round of 32 codewords
  // so that the round budget takes them all
  const int fit = FLIP_BUDGET_IN / 3;
  const size_t count = static_cast<size_t>(fit) + 2;
  const BlockMap& map = block_map();
  std::map<int, std::vector<RowBit>> in_class;
  for (int row = 0; row < BLOCK_ROWS; row++) {
    for (int p = 0; p < PAYLOAD_BITS; p++) {
      int i = BlockMap::index(row, p);
      if (map.cls[i] == 0) in_class[map.inner_cw[i]].push_back({row, p});
    }
  }
  BitmapBits block;
  std::vector<LineError> errors;
  std::vector<int> chosen;
  std::set<int> outer_used;
  std::map<int, int> per_round;
  for (auto& entry : in_class) {
    if (chosen.size() == count) break;
    if (3 * (per_round[entry.first / IN_ROUND_CW] + 1) > FLIP_ROUND_IN) continue;
    std::vector<RowBit> picked;
    for (const RowBit& bit : entry.second) {
      int outer = map.outer_cw[BlockMap::index(bit.row, bit.p)];
      if (outer_used.count(outer)) continue;
      picked.push_back(bit);
      if (picked.size() == 3) break;
    }
    if (picked.size() < 3) continue;
    for (const RowBit& bit : picked) {
      outer_used.insert(map.outer_cw[BlockMap::index(bit.row, bit.p)]);
      block.set(bit.row, bit.p);
      errors.push_back({4, bit.row, bit.p});
    }
    chosen.push_back(entry.first);
    per_round[entry.first / IN_ROUND_CW]++;
  }
  check(chosen.size() == count, "codewords in class 0", static_cast<long>(chosen.size()));

  BlockDecoder decoder;
  block.load(decoder);
  HalfResult first = decoder.inner_half(1, Budgets(), block, nullptr);
  check(first.corrections == 3 * fit, "decodes that fit the inner flip budget", first.corrections);
  check(first.flip_defer == 2, "two decodes deferred", first.flip_defer);
  check(first.class_flips[0] == 3 * fit, "class 0 flips", first.class_flips[0]);
  for (size_t k = 0; k < chosen.size(); k++) {
    check(Bch::is_clean(decoder.inner[chosen[k]]) == (static_cast<int>(k) < fit), "deferred codewords keep their syndromes",
          chosen[k]);
  }

  Link link;
  link.frames = 24;
  link.errors = errors;
  link.run();
  link.rx.snapshot();
  check(link.rx.counter(CNT_FLIP_DEFER) == 2, "flip deferrals counted", link.rx.counter(CNT_FLIP_DEFER));
  // The outer half of the first iteration removes the six deferred errors
  check(link.rx.counter(CNT_CORR_ITER1) == 3 * static_cast<long>(count), "first iteration corrections",
        link.rx.counter(CNT_CORR_ITER1));
  check(link.rx.counter(CNT_CORR_ITER1 + 1) == 0, "second iteration corrections", link.rx.counter(CNT_CORR_ITER1 + 1));
  check(link.compare_admitted(0, nullptr) == 0, "output bit exact");
}

// ============================================================================
// Group budgets
// ============================================================================

// Picks one intersection bit of each pair, the one whose macro class has the
// fewest bits so far, so that no class budget comes near
std::vector<RowBit> spread_bits(const std::vector<std::pair<int, int>>& pairs, std::array<int, RX_MACROS>& classes) {
  const BlockMap& map = block_map();
  std::vector<RowBit> picked;
  for (const auto& pair : pairs) {
    std::vector<RowBit> bits = intersection(pair.first, pair.second);
    RowBit best = bits[0];
    for (const RowBit& bit : bits) {
      if (classes[map.cls[BlockMap::index(bit.row, bit.p)]] < classes[map.cls[BlockMap::index(best.row, best.p)]]) {
        best = bit;
      }
    }
    classes[map.cls[BlockMap::index(best.row, best.p)]]++;
    picked.push_back(best);
  }
  return picked;
}

// Flip deferrals of a whole block run alone
long run_flip_defer(const BitmapBits& bits) {
  BitmapBits copy = bits;
  BlockDecoder decoder;
  copy.load(decoder);
  BlockRun run = decode_block(decoder, MAX_ITER, Budgets(), copy, nullptr);
  long total = 0;
  for (const HalfResult& half : run.results) total += half.flip_defer;
  check(copy.weight() == 0, "block corrected in full", copy.weight());
  return total;
}

void group_link(const BitmapBits& block, const std::vector<LineError>& errors) {
  long expected = run_flip_defer(block);
  Link link;
  link.frames = 24;
  link.errors = errors;
  link.run();
  link.rx.snapshot();
  check(link.rx.counter(CNT_FLIP_DEFER) == expected, "flip deferrals counted", link.rx.counter(CNT_FLIP_DEFER),
        expected);
  check(link.compare_admitted(0, nullptr) == 0, "output bit exact");
}

void test_group_budget_inner() {
  // Inner codewords with three errors each, all crossing outer group 0, and
  // one later codeword crossing outer group 1
  const int count = GROUP_BUDGET_IN / 3 + 2;
  const int other = IN_CW - 1;
  std::vector<std::pair<int, int>> pairs;
  for (int cw = 0; cw < count; cw++) {
    for (int k = 0; k < 3; k++) pairs.push_back({cw, UPD_GROUPS * ((cw + k) % (OUT_CW / UPD_GROUPS))});
  }
  for (int k = 0; k < 3; k++) pairs.push_back({other, UPD_GROUPS * k + 1});
  std::array<int, RX_MACROS> classes{};
  std::vector<RowBit> bits = spread_bits(pairs, classes);
  BitmapBits block;
  std::vector<LineError> errors;
  for (const RowBit& bit : bits) {
    block.set(bit.row, bit.p);
    errors.push_back({4, bit.row, bit.p});
  }
  check(block.weight() == 3 * (count + 1), "distinct errors", block.weight());

  BlockDecoder decoder;
  block.load(decoder);
  BitmapBits work = block;
  HalfResult first = decoder.inner_half(1, Budgets(), work, nullptr);
  int fit = GROUP_BUDGET_IN / 3;
  check(first.group_defer == count - fit && first.flip_defer == count - fit, "decodes past the group budget deferred",
        first.group_defer, count - fit);
  check(first.group_updates[0] == 3 * fit, "outer group 0 load", first.group_updates[0], 3 * fit);
  check(first.group_updates[1] == 3, "later decode on group 1 accepted", first.group_updates[1]);
  for (int cw = 0; cw < count; cw++) {
    check(Bch::is_clean(decoder.inner[cw]) == (cw < fit), "deferred codewords keep their syndromes", cw);
  }

  // Without a group budget every decode is taken
  BlockDecoder free_decoder;
  block.load(free_decoder);
  Budgets no_group;
  no_group.group_in = 0;
  BitmapBits free_work = block;
  HalfResult free = free_decoder.inner_half(1, no_group, free_work, nullptr);
  check(free.flip_defer == 0 && free.group_updates[0] == 3 * count, "no deferral without a group budget",
        free.flip_defer, free.group_updates[0]);

  group_link(block, errors);
}

void test_group_budget_outer() {
  // Inner group 0 holds four errors per codeword, which iteration 1 refuses,
  // and every outer codeword two of them
  std::vector<std::pair<int, int>> pairs;
  for (int cw = 0; cw < IN_GROUP_CW; cw++) {
    for (int k = 0; k < 4; k++) pairs.push_back({cw, (2 * cw + k) % OUT_CW});
  }
  std::array<int, RX_MACROS> classes{};
  std::vector<RowBit> bits = spread_bits(pairs, classes);
  BitmapBits block;
  std::vector<LineError> errors;
  for (const RowBit& bit : bits) {
    block.set(bit.row, bit.p);
    errors.push_back({4, bit.row, bit.p});
  }
  check(block.weight() == 4 * IN_GROUP_CW, "distinct errors", block.weight());

  BlockDecoder decoder;
  block.load(decoder);
  BitmapBits work = block;
  HalfResult inner = decoder.inner_half(1, Budgets(), work, nullptr);
  check(inner.corrections == 0, "first inner half refuses four errors", inner.corrections);
  HalfResult outer = decoder.outer_half(1, Budgets(), work, nullptr);
  int fit = std::min(OUT_CW, GROUP_BUDGET_OUT / 2);
  check(outer.group_defer == OUT_CW - fit && outer.class_defer == 0, "decodes past the group budget deferred",
        outer.group_defer, OUT_CW - fit);
  check(outer.group_updates[0] == 2 * fit, "inner group 0 load", outer.group_updates[0], 2 * fit);
  for (int cw = 0; cw < OUT_CW; cw++) {
    check(Bch::is_clean(decoder.outer[cw]) == (cw < fit), "deferred codewords keep their syndromes", cw);
  }

  group_link(block, errors);
}

// ============================================================================
// Settings
// ============================================================================

void test_settings_per_block() {
  // Stall pattern everywhere; the settings at each block's last word decide
  Link link;
  link.frames = 30;
  std::vector<RowBit> bits = intersection(37, 21);
  for (long block = 0; block < 14; block++) {
    for (int i = 0; i < 9; i++) link.errors.push_back({block, bits[i].row, bits[i].p});
  }
  std::mt19937_64 rng(3);
  std::vector<std::pair<long, RxConfig>> changes;
  for (long k = 3000; k < 12000; k += 347) {
    RxConfig config;
    config.iterations = static_cast<int>(rng() % 8);
    config.decode_en = (rng() % 5) != 0;
    link.config_at[k] = config;
    changes.emplace_back(k, config);
  }
  link.run();

  auto setting = [&](long word) {
    RxConfig config;
    for (const auto& change : changes) {
      if (change.first <= word) config = change.second;
    }
    return config;
  };
  int checked = 0;
  for (const BlockRecord& record : link.rx.blocks()) {
    if (!record.stopped || record.first_word < 2000) continue;
    // Aligned word k completes with input word k
    RxConfig config = setting(record.first_word + BLOCK_WORDS - 1);
    int iterations = std::min(std::max(config.iterations, 1), MAX_ITER);
    check(record.admitted == (config.decode_en != 0), "decode enable of the last word", record.first_word);
    if (record.admitted && record.stop != STOP_CLEAN_AT_ADMISSION) {
      check(record.halves == 2 * iterations, "iterations of the last word", record.halves, iterations);
    }
    checked++;
  }
  check(checked >= 8, "blocks checked", checked);
}

// ============================================================================
// Loss of frame
// ============================================================================

void test_loss_of_frame() {
  Link link;
  link.frames = 40;
  link.config.lof_time = 3;
  for (long k = 4000; k < 7000; k++) link.garbage.push_back(k);
  link.run();
  const Aligner& aligner = link.rx.aligner();
  check(aligner.oof_events() == 1, "one OOF", aligner.oof_events());
  check(aligner.lof_events() == 1, "one LOF", aligner.lof_events());
  check(aligner.in_frame() && !aligner.lof(), "in frame and LOF cleared at the end");
  check(aligner.relocks() == 1, "the same alignment is found again", aligner.relocks());
  int compared = 0;
  check(link.compare_admitted(8000, &compared) == 0, "blocks after the outage bit exact");
  check(compared >= 6, "blocks compared", compared);

  // Status sampled word by word around the outage
  Receiver rx;
  RxConfig config;
  config.lof_time = 3;
  rx.config(config);
  Transmitter tx;
  std::mt19937_64 rng(8);
  long oof_word = -1;
  long lof_word = -1;
  long if_word = -1;
  long clear_word = -1;
  for (long k = 0; k < 40 * FRAME_WORDS; k++) {
    tx.push(random_word(rng), k == 0);
    Word line;
    if (!tx.pop(line)) continue;
    long input = rx.pushed();
    if (input >= 4000 && input < 7000) line = random_word(rng);
    bool was_if = rx.aligner().in_frame();
    bool was_lof = rx.aligner().lof();
    rx.push(line);
    if (was_if && !rx.aligner().in_frame()) oof_word = input;
    if (!was_lof && rx.aligner().lof()) lof_word = input;
    if (!was_if && rx.aligner().in_frame() && oof_word >= 0) if_word = input;
    if (was_lof && !rx.aligner().lof()) clear_word = input;
    Word out;
    int sof;
    int in_frame;
    while (rx.pop(out, sof, in_frame)) {
    }
  }
  check(oof_word >= 0 && lof_word - oof_word == 3 * FRAME_WORDS, "LOF three frames after OOF", oof_word, lof_word);
  check(if_word >= 0 && clear_word - if_word == 3 * FRAME_WORDS, "LOF cleared three frames after IF", if_word,
        clear_word);
}

// ============================================================================
// Counter saturation
// ============================================================================

void test_counter_saturation() {
  Link link;
  link.frames = 16;
  link.run();
  uint32_t clean = link.rx.live_counter(CNT_BLK_CLEAN);
  check(clean >= 2, "clean blocks", clean);

  Link again;
  again.frames = 16;
  again.rx.preset_counter(CNT_BLK_CLEAN, 0xFFFFFFFFu - 1);
  again.rx.preset_counter(CNT_BLK_UNDECODED, 0xFFFFFFFFu);
  // Preset values survive because run() does not reset the receiver
  again.run();
  check(again.rx.live_counter(CNT_BLK_CLEAN) == 0xFFFFFFFFu, "saturates at all ones");
  check(again.rx.live_counter(CNT_BLK_UNDECODED) == 0xFFFFFFFFu, "stays saturated");
}

}  // namespace

// ============================================================================
// Main
// ============================================================================

void test_false_oof() {
  // A framed run at 4.96e-3, above the operating point. Only frame word 0
  // carries bit errors, because an aligner in frame reads nothing else, which
  // keeps 100,000 frames within seconds.
  const long FRAMES = 100000;
  const double P = 0.004955;
  std::mt19937_64 rng(55);
  std::geometric_distribution<int> gap(P);
  Aligner aligner;
  RxConfig config;
  Word zero;
  long next_error = gap(rng);
  long lock_frame = -1;
  for (long f = 0; f < FRAMES; f++) {
    for (int w = 0; w < FRAME_WORDS; w++) {
      Word word = zero;
      if (w == 0) {
        for (int i = 0; i < 48; i++) word.set_line(i, static_cast<int>((FAS_PATTERN >> (47 - i)) & 1));
        int mfas = static_cast<int>(f & 255) ^ 0xFF;
        for (int i = 0; i < 8; i++) word.set_line(48 + i, (mfas >> (7 - i)) & 1);
        if (lock_frame >= 0) {
          while (next_error < WORD_BITS) {
            word.flip_bus(static_cast<int>(next_error));
            next_error += 1 + gap(rng);
          }
          next_error -= WORD_BITS;
        }
      }
      aligner.push(word, config);
    }
    if (lock_frame < 0 && aligner.in_frame() && aligner.mfas_locked()) lock_frame = f;
  }
  check(lock_frame >= 0 && lock_frame < 4, "locked within four frames", lock_frame);
  check(aligner.oof_events() == 0, "no OOF in 100,000 frames at the operating point", aligner.oof_events());
  check(aligner.relocks() == 1, "no relock after the first", aligner.relocks());
}

int main(int argc, char** argv) {
  for (int i = 1; i < argc; i++) {
    if (std::strcmp(argv[i], "--package") == 0 && i + 1 < argc) g_package = argv[++i];
  }
  run("generators", test_generators);
  run("map_properties", test_map_properties);
  run("inner_round_trip", test_inner_round_trip);
  run("outer_round_trip", test_outer_round_trip);
  run("shortened_miscorrection", test_shortened_miscorrection);
  run("split_shortcut", test_split_shortcut);
  run("intersection_errors", test_intersection_errors);
  run("syndrome_invariant", test_syndrome_invariant);
  run("chien_budget", test_chien_budget);
  run("chien_unchanged_skip", test_chien_unchanged_skip);
  run("chien_split_first", test_chien_split_first);
  run("chien_outer_limit", test_chien_outer_limit);
  run("chien_split_tests", test_chien_split_tests);
  run("chien_unchanged_handoff", test_chien_unchanged_handoff);
  run("early_stop", test_early_stop);
  run("parity_corrections", test_parity_corrections);
  run("uncorrectable_counts", test_uncorrectable_counts);
  run("lock_offsets", test_lock_offsets);
  run("mfas_error_at_lock", test_mfas_error_at_lock);
  run("wrong_mfas_load", test_wrong_mfas_load);
  run("relock_cut", test_relock_cut);
  run("holding_bank", test_holding_bank);
  run("admission_slots", test_admission_slots);
  run("flip_budget", test_flip_budget);
  run("group_budget_inner", test_group_budget_inner);
  run("group_budget_outer", test_group_budget_outer);
  run("settings_per_block", test_settings_per_block);
  run("loss_of_frame", test_loss_of_frame);
  run("counter_saturation", test_counter_saturation);
  run("loopback", test_loopback);
  run("snapshot", test_snapshot);
  run("false_oof", test_false_oof);
  std::printf("%d passed, %d failed\n", g_passed, g_failed);
  return g_failed == 0 ? 0 : 1;
}
