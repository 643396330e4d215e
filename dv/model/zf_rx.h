// ============================================================================
// zf_rx.h
// Receive chain: aligner, delay, schedule and counters
// ============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "zf_block.h"
#include "zf_frame.h"

namespace zf {

// ============================================================================
// Settings and counters
// ============================================================================

struct RxConfig {
  int decode_en = 1;
  int iterations = MAX_ITER;
  int descramble_en = 1;
  int lof_time = 2569;
};

enum Counter {
  CNT_CORR_ONES = 0,
  CNT_CORR_ZEROS = 1,
  CNT_UNCORR_INNER = 2,
  CNT_UNCORR_OUTER = 3,
  CNT_CORR_ITER1 = 4,
  CNT_CHIEN_DEFER = 10,
  CNT_FLIP_DEFER = 11,
  CNT_BLK_DECODED = 12,
  CNT_BLK_UNDECODED = 13,
  CNT_BLK_CUT = 14,
  CNT_BLK_CLEAN = 15,
  CNT_NUM = 16,
};

struct Tag {
  int row = 0;
  int word = 0;
  bool in_frame = false;
  bool relock = false;
};

// ============================================================================
// Aligner
// ============================================================================

class Aligner {
 public:
  struct Output {
    Word data;
    Tag tag;
    int frame_word = 0;
  };

  Aligner() = default;
  void reset();
  Output push(const Word& input, const RxConfig& config);

  bool in_frame() const { return in_frame_; }
  bool lof() const { return lof_; }
  bool mfas_locked() const { return mfas_locked_; }
  long relocks() const { return relocks_; }
  long oof_events() const { return oof_events_; }
  long lof_events() const { return lof_events_; }
  int offset() const { return offset_; }

 private:
  uint64_t window_bits(const uint64_t* window, int x) const;

  Word previous_;
  long index_ = 0;
  int offset_ = 0;
  int position_ = FRAME_WORDS - 1;
  bool in_frame_ = false;
  int bad_ = 0;
  bool candidate_ = false;
  int candidate_offset_ = 0;
  long candidate_word_ = 0;
  bool descramble_ = true;

  bool lof_ = false;
  bool lof_started_ = false;
  bool lof_state_ = false;
  long lof_timer_ = 0;

  int mfas_count_ = 255;
  bool mfas_locked_ = false;
  bool mfas_previous_valid_ = false;
  int mfas_previous_ = 0;
  int mfas_run_ = 0;
  int mfas_run_last_ = 0;

  long relocks_ = 0;
  long oof_events_ = 0;
  long lof_events_ = 0;
};

// ============================================================================
// Receiver
// ============================================================================

struct BlockRecord {
  bool admitted = false;
  StopReason stop = STOP_NOT_ADMITTED;
  int halves = 0;
  int iterations = 0;
  long first_word = 0;
  int lane = -1;
  bool held = false;

  // Waited because the due lane's block stopped early in the admission slot
  bool held_by_early_stop = false;

  // Chien searches of the last half that the block ran
  int last_chien = 0;
  long stop_word = -1;
  bool stopped = false;

  // Every flip, parity bits included
  std::vector<Flip> flips;

  // Flips per macro class of every half that the block ran
  std::vector<std::array<int, RX_MACROS>> half_class_flips;

  // A payload bit flipped more than once
  bool repeated_flip = false;

  int payload_flips() const;
};

class Receiver {
 public:
  Budgets budgets;

  Receiver() { reset(); }
  void reset();
  void config(const RxConfig& config);
  const RxConfig& config() const { return config_; }

  void push(const Word& input);
  bool pop(Word& output, int& sof, int& in_frame);

  void snapshot();
  uint32_t counter(int id) const { return snapshot_[id]; }
  uint32_t live_counter(int id) const { return live_[id]; }
  void preset_counter(int id, uint32_t value) { live_[id] = value; }

  const Aligner& aligner() const { return aligner_; }
  const std::vector<BlockRecord>& blocks() const { return blocks_; }
  long pushed() const { return pushed_; }

  // Largest flips per class seen in any inner and any outer half
  int max_class_flips_inner = 0;
  int max_class_flips_outer = 0;

 private:
  struct Stored {
    Word data;
    Tag tag;
  };

  struct Lane {
    int block = -1;
    int next_half = 0;
    int iterations = 0;

    // Inner codewords not clean at the end of the last inner half
    int inner_left = 0;

    // Slot of the half at which the lane's last block stopped clean before
    // its last half, or -1
    long early_stop_slot = -1;

    BlockDecoder decoder;
  };

  class StoreBits;

  void count(int id, uint64_t amount);
  Stored& stored(long index);
  void block_event(long last_word, const RxConfig& config);
  void end_of_slot(long slot);
  void run_half(Lane& lane);
  void stop(Lane& lane, StopReason reason);

  RxConfig config_;
  Aligner aligner_;
  std::deque<Stored> store_;
  long store_base_ = 0;
  long pushed_ = 0;
  long popped_ = 0;
  bool block_ok_ = false;

  bool grid_ = false;
  long grid_start_ = 0;
  bool relock_in_slot_ = false;
  Lane lanes_[2];
  Lane hold_;

  std::array<uint32_t, CNT_NUM> live_{};
  std::array<uint32_t, CNT_NUM> snapshot_{};
  std::vector<BlockRecord> blocks_;
};

}  // namespace zf
