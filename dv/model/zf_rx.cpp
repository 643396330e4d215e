// ============================================================================
// zf_rx.cpp
// Receive chain: aligner, delay, schedule and counters
// ============================================================================

#include "zf_rx.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>

namespace zf {

static void model_fault(const char* message) {
  std::fprintf(stderr, "zf_model: internal fault: %s\n", message);
  std::abort();
}

// ============================================================================
// Aligner
// ============================================================================

void Aligner::reset() { *this = Aligner(); }

// 64 window bits from line bit x, first bit most significant
uint64_t Aligner::window_bits(const uint64_t* window, int x) const {
  int chunk = x >> 6;
  int shift = x & 63;
  if (shift == 0) return window[chunk];
  return (window[chunk] << shift) | (window[chunk + 1] >> (64 - shift));
}

Aligner::Output Aligner::push(const Word& input, const RxConfig& config) {
  // Window in line order, previous word first
  uint64_t window[11];
  for (int c = 0; c < 5; c++) {
    window[c] = previous_.bits[4 - c];
    window[5 + c] = input.bits[4 - c];
  }
  window[10] = 0;
  auto fas_at = [&](int x) { return window_bits(window, x) >> 16; };

  int next = (position_ + 1) % FRAME_WORDS;
  bool relock = false;
  bool frame_relock = false;

  // Frame search, confirmation and in-frame check
  if (!in_frame_) {
    if (candidate_) {
      if (index_ == candidate_word_ + FRAME_WORDS) {
        candidate_ = false;
        if (fas_at(candidate_offset_) == FAS_PATTERN) {
          in_frame_ = true;
          bad_ = 0;
          if (candidate_offset_ != offset_ || next != 0) {
            offset_ = candidate_offset_;
            next = 0;
            relock = true;
            frame_relock = true;
          }
        }
      }
    } else {
      for (int x = 0; x < WORD_BITS; x++) {
        if (fas_at(x) == FAS_PATTERN) {
          candidate_ = true;
          candidate_offset_ = x;
          candidate_word_ = index_;
          break;
        }
      }
    }
  } else if (next == 0) {
    int errors = __builtin_popcountll(fas_at(offset_) ^ FAS_PATTERN);
    if (errors <= 3) {
      bad_ = 0;
    } else if (++bad_ >= 5) {
      in_frame_ = false;
      bad_ = 0;
      oof_events_++;
    }
  }

  // Aligned word at the current offset
  Output out;
  position_ = next;
  out.frame_word = position_;
  for (int c = 0; c < 5; c++) out.data.bits[4 - c] = window_bits(window, offset_ + 64 * c);

  // Descrambler
  bool frame_start = position_ == 0;
  if (frame_start) descramble_ = config.descramble_en != 0;
  if (descramble_) out.data ^= scrambler_mask(position_);

  if (frame_start) {
    // Multiframe flywheel
    int received = 0;
    for (int i = 0; i < 8; i++) received = (received << 1) | out.data.line(MFAS_BIT + i);
    mfas_count_ = (mfas_count_ + 1) & 255;
    if (frame_relock) {
      mfas_locked_ = false;
      mfas_previous_valid_ = false;
      mfas_run_ = 0;
    }
    if (in_frame_) {
      if (!mfas_locked_) {
        if (mfas_previous_valid_ && received == ((mfas_previous_ + 1) & 255)) {
          mfas_count_ = received;
          mfas_locked_ = true;
          mfas_run_ = 0;
        }
      } else if (received != mfas_count_) {
        if (mfas_run_ > 0 && received == ((mfas_run_last_ + 1) & 255)) mfas_run_++;
        else mfas_run_ = 1;
        mfas_run_last_ = received;
        if (mfas_run_ >= 3) {
          if ((received ^ mfas_count_) & 1) relock = true;
          mfas_count_ = received;
          mfas_run_ = 0;
        }
      } else {
        mfas_run_ = 0;
      }
      mfas_previous_valid_ = true;
      mfas_previous_ = received;
    } else {
      mfas_previous_valid_ = false;
      mfas_run_ = 0;
    }

    // Loss of frame timer in frame periods
    if (!lof_started_ || in_frame_ != lof_state_) {
      lof_started_ = true;
      lof_state_ = in_frame_;
      lof_timer_ = 0;
    } else {
      lof_timer_++;
    }
    if (!in_frame_ && !lof_ && lof_timer_ >= config.lof_time) {
      lof_ = true;
      lof_events_++;
    }
    if (in_frame_ && lof_ && lof_timer_ >= config.lof_time) lof_ = false;
  }

  if (relock) relocks_++;
  out.tag.row = 4 * (mfas_count_ & 1) + position_ / ROW_WORDS;
  out.tag.word = position_ % ROW_WORDS;
  out.tag.in_frame = in_frame_ && mfas_locked_;
  out.tag.relock = relock;

  previous_ = input;
  index_++;
  return out;
}

// ============================================================================
// Receive store view of one block
// ============================================================================

class Receiver::StoreBits : public BlockBits {
 public:
  StoreBits(Receiver& receiver, long first_word) : receiver_(receiver), first_word_(first_word) {}
  int flip(int row, int p) override {
    long index = first_word_ + ROW_WORDS * row + p / WORD_BITS;
    if (index < receiver_.popped_) model_fault("flip of a word already delivered");
    Word& word = receiver_.stored(index).data;
    int bus = bus_bit_of(p);
    int before = word.bus(bus);
    word.flip_bus(bus);
    return before;
  }

 private:
  Receiver& receiver_;
  long first_word_;
};

// ============================================================================
// Receiver
// ============================================================================

int BlockRecord::payload_flips() const {
  int count = 0;
  for (const Flip& flip : flips) count += flip.p < PAYLOAD_BITS ? 1 : 0;
  return count;
}

void Receiver::reset() {
  Budgets kept = budgets;
  RxConfig settings;
  config_ = settings;
  aligner_.reset();
  store_.clear();
  store_base_ = 0;
  pushed_ = 0;
  popped_ = 0;
  block_ok_ = false;
  grid_ = false;
  grid_start_ = 0;
  relock_in_slot_ = false;
  lanes_[0] = Lane();
  lanes_[1] = Lane();
  hold_ = Lane();
  live_.fill(0);
  snapshot_.fill(0);
  blocks_.clear();
  max_class_flips_inner = 0;
  max_class_flips_outer = 0;
  budgets = kept;
}

void Receiver::config(const RxConfig& config) {
  config_ = config;
  config_.iterations = std::min(std::max(config.iterations, 1), MAX_ITER);
}

void Receiver::count(int id, uint64_t amount) {
  uint64_t sum = static_cast<uint64_t>(live_[id]) + amount;
  live_[id] = sum > 0xFFFFFFFFull ? 0xFFFFFFFFu : static_cast<uint32_t>(sum);
}

void Receiver::snapshot() {
  snapshot_ = live_;
  live_.fill(0);
}

Receiver::Stored& Receiver::stored(long index) {
  if (index < store_base_ || index >= store_base_ + static_cast<long>(store_.size())) {
    model_fault("store index out of range");
  }
  return store_[index - store_base_];
}

// ============================================================================
// Word input
// ============================================================================

void Receiver::push(const Word& input) {
  long k = pushed_;
  Aligner::Output aligned = aligner_.push(input, config_);
  store_.push_back(Stored{aligned.data, aligned.tag});
  pushed_++;

  // Block grid bookkeeping of this word
  const Tag& tag = aligned.tag;
  if (tag.row == 0 && tag.word == 0) block_ok_ = tag.in_frame && !tag.relock;
  else block_ok_ = block_ok_ && tag.in_frame && !tag.relock;

  if (grid_ && tag.relock) relock_in_slot_ = true;
  if (grid_ && (k + 1 - grid_start_) % SLOT_WORDS == 0) end_of_slot((k + 1 - grid_start_) / SLOT_WORDS - 1);

  if (tag.row == BLOCK_ROWS - 1 && tag.word == ROW_WORDS - 1) block_event(k, config_);
}

bool Receiver::pop(Word& output, int& sof, int& in_frame) {
  if (pushed_ < popped_ + RX_DELAY + 1) return false;
  Stored& word = stored(popped_);
  output = word.data;
  clear_fec_columns(output, word.tag.word);
  sof = (word.tag.row % FRAME_ROWS == 0 && word.tag.word == 0) ? 1 : 0;
  in_frame = word.tag.in_frame ? 1 : 0;
  popped_++;

  // Keep every word that a block in flight may still flip
  while (!store_.empty() && store_base_ < popped_ && store_base_ + 2 * RX_DELAY < pushed_) {
    store_.pop_front();
    store_base_++;
  }
  return true;
}

// ============================================================================
// Admission
// ============================================================================

void Receiver::block_event(long last_word, const RxConfig& config) {
  BlockRecord record;
  record.first_word = last_word - (BLOCK_WORDS - 1);
  record.iterations = config.iterations;
  record.admitted = block_ok_ && config.decode_en;
  int index = static_cast<int>(blocks_.size());

  if (!record.admitted) {
    record.stop = STOP_NOT_ADMITTED;
    record.stopped = true;
    blocks_.push_back(record);
    count(CNT_BLK_UNDECODED, 1);
    return;
  }

  // Syndromes of the received block
  BlockDecoder decoder;
  for (int i = 0; i < BLOCK_WORDS; i++) {
    const Word& word = stored(record.first_word + i).data;
    int row = i / ROW_WORDS;
    int base = (i % ROW_WORDS) * WORD_BITS;
    for (int e = 0; e < 5; e++) {
      uint64_t bits = word.bits[e];
      while (bits) {
        int b = __builtin_ctzll(bits);
        bits &= bits - 1;
        int bus = 64 * e + b;
        decoder.add_bit(row, base + WORD_BITS - 1 - bus);
      }
    }
  }

  if (decoder.all_clean()) {
    record.stop = STOP_CLEAN_AT_ADMISSION;
    record.stopped = true;
    blocks_.push_back(record);
    count(CNT_BLK_CLEAN, 1);
    return;
  }
  blocks_.push_back(record);

  // Lane or holding bank
  if (!grid_) {
    grid_ = true;
    grid_start_ = last_word + 1;
    relock_in_slot_ = false;
  }
  if ((last_word + 1 - grid_start_) % SLOT_WORDS != 0) model_fault("admission off the slot grid");
  long slot = (last_word + 1 - grid_start_) / SLOT_WORDS;
  Lane* target = &lanes_[slot % 2];
  blocks_.back().lane = static_cast<int>(slot % 2);

  // The admission slot is slot - 1. An early stop evaluated in it frees the
  // lane only from the next admission on, however early in the slot the half
  // ended, so that the choice never depends on timing inside a half.
  bool stopped_in_slot = slot > 0 && target->early_stop_slot == slot - 1;
  if (target->block >= 0 || stopped_in_slot) {
    if (hold_.block >= 0) model_fault("holding bank busy at admission");
    target = &hold_;
    blocks_.back().held = true;
    blocks_.back().held_by_early_stop = stopped_in_slot;
    blocks_.back().lane = static_cast<int>((slot + 1) % 2);
  }
  target->block = index;
  target->next_half = 0;
  target->iterations = config.iterations;
  target->inner_left = 0;
  target->early_stop_slot = -1;
  target->decoder = decoder;
}

// ============================================================================
// Slot boundary
// ============================================================================

void Receiver::run_half(Lane& lane) {
  BlockRecord& record = blocks_[lane.block];
  StoreBits bits(*this, record.first_word);
  lane.decoder.freeze_inner = lane.next_half == 2 * lane.iterations - 1;
  HalfResult result = lane.decoder.half(lane.next_half, budgets, bits, &record.flips);
  if (result.inner) lane.inner_left = lane.decoder.unclean_inner();
  lane.next_half++;
  record.halves = lane.next_half;
  record.last_chien = result.chien_searches;
  record.half_class_flips.push_back(result.class_flips);

  count(CNT_CORR_ONES, result.ones);
  count(CNT_CORR_ZEROS, result.zeros);
  count(CNT_CORR_ITER1 + result.iteration - 1, result.corrections);
  count(CNT_CHIEN_DEFER, result.chien_defer);
  count(CNT_FLIP_DEFER, result.flip_defer);
  int most = *std::max_element(result.class_flips.begin(), result.class_flips.end());
  int& worst = result.inner ? max_class_flips_inner : max_class_flips_outer;
  worst = std::max(worst, most);
}

void Receiver::stop(Lane& lane, StopReason reason) {
  BlockRecord& record = blocks_[lane.block];
  record.stop = reason;
  record.stopped = true;
  record.stop_word = pushed_ - 1;
  count(reason == STOP_CUT ? CNT_BLK_CUT : CNT_BLK_DECODED, 1);
  count(CNT_UNCORR_INNER, reason == STOP_CLEAN ? 0 : lane.inner_left);
  count(CNT_UNCORR_OUTER, lane.decoder.unclean_outer());

  std::vector<std::pair<int, int>> bits;
  for (const Flip& flip : record.flips) {
    if (flip.p < PAYLOAD_BITS) bits.emplace_back(flip.row, flip.p);
  }
  std::sort(bits.begin(), bits.end());
  record.repeated_flip = std::adjacent_find(bits.begin(), bits.end()) != bits.end();
  lane.block = -1;
}

void Receiver::end_of_slot(long slot) {
  for (int l = 0; l < 2; l++) {
    Lane& lane = lanes_[l];
    if (lane.block < 0) continue;
    bool inner_slot = (slot % 2) == l;
    if (inner_slot != (lane.next_half % 2 == 0)) model_fault("half out of step with its lane");
    run_half(lane);
    bool last = lane.next_half >= 2 * lane.iterations;
    if (relock_in_slot_) {
      stop(lane, STOP_CUT);
    } else if (lane.decoder.all_clean()) {
      stop(lane, STOP_CLEAN);
      if (!last) lane.early_stop_slot = slot;
    } else if (last) {
      stop(lane, STOP_ITERATIONS);
    }
  }

  // A held block is cut without a half and without an uncorrectable count
  if (hold_.block >= 0) {
    if (relock_in_slot_) {
      BlockRecord& record = blocks_[hold_.block];
      record.stop = STOP_CUT;
      record.stopped = true;
      record.stop_word = pushed_ - 1;
      count(CNT_BLK_CUT, 1);
      hold_.block = -1;
    } else {
      Lane& lane = lanes_[(slot + 1) % 2];
      if (lane.block >= 0) model_fault("lane busy for the held block");
      lane = hold_;
      hold_.block = -1;
    }
  }

  // A lane that stopped early in this slot still counts as busy for an
  // admission at its end, so the grid runs on through that admission.
  relock_in_slot_ = false;
  bool idle = lanes_[0].block < 0 && lanes_[1].block < 0 && hold_.block < 0;
  bool settling = lanes_[0].early_stop_slot == slot || lanes_[1].early_stop_slot == slot;
  if (idle && !settling) grid_ = false;
}

}  // namespace zf
